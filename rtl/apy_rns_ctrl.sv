// Control unit of Apiary-RNS. The engine's ring engine fetches descriptors and
// writes completions, the job unit checks descriptors, reads and checks tables
// and ends jobs in order, and three walkers send the read requests, block
// operations and write requests of one job after another.
module apy_rns_ctrl
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // host registers
    input  ring_cfg_t        [  RINGS-1:0] regs_ctrl_ring_cfg,
    input  logic             [  RINGS-1:0] regs_ctrl_enable_set,
    input  logic             [  RINGS-1:0] regs_ctrl_enable_clear,
    input  logic             [  RINGS-1:0] regs_ctrl_abort,
    output ring_status_t     [  RINGS-1:0] ctrl_regs_ring_status,
    output logic             [  RINGS-1:0] ctrl_regs_compl_written,
    output logic             [  RINGS-1:0] ctrl_regs_ring_error,
    // DMA control port: descriptor reads and completion writes
    output logic                           ctrl_dma_ctl_valid,
    input  logic                           dma_ctrl_ctl_ready,
    output ctl_cmd_t                       ctrl_dma_ctl,
    input  logic                           dma_ctrl_rsp_valid,
    input  ctl_rsp_t                       dma_ctrl_rsp,
    // DMA request streams
    output logic                           ctrl_dma_table_valid,
    input  logic                           dma_ctrl_table_ready,
    output rns_table_req_t                 ctrl_dma_table,
    output logic                           ctrl_dma_read_valid,
    input  logic                           dma_ctrl_read_ready,
    output rns_read_req_t                  ctrl_dma_read,
    output logic                           ctrl_dma_write_valid,
    input  logic                           dma_ctrl_write_ready,
    output rns_write_req_t                 ctrl_dma_write,
    // job stops and DMA events
    output logic             [   JOBS-1:0] ctrl_dma_stop,
    input  logic                           dma_ctrl_table_done_valid,
    input  rns_job_event_t                 dma_ctrl_table_done,
    input  logic                           dma_ctrl_data_error_valid,
    input  rns_job_event_t                 dma_ctrl_data_error,
    input  logic                           dma_ctrl_writes_done_valid,
    input  rns_job_event_t                 dma_ctrl_writes_done,
    input  logic                           dma_ctrl_unit_answered,
    // table store
    output logic                           ctrl_table_check_valid,
    output rns_table_check_t               ctrl_table_check,
    input  logic                           table_ctrl_checked_valid,
    input  logic                           table_ctrl_checked_slot,
    input  logic                           table_ctrl_checked_error,
    // MAC array
    output logic                           ctrl_mac_op_valid,
    input  logic                           mac_ctrl_op_ready,
    output rns_op_t                        ctrl_mac_op,
    input  logic                           mac_ctrl_job_done_valid,
    input  logic             [  JOB_W-1:0] mac_ctrl_job_done_job,
    input  logic             [TERMS_W-1:0] mac_ctrl_tiles_freed,
    input  logic                           mac_ctrl_key_freed
);


  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned TOKEN_DEPTH = 32;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);

  // Ring engine and jobs
  logic                                    ring_jobs_push_valid;
  logic         [              LINE_W-1:0] ring_jobs_push_desc;
  logic         [              RING_W-1:0] ring_jobs_push_ring;
  logic         [$clog2(DESC_DEPTH+1)-1:0] jobs_ring_desc_count;
  logic         [               RINGS-1:0] ring_jobs_aborting;
  logic                                    jobs_ring_cq_valid;
  logic                                    ring_jobs_cq_pop;
  compl_entry_t                            jobs_ring_cq_entry;

  apy_dispatch_ring #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_ring (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_disp_ring_cfg     (regs_ctrl_ring_cfg),
      .regs_disp_enable_set   (regs_ctrl_enable_set),
      .regs_disp_enable_clear (regs_ctrl_enable_clear),
      .regs_disp_abort        (regs_ctrl_abort),
      .disp_regs_ring_status  (ctrl_regs_ring_status),
      .disp_regs_compl_written(ctrl_regs_compl_written),
      .disp_regs_ring_error   (ctrl_regs_ring_error),
      .disp_dma_ctl_valid     (ctrl_dma_ctl_valid),
      .dma_disp_ctl_ready     (dma_ctrl_ctl_ready),
      .disp_dma_ctl           (ctrl_dma_ctl),
      .dma_disp_rsp_valid     (dma_ctrl_rsp_valid),
      .dma_disp_rsp           (dma_ctrl_rsp),
      .ring_buf_push_valid    (ring_jobs_push_valid),
      .ring_buf_push_desc     (ring_jobs_push_desc),
      .ring_buf_push_ring     (ring_jobs_push_ring),
      .buf_ring_count         (jobs_ring_desc_count),
      .cq_ring_valid          (jobs_ring_cq_valid),
      .ring_cq_pop            (ring_jobs_cq_pop),
      .cq_ring_entry          (jobs_ring_cq_entry),
      .ring_aborting          (ring_jobs_aborting)
  );

  logic                 jobs_seq_ready_valid;
  logic                 seq_jobs_ready_pop;
  logic     [JOB_W-1:0] jobs_seq_ready_job;
  rns_job_t [ JOBS-1:0] jobs_seq_job;
  logic     [ JOBS-1:0] jobs_seq_slot;
  logic     [ JOBS-1:0] jobs_seq_fence_open;

  apy_rns_jobs #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_jobs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ring_jobs_push_valid      (ring_jobs_push_valid),
      .ring_jobs_push_desc       (ring_jobs_push_desc),
      .ring_jobs_push_ring       (ring_jobs_push_ring),
      .jobs_ring_desc_count      (jobs_ring_desc_count),
      .ring_jobs_aborting        (ring_jobs_aborting),
      .jobs_ring_cq_valid        (jobs_ring_cq_valid),
      .ring_jobs_cq_pop          (ring_jobs_cq_pop),
      .jobs_ring_cq_entry        (jobs_ring_cq_entry),
      .ctrl_dma_table_valid      (ctrl_dma_table_valid),
      .dma_ctrl_table_ready      (dma_ctrl_table_ready),
      .ctrl_dma_table            (ctrl_dma_table),
      .dma_ctrl_table_done_valid (dma_ctrl_table_done_valid),
      .dma_ctrl_table_done       (dma_ctrl_table_done),
      .ctrl_table_check_valid    (ctrl_table_check_valid),
      .ctrl_table_check          (ctrl_table_check),
      .table_ctrl_checked_valid  (table_ctrl_checked_valid),
      .table_ctrl_checked_slot   (table_ctrl_checked_slot),
      .table_ctrl_checked_error  (table_ctrl_checked_error),
      .dma_ctrl_data_error_valid (dma_ctrl_data_error_valid),
      .dma_ctrl_data_error       (dma_ctrl_data_error),
      .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
      .dma_ctrl_writes_done      (dma_ctrl_writes_done),
      .mac_ctrl_job_done_valid   (mac_ctrl_job_done_valid),
      .mac_ctrl_job_done_job     (mac_ctrl_job_done_job),
      .ctrl_dma_stop             (ctrl_dma_stop),
      .jobs_seq_ready_valid      (jobs_seq_ready_valid),
      .seq_jobs_ready_pop        (seq_jobs_ready_pop),
      .jobs_seq_ready_job        (jobs_seq_ready_job),
      .jobs_seq_job              (jobs_seq_job),
      .jobs_seq_slot             (jobs_seq_slot),
      .jobs_seq_fence_open       (jobs_seq_fence_open)
  );

  // Read stream
  logic       read_op_token_valid;
  logic       op_read_token_ready;
  rns_token_t read_op_token;

  apy_rns_read_walk u_read_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jobs_seq_ready_valid(jobs_seq_ready_valid),
      .seq_jobs_ready_pop  (seq_jobs_ready_pop),
      .jobs_seq_ready_job  (jobs_seq_ready_job),
      .jobs_seq_job        (jobs_seq_job),
      .jobs_seq_fence_open (jobs_seq_fence_open),
      .ctrl_dma_stop       (ctrl_dma_stop),
      .ctrl_dma_read_valid (ctrl_dma_read_valid),
      .dma_ctrl_read_ready (dma_ctrl_read_ready),
      .ctrl_dma_read       (ctrl_dma_read),
      .mac_ctrl_tiles_freed(mac_ctrl_tiles_freed),
      .mac_ctrl_key_freed  (mac_ctrl_key_freed),
      .read_op_token_valid (read_op_token_valid),
      .op_read_token_ready (op_read_token_ready),
      .read_op_token       (read_op_token)
  );

  // Unit tokens, read walker to operation walker
  logic                           unit_token_valid;
  logic                           unit_token_pop;
  rns_token_t                     unit_token;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [TOKEN_COUNT_W-1:0] unit_token_count;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH($bits(rns_token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_unit_tokens (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_op_token_valid),
      .push_ready(op_read_token_ready),
      .push_data (read_op_token),
      .pop_valid (unit_token_valid),
      .pop_ready (unit_token_pop),
      .pop_data  (unit_token),
      .count     (unit_token_count)
  );

  // Operation stream
  logic       op_write_token_valid;
  logic       write_op_token_ready;
  rns_token_t op_write_token;

  apy_rns_op_walk u_op_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jobs_seq_job        (jobs_seq_job),
      .jobs_seq_slot       (jobs_seq_slot),
      .read_op_token_valid (unit_token_valid),
      .op_read_token_pop   (unit_token_pop),
      .read_op_token       (unit_token),
      .ctrl_mac_op_valid   (ctrl_mac_op_valid),
      .mac_ctrl_op_ready   (mac_ctrl_op_ready),
      .ctrl_mac_op         (ctrl_mac_op),
      .op_write_token_valid(op_write_token_valid),
      .write_op_token_ready(write_op_token_ready),
      .op_write_token      (op_write_token)
  );

  // Output tokens, operation walker to write walker
  logic                           output_token_valid;
  logic                           output_token_pop;
  rns_token_t                     output_token;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [TOKEN_COUNT_W-1:0] output_token_count;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH($bits(rns_token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_output_tokens (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(op_write_token_valid),
      .push_ready(write_op_token_ready),
      .push_data (op_write_token),
      .pop_valid (output_token_valid),
      .pop_ready (output_token_pop),
      .pop_data  (output_token),
      .count     (output_token_count)
  );

  // Write stream
  apy_rns_write_walk u_write_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .jobs_seq_job          (jobs_seq_job),
      .op_write_token_valid  (output_token_valid),
      .write_op_token_pop    (output_token_pop),
      .op_write_token        (output_token),
      .dma_ctrl_unit_answered(dma_ctrl_unit_answered),
      .ctrl_dma_write_valid  (ctrl_dma_write_valid),
      .dma_ctrl_write_ready  (dma_ctrl_write_ready),
      .ctrl_dma_write        (ctrl_dma_write)
  );

endmodule
