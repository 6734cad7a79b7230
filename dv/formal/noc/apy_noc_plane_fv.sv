// Proof harness of one network plane: three senders, two receivers
module apy_noc_plane_fv #(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned OUTPUTS = 2,
    parameter int unsigned LOW_DEPTH = 2,
    parameter int unsigned HIGH_DEPTH = 3,
    parameter int unsigned SOURCE_W = $clog2(INPUTS)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [           INPUTS-1:0]                        sender_start,
    input logic [           INPUTS-1:0]                        sender_two_flit,
    input logic [           INPUTS-1:0][$clog2(OUTPUTS+1)-1:0] sender_route,
    input logic                                                sender_tag,
    input logic [         SOURCE_W-1:0]                        tracked_source,
    input logic [$clog2(OUTPUTS+1)-1:0]                        tracked_route,
    input logic [          OUTPUTS-1:0]                        receiver_pop
);

  import apy_pkg::*;

  localparam int unsigned ROUTE_W = $clog2(OUTPUTS + 1);
  localparam int unsigned SEQ_W = 2;
  localparam int unsigned SENDER_CREDIT_W = $clog2(NOC_IN_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(HIGH_DEPTH + 2);
  localparam int unsigned WAIT_BOUND = 2 * (INPUTS - 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  flit_t [ INPUTS-1:0]              plane_flit;
  logic  [ INPUTS-1:0][ROUTE_W-1:0] plane_route;
  logic  [ INPUTS-1:0]              plane_valid;
  logic  [ INPUTS-1:0]              plane_credit;
  flit_t [OUTPUTS-1:0]              receiver_flit;
  logic  [OUTPUTS-1:0]              receiver_valid;
  logic  [OUTPUTS-1:0]              receiver_credit;

  apy_noc_plane #(
      .INPUTS     (INPUTS),
      .OUTPUTS    (OUTPUTS),
      .LOW_OUTPUTS(1),
      .LOW_DEPTH  (LOW_DEPTH),
      .HIGH_DEPTH (HIGH_DEPTH),
      .ROUTE_W    (ROUTE_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sender_plane_flit    (plane_flit),
      .sender_plane_route   (plane_route),
      .sender_plane_valid   (plane_valid),
      .plane_sender_credit  (plane_credit),
      .plane_receiver_flit  (receiver_flit),
      .plane_receiver_valid (receiver_valid),
      .receiver_plane_credit(receiver_credit)
  );

  // Reset in the first cycle, and again at any time
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // Senders keep the credit rule and send both flits of a packet back to back. Every flit
  // carries its sender in its data. One sender, chosen freely, tags two flits to one output,
  // also chosen freely, with sequence numbers 1 and 2, and every other flit carries 0.
  logic [INPUTS-1:0][SENDER_CREDIT_W-1:0] sender_credits_q;
  logic [INPUTS-1:0] second_pending_q;
  logic [INPUTS-1:0][ROUTE_W-1:0] second_route_q;
  logic [SEQ_W-1:0] tracked_sent_q;

  logic [SOURCE_W-1:0] tracked_source_q;
  logic [ROUTE_W-1:0] tracked_route_q;

  always_ff @(posedge clk) begin
    tracked_source_q <= tracked_source;
    tracked_route_q  <= tracked_route;
  end

  always_comb begin
    assume (32'(tracked_source) < INPUTS);
    assume (tracked_route < ROUTE_W'(OUTPUTS));
    if (!first_cycle_q)
      assume ((tracked_source == tracked_source_q) && (tracked_route == tracked_route_q));
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_sender
    logic [ROUTE_W-1:0] route;
    logic               two_flit;
    logic               credit_ok;
    logic               tag;

    assign two_flit = second_pending_q[i] || sender_two_flit[i];
    assign route = second_pending_q[i] ? second_route_q[i] : sender_route[i];
    assign credit_ok = sender_credits_q[i] >= (sender_two_flit[i] ? 2 : 1);
    assign plane_valid[i] = second_pending_q[i] || (sender_start[i] && credit_ok);
    assign plane_route[i] = route;
    assign tag = sender_tag && plane_valid[i] && (SOURCE_W'(i) == tracked_source) &&
        (route == tracked_route) && (tracked_sent_q != SEQ_W'(2));

    always_comb begin
      assume (sender_route[i] <= ROUTE_W'(OUTPUTS));
      plane_flit[i] = '0;
      plane_flit[i].hdr.ftype = two_flit ? FLIT_KEY_WR : FLIT_KEY_RD;
      plane_flit[i].hdr.last = !two_flit || second_pending_q[i];
      plane_flit[i].data[SOURCE_W-1:0] = SOURCE_W'(i);
      plane_flit[i].data[SOURCE_W+:SEQ_W] = tag ? tracked_sent_q + 1'b1 : '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sender_credits_q[i] <= SENDER_CREDIT_W'(NOC_IN_DEPTH);
        second_pending_q[i] <= 1'b0;
        second_route_q[i]   <= '0;
      end else begin
        sender_credits_q[i] <= sender_credits_q[i] - SENDER_CREDIT_W'(plane_valid[i]) +
            SENDER_CREDIT_W'(plane_credit[i]);
        second_pending_q[i] <= plane_valid[i] && !second_pending_q[i] && sender_two_flit[i];
        second_route_q[i] <= route;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_sent_q <= '0;
    end else if (sender_tag && (tracked_sent_q != SEQ_W'(2)) &&
                 plane_valid[tracked_source] && (plane_route[tracked_source] == tracked_route)) begin
      tracked_sent_q <= tracked_sent_q + 1'b1;
    end
  end

  // Receivers return one credit per flit they pop
  logic [OUTPUTS-1:0][HELD_W-1:0] held_q;

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_receiver
    assign receiver_credit[o] = receiver_pop[o] && (held_q[o] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[o] <= '0;
      end else begin
        held_q[o] <= held_q[o] + HELD_W'(receiver_valid[o]) - HELD_W'(receiver_credit[o]);
      end
    end
  end

  // The tagged flits arrive in order, once each and only at their output, and packets arrive
  // whole
  logic [SEQ_W-1:0] tracked_seen_q;
  logic [OUTPUTS-1:0] open_packet_q;
  logic [OUTPUTS-1:0][SOURCE_W-1:0] open_source_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_seen_q <= '0;
    end else if (receiver_valid[tracked_route] &&
                 (receiver_flit[tracked_route].data[SOURCE_W+:SEQ_W] != '0)) begin
      tracked_seen_q <= receiver_flit[tracked_route].data[SOURCE_W+:SEQ_W];
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_check
    localparam int unsigned DEPTH = (o == 0) ? LOW_DEPTH : HIGH_DEPTH;

    logic [SOURCE_W-1:0] source;
    logic [SEQ_W-1:0] seq;
    logic first_of_two;

    assign source = receiver_flit[o].data[SOURCE_W-1:0];
    assign seq = receiver_flit[o].data[SOURCE_W+:SEQ_W];
    assign first_of_two = is_two_flit(receiver_flit[o].hdr.ftype) && !receiver_flit[o].hdr.last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_packet_q[o] <= 1'b0;
        open_source_q[o] <= '0;
      end else begin
        open_packet_q[o] <= receiver_valid[o] && first_of_two;
        open_source_q[o] <= source;
      end
    end

    always_comb begin
      if (rst_n && !first_cycle_q) begin
`ifdef APY_FV_CHECK_CREDITS
        assert (held_q[o] <= HELD_W'(DEPTH));
`endif
`ifdef APY_FV_CHECK_ORDER
        if (receiver_valid[o] && (seq != '0)) assert (seq == tracked_seen_q + 1'b1);
`endif
`ifdef APY_FV_CHECK_ROUTE
        if (receiver_valid[o] && (seq != '0)) begin
          assert ((ROUTE_W'(o) == tracked_route) && (source == tracked_source));
        end
`endif
`ifdef APY_FV_CHECK_PACKETS
        if (receiver_valid[o]) assert (32'(source) < INPUTS);
        if (open_packet_q[o]) begin
          assert (receiver_valid[o] && receiver_flit[o].hdr.last &&
                  is_two_flit(receiver_flit[o].hdr.ftype) && (source == open_source_q[o]));
        end
        if (receiver_valid[o] && is_two_flit(
                receiver_flit[o].hdr.ftype
            ) && receiver_flit[o].hdr.last) begin
          assert (open_packet_q[o]);
        end
`endif
      end
    end
  end

  always_comb begin
    if (rst_n && !first_cycle_q) begin
`ifdef APY_FV_CHECK_SENT
      assert (tracked_seen_q <= tracked_sent_q);
`endif
      cover (tracked_seen_q == SEQ_W'(2));
    end
  end

  // Credit accounting: every credit is held by the sender, sits in the input FIFO as a flit or
  // is on its way back, and likewise for the outputs. The credits task proves these by
  // induction and the other tasks assume them, because a solver unrolling the FIFOs cannot
  // count.
  for (genvar i = 0; i < INPUTS; i++) begin : g_input_credit
    always_comb begin
      if (rst_n && !first_cycle_q) begin
`ifndef APY_FV_CHECK_CREDITS
        assume (32'(sender_credits_q[i]) + 32'(dut.fifo_count[i]) + 32'(dut.input_credit_q[i]) ==
                NOC_IN_DEPTH);
`else
        assert (32'(sender_credits_q[i]) + 32'(dut.fifo_count[i]) + 32'(dut.input_credit_q[i]) ==
                NOC_IN_DEPTH);
`endif
      end
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output_credit
    localparam int unsigned DEPTH = (o == 0) ? LOW_DEPTH : HIGH_DEPTH;

    always_comb begin
      if (rst_n && !first_cycle_q) begin
`ifndef APY_FV_CHECK_CREDITS
        assume (32'(dut.output_credits[o]) + 32'(held_q[o]) + 32'(dut.output_valid_q[o]) == DEPTH);
`else
        assert (32'(dut.output_credits[o]) + 32'(held_q[o]) + 32'(dut.output_valid_q[o]) == DEPTH);
`endif
      end
    end
  end

  // Input FIFO order: a tagged flit reaches the head only after the tagged flits before it
  // have left. The fifo task proves this of the FIFO alone, and every task but credits
  // assumes it here, because a solver cannot keep track of which FIFO entry holds which flit.
  logic [INPUTS-1:0][SEQ_W-1:0] fifo_pushed_q;
  logic [INPUTS-1:0][SEQ_W-1:0] fifo_popped_q;

  for (genvar i = 0; i < INPUTS; i++) begin : g_fifo_order
    logic [SEQ_W-1:0] push_seq;
    logic [SEQ_W-1:0] head_seq;

    assign push_seq = plane_flit[i].data[SOURCE_W+:SEQ_W];
    assign head_seq = dut.head_flit[i].data[SOURCE_W+:SEQ_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_pushed_q[i] <= '0;
        fifo_popped_q[i] <= '0;
      end else begin
        if (plane_valid[i] && (push_seq != '0)) fifo_pushed_q[i] <= push_seq;
        if (dut.input_pop[i] && (head_seq != '0)) fifo_popped_q[i] <= head_seq;
      end
    end

`ifndef APY_FV_CHECK_CREDITS
    always_comb begin
      if (rst_n && !first_cycle_q && dut.head_valid[i] && (head_seq != '0)) begin
        assume ((head_seq == fifo_popped_q[i] + 1'b1) && (head_seq <= fifo_pushed_q[i]));
      end
    end
`endif
  end

  // Head flit bound: counted in cycles in which its output could take any packet
  logic [INPUTS-1:0][WAIT_W-1:0] wait_q;

  for (genvar i = 0; i < INPUTS; i++) begin : g_wait
    logic waiting;

    assign waiting = dut.head_valid[i] && !dut.input_hold_q[i] && !dut.input_pop[i] &&
        (dut.head_route[i] < ROUTE_W'(OUTPUTS)) &&
        (dut.output_credits[dut.head_route[i]] >= 2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (dut.input_pop[i]) begin
        wait_q[i] <= '0;
      end else if (waiting) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && !first_cycle_q) begin
`ifdef APY_FV_CHECK_BOUND
        assert (wait_q[i] <= WAIT_W'(WAIT_BOUND));
`endif
`ifdef APY_FV_CHECK_CREDITS
        if (plane_valid[i]) assert (dut.fifo_push_ready[i]);
`endif
      end
    end
  end

endmodule
