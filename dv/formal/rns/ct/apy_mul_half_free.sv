// Partial-product array of the RNS constant-time proofs: its rows may be any value, each
// instance its own, because a product is data only
module apy_mul_half #(
    parameter int unsigned HALF_W = 16
) (
    input  logic [  HALF_W-1:0] x,
    input  logic [  HALF_W-1:0] y,
    output logic [2*HALF_W-1:0] sum_row,
    output logic [2*HALF_W-1:0] carry_row
);
endmodule
