// Two-copy miter of the control unit. It takes no secret input, so both copies get the same
// register controls, readies, valids and events, and the fields that travel with a valid are the
// same only while it is asserted, as the DMA, table store and MAC array miters prove them. Every
// output must match in every cycle.
module apy_rns_ctrl_ct_fv
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input ring_cfg_t      [  RINGS-1:0]            regs_ctrl_ring_cfg,
    input logic           [  RINGS-1:0]            regs_ctrl_enable_set,
    input logic           [  RINGS-1:0]            regs_ctrl_enable_clear,
    input logic           [  RINGS-1:0]            regs_ctrl_abort,
    input logic                                    dma_ctrl_ctl_ready,
    input logic                                    dma_ctrl_rsp_valid,
    input ctl_rsp_t                                dma_ctrl_rsp,
    input logic                                    dma_ctrl_table_ready,
    input logic                                    dma_ctrl_read_ready,
    input logic                                    dma_ctrl_write_ready,
    input logic                                    dma_ctrl_table_done_valid,
    input rns_job_event_t                          dma_ctrl_table_done,
    input logic                                    dma_ctrl_data_error_valid,
    input rns_job_event_t                          dma_ctrl_data_error,
    input logic                                    dma_ctrl_writes_done_valid,
    input rns_job_event_t                          dma_ctrl_writes_done,
    input logic                                    dma_ctrl_unit_answered,
    input logic                                    table_ctrl_checked_valid,
    input logic                                    table_ctrl_checked_slot,
    input logic                                    table_ctrl_checked_error,
    input logic                                    mac_ctrl_op_ready,
    input logic                                    mac_ctrl_job_done_valid,
    input logic           [  JOB_W-1:0]            mac_ctrl_job_done_job,
    input logic           [TERMS_W-1:0]            mac_ctrl_tiles_freed,
    input logic                                    mac_ctrl_key_freed,
    // the fields above, each copy its own, while their valid is low
    input ctl_rsp_t       [        1:0]            own_rsp,
    input rns_job_event_t [        1:0]            own_table_done,
    input rns_job_event_t [        1:0]            own_data_error,
    input rns_job_event_t [        1:0]            own_writes_done,
    input logic           [        1:0][      1:0] own_checked,
    input logic           [        1:0][JOB_W-1:0] own_job_done_job
);

  localparam int unsigned COPIES = 2;

  // Outputs of one copy
  typedef struct packed {
    ring_status_t [RINGS-1:0] ring_status;
    logic [RINGS-1:0]         compl_written;
    logic [RINGS-1:0]         ring_error;
    logic                     ctl_valid;
    ctl_cmd_t                 ctl;
    logic                     table_valid;
    rns_table_req_t           table_req;
    logic                     read_valid;
    rns_read_req_t            read_req;
    logic                     write_valid;
    rns_write_req_t           write_req;
    logic [JOBS-1:0]          stop;
    logic                     check_valid;
    rns_table_check_t         check;
    logic                     op_valid;
    rns_op_t                  op;
  } outputs_t;

  outputs_t [COPIES-1:0] outputs;

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    apy_rns_ctrl u_ctrl (
        .clk(clk),
        .rst_n(rst_n),
        .regs_ctrl_ring_cfg(regs_ctrl_ring_cfg),
        .regs_ctrl_enable_set(regs_ctrl_enable_set),
        .regs_ctrl_enable_clear(regs_ctrl_enable_clear),
        .regs_ctrl_abort(regs_ctrl_abort),
        .ctrl_regs_ring_status(outputs[c].ring_status),
        .ctrl_regs_compl_written(outputs[c].compl_written),
        .ctrl_regs_ring_error(outputs[c].ring_error),
        .ctrl_dma_ctl_valid(outputs[c].ctl_valid),
        .dma_ctrl_ctl_ready(dma_ctrl_ctl_ready),
        .ctrl_dma_ctl(outputs[c].ctl),
        .dma_ctrl_rsp_valid(dma_ctrl_rsp_valid),
        .dma_ctrl_rsp(dma_ctrl_rsp_valid ? dma_ctrl_rsp : own_rsp[c]),
        .ctrl_dma_table_valid(outputs[c].table_valid),
        .dma_ctrl_table_ready(dma_ctrl_table_ready),
        .ctrl_dma_table(outputs[c].table_req),
        .ctrl_dma_read_valid(outputs[c].read_valid),
        .dma_ctrl_read_ready(dma_ctrl_read_ready),
        .ctrl_dma_read(outputs[c].read_req),
        .ctrl_dma_write_valid(outputs[c].write_valid),
        .dma_ctrl_write_ready(dma_ctrl_write_ready),
        .ctrl_dma_write(outputs[c].write_req),
        .ctrl_dma_stop(outputs[c].stop),
        .dma_ctrl_table_done_valid(dma_ctrl_table_done_valid),
        .dma_ctrl_table_done(dma_ctrl_table_done_valid ? dma_ctrl_table_done : own_table_done[c]),
        .dma_ctrl_data_error_valid(dma_ctrl_data_error_valid),
        .dma_ctrl_data_error(dma_ctrl_data_error_valid ? dma_ctrl_data_error : own_data_error[c]),
        .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
        .dma_ctrl_writes_done      (dma_ctrl_writes_done_valid ?
                                    dma_ctrl_writes_done : own_writes_done[c]),
        .dma_ctrl_unit_answered(dma_ctrl_unit_answered),
        .ctrl_table_check_valid(outputs[c].check_valid),
        .ctrl_table_check(outputs[c].check),
        .table_ctrl_checked_valid(table_ctrl_checked_valid),
        .table_ctrl_checked_slot   (table_ctrl_checked_valid ?
                                    table_ctrl_checked_slot : own_checked[c][0]),
        .table_ctrl_checked_error  (table_ctrl_checked_valid ?
                                    table_ctrl_checked_error : own_checked[c][1]),
        .ctrl_mac_op_valid(outputs[c].op_valid),
        .mac_ctrl_op_ready(mac_ctrl_op_ready),
        .ctrl_mac_op(outputs[c].op),
        .mac_ctrl_job_done_valid(mac_ctrl_job_done_valid),
        .mac_ctrl_job_done_job     (mac_ctrl_job_done_valid ?
                                    mac_ctrl_job_done_job : own_job_done_job[c]),
        .mac_ctrl_tiles_freed(mac_ctrl_tiles_freed),
        .mac_ctrl_key_freed(mac_ctrl_key_freed)
    );
  end

  // Outputs match
  always_comb begin
    assert (outputs[0] == outputs[1]);
  end

endmodule
