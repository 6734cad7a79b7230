// Round-robin arbiter, one grant a cycle, pointer moves past the winner on advance
module apy_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [                    N-1:0] request,
    input  logic                             advance,
    output logic [                    N-1:0] grant,
    output logic [$clog2(N > 1 ? N : 2)-1:0] grant_index
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  logic [IDX_W-1:0] last_q;
  logic [N-1:0] mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Bit i is set when any bit below i is set. The OR is built as a tree of
  // log2(N) levels, because a borrow chain from request - 1 was mapped as a
  // ripple and put the arbiter on the critical paths of its users.
  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [N:0] seen;
    seen = {bits, 1'b0};
    for (int unsigned step = 1; step < N; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return seen[N-1:0];
  endfunction

  // Requests above the last winner go first. We keep the winner's index rather than the mask,
  // so that the late advance loads a few bits only. Reset to the top index leaves the mask
  // empty, which grants as a full mask does.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = (IDX_W'(i) > last_q);
    end
  end

  assign masked_request = request & mask;

  // Lowest set bit of each request vector
  assign masked_grant = masked_request & ~any_below(masked_request);
  assign plain_grant = request & ~any_below(request);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // The grant has at most one bit set, so its index is an OR of the set positions
  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index = grant_index | (grant[i] ? IDX_W'(i) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= IDX_W'(N - 1);
    end else if (advance && (request != '0)) begin
      last_q <= grant_index;
    end
  end

endmodule
