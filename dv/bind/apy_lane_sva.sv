// Checker of the butterfly lane
module apy_lane_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input apy_pkg::lane_in_t         in_data,
    input logic               [31:0] q,
    input logic               [31:0] qinv,
    input logic                      out_valid,
    input apy_pkg::lane_out_t        out_data,
    input logic                      mul_valid,
    input logic                      inner_valid,
    input logic                      mul_in_valid,
    input logic               [31:0] mul_a,
    input logic               [31:0] mul_b,
    input logic               [31:0] mul_q
);

  import apy_pkg::*;

  logic mode_known;
  logic uses_b;
  logic uses_w;
  logic single_result;
  logic pair_open_q;
  logic operands_below_q;
  logic qinv_right;
  logic defined;
  logic pair_defined_q;
  logic [32:0] mul_q_double;

  assign mode_known = (in_data.mode inside {MODE_CT, MODE_GS, MODE_PMUL, MODE_PADD, MODE_PSUB,
                                            MODE_SCALE, MODE_MAC2});
  assign uses_b = (in_data.mode != MODE_SCALE);
  assign uses_w = (in_data.mode inside {MODE_CT, MODE_GS, MODE_SCALE});
  assign single_result = !(in_data.mode inside {MODE_CT, MODE_GS});

  // Operands at or above q, or a wrong qinv, are legal and give unspecified
  // results, so the result checks below take only inputs whose result is
  // defined. A MAC2 second input also needs its first to have been defined.
  assign operands_below_q = (in_data.a < q) && (!uses_b || (in_data.b < q)) &&
      (!uses_w || (in_data.w < q));
  assign qinv_right = ((q * qinv) == '1);
  assign defined = operands_below_q && qinv_right &&
      ((in_data.mode != MODE_MAC2) || in_data.first || pair_defined_q);
  assign mul_q_double = {mul_q, 1'b0};

  // A MAC2 pair is open between its first and second input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
      pair_defined_q <= 1'b0;
    end else if (in_valid) begin
      pair_open_q <= (in_data.mode == MODE_MAC2) && in_data.first;
      pair_defined_q <= defined;
    end
  end

  // Valid pipeline
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("lane: out_valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LANE_LATENCY out_valid)
  else $error("lane: result missing %0d cycles after input", LANE_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LANE_LATENCY))
  else $error("lane: result without input");

  assert property (@(posedge clk) disable iff (!rst_n) mul_valid == inner_valid)
  else $error("lane: multiplier out of step with the lane pipeline");

  // Input contract
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> mode_known && q[0] && (q >= 32'd3) && !q[31])
  else $error("lane: bad mode %0d or modulus %0d", in_data.mode, q);

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_data.a, uses_b ? in_data.b : 32'd0, uses_w ? in_data.w : 32'd0, qinv}
  ))
  else $error("lane: operand unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && (in_data.mode == MODE_MAC2) && !in_data.first |-> pair_open_q)
  else $error("lane: MAC2 second input without a first");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && pair_open_q |-> (in_data.mode == MODE_MAC2) && !in_data.first)
  else $error("lane: MAC2 pair left open");

  // Multiplier operands within its contract, one below q and the other below 2q
  assert property (@(posedge clk) disable iff (!rst_n) mul_in_valid && $past(
      in_valid && operands_below_q
  ) |-> ((mul_a < mul_q) && (33'(mul_b) < mul_q_double)) ||
      ((mul_b < mul_q) && (33'(mul_a) < mul_q_double)))
  else $error("lane: multiplier operands %0d, %0d out of range for q = %0d", mul_a, mul_b, mul_q);

  // Canonical results, y zero in single-result modes
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("lane: result unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      defined, LANE_LATENCY
  ) |-> (out_data.x < $past(
      q, LANE_LATENCY
  )) && (out_data.y < $past(
      q, LANE_LATENCY
  )))
  else $error("lane: result %0d, %0d not below q", out_data.x, out_data.y);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      single_result, LANE_LATENCY
  ) |-> (out_data.y == '0))
  else $error("lane: y nonzero in a single-result mode");

endmodule

bind apy_lane apy_lane_sva u_lane_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .q           (q),
    .qinv        (qinv),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .mul_valid   (mul_valid),
    .inner_valid (valid_q[INNER]),
    .mul_in_valid(valid_q[1]),
    .mul_a       (32'(mul_a_s1)),
    .mul_b       (32'(mul_b_s1)),
    .mul_q       (32'(q_q[1]))
);
