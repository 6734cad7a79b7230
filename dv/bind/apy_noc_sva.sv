// Checker for one network plane, bound into apy_noc_plane
// Checkers take whole flits and compare only some of their fields
// verilator lint_off UNUSEDSIGNAL
module apy_noc_sva #(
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
    input logic [INPUTS-1:0][$clog2(apy_pkg::NOC_IN_DEPTH+1)-1:0] fifo_count,
    input logic [INPUTS-1:0] fifo_push_ready,
    input apy_pkg::flit_t [INPUTS-1:0] head_flit,
    input logic [INPUTS-1:0][ROUTE_W-1:0] head_route,
    input logic [INPUTS-1:0] head_valid,
    input logic [INPUTS-1:0][apy_pkg::NOC_IN_DEPTH-1:0][OUTPUTS+1:0] queue_info_q,
    input logic [INPUTS-1:0] head_eligible,
    input logic [INPUTS-1:0] head_drop,
    input logic [INPUTS-1:0] input_pop,
    input logic [INPUTS-1:0] input_hold_q,
    input logic [OUTPUTS-1:0][INPUTS-1:0] output_request,
    input logic [OUTPUTS-1:0] output_fire,
    input logic [OUTPUTS-1:0] output_credit_ok,
    input logic [OUTPUTS-1:0][$clog2(
((LOW_DEPTH > HIGH_DEPTH) ? LOW_DEPTH : HIGH_DEPTH)+1
)-1:0] output_credits,
    input logic [OUTPUTS-1:0] output_lock_q,
    input logic [OUTPUTS-1:0][$clog2(INPUTS > 1 ? INPUTS : 2)-1:0] output_lock_index_q
);

  import apy_pkg::*;

  localparam int unsigned WAIT_W = $clog2(INPUTS + 1) + 1;

  function automatic logic same_packet(input flit_t first, input flit_t second);
    return (first.hdr.ftype == second.hdr.ftype) && (first.hdr.addr == second.hdr.addr) &&
        (first.hdr.ctx == second.hdr.ctx) && (first.hdr.src == second.hdr.src) &&
        (first.hdr.dst == second.hdr.dst) && (first.hdr.tag == second.hdr.tag) &&
        (first.hdr.job_id == second.hdr.job_id);
  endfunction

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    logic [WAIT_W-1:0] waits_q;

    // Credits keep every input FIFO from overflowing
    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) sender_plane_valid[i] |-> fifo_push_ready[i]);

    // Senders put the two flits of a packet on back-to-back cycles
    a_sender_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) sender_plane_valid[i] && is_two_flit(
        sender_plane_flit[i].hdr.ftype
    ) && !sender_plane_flit[i].hdr.last |=> sender_plane_valid[i] &&
        sender_plane_flit[i].hdr.last && same_packet(
        $past(sender_plane_flit[i]), sender_plane_flit[i]
    ));

    // The route decoded at entry follows the flit to the head of the FIFO
    a_head_route_decoded :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[i] |-> queue_info_q[i][0] == {
          is_two_flit(head_flit[i].hdr.ftype) && !head_flit[i].hdr.last,
          head_route[i] == ROUTE_W'(OUTPUTS),
          OUTPUTS'(1) << head_route[i]
        });

    // Requests and drops come from registers, and they must equal the head's state
    for (genvar o = 0; o < OUTPUTS; o++) begin : g_request
      a_request_registered :
      assert property (@(posedge clk) disable iff (!rst_n)
          output_request[o][i] == (head_eligible[i] && queue_info_q[i][0][o]));
    end

    a_drop_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_drop[i] == (head_eligible[i] && queue_info_q[i][0][OUTPUTS]));

    a_route_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[i] && !input_hold_q[i] |-> head_route[i] < ROUTE_W'(OUTPUTS));

    // Unloaded latency, two cycles from the input wires to the output register. The flit is
    // tracked in flops because local variables in properties are not handled alike by every tool.
    logic                entered_q;
    logic                granted_q;
    logic  [ROUTE_W-1:0] entered_route_q;
    flit_t               entered_flit_q;
    logic  [ROUTE_W-1:0] granted_route_q;
    flit_t               granted_flit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entered_q <= 1'b0;
        granted_q <= 1'b0;
      end else begin
        entered_q <= sender_plane_valid[i] && (fifo_count[i] == '0) && !input_hold_q[i] &&
            (sender_plane_route[i] < ROUTE_W'(OUTPUTS));
        granted_q <= entered_q && !output_lock_q[entered_route_q] &&
            ((output_request[entered_route_q] & ~(INPUTS'(1) << i)) == '0) &&
            output_credit_ok[entered_route_q];
      end
    end

    always_ff @(posedge clk) begin
      entered_route_q <= sender_plane_route[i];
      entered_flit_q  <= sender_plane_flit[i];
      granted_route_q <= entered_route_q;
      granted_flit_q  <= entered_flit_q;
    end

    a_unloaded_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        granted_q |-> plane_receiver_valid[granted_route_q] &&
            (plane_receiver_flit[granted_route_q] == granted_flit_q));

    // Round-robin bound: while a head waits, every other input starts at most one packet at
    // its output, so it waits at most 2 * (INPUTS - 1) cycles in which the output has credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waits_q <= '0;
      end else if (input_pop[i] || !head_eligible[i] || (head_route[i] >= ROUTE_W'(OUTPUTS))) begin
        waits_q <= '0;
      end else if (output_fire[head_route[i]] && !output_lock_q[head_route[i]]) begin
        waits_q <= waits_q + 1'b1;
      end
    end

    a_round_robin_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waits_q <= WAIT_W'(INPUTS - 1));
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    localparam int unsigned DEPTH = (o < LOW_OUTPUTS) ? LOW_DEPTH : HIGH_DEPTH;

    a_credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(output_credits[o]) <= DEPTH);

    a_lock_has_flit :
    assert property (@(posedge clk) disable iff (!rst_n)
        output_lock_q[o] |-> head_valid[output_lock_index_q[o]] &&
            head_flit[output_lock_index_q[o]].hdr.last);

    // Two-flit packets leave back to back with one address and context
    a_output_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) plane_receiver_valid[o] && is_two_flit(
        plane_receiver_flit[o].hdr.ftype
    ) && !plane_receiver_flit[o].hdr.last |=> plane_receiver_valid[o] &&
        plane_receiver_flit[o].hdr.last && same_packet(
        $past(plane_receiver_flit[o]), plane_receiver_flit[o]
    ));

    a_output_last_follows_first :
    assert property (@(posedge clk) disable iff (!rst_n) plane_receiver_valid[o] && is_two_flit(
        plane_receiver_flit[o].hdr.ftype
    ) && plane_receiver_flit[o].hdr.last |-> $past(
        plane_receiver_valid[o] && !plane_receiver_flit[o].hdr.last
    ));

    a_output_single_last :
    assert property (@(posedge clk) disable iff (!rst_n) plane_receiver_valid[o] && !is_two_flit(
        plane_receiver_flit[o].hdr.ftype
    ) |-> plane_receiver_flit[o].hdr.last);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind apy_noc_plane apy_noc_sva #(
    .INPUTS     (INPUTS),
    .OUTPUTS    (OUTPUTS),
    .LOW_OUTPUTS(LOW_OUTPUTS),
    .LOW_DEPTH  (LOW_DEPTH),
    .HIGH_DEPTH (HIGH_DEPTH),
    .ROUTE_W    (ROUTE_W)
) u_noc_sva (.*);
