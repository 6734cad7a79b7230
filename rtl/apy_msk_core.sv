// Masked core: the engine's sequencer, compute pipeline and twiddle store
// driving two scratchpads, one per share, through masked lanes. One flow of
// addresses and twiddles serves both shares, so the two shares' transforms run
// in lockstep and only the lane data differs. Each share has its own target
// port, which lands the DMA's beats in that share's scratchpad.
module apy_msk_core
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned LANES = 2,
    // cycles from masked lane input to its output register
    parameter int unsigned LANE_STAGES = MSK_LANE_LATENCY
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // job control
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
    // DMA command queues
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
    // target ports, one per share: requests in, responses out
    input  flit_t           [SHARES-1:0] dma_core_req_flit,
    input  logic            [SHARES-1:0] dma_core_req_valid,
    output logic            [SHARES-1:0] core_dma_land_credit,
    output flit_t           [SHARES-1:0] core_dma_rsp_flit,
    output logic            [SHARES-1:0] core_dma_rsp_valid,
    input  logic            [SHARES-1:0] dma_core_rsp_credit,
    // mask unit, whose masks follow their takes by MASK_LATENCY cycles
    output logic                         core_mask_job_start,
    output logic            [COEF_W-1:0] core_mask_q,
    output msk_mask_flags_t [ LANES-1:0] core_mask_take,
    input  msk_lane_masks_t [ LANES-1:0] mask_core_masks,
    input  logic                         mask_core_keyed
);

  // Loads in flight, one notice each
  localparam int unsigned NOTICE_DEPTH = 8;

  // Job constants
  logic [3:0] seq_exec_log2n;
  logic [3:0] seq_exec_layers;
  logic [31:0] seq_exec_q;
  logic [31:0] seq_exec_qinv;
  logic [31:0] seq_exec_scale;
  logic seq_exec_seed_buffer;

  // The masked core has no key memory, contexts or key port
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_W-1:0] seq_key_ctx;
  logic seq_key_job_id;
  logic seq_key_cmd_valid;
  key_cmd_t seq_key_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer and compute pipeline
  logic seq_exec_cmd_valid;
  logic exec_seq_cmd_ready;
  exec_cmd_t seq_exec_cmd;
  logic exec_seq_done_valid;
  logic [3:0] exec_seq_done_tag;
  logic exec_seq_idle;
  logic mover_exec_steal;

  // Target ports to sequencer and twiddle store. Share 1 carries only
  // scratchpad beats and the notices of two-share loads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHARES-1:0] mover_seq_prog_valid;
  logic [SHARES-1:0] mover_seq_prog_job_id;
  logic [SHARES-1:0][BEAT_W-1:0] mover_seq_prog_data;
  logic [SHARES-1:0] mover_twid_seed_valid;
  logic [SHARES-1:0][4:0] mover_twid_seed_addr;
  logic [SHARES-1:0][BEAT_W-1:0] mover_twid_seed_data;
  logic [SHARES-1:0] mover_noc_req_credit;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_key_wr_grant;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_key_rd_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHARES-1:0] mover_seq_notice_valid;
  cmd_done_t [SHARES-1:0] mover_seq_notice;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic notice_push_ready;
  logic [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic notice_pop_valid;
  logic notice_deliver;
  cmd_done_t notice_head;
  logic seq_notice_valid;
  cmd_done_t seq_notice;
  logic [SHARES-1:0] mover_steal;

  // Compute pipeline and scratchpads
  logic [SPAD_BANKS-1:0] exec_spad_rd_en;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] exec_spad_rd_row;
  logic [SPAD_BANKS-1:0] exec_spad_wr_en;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] exec_spad_wr_row;
  logic [SHARES-1:0][SPAD_BANKS-1:0][WORD_W-1:0] exec_spad_wr_data;
  logic [SPAD_BANKS-1:0][1:0] exec_spad_wr_mask;
  logic [SHARES-1:0][SPAD_BANKS-1:0][WORD_W-1:0] spad_rd_data;

  // Compute pipeline and twiddle store
  logic exec_twid_req_valid;
  logic exec_twid_req_buffer;
  logic [3:0] exec_twid_req_layers;
  logic [31:0] exec_twid_req_q;
  logic [31:0] exec_twid_req_qinv;
  logic [LANES-1:0][11:0] exec_twid_req_index;
  logic [LANES-1:0] exec_twid_req_negate;
  logic twid_exec_rsp_valid;
  logic [LANES-1:0][31:0] twid_exec_rsp_w;

  // Compute pipeline and masked lanes. Mode, first and twiddle are public and
  // the same in both shares, so share 1's copies go unread.
  logic exec_lead_valid;
  opcode_e exec_lead_op;
  logic exec_lane_valid;
  opcode_e exec_lane_op;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_in_t [SHARES-1:0][LANES-1:0] exec_lane_in;
  logic [LANES-1:0] lane_exec_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] exec_lane_q;
  logic [31:0] exec_lane_qinv;
  msk_mode_e lane_mode;
  logic [LANES-1:0][COEF_W-1:0] lane_public_w;
  msk_mask_flags_t lead_take;
  lane_out_t [SHARES-1:0][LANES-1:0] lane_exec_out;

  // Target ports and scratchpads
  logic [SHARES-1:0][SPAD_BANKS-1:0] tgt_spad_wr_req;
  logic [SHARES-1:0][SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_wr_row;
  logic [SHARES-1:0][SPAD_BANKS-1:0][WORD_W-1:0] tgt_spad_wr_data;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_tgt_wr_grant;
  logic [SHARES-1:0][SPAD_BANKS-1:0] tgt_spad_rd_req;
  logic [SHARES-1:0][SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_rd_row;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_tgt_rd_grant;
  logic [SHARES-1:0][SPAD_BANKS-1:0] mover_spad_wr_req;
  logic [SHARES-1:0][SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_wr_row;
  logic [SHARES-1:0][SPAD_BANKS-1:0][WORD_W-1:0] mover_spad_wr_data;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_mover_wr_grant;
  logic [SHARES-1:0][SPAD_BANKS-1:0] mover_spad_rd_req;
  logic [SHARES-1:0][SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_rd_row;
  logic [SHARES-1:0][SPAD_BANKS-1:0] spad_mover_rd_grant;

  // Job start for the mask unit
  logic job_accept;
  logic end_fire;
  logic become_current;
  logic job_start_q;

  // Sequencer
  apy_seq #(
      .MASKED(1'b1)
  ) u_seq (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .disp_core_job_valid           (ctrl_core_job_valid),
      .core_disp_job_ready           (core_ctrl_job_ready),
      .disp_core_job                 (ctrl_core_job),
      .disp_core_job_share_misaligned(ctrl_core_job_share_misaligned),
      .core_disp_end_valid           (core_ctrl_end_valid),
      .disp_core_end_ready           (ctrl_core_end_ready),
      .core_disp_end                 (core_ctrl_end),
      .disp_core_abort_valid         (ctrl_core_abort_valid),
      .disp_core_abort_job_id        (ctrl_core_abort_job_id),
      .core_disp_state               (core_ctrl_state),
      .core_dma_cmd_valid            (core_dma_cmd_valid),
      .dma_core_cmd_ready            (dma_core_cmd_ready),
      .core_dma_cmd                  (core_dma_cmd),
      .core_dma_seed_valid           (core_dma_seed_valid),
      .dma_core_seed_ready           (dma_core_seed_ready),
      .core_dma_seed                 (core_dma_seed),
      .core_dma_abort_valid          (core_dma_abort_valid),
      .core_dma_abort_job_id         (core_dma_abort_job_id),
      .dma_core_abort_done           (dma_core_abort_done),
      .dma_core_bus_error            (dma_core_bus_error),
      .seq_exec_log2n                (seq_exec_log2n),
      .seq_exec_layers               (seq_exec_layers),
      .seq_exec_q                    (seq_exec_q),
      .seq_exec_qinv                 (seq_exec_qinv),
      .seq_exec_scale                (seq_exec_scale),
      .seq_exec_seed_buffer          (seq_exec_seed_buffer),
      .seq_key_ctx                   (seq_key_ctx),
      .seq_key_job_id                (seq_key_job_id),
      .seq_exec_cmd_valid            (seq_exec_cmd_valid),
      .exec_seq_cmd_ready            (exec_seq_cmd_ready),
      .seq_exec_cmd                  (seq_exec_cmd),
      .exec_seq_done_valid           (exec_seq_done_valid),
      .exec_seq_done_tag             (exec_seq_done_tag),
      .exec_seq_idle                 (exec_seq_idle),
      .seq_key_cmd_valid             (seq_key_cmd_valid),
      .key_seq_cmd_ready             (1'b1),
      .seq_key_cmd                   (seq_key_cmd),
      .key_seq_done_valid            (1'b0),
      .key_seq_done                  ('0),
      .key_seq_idle                  (1'b1),
      .mover_seq_prog_valid          (mover_seq_prog_valid[0]),
      .mover_seq_prog_job_id         (mover_seq_prog_job_id[0]),
      .mover_seq_prog_data           (mover_seq_prog_data[0]),
      .mover_seq_notice_valid        (seq_notice_valid),
      .mover_seq_notice              (seq_notice),
      .mask_seq_keyed                (mask_core_keyed),
      .seq_key_wait                  (core_ctrl_key_wait)
  );

  // Notices of both target ports. The DMA ends every load on share 1's port,
  // after share 0 has left share 0's landing FIFO, and every other command on
  // share 0's port. A load's notice waits until share 0's target port holds
  // no parked write, so both shares are in place when the sequencer sees it.
  apy_fifo #(
      .WIDTH($bits(cmd_done_t)),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mover_seq_notice_valid[1]),
      .push_ready(notice_push_ready),
      .push_data (mover_seq_notice[1]),
      .pop_valid (notice_pop_valid),
      .pop_ready (notice_deliver),
      .pop_data  (notice_head),
      .count     (notice_count)
  );

  assign notice_deliver = notice_pop_valid && !mover_seq_notice_valid[0] && !(|tgt_spad_wr_req[0]);
  assign seq_notice_valid = mover_seq_notice_valid[0] || notice_deliver;
  assign seq_notice = mover_seq_notice_valid[0] ? mover_seq_notice[0] : notice_head;

  // Compute pipeline, one flow for both shares
  apy_exec #(
      .LANES      (LANES),
      .SHARES     (SHARES),
      .LANE_STAGES(LANE_STAGES),
      .LANE_LEAD  (MASK_LATENCY)
  ) u_exec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_exec_log2n      (seq_exec_log2n),
      .seq_exec_layers     (seq_exec_layers),
      .seq_exec_q          (seq_exec_q),
      .seq_exec_qinv       (seq_exec_qinv),
      .seq_exec_scale      (seq_exec_scale),
      .seq_exec_seed_buffer(seq_exec_seed_buffer),
      .seq_exec_cmd_valid  (seq_exec_cmd_valid),
      .exec_seq_cmd_ready  (exec_seq_cmd_ready),
      .seq_exec_cmd        (seq_exec_cmd),
      .exec_seq_done_valid (exec_seq_done_valid),
      .exec_seq_done_tag   (exec_seq_done_tag),
      .exec_seq_idle       (exec_seq_idle),
      .mover_exec_steal    (mover_exec_steal),
      .exec_spad_rd_en     (exec_spad_rd_en),
      .exec_spad_rd_row    (exec_spad_rd_row),
      .exec_spad_wr_en     (exec_spad_wr_en),
      .exec_spad_wr_row    (exec_spad_wr_row),
      .exec_spad_wr_data   (exec_spad_wr_data),
      .exec_spad_wr_mask   (exec_spad_wr_mask),
      .spad_rd_data        (spad_rd_data),
      .exec_twid_req_valid (exec_twid_req_valid),
      .exec_twid_req_buffer(exec_twid_req_buffer),
      .exec_twid_req_layers(exec_twid_req_layers),
      .exec_twid_req_q     (exec_twid_req_q),
      .exec_twid_req_qinv  (exec_twid_req_qinv),
      .exec_twid_req_index (exec_twid_req_index),
      .exec_twid_req_negate(exec_twid_req_negate),
      .twid_exec_rsp_valid (twid_exec_rsp_valid),
      .twid_exec_rsp_w     (twid_exec_rsp_w),
      .exec_lead_valid     (exec_lead_valid),
      .exec_lead_op        (exec_lead_op),
      .exec_lane_valid     (exec_lane_valid),
      .exec_lane_op        (exec_lane_op),
      .exec_lane_in        (exec_lane_in),
      .exec_lane_q         (exec_lane_q),
      .exec_lane_qinv      (exec_lane_qinv),
      .lane_exec_out       (lane_exec_out)
  );

  // Lane mode. The pipeline gives REFRESH and UNMASK the engine's pointwise
  // multiply, and the opcode beside it picks their own modes.
  always_comb begin
    lane_mode = msk_mode_e'(exec_lane_in[0][0].mode);
    if (exec_lane_op == opcode_e'(apy_seq_pkg::OP_REFRESH)) lane_mode = MSK_MODE_REFRESH;
    if (exec_lane_op == opcode_e'(apy_seq_pkg::OP_UNMASK)) lane_mode = MSK_MODE_UNMASK;
  end

  // Every lane takes its masks MASK_LATENCY cycles ahead of its input, so
  // they arrive with it
  assign lead_take.r = exec_lead_valid
      && ((exec_lead_op == OP_PMUL) || (exec_lead_op == opcode_e'(apy_seq_pkg::OP_REFRESH)));
  assign lead_take.r_prime = exec_lead_valid && (exec_lead_op == OP_PMUL);
  assign core_mask_take = {LANES{lead_take}};

  // Masked lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    msk_lane_public_t lane_public;
    msk_share_in_t share0_in;
    msk_share_in_t share1_in;

    assign lane_public_w[l] = exec_lane_in[0][l].w;
    assign lane_public = msk_lane_public_t'{mode: lane_mode, w: lane_public_w[l]};
    assign share0_in = msk_share_in_t'{a: exec_lane_in[0][l].a, b: exec_lane_in[0][l].b};
    assign share1_in = msk_share_in_t'{a: exec_lane_in[1][l].a, b: exec_lane_in[1][l].b};

    apy_msk_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (exec_lane_valid),
        .in_public (lane_public),
        .q         (exec_lane_q),
        .qinv      (exec_lane_qinv),
        .in_share0 (share0_in),
        .in_share1 (share1_in),
        .masks     (mask_core_masks[l]),
        .out_valid (lane_exec_out_valid[l]),
        .out_share0(lane_exec_out[0][l]),
        .out_share1(lane_exec_out[1][l])
    );
  end

  // Twiddle store, public, feeding both shares' lanes
  apy_twiddle #(
      .LANES(LANES)
  ) u_twiddle (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mover_twid_seed_valid(mover_twid_seed_valid[0]),
      .mover_twid_seed_addr (mover_twid_seed_addr[0]),
      .mover_twid_seed_data (mover_twid_seed_data[0]),
      .exec_twid_req_valid  (exec_twid_req_valid),
      .exec_twid_req_buffer (exec_twid_req_buffer),
      .exec_twid_req_layers (exec_twid_req_layers),
      .exec_twid_req_q      (exec_twid_req_q),
      .exec_twid_req_qinv   (exec_twid_req_qinv),
      .exec_twid_req_index  (exec_twid_req_index),
      .exec_twid_req_negate (exec_twid_req_negate),
      .twid_exec_rsp_valid  (twid_exec_rsp_valid),
      .twid_exec_rsp_w      (twid_exec_rsp_w)
  );

  // Scratchpad, target port and port sharing of each share
  for (genvar s = 0; s < SHARES; s++) begin : g_share
    apy_spad u_spad (
        .clk                (clk),
        .rst_n              (rst_n),
        .exec_spad_rd_en    (exec_spad_rd_en),
        .exec_spad_rd_row   (exec_spad_rd_row),
        .exec_spad_wr_en    (exec_spad_wr_en),
        .exec_spad_wr_row   (exec_spad_wr_row),
        .exec_spad_wr_data  (exec_spad_wr_data[s]),
        .exec_spad_wr_mask  (exec_spad_wr_mask),
        .mover_spad_rd_req  (mover_spad_rd_req[s]),
        .mover_spad_rd_row  (mover_spad_rd_row[s]),
        .spad_mover_rd_grant(spad_mover_rd_grant[s]),
        .mover_spad_wr_req  (mover_spad_wr_req[s]),
        .mover_spad_wr_row  (mover_spad_wr_row[s]),
        .mover_spad_wr_data (mover_spad_wr_data[s]),
        .spad_mover_wr_grant(spad_mover_wr_grant[s]),
        .spad_rd_data       (spad_rd_data[s])
    );

    apy_mover #(
        .CORE_ID (0),
        .RX_DEPTH(MSK_LAND_DEPTH)
    ) u_mover (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .noc_core_tgt_req_flit  (dma_core_req_flit[s]),
        .noc_core_tgt_req_valid (dma_core_req_valid[s]),
        .core_noc_tgt_req_credit(mover_noc_req_credit[s]),
        .core_noc_tgt_rsp_flit  (core_dma_rsp_flit[s]),
        .core_noc_tgt_rsp_valid (core_dma_rsp_valid[s]),
        .noc_core_tgt_rsp_credit(dma_core_rsp_credit[s]),
        .core_dma_land_credit   (core_dma_land_credit[s]),
        .tgt_spad_wr_req        (tgt_spad_wr_req[s]),
        .tgt_spad_wr_row        (tgt_spad_wr_row[s]),
        .tgt_spad_wr_data       (tgt_spad_wr_data[s]),
        .spad_tgt_wr_grant      (spad_tgt_wr_grant[s]),
        .tgt_spad_rd_req        (tgt_spad_rd_req[s]),
        .tgt_spad_rd_row        (tgt_spad_rd_row[s]),
        .spad_tgt_rd_grant      (spad_tgt_rd_grant[s]),
        .spad_rd_data           (spad_rd_data[s]),
        .mover_twid_seed_valid  (mover_twid_seed_valid[s]),
        .mover_twid_seed_addr   (mover_twid_seed_addr[s]),
        .mover_twid_seed_data   (mover_twid_seed_data[s]),
        .mover_seq_prog_valid   (mover_seq_prog_valid[s]),
        .mover_seq_prog_job_id  (mover_seq_prog_job_id[s]),
        .mover_seq_prog_data    (mover_seq_prog_data[s]),
        .mover_seq_notice_valid (mover_seq_notice_valid[s]),
        .mover_seq_notice       (mover_seq_notice[s])
    );

    // Only the target port uses the mover ports, but the arbiter's steal
    // keeps it from waiting on the compute pipeline for long
    apy_mover_arb u_mover_arb (
        .clk                (clk),
        .rst_n              (rst_n),
        .tgt_spad_wr_req    (tgt_spad_wr_req[s]),
        .tgt_spad_wr_row    (tgt_spad_wr_row[s]),
        .tgt_spad_wr_data   (tgt_spad_wr_data[s]),
        .spad_tgt_wr_grant  (spad_tgt_wr_grant[s]),
        .tgt_spad_rd_req    (tgt_spad_rd_req[s]),
        .tgt_spad_rd_row    (tgt_spad_rd_row[s]),
        .spad_tgt_rd_grant  (spad_tgt_rd_grant[s]),
        .key_spad_wr_req    ('0),
        .key_spad_wr_row    ('0),
        .key_spad_wr_data   ('0),
        .spad_key_wr_grant  (spad_key_wr_grant[s]),
        .key_spad_rd_req    ('0),
        .key_spad_rd_row    ('0),
        .spad_key_rd_grant  (spad_key_rd_grant[s]),
        .mover_spad_wr_req  (mover_spad_wr_req[s]),
        .mover_spad_wr_row  (mover_spad_wr_row[s]),
        .mover_spad_wr_data (mover_spad_wr_data[s]),
        .spad_mover_wr_grant(spad_mover_wr_grant[s]),
        .mover_spad_rd_req  (mover_spad_rd_req[s]),
        .mover_spad_rd_row  (mover_spad_rd_row[s]),
        .spad_mover_rd_grant(spad_mover_rd_grant[s]),
        .mover_exec_steal   (mover_steal[s])
    );
  end

  assign mover_exec_steal = |mover_steal;

  // Job start and modulus for the mask unit, which refills its reduction
  // with each job's q before that job can take a mask
  assign job_accept = ctrl_core_job_valid && core_ctrl_job_ready;
  assign end_fire = core_ctrl_end_valid && ctrl_core_end_ready;
  assign become_current = (job_accept && (!core_ctrl_state.current_valid || end_fire))
      || (end_fire && core_ctrl_state.pending_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start_q <= 1'b0;
    end else begin
      job_start_q <= become_current;
    end
  end

  assign core_mask_job_start = job_start_q;
  assign core_mask_q = seq_exec_q;

endmodule
