// Key memory: sixteen tagged banks, line bits 3:0 pick the bank
module apy_keymem (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  apy_pkg::flit_t [apy_pkg::KEY_BANKS-1:0] noc_bank_req_flit,
    input  logic           [apy_pkg::KEY_BANKS-1:0] noc_bank_req_valid,
    output logic           [apy_pkg::KEY_BANKS-1:0] bank_noc_req_credit,
    output apy_pkg::flit_t [apy_pkg::KEY_BANKS-1:0] bank_noc_rsp_flit,
    output logic           [apy_pkg::KEY_BANKS-1:0] bank_noc_rsp_valid,
    input  logic           [apy_pkg::KEY_BANKS-1:0] noc_bank_rsp_credit,
    // context release sweep
    input  logic                                    disp_key_release_valid,
    input  logic           [                   7:0] disp_key_release_ctx,
    output logic                                    key_disp_release_busy,
    output logic                                    key_disp_reset_busy
);

  import apy_pkg::*;

  logic                 release_start;
  logic [    CTX_W-1:0] release_ctx_q;
  logic [KEY_BANKS-1:0] bank_release_busy;
  logic [KEY_BANKS-1:0] bank_reset_busy;

  // A release during the reset sweep is ignored, because that sweep frees every line anyway
  assign release_start = disp_key_release_valid && !key_disp_release_busy && !key_disp_reset_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ctx_q <= '0;
    end else if (release_start) begin
      release_ctx_q <= disp_key_release_ctx;
    end
  end

  for (genvar b = 0; b < KEY_BANKS; b++) begin : g_bank
    apy_keymem_bank #(
        .BANK(b)
    ) u_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .noc_bank_req_flit     (noc_bank_req_flit[b]),
        .noc_bank_req_valid    (noc_bank_req_valid[b]),
        .bank_noc_req_credit   (bank_noc_req_credit[b]),
        .bank_noc_rsp_flit     (bank_noc_rsp_flit[b]),
        .bank_noc_rsp_valid    (bank_noc_rsp_valid[b]),
        .noc_bank_rsp_credit   (noc_bank_rsp_credit[b]),
        .key_bank_release_start(release_start),
        .key_bank_release_ctx  (release_ctx_q),
        .bank_key_release_busy (bank_release_busy[b]),
        .bank_key_reset_busy   (bank_reset_busy[b])
    );
  end

  assign key_disp_release_busy = |bank_release_busy;
  assign key_disp_reset_busy   = |bank_reset_busy;

endmodule
