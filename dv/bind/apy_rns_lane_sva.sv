// Checker of the RNS multiply-accumulate lane
module apy_rns_lane_sva #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned GROUPS  = 4,
    parameter int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [GROUP_W-1:0] in_group,
    input logic               in_first,
    input logic               in_last,
    input logic [  WIDTH-1:0] a,
    input logic [  WIDTH-1:0] b,
    input logic [  WIDTH-1:0] p,
    input logic [  WIDTH-1:0] pinv,
    input logic               out_valid,
    input logic [  WIDTH-1:0] result
);

  localparam int unsigned LATENCY = 13;
  localparam int unsigned ACC_W = 2 * WIDTH + 4;
  localparam int unsigned WIDE_W = 2 * WIDTH + 8;

  typedef logic [WIDE_W-1:0] wide_t;

  // Exact sum of each group's open output, beside the lane
  wide_t sum_q[GROUPS];
  wide_t sum_next;
  logic [GROUPS-1:0] open_q;
  logic last_q;
  wide_t finished_q;

  assign sum_next = (in_first ? '0 : sum_q[in_group]) + wide_t'(a) * wide_t'(b);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      last_q <= 1'b0;
    end else begin
      last_q <= in_valid && in_last;
      if (in_valid) open_q[in_group] <= !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_q[in_group] <= sum_next;
    end
    if (in_valid && in_last) begin
      finished_q <= sum_next;
    end
  end

  // The specification's result: Montgomery step, six masked subtractions, low word
  function automatic logic [WIDTH-1:0] reduce(input wide_t v, input logic [WIDTH-1:0] modulus,
                                              input logic [WIDTH-1:0] modulus_inverse);
    logic [WIDTH-1:0] m;
    wide_t t;
    m = WIDTH'(v[WIDTH-1:0] * modulus_inverse);
    t = (v + wide_t'(m) * wide_t'(modulus)) >> WIDTH;
    for (int shift = 5; shift >= 0; shift--) begin
      if (t >= (wide_t'(modulus) << shift)) t = t - (wide_t'(modulus) << shift);
    end
    return t[WIDTH-1:0];
  endfunction

  // The reduced value of each finished output, with the sum kept to the accumulator's width and
  // p and p' taken one cycle after its last term
  logic [WIDTH-1:0] expected_q;

  always_ff @(posedge clk) begin
    if (last_q) expected_q <= reduce(wide_t'(finished_q[ACC_W-1:0]), p, pinv);
  end

  // Terms: a continuing term needs an open output of its group
  a_term_open :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> open_q[in_group])
  else $error("rns lane: term of group %0d continues no open output", in_group);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (32'(in_group) < GROUPS))
  else $error("rns lane: group %0d out of range", in_group);

  // Fixed latency for every output, nothing else out
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("rns lane: out_valid unknown");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##LATENCY out_valid)
  else $error("rns lane: result missing %0d cycles after the last term", LATENCY);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid && in_last, LATENCY
  ))
  else $error("rns lane: result without a last term");

  // The reducer property of the proof, here at full width: the result is the specification's.
  // A stopped job's operations read tiles that were never landed, whose words are unknown in a
  // four-state run, so the check takes outputs whose expected value is known.
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !$isunknown($past(expected_q, LATENCY - 2)) |->
      (result == $past(expected_q, LATENCY - 2)))
  else $error("rns lane: result %h, expected %h", result, $past(expected_q, LATENCY - 2));

endmodule

bind apy_rns_lane apy_rns_lane_sva #(
    .WIDTH (WIDTH),
    .GROUPS(GROUPS)
) u_rns_lane_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_group (in_group),
    .in_first (in_first),
    .in_last  (in_last),
    .a        (a),
    .b        (b),
    .p        (p),
    .pinv     (pinv),
    .out_valid(out_valid),
    .result   (result)
);
