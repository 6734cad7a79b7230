// Two-copy miter of one core and one key bank. Both copies get the same public inputs and their
// own secret data (coefficients, seeds and key lines in flit data, and the contents of the
// scratchpad and key macros). Every handshake, valid, address and header at the outputs must
// match cycle for cycle.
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
  localparam int unsigned LANES = 2;

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // Program beats and notices are public, scratchpad and seed data is secret
  logic tgt_req_secret;

  assign tgt_req_secret = (noc_core_tgt_req_hdr.ftype == FLIT_SPAD_WR) ||
      (noc_core_tgt_req_hdr.ftype == FLIT_SEED_WR);

  // Outputs of each copy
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

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    flit_t rsp_flit;
    flit_t tgt_req_flit;
    flit_t bank_req_flit;

    assign rsp_flit = '{hdr: noc_core_rsp_hdr, data: noc_core_rsp_data[c]};
    assign tgt_req_flit = '{
            hdr: noc_core_tgt_req_hdr,
            data: tgt_req_secret ? noc_core_tgt_req_secret_data[c] : noc_core_tgt_req_public_data
        };
    assign bank_req_flit = '{hdr: noc_bank_req_hdr, data: noc_bank_req_data[c]};

    apy_core #(
        .CORE_ID(0),
        .LANES  (LANES)
    ) u_core (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .disp_core_job_valid    (disp_core_job_valid),
        .core_disp_job_ready    (core_disp_job_ready[c]),
        .disp_core_job          (disp_core_job),
        .core_disp_end_valid    (core_disp_end_valid[c]),
        .disp_core_end_ready    (disp_core_end_ready),
        .core_disp_end          (core_disp_end[c]),
        .disp_core_abort_valid  (disp_core_abort_valid),
        .disp_core_abort_job_id (disp_core_abort_job_id),
        .core_disp_state        (core_disp_state[c]),
        .core_dma_cmd_valid     (core_dma_cmd_valid[c]),
        .dma_core_cmd_ready     (dma_core_cmd_ready),
        .core_dma_cmd           (core_dma_cmd[c]),
        .core_dma_seed_valid    (core_dma_seed_valid[c]),
        .dma_core_seed_ready    (dma_core_seed_ready),
        .core_dma_seed          (core_dma_seed[c]),
        .core_dma_land_credit   (core_dma_land_credit[c]),
        .core_dma_abort_valid   (core_dma_abort_valid[c]),
        .core_dma_abort_job_id  (core_dma_abort_job_id[c]),
        .dma_core_abort_done    (dma_core_abort_done),
        .core_noc_req_flit      (core_noc_req_flit[c]),
        .core_noc_req_valid     (core_noc_req_valid[c]),
        .noc_core_req_credit    (noc_core_req_credit),
        .noc_core_rsp_flit      (rsp_flit),
        .noc_core_rsp_valid     (noc_core_rsp_valid),
        .core_noc_rsp_credit    (core_noc_rsp_credit[c]),
        .noc_core_tgt_req_flit  (tgt_req_flit),
        .noc_core_tgt_req_valid (noc_core_tgt_req_valid),
        .core_noc_tgt_req_credit(core_noc_tgt_req_credit[c]),
        .core_noc_tgt_rsp_flit  (core_noc_tgt_rsp_flit[c]),
        .core_noc_tgt_rsp_valid (core_noc_tgt_rsp_valid[c]),
        .noc_core_tgt_rsp_credit(noc_core_tgt_rsp_credit)
    );

    apy_keymem_bank #(
        .BANK(0)
    ) u_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .noc_bank_req_flit     (bank_req_flit),
        .noc_bank_req_valid    (noc_bank_req_valid),
        .bank_noc_req_credit   (bank_noc_req_credit[c]),
        .bank_noc_rsp_flit     (bank_noc_rsp_flit[c]),
        .bank_noc_rsp_valid    (bank_noc_rsp_valid[c]),
        .noc_bank_rsp_credit   (noc_bank_rsp_credit),
        .key_bank_release_start(key_bank_release_start),
        .key_bank_release_ctx  (key_bank_release_ctx),
        .bank_key_release_busy (bank_key_release_busy[c]),
        .bank_key_reset_busy   (bank_key_reset_busy[c])
    );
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
      assert (bank_noc_req_credit[0] == bank_noc_req_credit[1]);
      assert (bank_noc_rsp_valid[0] == bank_noc_rsp_valid[1]);
      if (bank_noc_rsp_valid[0]) assert (bank_noc_rsp_flit[0].hdr == bank_noc_rsp_flit[1].hdr);
      assert (bank_key_release_busy[0] == bank_key_release_busy[1]);
      assert (bank_key_reset_busy[0] == bank_key_reset_busy[1]);
    end
  end

endmodule
