// Montgomery multiplier of the constant-time proof: the valid pipeline of the real one, and a
// product that may be any value, each instance its own, because the product is data only
module apy_mont_mul #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [WIDTH-1:0] q,
    input  logic [WIDTH-1:0] qinv,
    output logic             out_valid,
    output logic [WIDTH-1:0] product
);

  localparam int unsigned STAGES = 7;

  logic [STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES];

endmodule
