// Proof harness of the input FIFO as the network uses it: flits tagged 1 and 2 leave in order,
// once each, and only after they entered
module apy_fifo_fv #(
    parameter int unsigned WIDTH   = 305,
    parameter int unsigned TAG_LSB = 2,
    parameter int unsigned TAG_W   = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  localparam int unsigned DEPTH = apy_pkg::NOC_IN_DEPTH;

  logic                       push_ready;
  logic                       pop_valid;
  logic [          WIDTH-1:0] pop_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [          TAG_W-1:0] push_tag;
  logic [          TAG_W-1:0] pop_tag;
  logic [          TAG_W-1:0] pushed_q;
  logic [          TAG_W-1:0] popped_q;

  apy_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  assign push_tag = push_data[TAG_LSB+:TAG_W];
  assign pop_tag  = pop_data[TAG_LSB+:TAG_W];

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  // Credits keep pushes to a FIFO with room, and tags go in as 1, then 2
  always_comb begin
    if (first_cycle_q) assume (!rst_n);
    if (push_valid) assume (push_ready);
    if (push_valid && (push_tag != '0)) assume ((push_tag == pushed_q + 1'b1) && (pushed_q != 2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (push_valid && (push_tag != '0)) pushed_q <= push_tag;
      if (pop_valid && pop_ready && (pop_tag != '0)) popped_q <= pop_tag;
    end
  end

  always_comb begin
    if (rst_n && !first_cycle_q && pop_valid && (pop_tag != '0)) begin
      assert ((pop_tag == popped_q + 1'b1) && (pop_tag <= pushed_q));
    end
  end

endmodule
