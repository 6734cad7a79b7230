// Montgomery product of the multiplier, the property of its proof in simulation
module apy_mont_mul_formal_sva #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] a,
    input logic [WIDTH-1:0] b,
    input logic [WIDTH-1:0] q,
    input logic [WIDTH-1:0] qinv,
    input logic             out_valid,
    input logic [WIDTH-1:0] product
);

  localparam int unsigned LATENCY = 7;
  localparam int unsigned WIDE_W = 2 * WIDTH;

  logic [WIDTH:0] q_double;
  logic           in_contract;

  // The multiplier's contract, one operand below q, the other below 2q and the right qinv. Other
  // operands are legal and give unspecified products.
  assign q_double = {q, 1'b0};
  assign in_contract = (WIDTH'(q * qinv) == '1) &&
      (((a < q) && ((WIDTH + 1)'(b) < q_double)) || ((b < q) && ((WIDTH + 1)'(a) < q_double)));

  // product * 2^WIDTH = a * b (mod q) and product < q, which makes product = a * b * 2^-WIDTH mod q
  function automatic logic montgomery_ok(input logic [WIDTH-1:0] result, input logic [WIDTH-1:0] x,
                                         input logic [WIDTH-1:0] y,
                                         input logic [WIDTH-1:0] modulus);
    logic [WIDE_W-1:0] shifted;
    logic [WIDE_W-1:0] plain;
    if (modulus == '0) return 1'b0;
    shifted = (WIDE_W'(result) << WIDTH) % WIDE_W'(modulus);
    plain   = (WIDE_W'(x) * WIDE_W'(y)) % WIDE_W'(modulus);
    return (result < modulus) && (shifted == plain);
  endfunction

  a_montgomery_product :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      in_contract, LATENCY
  ) |-> montgomery_ok(
      product, $past(a, LATENCY), $past(b, LATENCY), $past(q, LATENCY)
  ))
  else $error("mont_mul: product %0d is not a * b * 2^-%0d mod q", product, WIDTH);

endmodule

bind apy_mont_mul apy_mont_mul_formal_sva #(
    .WIDTH(WIDTH)
) u_mont_mul_formal_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .a        (a),
    .b        (b),
    .q        (q),
    .qinv     (qinv),
    .out_valid(out_valid),
    .product  (product)
);
