// Round-robin arbiter, one grant a cycle, pointer moves past the winner on advance
module apy_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic [$clog2(N > 1 ? N : 2)-1:0] grant_index
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  // One bit wider so that N = 1 shifts without overflow; the top bit is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N:0] grant_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign masked_request = request & mask_q;

  // Lowest set bit of each request vector
  assign masked_grant = masked_request & ~(masked_request - 1'b1);
  assign plain_grant = request & ~(request - 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) grant_index = IDX_W'(i);
    end
  end

  // Requests above the last winner go first next time
  assign grant_wide = {grant, 1'b0} - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (request != '0)) begin
      mask_q <= ~grant_wide[N-1:0] & ~grant;
    end
  end

endmodule
