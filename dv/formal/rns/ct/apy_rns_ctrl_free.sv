// Control unit of the top's constant-time proof. The ctrl task proves every output equal in every
// cycle, so both copies take them from one free source in the harness.
module apy_rns_ctrl
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  ring_cfg_t        [  RINGS-1:0] regs_ctrl_ring_cfg,
    input  logic             [  RINGS-1:0] regs_ctrl_enable_set,
    input  logic             [  RINGS-1:0] regs_ctrl_enable_clear,
    input  logic             [  RINGS-1:0] regs_ctrl_abort,
    output ring_status_t     [  RINGS-1:0] ctrl_regs_ring_status,
    output logic             [  RINGS-1:0] ctrl_regs_compl_written,
    output logic             [  RINGS-1:0] ctrl_regs_ring_error,
    output logic                           ctrl_dma_ctl_valid,
    input  logic                           dma_ctrl_ctl_ready,
    output ctl_cmd_t                       ctrl_dma_ctl,
    input  logic                           dma_ctrl_rsp_valid,
    input  ctl_rsp_t                       dma_ctrl_rsp,
    output logic                           ctrl_dma_table_valid,
    input  logic                           dma_ctrl_table_ready,
    output rns_table_req_t                 ctrl_dma_table,
    output logic                           ctrl_dma_read_valid,
    input  logic                           dma_ctrl_read_ready,
    output rns_read_req_t                  ctrl_dma_read,
    output logic                           ctrl_dma_write_valid,
    input  logic                           dma_ctrl_write_ready,
    output rns_write_req_t                 ctrl_dma_write,
    output logic             [   JOBS-1:0] ctrl_dma_stop,
    input  logic                           dma_ctrl_table_done_valid,
    input  rns_job_event_t                 dma_ctrl_table_done,
    input  logic                           dma_ctrl_data_error_valid,
    input  rns_job_event_t                 dma_ctrl_data_error,
    input  logic                           dma_ctrl_writes_done_valid,
    input  rns_job_event_t                 dma_ctrl_writes_done,
    input  logic                           dma_ctrl_unit_answered,
    output logic                           ctrl_table_check_valid,
    output rns_table_check_t               ctrl_table_check,
    input  logic                           table_ctrl_checked_valid,
    input  logic                           table_ctrl_checked_slot,
    input  logic                           table_ctrl_checked_error,
    output logic                           ctrl_mac_op_valid,
    input  logic                           mac_ctrl_op_ready,
    output rns_op_t                        ctrl_mac_op,
    input  logic                           mac_ctrl_job_done_valid,
    input  logic             [  JOB_W-1:0] mac_ctrl_job_done_job,
    input  logic             [TERMS_W-1:0] mac_ctrl_tiles_freed,
    input  logic                           mac_ctrl_key_freed
);

  assign ctrl_regs_ring_status = apy_rns_top_ct_fv.ctrl_shared.ring_status;
  assign ctrl_regs_compl_written = apy_rns_top_ct_fv.ctrl_shared.compl_written;
  assign ctrl_regs_ring_error = apy_rns_top_ct_fv.ctrl_shared.ring_error;
  assign ctrl_dma_ctl_valid = apy_rns_top_ct_fv.ctrl_shared.ctl_valid;
  assign ctrl_dma_ctl = apy_rns_top_ct_fv.ctrl_shared.ctl;
  assign ctrl_dma_table_valid = apy_rns_top_ct_fv.ctrl_shared.table_valid;
  assign ctrl_dma_table = apy_rns_top_ct_fv.ctrl_shared.table_req;
  assign ctrl_dma_read_valid = apy_rns_top_ct_fv.ctrl_shared.read_valid;
  assign ctrl_dma_read = apy_rns_top_ct_fv.ctrl_shared.read_req;
  assign ctrl_dma_write_valid = apy_rns_top_ct_fv.ctrl_shared.write_valid;
  assign ctrl_dma_write = apy_rns_top_ct_fv.ctrl_shared.write_req;
  assign ctrl_dma_stop = apy_rns_top_ct_fv.ctrl_shared.stop;
  assign ctrl_table_check_valid = apy_rns_top_ct_fv.ctrl_shared.check_valid;
  assign ctrl_table_check = apy_rns_top_ct_fv.ctrl_shared.check;
  assign ctrl_mac_op_valid = apy_rns_top_ct_fv.ctrl_shared.op_valid;
  assign ctrl_mac_op = apy_rns_top_ct_fv.ctrl_shared.op;

endmodule
