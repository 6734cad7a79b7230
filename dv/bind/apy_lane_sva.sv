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
    input logic                      inner_valid
);

  import apy_pkg::*;

  logic mode_known;
  logic uses_w;
  logic single_result;
  logic pair_open_q;

  assign mode_known = (in_data.mode inside {MODE_CT, MODE_GS, MODE_PMUL, MODE_PADD, MODE_PSUB,
                                            MODE_SCALE, MODE_MAC2});
  assign uses_w = (in_data.mode inside {MODE_CT, MODE_GS, MODE_SCALE});
  assign single_result = !(in_data.mode inside {MODE_CT, MODE_GS});

  // A MAC2 pair is open between its first and second input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
    end else if (in_valid) begin
      pair_open_q <= (in_data.mode == MODE_MAC2) && in_data.first;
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
    in_valid |-> mode_known && q[0] && (q >= 32'd3) && !q[31] && ((q * qinv) == '1))
  else $error("lane: bad mode %0d, modulus %0d or qinv %h", in_data.mode, q, qinv);

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_data.a < q) && (in_data.b < q) && (!uses_w || (in_data.w < q)))
  else $error("lane: operand not below q = %0d", q);

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && (in_data.mode == MODE_MAC2) && !in_data.first |-> pair_open_q)
  else $error("lane: MAC2 second input without a first");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && pair_open_q |-> (in_data.mode == MODE_MAC2) && !in_data.first)
  else $error("lane: MAC2 pair left open");

  // Canonical results, y zero in single-result modes
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      out_data
  ) && (out_data.x < $past(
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
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_data    (in_data),
    .q          (q),
    .qinv       (qinv),
    .out_valid  (out_valid),
    .out_data   (out_data),
    .mul_valid  (mul_valid),
    .inner_valid(valid_q[INNER])
);
