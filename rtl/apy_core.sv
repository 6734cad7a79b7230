// One core: sequencer, compute pipeline, scratchpad, twiddle store and its two network ports
module apy_core #(
    parameter int unsigned CORE_ID = 0,
    parameter int unsigned LANES   = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // dispatcher
    input  logic                       disp_core_job_valid,
    output logic                       core_disp_job_ready,
    input  apy_pkg::job_t              disp_core_job,
    output logic                       core_disp_end_valid,
    input  logic                       disp_core_end_ready,
    output apy_pkg::job_end_t          core_disp_end,
    input  logic                       disp_core_abort_valid,
    input  logic                       disp_core_abort_job_id,
    output apy_pkg::core_state_t       core_disp_state,
    // DMA
    output logic                       core_dma_cmd_valid,
    input  logic                       dma_core_cmd_ready,
    output apy_pkg::dma_cmd_t          core_dma_cmd,
    output logic                       core_dma_seed_valid,
    input  logic                       dma_core_seed_ready,
    output apy_pkg::dma_cmd_t          core_dma_seed,
    output logic                       core_dma_land_credit,
    output logic                       core_dma_abort_valid,
    output logic                       core_dma_abort_job_id,
    input  logic                       dma_core_abort_done,
    input  logic                 [1:0] dma_core_bus_error,
    // network, initiator side: requests out, responses in
    output apy_pkg::flit_t             core_noc_req_flit,
    output logic                       core_noc_req_valid,
    input  logic                       noc_core_req_credit,
    input  apy_pkg::flit_t             noc_core_rsp_flit,
    input  logic                       noc_core_rsp_valid,
    output logic                       core_noc_rsp_credit,
    // network, target side: requests in, responses out
    input  apy_pkg::flit_t             noc_core_tgt_req_flit,
    input  logic                       noc_core_tgt_req_valid,
    output logic                       core_noc_tgt_req_credit,
    output apy_pkg::flit_t             core_noc_tgt_rsp_flit,
    output logic                       core_noc_tgt_rsp_valid,
    input  logic                       noc_core_tgt_rsp_credit
);

  import apy_pkg::*;

  // Job constants
  logic [3:0] seq_exec_log2n;
  logic [3:0] seq_exec_layers;
  logic [31:0] seq_exec_q;
  logic [31:0] seq_exec_qinv;
  logic [31:0] seq_exec_scale;
  logic seq_exec_seed_buffer;
  logic [CTX_W-1:0] seq_key_ctx;
  logic seq_key_job_id;

  // Sequencer and compute pipeline
  logic seq_exec_cmd_valid;
  logic exec_seq_cmd_ready;
  exec_cmd_t seq_exec_cmd;
  logic exec_seq_done_valid;
  logic [3:0] exec_seq_done_tag;
  logic exec_seq_idle;
  logic mover_exec_steal;

  // The engine has no mask unit, so no job ever waits for keys
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_key_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer and key port
  logic seq_key_cmd_valid;
  logic key_seq_cmd_ready;
  key_cmd_t seq_key_cmd;
  logic key_seq_done_valid;
  cmd_done_t key_seq_done;
  logic key_seq_idle;

  // Target port to sequencer and twiddle store
  logic mover_seq_prog_valid;
  logic mover_seq_prog_job_id;
  logic [BEAT_W-1:0] mover_seq_prog_data;
  logic mover_seq_notice_valid;
  cmd_done_t mover_seq_notice;
  logic mover_twid_seed_valid;
  logic [4:0] mover_twid_seed_addr;
  logic [BEAT_W-1:0] mover_twid_seed_data;

  // Compute pipeline and scratchpad
  logic [SPAD_BANKS-1:0] exec_spad_rd_en;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] exec_spad_rd_row;
  logic [SPAD_BANKS-1:0] exec_spad_wr_en;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] exec_spad_wr_row;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] exec_spad_wr_data;
  logic [SPAD_BANKS-1:0][1:0] exec_spad_wr_mask;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] spad_rd_data;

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

  // Compute pipeline and lanes. Every opcode that reaches the lanes has its
  // own lane mode here, so the opcodes go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic exec_lead_valid;
  opcode_e exec_lead_op;
  opcode_e exec_lane_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic exec_lane_valid;
  lane_in_t [LANES-1:0] exec_lane_in;
  logic [31:0] exec_lane_q;
  logic [31:0] exec_lane_qinv;
  // The write side follows its own flow valids, so the lane valids go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_exec_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_out_t [LANES-1:0] lane_exec_out;

  // Mover ports of the scratchpad, shared by target and key port
  logic [SPAD_BANKS-1:0] mover_spad_rd_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_rd_row;
  logic [SPAD_BANKS-1:0] spad_mover_rd_grant;
  logic [SPAD_BANKS-1:0] mover_spad_wr_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_wr_row;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] mover_spad_wr_data;
  logic [SPAD_BANKS-1:0] spad_mover_wr_grant;
  logic [SPAD_BANKS-1:0] tgt_spad_wr_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_wr_row;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] tgt_spad_wr_data;
  logic [SPAD_BANKS-1:0] spad_tgt_wr_grant;
  logic [SPAD_BANKS-1:0] tgt_spad_rd_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_rd_row;
  logic [SPAD_BANKS-1:0] spad_tgt_rd_grant;
  logic [SPAD_BANKS-1:0] key_spad_wr_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_wr_row;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] key_spad_wr_data;
  logic [SPAD_BANKS-1:0] spad_key_wr_grant;
  logic [SPAD_BANKS-1:0] key_spad_rd_req;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_rd_row;
  logic [SPAD_BANKS-1:0] spad_key_rd_grant;

  // Sequencer
  apy_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .disp_core_job_valid(disp_core_job_valid),
      .core_disp_job_ready(core_disp_job_ready),
      .disp_core_job(disp_core_job),
      .disp_core_job_share_misaligned(1'b0),
      .core_disp_end_valid(core_disp_end_valid),
      .disp_core_end_ready(disp_core_end_ready),
      .core_disp_end(core_disp_end),
      .disp_core_abort_valid(disp_core_abort_valid),
      .disp_core_abort_job_id(disp_core_abort_job_id),
      .core_disp_state(core_disp_state),
      .core_dma_cmd_valid(core_dma_cmd_valid),
      .dma_core_cmd_ready(dma_core_cmd_ready),
      .core_dma_cmd(core_dma_cmd),
      .core_dma_seed_valid(core_dma_seed_valid),
      .dma_core_seed_ready(dma_core_seed_ready),
      .core_dma_seed(core_dma_seed),
      .core_dma_abort_valid(core_dma_abort_valid),
      .core_dma_abort_job_id(core_dma_abort_job_id),
      .dma_core_abort_done(dma_core_abort_done),
      .dma_core_bus_error(dma_core_bus_error),
      .seq_exec_log2n(seq_exec_log2n),
      .seq_exec_layers(seq_exec_layers),
      .seq_exec_q(seq_exec_q),
      .seq_exec_qinv(seq_exec_qinv),
      .seq_exec_scale(seq_exec_scale),
      .seq_exec_seed_buffer(seq_exec_seed_buffer),
      .seq_key_ctx(seq_key_ctx),
      .seq_key_job_id(seq_key_job_id),
      .seq_exec_cmd_valid(seq_exec_cmd_valid),
      .exec_seq_cmd_ready(exec_seq_cmd_ready),
      .seq_exec_cmd(seq_exec_cmd),
      .exec_seq_done_valid(exec_seq_done_valid),
      .exec_seq_done_tag(exec_seq_done_tag),
      .exec_seq_idle(exec_seq_idle),
      .seq_key_cmd_valid(seq_key_cmd_valid),
      .key_seq_cmd_ready(key_seq_cmd_ready),
      .seq_key_cmd(seq_key_cmd),
      .key_seq_done_valid(key_seq_done_valid),
      .key_seq_done(key_seq_done),
      .key_seq_idle(key_seq_idle),
      .mover_seq_prog_valid(mover_seq_prog_valid),
      .mover_seq_prog_job_id(mover_seq_prog_job_id),
      .mover_seq_prog_data(mover_seq_prog_data),
      .mover_seq_notice_valid(mover_seq_notice_valid),
      .mover_seq_notice(mover_seq_notice),
      .mask_seq_keyed(1'b1),
      .seq_key_wait(seq_key_wait)
  );

  // Compute pipeline
  apy_exec #(
      .LANES(LANES)
  ) u_exec (
      .clk(clk),
      .rst_n(rst_n),
      .seq_exec_log2n(seq_exec_log2n),
      .seq_exec_layers(seq_exec_layers),
      .seq_exec_q(seq_exec_q),
      .seq_exec_qinv(seq_exec_qinv),
      .seq_exec_scale(seq_exec_scale),
      .seq_exec_seed_buffer(seq_exec_seed_buffer),
      .seq_exec_cmd_valid(seq_exec_cmd_valid),
      .exec_seq_cmd_ready(exec_seq_cmd_ready),
      .seq_exec_cmd(seq_exec_cmd),
      .exec_seq_done_valid(exec_seq_done_valid),
      .exec_seq_done_tag(exec_seq_done_tag),
      .exec_seq_idle(exec_seq_idle),
      .mover_exec_steal(mover_exec_steal),
      .exec_spad_rd_en(exec_spad_rd_en),
      .exec_spad_rd_row(exec_spad_rd_row),
      .exec_spad_wr_en(exec_spad_wr_en),
      .exec_spad_wr_row(exec_spad_wr_row),
      .exec_spad_wr_data(exec_spad_wr_data),
      .exec_spad_wr_mask(exec_spad_wr_mask),
      .spad_rd_data(spad_rd_data),
      .exec_twid_req_valid(exec_twid_req_valid),
      .exec_twid_req_buffer(exec_twid_req_buffer),
      .exec_twid_req_layers(exec_twid_req_layers),
      .exec_twid_req_q(exec_twid_req_q),
      .exec_twid_req_qinv(exec_twid_req_qinv),
      .exec_twid_req_index(exec_twid_req_index),
      .exec_twid_req_negate(exec_twid_req_negate),
      .twid_exec_rsp_valid(twid_exec_rsp_valid),
      .twid_exec_rsp_w(twid_exec_rsp_w),
      .exec_lead_valid(exec_lead_valid),
      .exec_lead_op(exec_lead_op),
      .exec_lane_valid(exec_lane_valid),
      .exec_lane_op(exec_lane_op),
      .exec_lane_in(exec_lane_in),
      .exec_lane_q(exec_lane_q),
      .exec_lane_qinv(exec_lane_qinv),
      .lane_exec_out(lane_exec_out)
  );

  // Butterfly lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    apy_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (exec_lane_valid),
        .in_data  (exec_lane_in[l]),
        .q        (exec_lane_q),
        .qinv     (exec_lane_qinv),
        .out_valid(lane_exec_out_valid[l]),
        .out_data (lane_exec_out[l])
    );
  end

  // Scratchpad
  apy_spad u_spad (
      .clk(clk),
      .rst_n(rst_n),
      .exec_spad_rd_en(exec_spad_rd_en),
      .exec_spad_rd_row(exec_spad_rd_row),
      .exec_spad_wr_en(exec_spad_wr_en),
      .exec_spad_wr_row(exec_spad_wr_row),
      .exec_spad_wr_data(exec_spad_wr_data),
      .exec_spad_wr_mask(exec_spad_wr_mask),
      .mover_spad_rd_req(mover_spad_rd_req),
      .mover_spad_rd_row(mover_spad_rd_row),
      .spad_mover_rd_grant(spad_mover_rd_grant),
      .mover_spad_wr_req(mover_spad_wr_req),
      .mover_spad_wr_row(mover_spad_wr_row),
      .mover_spad_wr_data(mover_spad_wr_data),
      .spad_mover_wr_grant(spad_mover_wr_grant),
      .spad_rd_data(spad_rd_data)
  );

  // Twiddle store
  apy_twiddle #(
      .LANES(LANES)
  ) u_twiddle (
      .clk(clk),
      .rst_n(rst_n),
      .mover_twid_seed_valid(mover_twid_seed_valid),
      .mover_twid_seed_addr(mover_twid_seed_addr),
      .mover_twid_seed_data(mover_twid_seed_data),
      .exec_twid_req_valid(exec_twid_req_valid),
      .exec_twid_req_buffer(exec_twid_req_buffer),
      .exec_twid_req_layers(exec_twid_req_layers),
      .exec_twid_req_q(exec_twid_req_q),
      .exec_twid_req_qinv(exec_twid_req_qinv),
      .exec_twid_req_index(exec_twid_req_index),
      .exec_twid_req_negate(exec_twid_req_negate),
      .twid_exec_rsp_valid(twid_exec_rsp_valid),
      .twid_exec_rsp_w(twid_exec_rsp_w)
  );

  // Target port
  apy_mover #(
      .CORE_ID(CORE_ID)
  ) u_mover (
      .clk(clk),
      .rst_n(rst_n),
      .noc_core_tgt_req_flit(noc_core_tgt_req_flit),
      .noc_core_tgt_req_valid(noc_core_tgt_req_valid),
      .core_noc_tgt_req_credit(core_noc_tgt_req_credit),
      .core_noc_tgt_rsp_flit(core_noc_tgt_rsp_flit),
      .core_noc_tgt_rsp_valid(core_noc_tgt_rsp_valid),
      .noc_core_tgt_rsp_credit(noc_core_tgt_rsp_credit),
      .core_dma_land_credit(core_dma_land_credit),
      .tgt_spad_wr_req(tgt_spad_wr_req),
      .tgt_spad_wr_row(tgt_spad_wr_row),
      .tgt_spad_wr_data(tgt_spad_wr_data),
      .spad_tgt_wr_grant(spad_tgt_wr_grant),
      .tgt_spad_rd_req(tgt_spad_rd_req),
      .tgt_spad_rd_row(tgt_spad_rd_row),
      .spad_tgt_rd_grant(spad_tgt_rd_grant),
      .spad_rd_data(spad_rd_data),
      .mover_twid_seed_valid(mover_twid_seed_valid),
      .mover_twid_seed_addr(mover_twid_seed_addr),
      .mover_twid_seed_data(mover_twid_seed_data),
      .mover_seq_prog_valid(mover_seq_prog_valid),
      .mover_seq_prog_job_id(mover_seq_prog_job_id),
      .mover_seq_prog_data(mover_seq_prog_data),
      .mover_seq_notice_valid(mover_seq_notice_valid),
      .mover_seq_notice(mover_seq_notice)
  );

  // Key port
  apy_keyport #(
      .CORE_ID(CORE_ID)
  ) u_keyport (
      .clk(clk),
      .rst_n(rst_n),
      .seq_key_cmd_valid(seq_key_cmd_valid),
      .key_seq_cmd_ready(key_seq_cmd_ready),
      .seq_key_cmd(seq_key_cmd),
      .key_seq_done_valid(key_seq_done_valid),
      .key_seq_done(key_seq_done),
      .key_seq_idle(key_seq_idle),
      .seq_key_log2n(seq_exec_log2n),
      .seq_key_ctx(seq_key_ctx),
      .seq_key_job_id(seq_key_job_id),
      .core_noc_req_flit(core_noc_req_flit),
      .core_noc_req_valid(core_noc_req_valid),
      .noc_core_req_credit(noc_core_req_credit),
      .noc_core_rsp_flit(noc_core_rsp_flit),
      .noc_core_rsp_valid(noc_core_rsp_valid),
      .core_noc_rsp_credit(core_noc_rsp_credit),
      .key_spad_wr_req(key_spad_wr_req),
      .key_spad_wr_row(key_spad_wr_row),
      .key_spad_wr_data(key_spad_wr_data),
      .spad_key_wr_grant(spad_key_wr_grant),
      .key_spad_rd_req(key_spad_rd_req),
      .key_spad_rd_row(key_spad_rd_row),
      .spad_key_rd_grant(spad_key_rd_grant),
      .spad_rd_data(spad_rd_data)
  );

  // Mover port sharing and issue steal
  apy_mover_arb u_mover_arb (
      .clk(clk),
      .rst_n(rst_n),
      .tgt_spad_wr_req(tgt_spad_wr_req),
      .tgt_spad_wr_row(tgt_spad_wr_row),
      .tgt_spad_wr_data(tgt_spad_wr_data),
      .spad_tgt_wr_grant(spad_tgt_wr_grant),
      .tgt_spad_rd_req(tgt_spad_rd_req),
      .tgt_spad_rd_row(tgt_spad_rd_row),
      .spad_tgt_rd_grant(spad_tgt_rd_grant),
      .key_spad_wr_req(key_spad_wr_req),
      .key_spad_wr_row(key_spad_wr_row),
      .key_spad_wr_data(key_spad_wr_data),
      .spad_key_wr_grant(spad_key_wr_grant),
      .key_spad_rd_req(key_spad_rd_req),
      .key_spad_rd_row(key_spad_rd_row),
      .spad_key_rd_grant(spad_key_rd_grant),
      .mover_spad_wr_req(mover_spad_wr_req),
      .mover_spad_wr_row(mover_spad_wr_row),
      .mover_spad_wr_data(mover_spad_wr_data),
      .spad_mover_wr_grant(spad_mover_wr_grant),
      .mover_spad_rd_req(mover_spad_rd_req),
      .mover_spad_rd_row(mover_spad_rd_row),
      .spad_mover_rd_grant(spad_mover_rd_grant),
      .mover_exec_steal(mover_exec_steal)
  );

endmodule
