// Two-copy miter of one core. Every handshake, valid, address and header at the outputs must match
// cycle for cycle.
module apy_core_ct_fv (
    input logic                              clk,
    input logic                              rst_n,
    // core, public
    input logic                              disp_core_job_valid,
    input apy_pkg::job_t                     disp_core_job,
    input logic                              disp_core_end_ready,
    input logic                              disp_core_abort_valid,
    input logic                              disp_core_abort_job_id,
    input logic                              dma_core_cmd_ready,
    input logic                              dma_core_seed_ready,
    input logic                              dma_core_abort_done,
    input logic               [  1:0]        dma_core_bus_error,
    input logic                              noc_core_req_credit,
    input apy_pkg::flit_hdr_t                noc_core_rsp_hdr,
    input logic                              noc_core_rsp_valid,
    input apy_pkg::flit_hdr_t                noc_core_tgt_req_hdr,
    input logic               [255:0]        noc_core_tgt_req_public_data,
    input logic                              noc_core_tgt_req_valid,
    input logic                              noc_core_tgt_rsp_credit,
    // core, secret
    input logic               [  1:0][255:0] noc_core_rsp_data,
    input logic               [  1:0][255:0] noc_core_tgt_req_secret_data
);

  import apy_pkg::*;

  localparam int unsigned COPIES = 2;
  localparam int unsigned LANES = 2;

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  logic        [COPIES-1:0] core_disp_job_ready;
  logic        [COPIES-1:0] core_disp_end_valid;
  job_end_t    [COPIES-1:0] core_disp_end;
  core_state_t [COPIES-1:0] core_disp_state;
  logic        [COPIES-1:0] core_dma_cmd_valid;
  dma_cmd_t    [COPIES-1:0] core_dma_cmd;
  logic        [COPIES-1:0] core_dma_seed_valid;
  dma_cmd_t    [COPIES-1:0] core_dma_seed;
  logic        [COPIES-1:0] core_dma_land_credit;
  logic        [COPIES-1:0] core_dma_abort_valid;
  logic        [COPIES-1:0] core_dma_abort_job_id;
  flit_t       [COPIES-1:0] core_noc_req_flit;
  logic        [COPIES-1:0] core_noc_req_valid;
  logic        [COPIES-1:0] core_noc_rsp_credit;
  logic        [COPIES-1:0] core_noc_tgt_req_credit;
  flit_t       [COPIES-1:0] core_noc_tgt_rsp_flit;
  logic        [COPIES-1:0] core_noc_tgt_rsp_valid;

  // The key bank has a miter of its own (apy_bank_ct_fv), which is the same as the one the pair
  // holds, so the pair is built without it
  apy_core_ct_pair #(
      .KEY_BANK(1'b0)
  ) u_pair (
      .noc_bank_req_hdr      ('0),
      .noc_bank_req_valid    (1'b0),
      .noc_bank_rsp_credit   (1'b0),
      .key_bank_release_start(1'b0),
      .key_bank_release_ctx  ('0),
      .noc_bank_req_data     ('0),
      .bank_noc_req_credit   (),
      .bank_noc_rsp_flit     (),
      .bank_noc_rsp_valid    (),
      .bank_key_release_busy (),
      .bank_key_reset_busy   (),
      .*
  );

  // Public outputs of the compute pipeline, one free value that both copies of apy_exec_free read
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
  } exec_public_t;

  exec_public_t exec_shared;

  // Public inputs of the compute pipeline, which the exec task takes as equal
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
            log2n: u_pair.g_copy[c].u_core.u_exec.seq_exec_log2n,
            layers: u_pair.g_copy[c].u_core.u_exec.seq_exec_layers,
            q: u_pair.g_copy[c].u_core.u_exec.seq_exec_q,
            qinv: u_pair.g_copy[c].u_core.u_exec.seq_exec_qinv,
            scale: u_pair.g_copy[c].u_core.u_exec.seq_exec_scale,
            seed_buffer: u_pair.g_copy[c].u_core.u_exec.seq_exec_seed_buffer,
            cmd_valid: u_pair.g_copy[c].u_core.u_exec.seq_exec_cmd_valid,
            cmd: u_pair.g_copy[c].u_core.u_exec.seq_exec_cmd,
            steal: u_pair.g_copy[c].u_core.u_exec.mover_exec_steal,
            twid_valid: u_pair.g_copy[c].u_core.u_exec.twid_exec_rsp_valid
        };
  end

  always_comb begin
    assert (exec_inputs[0] == exec_inputs[1]);
  end

  // Valid of the twiddle store's answer, one free value that both copies of apy_twiddle_free read
  logic twiddle_shared_valid;

  // Public inputs of the twiddle store, which the twiddle task takes as equal, an address or
  // lookup field while its valid is asserted
  typedef struct packed {
    logic                   buffer;
    logic [3:0]             layers;
    logic [31:0]            q;
    logic [31:0]            qinv;
    logic [LANES-1:0][11:0] index;
    logic [LANES-1:0]       negate;
  } lookup_t;

  logic    [COPIES-1:0]      seed_valid;
  logic    [COPIES-1:0][4:0] seed_addr;
  logic    [COPIES-1:0]      lookup_valid;
  lookup_t [COPIES-1:0]      lookup;

  for (genvar c = 0; c < COPIES; c++) begin : g_twiddle
    assign seed_valid[c] = u_pair.g_copy[c].u_core.u_twiddle.mover_twid_seed_valid;
    assign seed_addr[c] = u_pair.g_copy[c].u_core.u_twiddle.mover_twid_seed_addr;
    assign lookup_valid[c] = u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_valid;
    assign lookup[c] = '{
            buffer: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_buffer,
            layers: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_layers,
            q: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_q,
            qinv: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_qinv,
            index: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_index,
            negate: u_pair.g_copy[c].u_core.u_twiddle.exec_twid_req_negate
        };
  end

  always_comb begin
    assert (seed_valid[0] == seed_valid[1]);
    if (seed_valid[0]) assert (seed_addr[0] == seed_addr[1]);
    assert (lookup_valid[0] == lookup_valid[1]);
    if (lookup_valid[0]) assert (lookup[0] == lookup[1]);
  end

  // Public outputs of the target port, one free value that both copies of apy_mover_free read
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

  mover_public_t mover_shared;

  // Grants to the target port, which the mover task takes as equal. Its other inputs come from
  // the harness, public and secret as in that task.
  logic [COPIES-1:0][SPAD_BANKS-1:0] mover_wr_grant;
  logic [COPIES-1:0][SPAD_BANKS-1:0] mover_rd_grant;

  for (genvar c = 0; c < COPIES; c++) begin : g_mover
    assign mover_wr_grant[c] = u_pair.g_copy[c].u_core.u_mover.spad_tgt_wr_grant;
    assign mover_rd_grant[c] = u_pair.g_copy[c].u_core.u_mover.spad_tgt_rd_grant;
  end

  always_comb begin
    assert ((mover_wr_grant[0] == mover_wr_grant[1]) && (mover_rd_grant[0] == mover_rd_grant[1]));
  end

  // Public outputs match: every valid, ready and credit always, and what travels with a valid
  // whenever it is asserted
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (core_disp_job_ready[0] == core_disp_job_ready[1]);
      assert (core_disp_end_valid[0] == core_disp_end_valid[1]);
      if (core_disp_end_valid[0]) assert (core_disp_end[0] == core_disp_end[1]);
      assert (core_disp_state[0] == core_disp_state[1]);
      assert (core_dma_cmd_valid[0] == core_dma_cmd_valid[1]);
      if (core_dma_cmd_valid[0]) assert (core_dma_cmd[0] == core_dma_cmd[1]);
      assert (core_dma_seed_valid[0] == core_dma_seed_valid[1]);
      if (core_dma_seed_valid[0]) assert (core_dma_seed[0] == core_dma_seed[1]);
      assert (core_dma_land_credit[0] == core_dma_land_credit[1]);
      assert (core_dma_abort_valid[0] == core_dma_abort_valid[1]);
      if (core_dma_abort_valid[0]) assert (core_dma_abort_job_id[0] == core_dma_abort_job_id[1]);
      assert (core_noc_req_valid[0] == core_noc_req_valid[1]);
      if (core_noc_req_valid[0]) assert (core_noc_req_flit[0].hdr == core_noc_req_flit[1].hdr);
      assert (core_noc_rsp_credit[0] == core_noc_rsp_credit[1]);
      assert (core_noc_tgt_req_credit[0] == core_noc_tgt_req_credit[1]);
      assert (core_noc_tgt_rsp_valid[0] == core_noc_tgt_rsp_valid[1]);
      if (core_noc_tgt_rsp_valid[0]) begin
        assert (core_noc_tgt_rsp_flit[0].hdr == core_noc_tgt_rsp_flit[1].hdr);
      end
    end
  end

endmodule
