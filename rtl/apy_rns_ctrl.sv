module apy_rns_ctrl
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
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

endmodule
