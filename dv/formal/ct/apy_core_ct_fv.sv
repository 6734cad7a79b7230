// Two-copy miter of one core and one key bank. Every handshake, valid, address and header at the
// outputs must match cycle for cycle.
module apy_core_ct_fv (
    input logic                                           clk,
    input logic                                           rst_n,
    // core, public
    input logic                                           disp_core_job_valid,
    input apy_pkg::job_t                                  disp_core_job,
    input logic                                           disp_core_end_ready,
    input logic                                           disp_core_abort_valid,
    input logic                                           disp_core_abort_job_id,
    input logic                                           dma_core_cmd_ready,
    input logic                                           dma_core_seed_ready,
    input logic                                           dma_core_abort_done,
    input logic                                           noc_core_req_credit,
    input apy_pkg::flit_hdr_t                             noc_core_rsp_hdr,
    input logic                                           noc_core_rsp_valid,
    input apy_pkg::flit_hdr_t                             noc_core_tgt_req_hdr,
    input logic               [             255:0]        noc_core_tgt_req_public_data,
    input logic                                           noc_core_tgt_req_valid,
    input logic                                           noc_core_tgt_rsp_credit,
    // core, secret
    input logic               [               1:0][255:0] noc_core_rsp_data,
    input logic               [               1:0][255:0] noc_core_tgt_req_secret_data,
    // key bank, public
    input apy_pkg::flit_hdr_t                             noc_bank_req_hdr,
    input logic                                           noc_bank_req_valid,
    input logic                                           noc_bank_rsp_credit,
    input logic                                           key_bank_release_start,
    input logic               [apy_pkg::CTX_W-1:0]        key_bank_release_ctx,
    // key bank, secret
    input logic               [               1:0][255:0] noc_bank_req_data
);

  import apy_pkg::*;

  localparam int unsigned COPIES = 2;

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
  logic        [COPIES-1:0] bank_noc_req_credit;
  flit_t       [COPIES-1:0] bank_noc_rsp_flit;
  logic        [COPIES-1:0] bank_noc_rsp_valid;
  logic        [COPIES-1:0] bank_key_release_busy;
  logic        [COPIES-1:0] bank_key_reset_busy;

  apy_core_ct_pair u_pair (.*);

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
      assert (bank_noc_req_credit[0] == bank_noc_req_credit[1]);
      assert (bank_noc_rsp_valid[0] == bank_noc_rsp_valid[1]);
      if (bank_noc_rsp_valid[0]) assert (bank_noc_rsp_flit[0].hdr == bank_noc_rsp_flit[1].hdr);
      assert (bank_key_release_busy[0] == bank_key_release_busy[1]);
      assert (bank_key_reset_busy[0] == bank_key_reset_busy[1]);
    end
  end

  // Landing FIFO of the mover. Its rows and output registers hold program beats and notices,
  // whose data is public, in the same bits as secret beats, so the copies agree on a row only
  // in its public part. We assert that part equal, because signal correspondence only pairs
  // whole signals and would otherwise lose every row.
  function automatic flit_t public_part(input flit_t flit);
    public_part = flit;
    if ((flit.hdr.ftype == FLIT_SPAD_WR) || (flit.hdr.ftype == FLIT_SEED_WR)) public_part.data = '0;
  endfunction

  localparam int unsigned FLIT_W = $bits(flit_t);
  localparam int unsigned LANDING_ROWS = CORE_TGT_RX_DEPTH;

  flit_t [COPIES-1:0]                   landing_out;
  flit_t [COPIES-1:0]                   landing_next;
  flit_t [COPIES-1:0]                   landing_read;
  flit_t [COPIES-1:0][LANDING_ROWS-1:0] landing_rows;

  for (genvar c = 0; c < COPIES; c++) begin : g_landing
    assign landing_out[c]  = u_pair.g_copy[c].u_core.u_mover.u_rx_fifo.out_q;
    assign landing_next[c] = u_pair.g_copy[c].u_core.u_mover.u_rx_fifo.next_q;
    assign landing_read[c] = u_pair.g_copy[c].u_core.u_mover.u_rx_fifo.ram_read_data[FLIT_W-1:0];

    for (genvar r = 0; r < LANDING_ROWS; r++) begin : g_row
      assign landing_rows[c][r] =
          u_pair.g_copy[c].u_core.u_mover.u_rx_fifo.u_ram.g_stored.rows_q[r][FLIT_W-1:0];
    end
  end

  always_comb begin
    assert (public_part(landing_out[0]) == public_part(landing_out[1]));
    assert (public_part(landing_next[0]) == public_part(landing_next[1]));
    assert (public_part(landing_read[0]) == public_part(landing_read[1]));
    for (int unsigned r = 0; r < LANDING_ROWS; r++) begin
      assert (public_part(landing_rows[0][r]) == public_part(landing_rows[1][r]));
    end
  end

endmodule
