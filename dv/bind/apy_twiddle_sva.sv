// Checker of the twiddle store
module apy_twiddle_sva #(
    parameter int unsigned LANES = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   mover_twid_seed_valid,
    input logic [      4:0]       mover_twid_seed_addr,
    input logic                   exec_twid_req_valid,
    input logic                   exec_twid_req_buffer,
    input logic [      3:0]       exec_twid_req_layers,
    input logic [     31:0]       exec_twid_req_q,
    input logic [     31:0]       exec_twid_req_qinv,
    input logic [LANES-1:0][11:0] exec_twid_req_index,
    input logic                   twid_exec_rsp_valid,
    input logic [LANES-1:0][31:0] twid_exec_rsp_w,
    input logic [LANES-1:0]       mul_valid,
    input logic                   inner_valid,
    input logic [LANES-1:0][31:0] seed_a,
    input logic [LANES-1:0][31:0] seed_b,
    input logic [     31:0]       seed_q,
    input logic [     31:0]       seed_qinv
);

  import apy_pkg::*;

  // Seeds reach the multipliers in stage 2
  localparam int unsigned SEED_STAGE = 2;

  // The block does not check q' or the seeds, and a seed at or above q gives
  // an unspecified twiddle. A lane's twiddle is checked where its multiplier
  // got one seed below q, the other below 2q, and the right qinv.
  logic [32:0] seed_q_double;
  logic [LANES-1:0] seeds_defined;

  assign seed_q_double = {seed_q, 1'b0};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      seeds_defined[lane] = ((seed_q * seed_qinv) == '1) &&
          (((seed_a[lane] < seed_q) && (33'(seed_b[lane]) < seed_q_double)) ||
           ((seed_b[lane] < seed_q) && (33'(seed_a[lane]) < seed_q_double)));
    end
  end

  // Handshake signals known
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mover_twid_seed_valid, exec_twid_req_valid, twid_exec_rsp_valid}
  ))
  else $error("twiddle: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) mover_twid_seed_valid |-> !$isunknown(
      mover_twid_seed_addr
  ))
  else $error("twiddle: seed address unknown");

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_twid_req_valid |-> ##TWID_LATENCY twid_exec_rsp_valid)
  else $error("twiddle: response missing %0d cycles after lookup", TWID_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n) twid_exec_rsp_valid |-> $past(
      exec_twid_req_valid, TWID_LATENCY
  ))
  else $error("twiddle: response without lookup");

  assert property (@(posedge clk) disable iff (!rst_n) (mul_valid == {LANES{inner_valid}}))
  else $error("twiddle: multipliers out of step");

  // Lookup contract
  assert property (@(posedge clk) disable iff (!rst_n) exec_twid_req_valid |-> !$isunknown(
      {exec_twid_req_buffer, exec_twid_req_layers, exec_twid_req_index}
  ) && (exec_twid_req_layers >= 4'd5) && (exec_twid_req_layers <= 4'd12))
  else $error("twiddle: layer count %0d outside 5 to 12", exec_twid_req_layers);

  assert property (@(posedge clk) disable iff (!rst_n)
    exec_twid_req_valid |-> exec_twid_req_q[0] && (exec_twid_req_q >= 32'd3) &&
                            !exec_twid_req_q[31])
  else $error("twiddle: bad modulus %0d", exec_twid_req_q);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      exec_twid_req_valid |-> (exec_twid_req_index[lane][11:3] == exec_twid_req_index[0][11:3]))
    else $error("twiddle: lane %0d index outside lane 0's group of eight", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
      exec_twid_req_valid |-> ((exec_twid_req_index[lane] >> exec_twid_req_layers) == '0))
    else $error("twiddle: lane %0d index %0d past 2^L", lane, exec_twid_req_index[lane]);

    // Canonical twiddle
    assert property (@(posedge clk) disable iff (!rst_n) twid_exec_rsp_valid |-> !$isunknown(
        twid_exec_rsp_w[lane]
    ))
    else $error("twiddle: lane %0d twiddle unknown", lane);

    assert property (@(posedge clk) disable iff (!rst_n) twid_exec_rsp_valid && $past(
        seeds_defined[lane], TWID_LATENCY - SEED_STAGE
    ) |-> (twid_exec_rsp_w[lane] < $past(
        exec_twid_req_q, TWID_LATENCY
    )))
    else $error("twiddle: lane %0d twiddle not below q", lane);
  end

endmodule

bind apy_twiddle apy_twiddle_sva #(
    .LANES(LANES)
) u_twiddle_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mover_twid_seed_valid(mover_twid_seed_valid),
    .mover_twid_seed_addr (mover_twid_seed_addr),
    .exec_twid_req_valid  (exec_twid_req_valid),
    .exec_twid_req_buffer (exec_twid_req_buffer),
    .exec_twid_req_layers (exec_twid_req_layers),
    .exec_twid_req_q      (exec_twid_req_q),
    .exec_twid_req_qinv   (exec_twid_req_qinv),
    .exec_twid_req_index  (exec_twid_req_index),
    .twid_exec_rsp_valid  (twid_exec_rsp_valid),
    .twid_exec_rsp_w      (twid_exec_rsp_w),
    .mul_valid            (mul_valid),
    .inner_valid          (valid_q[INNER]),
    .seed_a               (seed_a_s2),
    .seed_b               (seed_b_s2),
    .seed_q               (q_q[2]),
    .seed_qinv            (qinv_s2)
);
