// Network plane properties of its proof in simulation: per-source order with nothing lost or
// duplicated, and the bound on a waiting head flit
// verilator lint_off UNUSEDSIGNAL
module apy_noc_formal_sva #(
    parameter int unsigned INPUTS = 9,
    parameter int unsigned OUTPUTS = 24,
    parameter int unsigned LOW_OUTPUTS = 16,
    parameter int unsigned LOW_DEPTH = 4,
    parameter int unsigned HIGH_DEPTH = 32,
    parameter int unsigned ROUTE_W = $clog2(OUTPUTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input apy_pkg::flit_t [INPUTS-1:0] sender_plane_flit,
    input logic [INPUTS-1:0][ROUTE_W-1:0] sender_plane_route,
    input logic [INPUTS-1:0] sender_plane_valid,
    input apy_pkg::flit_t [OUTPUTS-1:0] plane_receiver_flit,
    input logic [OUTPUTS-1:0] plane_receiver_valid,
    input logic [INPUTS-1:0] head_valid,
    input logic [INPUTS-1:0][ROUTE_W-1:0] head_route,
    input logic [INPUTS-1:0] input_pop,
    input logic [INPUTS-1:0] input_hold_q,
    input logic [OUTPUTS-1:0][$clog2(
((LOW_DEPTH > HIGH_DEPTH) ? LOW_DEPTH : HIGH_DEPTH)+1
)-1:0] output_credits
);

  import apy_pkg::*;

  // A flit is in the plane from its input FIFO to the output register, so each source has at
  // most NOC_IN_DEPTH flits in flight to one output
  localparam int unsigned TRACK_DEPTH = NOC_IN_DEPTH + 2;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned WAIT_BOUND = 2 * (INPUTS - 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  // Flits in flight per source and output, oldest first
  flit_t                                         tracked_q       [INPUTS][OUTPUTS][TRACK_DEPTH];
  logic  [ INPUTS-1:0][OUTPUTS-1:0][TRACK_W-1:0] tracked_count_q;
  logic  [OUTPUTS-1:0]                           delivered_known;
  logic  [OUTPUTS-1:0][ INPUTS-1:0]              delivered_from;

  always_comb begin
    for (int unsigned o = 0; o < OUTPUTS; o++) begin
      delivered_known[o] = 1'b0;
      delivered_from[o]  = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (!delivered_known[o] && (tracked_count_q[i][o] != '0) &&
            (tracked_q[i][o][0] == plane_receiver_flit[o])) begin
          delivered_known[o]   = 1'b1;
          delivered_from[o][i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        for (int unsigned o = 0; o < OUTPUTS; o++) begin
          automatic logic pop = plane_receiver_valid[o] && delivered_from[o][i];
          automatic logic push = sender_plane_valid[i] && (32'(sender_plane_route[i]) == o);
          automatic int unsigned count = 32'(tracked_count_q[i][o]);
          if (pop) begin
            for (int unsigned k = 0; k + 1 < TRACK_DEPTH; k++) begin
              tracked_q[i][o][k] <= tracked_q[i][o][k+1];
            end
          end
          if (push && (count - 32'(pop) < TRACK_DEPTH)) begin
            tracked_q[i][o][count-32'(pop)] <= sender_plane_flit[i];
          end
          tracked_count_q[i][o] <= TRACK_W'(count + 32'(push) - 32'(pop));
        end
      end
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    a_in_order_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        plane_receiver_valid[o] |-> delivered_known[o])
    else $error("noc: flit at output %0d is not the oldest in flight from any source", o);
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    logic [WAIT_W-1:0] wait_q;
    logic              waiting;

    // Cycles in which the head waits while its output could take any packet
    assign waiting = head_valid[i] && !input_hold_q[i] && !input_pop[i] &&
        (32'(head_route[i]) < OUTPUTS) && (32'(output_credits[head_route[i]]) >= 2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (input_pop[i]) begin
        wait_q <= '0;
      end else if (waiting && (wait_q != '1)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    for (genvar o = 0; o < OUTPUTS; o++) begin : g_track
      a_tracked_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(tracked_count_q[i][o]) <= NOC_IN_DEPTH + 1)
      else $error("noc: more than %0d flits in flight from input %0d", NOC_IN_DEPTH + 1, i);
    end

    a_head_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= WAIT_BOUND)
    else
      $error("noc: head flit of input %0d waited more than %0d cycles with credit", i, WAIT_BOUND);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind apy_noc_plane apy_noc_formal_sva #(
    .INPUTS     (INPUTS),
    .OUTPUTS    (OUTPUTS),
    .LOW_OUTPUTS(LOW_OUTPUTS),
    .LOW_DEPTH  (LOW_DEPTH),
    .HIGH_DEPTH (HIGH_DEPTH),
    .ROUTE_W    (ROUTE_W)
) u_noc_formal_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sender_plane_flit   (sender_plane_flit),
    .sender_plane_route  (sender_plane_route),
    .sender_plane_valid  (sender_plane_valid),
    .plane_receiver_flit (plane_receiver_flit),
    .plane_receiver_valid(plane_receiver_valid),
    .head_valid          (head_valid),
    .head_route          (head_route),
    .input_pop           (input_pop),
    .input_hold_q        (input_hold_q),
    .output_credits      (output_credits)
);
