// Bookkeeping and packet pairs of one input FIFO of a network plane in the key isolation proof
module apy_keymem_fv_queue #(
    parameter int unsigned ROUTE_W = 2,
    parameter int unsigned OUTPUTS = 2
) (
    input  logic                                        rst_n,
    input  logic               [      2:0]              count_q,
    input  logic               [      1:0]              read_ptr_q,
    input  logic               [      1:0]              write_ptr_q,
    input  logic               [      3:0][ROUTE_W-1:0] route_q,
    input  apy_pkg::flit_t     [      3:0]              flit_q,
    // decoded route of each queued flit in queue order, {two_start, drop, output_hit}
    input  logic               [      3:0][OUTPUTS+1:0] info_q,
    input  logic               [OUTPUTS:0]              ready_q,
    input  logic               [OUTPUTS:0]              waiting_q,
    input  logic                                        hold_q,
    output logic               [      3:0]              held,
    output logic                                        tail_two_start,
    output apy_pkg::flit_hdr_t                          tail_hdr
);

  import apy_pkg::*;

  logic [        1:0] tail;
  logic [OUTPUTS+1:0] head_info;
  logic               head_ready;
  logic               head_waiting;

  assign tail = 2'(write_ptr_q - 1'b1);
  assign tail_hdr = flit_q[tail].hdr;
  assign tail_two_start = (count_q != '0) && two_start(tail_hdr);
  assign head_info = info_q[0];

  // Head requests without help from the input wires, or waits for its second flit there
  assign head_ready = (count_q != '0) && !hold_q && (!head_info[OUTPUTS+1] || (count_q >= 3'd2));
  assign head_waiting = (count_q == 3'd1) && !hold_q && head_info[OUTPUTS+1];

  function automatic logic two_start(input flit_hdr_t hdr);
    return is_two_flit(hdr.ftype) && !hdr.last;
  endfunction

  function automatic logic [OUTPUTS+1:0] decode(input flit_hdr_t hdr,
                                                input logic [ROUTE_W-1:0] route);
    logic [OUTPUTS-1:0] hit;
    for (int unsigned o = 0; o < OUTPUTS; o++) hit[o] = (route == ROUTE_W'(o));
    return {two_start(hdr), route == ROUTE_W'(OUTPUTS), hit};
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) held[k] = (2'(k - 32'(read_ptr_q)) < count_q);
  end

  always_comb begin
    if (rst_n) begin
      assert (count_q <= 3'd4);
      assert (write_ptr_q == 2'(read_ptr_q + count_q));

      // The second flit of a packet sits right behind its first, on the same route
      for (int unsigned k = 0; k < 4; k++) begin
        if (held[k] && held[2'(k+1)] && (2'(k + 1) != read_ptr_q) && two_start(flit_q[k].hdr)) begin
          assert (flit_q[2'(k+1)].hdr.last && (route_q[2'(k+1)] == route_q[k]));
        end
      end

      // The decoded routes follow the queue, and the registered requests follow its head
      for (int unsigned k = 0; k < 4; k++) begin
        if (32'(count_q) > k) begin
          assert (info_q[k] == decode(flit_q[2'(read_ptr_q+k)].hdr, route_q[2'(read_ptr_q+k)]));
        end
      end
      assert (ready_q == (head_info[OUTPUTS:0] & {(OUTPUTS + 1) {head_ready}}));
      assert (waiting_q == (head_info[OUTPUTS:0] & {(OUTPUTS + 1) {head_waiting}}));
    end
  end

endmodule
