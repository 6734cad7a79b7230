// One network plane. Each input queues flits in a FIFO that its sender tracks with credits, and
// each output picks one input a cycle round-robin and holds a credit counter for its receiver.
// An output stays locked for the second flit of a two-flit packet, which we start only when both
// flits are at the input. An unloaded flit reaches the output register two cycles after it enters,
// and a waiting head flit lets every other input start at most one packet first. It therefore
// waits at most 2 * (INPUTS - 1) cycles in which its output holds at least two credits (16 on the
// request plane and 46 on the response plane at eight cores); cycles with fewer credits do not count.
module apy_noc_plane #(
    parameter int unsigned INPUTS = 9,
    parameter int unsigned OUTPUTS = 24,
    parameter int unsigned LOW_OUTPUTS = 16,
    parameter int unsigned LOW_DEPTH = 4,
    parameter int unsigned HIGH_DEPTH = 32,
    parameter int unsigned ROUTE_W = $clog2(OUTPUTS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // senders, route OUTPUTS drops the flit
    input  apy_pkg::flit_t [ INPUTS-1:0]              sender_plane_flit,
    input  logic           [ INPUTS-1:0][ROUTE_W-1:0] sender_plane_route,
    input  logic           [ INPUTS-1:0]              sender_plane_valid,
    output logic           [ INPUTS-1:0]              plane_sender_credit,
    // receivers
    output apy_pkg::flit_t [OUTPUTS-1:0]              plane_receiver_flit,
    output logic           [OUTPUTS-1:0]              plane_receiver_valid,
    input  logic           [OUTPUTS-1:0]              receiver_plane_credit
);

  import apy_pkg::*;

  localparam int unsigned FLIT_W = $bits(flit_t);
  localparam int unsigned INDEX_W = $clog2(INPUTS > 1 ? INPUTS : 2);
  localparam int unsigned FIFO_COUNT_W = $clog2(NOC_IN_DEPTH + 1);
  localparam int unsigned MAX_DEPTH = (LOW_DEPTH > HIGH_DEPTH) ? LOW_DEPTH : HIGH_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(MAX_DEPTH + 1);

  // Route of a queued flit, decoded as it enters
  typedef struct packed {
    logic               two_start;
    logic               drop;
    logic [OUTPUTS-1:0] output_hit;
  } route_info_t;

  // Input side
  logic        [ INPUTS-1:0][FIFO_COUNT_W-1:0] fifo_count;
  logic        [ INPUTS-1:0]                   fifo_push_ready;
  // Read by the bound checker only. The arbiters take the route from queue_info_q and
  // eligibility from the registered requests.
  // verilator lint_off UNUSEDSIGNAL
  logic        [ INPUTS-1:0][     ROUTE_W-1:0] head_route;
  logic        [ INPUTS-1:0]                   head_complete;
  logic        [ INPUTS-1:0]                   head_eligible;
  logic        [OUTPUTS-1:0][    CREDIT_W-1:0] output_credits;
  // verilator lint_on UNUSEDSIGNAL
  route_info_t [ INPUTS-1:0]                   push_info;
  route_info_t [ INPUTS-1:0][NOC_IN_DEPTH-1:0] queue_info_q;
  route_info_t [ INPUTS-1:0][NOC_IN_DEPTH-1:0] queue_info_next;
  logic        [ INPUTS-1:0][FIFO_COUNT_W-1:0] count_next;
  logic        [ INPUTS-1:0]                   hold_next;
  logic        [ INPUTS-1:0][     OUTPUTS:0]   ready_q;
  logic        [ INPUTS-1:0][     OUTPUTS:0]   waiting_q;
  logic        [ INPUTS-1:0]                   push_fire;
  logic        [ INPUTS-1:0]                   pop_fire;
  flit_t       [ INPUTS-1:0]                   head_flit;
  logic        [ INPUTS-1:0]                   head_valid;
  logic        [ INPUTS-1:0]                   head_two_start;
  logic        [ INPUTS-1:0]                   head_drop;
  logic        [ INPUTS-1:0]                   input_pop;
  logic        [ INPUTS-1:0]                   input_hold_q;
  logic        [ INPUTS-1:0]                   input_credit_q;

  // Output side
  logic  [OUTPUTS-1:0][      INPUTS-1:0] output_request;
  logic  [OUTPUTS-1:0][      INPUTS-1:0] output_grant;
  logic  [OUTPUTS-1:0][     INDEX_W-1:0] output_grant_index;
  logic  [OUTPUTS-1:0][      INPUTS-1:0] output_select;
  logic  [OUTPUTS-1:0][      INPUTS-1:0] output_take;
  logic  [OUTPUTS-1:0]                   output_fire;
  logic  [OUTPUTS-1:0]                   output_start_two;
  logic  [OUTPUTS-1:0]                   output_credit_ok;
  logic  [OUTPUTS-1:0]                   output_lock_q;
  logic  [OUTPUTS-1:0][     INDEX_W-1:0] output_lock_index_q;
  flit_t [OUTPUTS-1:0]                   output_flit_q;
  logic  [OUTPUTS-1:0]                   output_valid_q;

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    logic [ROUTE_W+FLIT_W-1:0] pop_data;

    apy_fifo #(
        .WIDTH(ROUTE_W + FLIT_W),
        .DEPTH(NOC_IN_DEPTH)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(sender_plane_valid[i]),
        .push_ready(fifo_push_ready[i]),
        .push_data ({sender_plane_route[i], sender_plane_flit[i]}),
        .pop_valid (head_valid[i]),
        .pop_ready (input_pop[i]),
        .pop_data  (pop_data),
        .count     (fifo_count[i])
    );

    assign head_route[i] = pop_data[FLIT_W+:ROUTE_W];
    assign head_flit[i] = pop_data[FLIT_W-1:0];

    // Route decode
    always_comb begin
      push_info[i].two_start = is_two_flit(sender_plane_flit[i].hdr.ftype) &&
          !sender_plane_flit[i].hdr.last;
      push_info[i].drop = (sender_plane_route[i] == ROUTE_W'(OUTPUTS));
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        push_info[i].output_hit[o] = (sender_plane_route[i] == ROUTE_W'(o));
      end
    end

    // The decoded routes shadow the FIFO in queue order, so the head's sits in entry 0 and
    // the arbiters read it from a register rather than through the FIFO's read mux.
    assign push_fire[i] = sender_plane_valid[i] && fifo_push_ready[i];
    assign pop_fire[i]  = input_pop[i] && head_valid[i];

    for (genvar k = 0; k < NOC_IN_DEPTH; k++) begin : g_queue
      route_info_t behind;

      if (k + 1 < NOC_IN_DEPTH) begin : g_behind
        assign behind = queue_info_q[i][k+1];
      end else begin : g_last
        assign behind = push_info[i];
      end

      always_comb begin
        queue_info_next[i][k] = queue_info_q[i][k];
        if (pop_fire[i]) begin
          if (32'(fifo_count[i]) > k + 1) begin
            queue_info_next[i][k] = behind;
          end else if (push_fire[i] && (32'(fifo_count[i]) == k + 1)) begin
            queue_info_next[i][k] = push_info[i];
          end
        end else if (push_fire[i] && (32'(fifo_count[i]) == k)) begin
          queue_info_next[i][k] = push_info[i];
        end
      end

      always_ff @(posedge clk) begin
        queue_info_q[i][k] <= queue_info_next[i][k];
      end
    end

    // Two-flit packets wait for their second flit, which may still be on the input wires
    assign head_two_start[i] = queue_info_q[i][0].two_start;
    assign head_complete[i] = !head_two_start[i] || (fifo_count[i] >= FIFO_COUNT_W'(2)) ||
        ((fifo_count[i] == FIFO_COUNT_W'(1)) && sender_plane_valid[i]);
    assign head_eligible[i] = head_valid[i] && head_complete[i] && !input_hold_q[i];

    // Requests of the next cycle, per output and for the drop (bit OUTPUTS). A head counts
    // as ready when it is complete without help from the input wires, and as waiting when
    // it is a first flit whose second flit must arrive in that cycle. Only the sender's
    // valid is then left between these registers and the arbiters.
    assign count_next[i] = fifo_count[i] + FIFO_COUNT_W'(push_fire[i]) -
        FIFO_COUNT_W'(pop_fire[i]);
    assign hold_next[i] = input_pop[i] ? (head_two_start[i] && !head_drop[i]) : input_hold_q[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[i]   <= '0;
        waiting_q[i] <= '0;
      end else begin
        ready_q[i] <= {queue_info_next[i][0].drop, queue_info_next[i][0].output_hit} &
            {(OUTPUTS + 1) {(count_next[i] != '0) && !hold_next[i] &&
            (!queue_info_next[i][0].two_start || (count_next[i] >= FIFO_COUNT_W'(2)))}};
        waiting_q[i] <= {queue_info_next[i][0].drop, queue_info_next[i][0].output_hit} &
            {(OUTPUTS + 1) {(count_next[i] == FIFO_COUNT_W'(1)) && !hold_next[i] &&
            queue_info_next[i][0].two_start}};
      end
    end

    assign head_drop[i] = ready_q[i][OUTPUTS] || (waiting_q[i][OUTPUTS] && sender_plane_valid[i]);

    always_comb begin
      input_pop[i] = head_drop[i];
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        if (output_take[o][i]) input_pop[i] = 1'b1;
      end
    end

    // Second flit belongs to the locked output
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        input_hold_q[i] <= 1'b0;
      end else if (input_pop[i]) begin
        input_hold_q[i] <= head_two_start[i] && !head_drop[i];
      end
    end

    // Credit return
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        input_credit_q[i] <= 1'b0;
      end else begin
        input_credit_q[i] <= input_pop[i];
      end
    end
  end

  assign plane_sender_credit = input_credit_q;

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    localparam int unsigned DEPTH = (o < LOW_OUTPUTS) ? LOW_DEPTH : HIGH_DEPTH;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic                credit_available;
    logic  [COUNT_W-1:0] credits;
    flit_t               selected_flit;

    for (genvar i = 0; i < INPUTS; i++) begin : g_request
      assign output_request[o][i] = ready_q[i][o] || (waiting_q[i][o] && sender_plane_valid[i]);

      // Input i moves a flit here this cycle. This is output_fire with input i selected, formed
      // from the grant and the credit test of input i, so that the pop need not wait for the
      // output's own fire decision.
      assign output_take[o][i] = output_lock_q[o] ? (output_lock_index_q[o] == INDEX_W'(i)) :
          (output_grant[o][i] && (head_two_start[i] ? (credits >= COUNT_W'(2)) : credit_available));
    end

    apy_rr_arb #(
        .N(INPUTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (output_request[o]),
        .advance    (output_fire[o] && !output_lock_q[o]),
        .grant      (output_grant[o]),
        .grant_index(output_grant_index[o])
    );

    apy_credit_tx #(
        .DEPTH(DEPTH)
    ) u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .consume      (output_fire[o]),
        .credit_return(receiver_plane_credit[o]),
        .available    (credit_available),
        .credits      (credits)
    );

    assign output_credits[o] = CREDIT_W'(credits);

    // A new packet needs credit for all of its flits, a locked output already holds it
    assign output_start_two[o] = |(output_grant[o] & head_two_start);
    assign output_credit_ok[o] = output_start_two[o] ? (credits >= COUNT_W'(2)) : credit_available;
    assign output_select[o] = output_lock_q[o] ?
        (INPUTS'(1) << output_lock_index_q[o]) : output_grant[o];
    assign output_fire[o] = output_lock_q[o] || ((output_request[o] != '0) && output_credit_ok[o]);

    always_comb begin
      selected_flit = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        selected_flit = selected_flit | (head_flit[i] & {FLIT_W{output_select[o][i]}});
      end
    end

    // Packet lock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        output_lock_q[o] <= 1'b0;
        output_lock_index_q[o] <= '0;
      end else if (output_fire[o]) begin
        output_lock_q[o] <= !output_lock_q[o] && output_start_two[o];
        if (!output_lock_q[o]) output_lock_index_q[o] <= output_grant_index[o];
      end
    end

    // Output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        output_valid_q[o] <= 1'b0;
      end else begin
        output_valid_q[o] <= output_fire[o];
      end
    end

    always_ff @(posedge clk) begin
      if (output_fire[o]) output_flit_q[o] <= selected_flit;
    end
  end

  assign plane_receiver_flit  = output_flit_q;
  assign plane_receiver_valid = output_valid_q;

endmodule
