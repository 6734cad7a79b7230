// Checker of the Montgomery multiplier
module apy_mont_mul_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] q,
    input logic [31:0] qinv,
    input logic        out_valid,
    input logic [31:0] product
);

  localparam int unsigned LATENCY = 7;

  logic [32:0] q_double;
  logic        in_contract;

  // Contract: one operand below q, the other below 2q, and the right qinv.
  // Operands outside it come from lane inputs at or above q or a wrong q',
  // which are legal, so the product is checked within the contract only.
  assign q_double = {q, 1'b0};
  assign in_contract = ((q * qinv) == '1) &&
      (((a < q) && (33'(b) < q_double)) || ((b < q) && (33'(a) < q_double)));

  // Valid pipeline
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("mont_mul: out_valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("mont_mul: product missing %0d cycles after input", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY))
  else $error("mont_mul: product without input");

  // Modulus
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> q[0] && (q >= 32'd3) && !q[31])
  else $error("mont_mul: bad modulus %0d", q);

  // Canonical result
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(product))
  else $error("mont_mul: product unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      in_contract, LATENCY
  ) |-> (product < $past(
      q, LATENCY
  )))
  else $error("mont_mul: product %0d not below q", product);

endmodule

bind apy_mont_mul apy_mont_mul_sva u_mont_mul_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .a        (a),
    .b        (b),
    .q        (q),
    .qinv     (qinv),
    .out_valid(out_valid),
    .product  (product)
);
