// Masked core of the Mask top's constant-time proof. Task core proves that two copies with equal
// public inputs give equal public outputs, so here both copies take those outputs from one free
// source in the harness. A field that the core task leaves unchecked while its valid is low, and
// the store data, are free per copy.
module apy_msk_core
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned LANE_STAGES = MSK_LANE_LATENCY
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ctrl_core_job_valid,
    output logic                         core_ctrl_job_ready,
    input  job_t                         ctrl_core_job,
    input  logic                         ctrl_core_job_share_misaligned,
    output logic                         core_ctrl_end_valid,
    input  logic                         ctrl_core_end_ready,
    output job_end_t                     core_ctrl_end,
    input  logic                         ctrl_core_abort_valid,
    input  logic                         ctrl_core_abort_job_id,
    output core_state_t                  core_ctrl_state,
    output logic                         core_ctrl_key_wait,
    output logic                         core_dma_cmd_valid,
    input  logic                         dma_core_cmd_ready,
    output dma_cmd_t                     core_dma_cmd,
    output logic                         core_dma_seed_valid,
    input  logic                         dma_core_seed_ready,
    output dma_cmd_t                     core_dma_seed,
    output logic                         core_dma_abort_valid,
    output logic                         core_dma_abort_job_id,
    input  logic                         dma_core_abort_done,
    input  logic            [       1:0] dma_core_bus_error,
    input  flit_t           [SHARES-1:0] dma_core_req_flit,
    input  logic            [SHARES-1:0] dma_core_req_valid,
    output logic            [SHARES-1:0] core_dma_land_credit,
    output flit_t           [SHARES-1:0] core_dma_rsp_flit,
    output logic            [SHARES-1:0] core_dma_rsp_valid,
    input  logic            [SHARES-1:0] dma_core_rsp_credit,
    output logic                         core_mask_job_start,
    output logic            [COEF_W-1:0] core_mask_q,
    output msk_mask_flags_t [ LANES-1:0] core_mask_take,
    input  msk_lane_masks_t [ LANES-1:0] mask_core_masks,
    input  logic                         mask_core_keyed
);

  // Free per copy
  job_end_t own_end;
  dma_cmd_t own_cmd;
  dma_cmd_t own_seed;
  logic own_abort_job_id;
  flit_hdr_t [SHARES-1:0] own_rsp_hdr;
  logic [SHARES-1:0][BEAT_W-1:0] own_rsp_data;

  assign core_ctrl_job_ready = apy_msk_top_ct_fv.core_shared.job_ready;
  assign core_ctrl_end_valid = apy_msk_top_ct_fv.core_shared.end_valid;
  assign core_ctrl_end = core_ctrl_end_valid ? apy_msk_top_ct_fv.core_shared.end_record : own_end;
  assign core_ctrl_state = apy_msk_top_ct_fv.core_shared.state;
  assign core_ctrl_key_wait = apy_msk_top_ct_fv.core_shared.key_wait;
  assign core_dma_cmd_valid = apy_msk_top_ct_fv.core_shared.cmd_valid;
  assign core_dma_cmd = core_dma_cmd_valid ? apy_msk_top_ct_fv.core_shared.cmd : own_cmd;
  assign core_dma_seed_valid = apy_msk_top_ct_fv.core_shared.seed_valid;
  assign core_dma_seed = core_dma_seed_valid ? apy_msk_top_ct_fv.core_shared.seed : own_seed;
  assign core_dma_abort_valid = apy_msk_top_ct_fv.core_shared.abort_valid;
  assign core_dma_abort_job_id = core_dma_abort_valid ?
      apy_msk_top_ct_fv.core_shared.abort_job_id : own_abort_job_id;
  assign core_dma_land_credit = apy_msk_top_ct_fv.core_shared.land_credit;
  assign core_dma_rsp_valid = apy_msk_top_ct_fv.core_shared.rsp_valid;

  for (genvar share = 0; share < SHARES; share++) begin : g_share
    assign core_dma_rsp_flit[share] = '{
            hdr: core_dma_rsp_valid[share] ?
                apy_msk_top_ct_fv.core_shared.rsp_hdr[share] : own_rsp_hdr[share],
            data: own_rsp_data[share]
        };
  end

  assign core_mask_job_start = apy_msk_top_ct_fv.core_shared.job_start;
  assign core_mask_q = apy_msk_top_ct_fv.core_shared.mask_q;
  assign core_mask_take = apy_msk_top_ct_fv.core_shared.mask_take;

endmodule
