// Two-copy miter of the masked core, composed from its units. The compute pipeline, twiddle
// store, target ports and masked lanes are stand-ins that give both copies one free value on
// each output their own tasks prove public. The sequencer, notice queue, scratchpads (on RAMs
// that hold nothing), port arbiters and job start are real, and each copy takes its own masks.
// Every input that a unit task takes as public, and every public output of the core, must match
// cycle for cycle.
module apy_msk_core_ct_fv
  import apy_pkg::*;
  import apy_msk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctrl_core_job_valid,
    input job_t                              ctrl_core_job,
    input logic                              ctrl_core_job_share_misaligned,
    input logic                              ctrl_core_end_ready,
    input logic                              ctrl_core_abort_valid,
    input logic                              ctrl_core_abort_job_id,
    input logic                              dma_core_cmd_ready,
    input logic                              dma_core_seed_ready,
    input logic                              dma_core_abort_done,
    input logic            [       1:0]      dma_core_bus_error,
    input flit_t           [SHARES-1:0]      dma_core_req_flit,
    input logic            [SHARES-1:0]      dma_core_req_valid,
    input logic            [SHARES-1:0]      dma_core_rsp_credit,
    input msk_lane_masks_t [       1:0][1:0] mask_core_masks,
    input logic                              mask_core_keyed
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned LANES = 2;

  logic            [COPIES-1:0]             job_ready;
  logic            [COPIES-1:0]             end_valid;
  job_end_t        [COPIES-1:0]             end_record;
  core_state_t     [COPIES-1:0]             state;
  logic            [COPIES-1:0]             key_wait;
  logic            [COPIES-1:0]             cmd_valid;
  dma_cmd_t        [COPIES-1:0]             cmd;
  logic            [COPIES-1:0]             seed_valid;
  dma_cmd_t        [COPIES-1:0]             seed;
  logic            [COPIES-1:0]             abort_valid;
  logic            [COPIES-1:0]             abort_job_id;
  logic            [COPIES-1:0][SHARES-1:0] land_credit;
  flit_t           [COPIES-1:0][SHARES-1:0] rsp_flit;
  logic            [COPIES-1:0][SHARES-1:0] rsp_valid;
  logic            [COPIES-1:0]             job_start;
  logic            [COPIES-1:0][COEF_W-1:0] mask_q;
  msk_mask_flags_t [COPIES-1:0][ LANES-1:0] mask_take;

  // Reset in the first cycle
  logic                                     first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    apy_msk_core #(
        .LANES(LANES)
    ) u_core (
        .clk                           (clk),
        .rst_n                         (rst_n),
        .ctrl_core_job_valid           (ctrl_core_job_valid),
        .core_ctrl_job_ready           (job_ready[c]),
        .ctrl_core_job                 (ctrl_core_job),
        .ctrl_core_job_share_misaligned(ctrl_core_job_share_misaligned),
        .core_ctrl_end_valid           (end_valid[c]),
        .ctrl_core_end_ready           (ctrl_core_end_ready),
        .core_ctrl_end                 (end_record[c]),
        .ctrl_core_abort_valid         (ctrl_core_abort_valid),
        .ctrl_core_abort_job_id        (ctrl_core_abort_job_id),
        .core_ctrl_state               (state[c]),
        .core_ctrl_key_wait            (key_wait[c]),
        .core_dma_cmd_valid            (cmd_valid[c]),
        .dma_core_cmd_ready            (dma_core_cmd_ready),
        .core_dma_cmd                  (cmd[c]),
        .core_dma_seed_valid           (seed_valid[c]),
        .dma_core_seed_ready           (dma_core_seed_ready),
        .core_dma_seed                 (seed[c]),
        .core_dma_abort_valid          (abort_valid[c]),
        .core_dma_abort_job_id         (abort_job_id[c]),
        .dma_core_abort_done           (dma_core_abort_done),
        .dma_core_bus_error            (dma_core_bus_error),
        .dma_core_req_flit             (dma_core_req_flit),
        .dma_core_req_valid            (dma_core_req_valid),
        .core_dma_land_credit          (land_credit[c]),
        .core_dma_rsp_flit             (rsp_flit[c]),
        .core_dma_rsp_valid            (rsp_valid[c]),
        .dma_core_rsp_credit           (dma_core_rsp_credit),
        .core_mask_job_start           (job_start[c]),
        .core_mask_q                   (mask_q[c]),
        .core_mask_take                (mask_take[c]),
        .mask_core_masks               (mask_core_masks[c]),
        .mask_core_keyed               (mask_core_keyed)
    );

    defparam u_core.g_share[0].u_mover.SHARE = 0, u_core.g_share[1].u_mover.SHARE = 1;
  end

  // Public outputs of the compute pipeline, one free value that both copies of the stand-in read
  typedef struct packed {
    logic                                  cmd_ready;
    logic                                  done_valid;
    logic [3:0]                            done_tag;
    logic                                  idle;
    logic [SPAD_BANKS-1:0]                 rd_en;
    logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] rd_row;
    logic [SPAD_BANKS-1:0]                 wr_en;
    logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] wr_row;
    logic [SPAD_BANKS-1:0][1:0]            wr_mask;
    logic                                  twid_valid;
    logic                                  twid_buffer;
    logic [3:0]                            twid_layers;
    logic [31:0]                           twid_q;
    logic [31:0]                           twid_qinv;
    logic [LANES-1:0][11:0]                twid_index;
    logic [LANES-1:0]                      twid_negate;
    logic                                  lead_valid;
    opcode_e                               lead_op;
    logic                                  lane_valid;
    opcode_e                               lane_op;
    logic [31:0]                           lane_q;
    logic [31:0]                           lane_qinv;
    lane_mode_e [SHARES-1:0][LANES-1:0]    lane_mode;
    logic [SHARES-1:0][LANES-1:0]          lane_first;
  } exec_public_t;

  exec_public_t exec_shared;

  // Public inputs of the compute pipeline, which task exec takes as equal
  typedef struct packed {
    logic [3:0]  log2n;
    logic [3:0]  layers;
    logic [31:0] q;
    logic [31:0] qinv;
    logic [31:0] scale;
    logic        seed_buffer;
    logic        cmd_valid;
    exec_cmd_t   cmd;
    logic        steal;
    logic        twid_valid;
  } exec_inputs_t;

  exec_inputs_t [COPIES-1:0] exec_inputs;

  for (genvar c = 0; c < COPIES; c++) begin : g_exec
    assign exec_inputs[c] = '{
            log2n: g_copy[c].u_core.u_exec.seq_exec_log2n,
            layers: g_copy[c].u_core.u_exec.seq_exec_layers,
            q: g_copy[c].u_core.u_exec.seq_exec_q,
            qinv: g_copy[c].u_core.u_exec.seq_exec_qinv,
            scale: g_copy[c].u_core.u_exec.seq_exec_scale,
            seed_buffer: g_copy[c].u_core.u_exec.seq_exec_seed_buffer,
            cmd_valid: g_copy[c].u_core.u_exec.seq_exec_cmd_valid,
            cmd: g_copy[c].u_core.u_exec.seq_exec_cmd,
            steal: g_copy[c].u_core.u_exec.mover_exec_steal,
            twid_valid: g_copy[c].u_core.u_exec.twid_exec_rsp_valid
        };
  end

  always_comb begin
    assert (exec_inputs[0] == exec_inputs[1]);
  end

  // Valid of the twiddle store's answer, one free value that both copies of the stand-in read
  logic twiddle_shared_valid;

  // Public inputs of the twiddle store, which the engine's twiddle task takes as equal, an
  // address or lookup field while its valid is asserted
  typedef struct packed {
    logic                   buffer;
    logic [3:0]             layers;
    logic [31:0]            q;
    logic [31:0]            qinv;
    logic [LANES-1:0][11:0] index;
    logic [LANES-1:0]       negate;
  } lookup_t;

  logic    [COPIES-1:0]      twid_seed_valid;
  logic    [COPIES-1:0][4:0] twid_seed_addr;
  logic    [COPIES-1:0]      lookup_valid;
  lookup_t [COPIES-1:0]      lookup;

  for (genvar c = 0; c < COPIES; c++) begin : g_twiddle
    assign twid_seed_valid[c] = g_copy[c].u_core.u_twiddle.mover_twid_seed_valid;
    assign twid_seed_addr[c] = g_copy[c].u_core.u_twiddle.mover_twid_seed_addr;
    assign lookup_valid[c] = g_copy[c].u_core.u_twiddle.exec_twid_req_valid;
    assign lookup[c] = '{
            buffer: g_copy[c].u_core.u_twiddle.exec_twid_req_buffer,
            layers: g_copy[c].u_core.u_twiddle.exec_twid_req_layers,
            q: g_copy[c].u_core.u_twiddle.exec_twid_req_q,
            qinv: g_copy[c].u_core.u_twiddle.exec_twid_req_qinv,
            index: g_copy[c].u_core.u_twiddle.exec_twid_req_index,
            negate: g_copy[c].u_core.u_twiddle.exec_twid_req_negate
        };
  end

  always_comb begin
    assert (twid_seed_valid[0] == twid_seed_valid[1]);
    if (twid_seed_valid[0]) assert (twid_seed_addr[0] == twid_seed_addr[1]);
    assert (lookup_valid[0] == lookup_valid[1]);
    if (lookup_valid[0]) assert (lookup[0] == lookup[1]);
  end

  // Public outputs of each share's target port, one free value that both copies of the stand-in
  // read
  typedef struct packed {
    logic                                  req_credit;
    logic                                  rsp_valid;
    flit_hdr_t                             rsp_hdr;
    logic                                  land_credit;
    logic [SPAD_BANKS-1:0]                 wr_req;
    logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] wr_row;
    logic [SPAD_BANKS-1:0]                 rd_req;
    logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] rd_row;
    logic                                  seed_valid;
    logic [4:0]                            seed_addr;
    logic                                  prog_valid;
    logic                                  prog_job_id;
    logic [BEAT_W-1:0]                     prog_data;
    logic                                  notice_valid;
    cmd_done_t                             notice;
  } mover_public_t;

  mover_public_t [SHARES-1:0] mover_shared;

  // Grants to the target ports, which the mover task takes as equal. Their other inputs come from
  // the harness.
  logic [COPIES-1:0][SHARES-1:0][SPAD_BANKS-1:0] mover_wr_grant;
  logic [COPIES-1:0][SHARES-1:0][SPAD_BANKS-1:0] mover_rd_grant;

  for (genvar c = 0; c < COPIES; c++) begin : g_mover
    for (genvar s = 0; s < SHARES; s++) begin : g_share
      assign mover_wr_grant[c][s] = g_copy[c].u_core.g_share[s].u_mover.spad_tgt_wr_grant;
      assign mover_rd_grant[c][s] = g_copy[c].u_core.g_share[s].u_mover.spad_tgt_rd_grant;
    end
  end

  always_comb begin
    assert ((mover_wr_grant[0] == mover_wr_grant[1]) && (mover_rd_grant[0] == mover_rd_grant[1]));
  end

  // Public outputs match: every valid, ready and credit always, and what travels with a valid
  // whenever it is asserted
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (job_ready[0] == job_ready[1]);
      assert (end_valid[0] == end_valid[1]);
      if (end_valid[0]) assert (end_record[0] == end_record[1]);
      assert (state[0] == state[1]);
      assert (key_wait[0] == key_wait[1]);
      assert (cmd_valid[0] == cmd_valid[1]);
      if (cmd_valid[0]) assert (cmd[0] == cmd[1]);
      assert (seed_valid[0] == seed_valid[1]);
      if (seed_valid[0]) assert (seed[0] == seed[1]);
      assert (abort_valid[0] == abort_valid[1]);
      if (abort_valid[0]) assert (abort_job_id[0] == abort_job_id[1]);
      assert (land_credit[0] == land_credit[1]);
      assert (rsp_valid[0] == rsp_valid[1]);
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (rsp_valid[0][s]) assert (rsp_flit[0][s].hdr == rsp_flit[1][s].hdr);
      end
      assert (job_start[0] == job_start[1]);
      assert (mask_q[0] == mask_q[1]);
      assert (mask_take[0] == mask_take[1]);
    end
  end

endmodule
