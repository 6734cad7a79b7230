// Two-copy miter of a key bank: the same request headers, credits and sweeps, each copy its own
// line data and macro contents. Credits, valids, headers and busy flags must match.
module apy_bank_ct_fv (
    input logic                                  clk,
    input logic                                  rst_n,
    input apy_pkg::flit_hdr_t                    noc_bank_req_hdr,
    input logic                                  noc_bank_req_valid,
    input logic                                  noc_bank_rsp_credit,
    input logic                                  key_bank_release_start,
    input logic               [apy_pkg::CTX_W-1:0] key_bank_release_ctx,
    input logic               [1:0][255:0]       noc_bank_req_data
);

  import apy_pkg::*;

  localparam int unsigned COPIES = 2;

  logic  [COPIES-1:0] req_credit;
  flit_t [COPIES-1:0] rsp_flit;
  logic  [COPIES-1:0] rsp_valid;
  logic  [COPIES-1:0] release_busy;
  logic  [COPIES-1:0] reset_busy;

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    flit_t req_flit;

    assign req_flit = '{hdr: noc_bank_req_hdr, data: noc_bank_req_data[c]};

    apy_keymem_bank #(
        .BANK(0)
    ) u_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .noc_bank_req_flit     (req_flit),
        .noc_bank_req_valid    (noc_bank_req_valid),
        .bank_noc_req_credit   (req_credit[c]),
        .bank_noc_rsp_flit     (rsp_flit[c]),
        .bank_noc_rsp_valid    (rsp_valid[c]),
        .noc_bank_rsp_credit   (noc_bank_rsp_credit),
        .key_bank_release_start(key_bank_release_start),
        .key_bank_release_ctx  (key_bank_release_ctx),
        .bank_key_release_busy (release_busy[c]),
        .bank_key_reset_busy   (reset_busy[c])
    );
  end

  // Public outputs match
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (req_credit[0] == req_credit[1]);
      assert (rsp_valid[0] == rsp_valid[1]);
      if (rsp_valid[0]) assert (rsp_flit[0].hdr == rsp_flit[1].hdr);
      assert ((release_busy[0] == release_busy[1]) && (reset_busy[0] == reset_busy[1]));
    end
  end

endmodule
