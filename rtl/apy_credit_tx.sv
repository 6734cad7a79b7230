// Sender side credit counter for one receive FIFO
module apy_credit_tx #(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic consume,
    input logic credit_return,
    output logic available,
    output logic [$clog2(DEPTH+1)-1:0] credits
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [CNT_W-1:0] credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CNT_W'(DEPTH);
    end else if (consume != credit_return) begin
      credits_q <= consume ? credits_q - 1'b1 : credits_q + 1'b1;
    end
  end

  assign available = (credits_q != '0);
  assign credits   = credits_q;

endmodule
