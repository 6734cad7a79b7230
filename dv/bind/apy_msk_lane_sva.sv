// Checker of the masked lane
module apy_msk_lane_sva #(
    parameter int unsigned WIDTH = 32
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      in_valid,
    input apy_msk_pkg::msk_lane_public_t             in_public,
    input logic                          [     31:0] q,
    input logic                          [     31:0] qinv,
    input apy_msk_pkg::msk_share_in_t                in_share0,
    input apy_msk_pkg::msk_share_in_t                in_share1,
    input logic                                      out_valid,
    input apy_msk_pkg::msk_share_out_t               out_share0,
    input apy_msk_pkg::msk_share_out_t               out_share1,
    input logic                          [WIDTH-1:0] unmask_operand,
    input logic                          [     31:0] share0_lane_b,
    input logic                          [WIDTH-1:0] share0_mul_a,
    input logic                          [WIDTH-1:0] share0_mul_b,
    input logic                                      share0_valid,
    input logic                                      share1_valid,
    input logic                                      cross_valid
);

  import apy_msk_pkg::*;

  logic unmask_q;
  logic uses_b;
  logic uses_w;
  logic defined;

  // Shares or a public operand at or above q, or a wrong qinv, are legal and
  // give unspecified results, so results are checked for defined inputs only
  assign uses_b = !(in_public.mode inside {MSK_MODE_SCALE, MSK_MODE_REFRESH, MSK_MODE_UNMASK});
  assign uses_w = (in_public.mode inside {MSK_MODE_CT, MSK_MODE_GS, MSK_MODE_SCALE});
  assign defined = ((q * qinv) == '1) && (in_share0.a < q) && (in_share1.a < q) &&
      (!uses_b || ((in_share0.b < q) && (in_share1.b < q))) && (!uses_w || (in_public.w < q));

  // Set at the first clock edge: before it no register has been clocked and
  // holds its power-up value, which a run from a random initial state sets
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;
  logic unmask_valid_q;

  // Mode of the input before, kept without reset so that the operand register
  // is checked in reset too
  always_ff @(posedge clk) begin
    unmask_q <= in_valid && (in_public.mode == MSK_MODE_UNMASK);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unmask_valid_q <= 1'b0;
    end else if (in_valid) begin
      unmask_valid_q <= (in_public.mode == MSK_MODE_UNMASK);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_valid}))
  else $error("masked lane: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_public.mode))
  else $error("masked lane: mode unknown");

  // One latency for every mode
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##MSK_LANE_LATENCY out_valid)
  else $error("masked lane: result missing %0d cycles after its input", MSK_LANE_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid, MSK_LANE_LATENCY
  ))
  else $error("masked lane: result without an input");

  // Share lanes and cross unit in step
  assert property (@(posedge clk) disable iff (!rst_n) (share0_valid == share1_valid) &&
      (share0_valid == cross_valid))
  else $error("masked lane: share lanes and cross unit out of step");

  // The UNMASK operand register holds zero outside UNMASK, and the share-0
  // lane's own b is zero in UNMASK
  assert property (@(posedge clk) edge_seen && !$isunknown(unmask_q) && !unmask_q |-> unmask_operand == '0)
  else $error("masked lane: UNMASK operand register nonzero outside UNMASK");

  assert property (@(posedge clk) disable iff (!rst_n) unmask_valid_q |-> share0_lane_b == '0)
  else $error("masked lane: share-0 b nonzero in UNMASK");

  // UNMASK joins the shares in the share-0 lane's adders only, so its
  // multiplier takes zero operands
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_valid && (in_public.mode == MSK_MODE_UNMASK), 2
  ) |-> (share0_mul_a == '0) && (share0_mul_b == '0))
  else $error("masked lane: share-0 multiplier operand nonzero in UNMASK");

  // Canonical results, share 1 zero after UNMASK
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_share0, out_share1}
  ))
  else $error("masked lane: result unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      defined, MSK_LANE_LATENCY
  ) |-> (out_share0.x < $past(
      q, MSK_LANE_LATENCY
  )) && (out_share1.x < $past(
      q, MSK_LANE_LATENCY
  )) && (out_share0.y < $past(
      q, MSK_LANE_LATENCY
  )) && (out_share1.y < $past(
      q, MSK_LANE_LATENCY
  )))
  else $error("masked lane: result not below q");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      in_public.mode == MSK_MODE_UNMASK, MSK_LANE_LATENCY
  ) |-> (out_share1 == '0))
  else $error("masked lane: share 1 nonzero after UNMASK");

endmodule

bind apy_msk_lane apy_msk_lane_sva #(
    .WIDTH(WIDTH)
) u_lane_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_public     (in_public),
    .q             (q),
    .qinv          (qinv),
    .in_share0     (in_share0),
    .in_share1     (in_share1),
    .out_valid     (out_valid),
    .out_share0    (out_share0),
    .out_share1    (out_share1),
    .unmask_operand(unmask_operand_q),
    .share0_lane_b (share0_lane_q.b),
    .share0_mul_a  (u_share0_lane.mul_a_s1),
    .share0_mul_b  (u_share0_lane.mul_b_s1),
    .share0_valid  (share0_valid),
    .share1_valid  (share1_valid),
    .cross_valid   (cross_valid)
);
