// Checker of the cross unit
module apy_msk_cross_sva #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_pmul,
    input logic [WIDTH-1:0] share0_a,
    input logic [WIDTH-1:0] share0_b_fresh,
    input logic [WIDTH-1:0] share1_a,
    input logic [WIDTH-1:0] share1_b_fresh,
    input logic [WIDTH-1:0] qinv,
    input logic             out_valid,
    input logic [WIDTH-1:0] share0_a_q,
    input logic [WIDTH-1:0] share0_b_q,
    input logic [WIDTH-1:0] share1_a_q,
    input logic [WIDTH-1:0] share1_b_q,
    input logic [WIDTH-1:0] r_q,
    input logic [WIDTH-1:0] q,
    input logic [WIDTH-1:0] share0_cross,
    input logic [WIDTH-1:0] share1_cross
);

  localparam int unsigned LATENCY = 10;

  logic pmul_q;
  logic [WIDTH:0] q_double;
  logic product0_defined;
  logic product1_defined;
  logic defined;

  // A share at or above q, or a wrong qinv, is legal and gives an unspecified
  // sum. The sums are checked where each multiplier got one operand below q,
  // the other below 2q, and the right qinv. Outside PMUL they are zero.
  assign q_double = {q, 1'b0};
  assign product0_defined = ((share0_a < q) && ((WIDTH + 1)'(share1_b_fresh) < q_double)) ||
      ((share1_b_fresh < q) && ((WIDTH + 1)'(share0_a) < q_double));
  assign product1_defined = ((share1_a < q) && ((WIDTH + 1)'(share0_b_fresh) < q_double)) ||
      ((share0_b_fresh < q) && ((WIDTH + 1)'(share1_a) < q_double));
  assign defined = !in_pmul || ((WIDTH'(q * qinv) == '1) && product0_defined && product1_defined);

  // Set at the first clock edge: before it no register has been clocked and
  // holds its power-up value, which a run from a random initial state sets
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // Whether the input registers were loaded in PMUL. Not reset, so that the
  // registers are checked in the first cycle after reset too.
  always_ff @(posedge clk) begin
    pmul_q <= in_valid && in_pmul;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, in_pmul, out_valid}))
  else $error("cross: valid or mode unknown");

  // Every input register holds zero unless it was loaded in PMUL. This is
  // checked in reset too, because the registers have none.
  assert property (@(posedge clk) edge_seen && !$isunknown(
      pmul_q
  ) && !pmul_q |-> (share0_a_q == '0) && (share0_b_q == '0) && (share1_a_q == '0) &&
      (share1_b_q == '0) && (r_q == '0))
  else $error("cross: input register nonzero outside PMUL");

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("cross: result missing %0d cycles after its input", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY))
  else $error("cross: result without an input");

  // Canonical sums, zero for an input outside PMUL
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {share0_cross, share1_cross}
  ))
  else $error("cross: sum unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      defined, LATENCY
  ) |-> (share0_cross < $past(
      q, LATENCY
  )) && (share1_cross < $past(
      q, LATENCY
  )))
  else $error("cross: sum not below q");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !$past(
      in_valid && in_pmul, LATENCY
  ) |-> (share0_cross == '0) && (share1_cross == '0))
  else $error("cross: nonzero sum outside PMUL");

endmodule

bind apy_msk_cross apy_msk_cross_sva #(
    .WIDTH(WIDTH)
) u_cross_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_pmul       (in_pmul),
    .share0_a      (share0_a),
    .share0_b_fresh(share0_b_fresh),
    .share1_a      (share1_a),
    .share1_b_fresh(share1_b_fresh),
    .qinv          (qinv),
    .out_valid     (out_valid),
    .share0_a_q    (share0_a_q),
    .share0_b_q    (share0_b_q),
    .share1_a_q    (share1_a_q),
    .share1_b_q    (share1_b_q),
    .r_q           (r_q[1]),
    .q             (q),
    .share0_cross  (share0_cross),
    .share1_cross  (share1_cross)
);
