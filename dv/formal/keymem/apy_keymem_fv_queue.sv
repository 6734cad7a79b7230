// Bookkeeping and packet pairs of one input FIFO of a network plane in the key isolation proof
module apy_keymem_fv_queue #(
    parameter int unsigned ROUTE_W = 2
) (
    input  logic                                  rst_n,
    input  logic               [2:0]              count_q,
    input  logic               [1:0]              read_ptr_q,
    input  logic               [1:0]              write_ptr_q,
    input  logic               [3:0][ROUTE_W-1:0] route_q,
    input  apy_pkg::flit_t     [3:0]              flit_q,
    output logic               [3:0]              held,
    output logic                                  tail_two_start,
    output apy_pkg::flit_hdr_t                    tail_hdr
);

  import apy_pkg::*;

  logic [1:0] tail;

  assign tail = 2'(write_ptr_q - 1'b1);
  assign tail_hdr = flit_q[tail].hdr;
  assign tail_two_start = (count_q != '0) && is_two_flit(tail_hdr.ftype) && !tail_hdr.last;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) held[k] = (2'(k - 32'(read_ptr_q)) < count_q);
  end

  always_comb begin
    if (rst_n) begin
      assert (count_q <= 3'd4);
      assert (write_ptr_q == 2'(read_ptr_q + count_q));

      // The second flit of a packet sits right behind its first, on the same route
      for (int unsigned k = 0; k < 4; k++) begin
        if (held[k] && held[2'(k+1)] && (2'(k + 1) != read_ptr_q) && is_two_flit(
                flit_q[k].hdr.ftype
            ) && !flit_q[k].hdr.last) begin
          assert (flit_q[2'(k+1)].hdr.last && (route_q[2'(k+1)] == route_q[k]));
        end
      end
    end
  end

endmodule
