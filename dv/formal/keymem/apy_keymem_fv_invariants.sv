// Invariants of one key bank that carry key isolation through induction, for the watched line,
// context and node
module apy_keymem_fv_invariants #(
    // requests come only from the nodes given, as the network stamps them
    parameter bit STAMPED = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input apy_pkg::node_t watched_node,
    input logic [apy_pkg::CTX_W-1:0] watched_ctx,
    input logic [7:0] watched_line,
    input apy_pkg::node_t [1:0] nodes,
    input logic [apy_pkg::CTX_W-1:0] owner_q,
    input logic painted_q,
    // tags
    input logic [255:0][apy_pkg::CTX_W-1:0] tags_q,
    input logic tag_write_q,
    input logic [7:0] tag_index_q,
    input logic [apy_pkg::CTX_W-1:0] tag_value_q,
    // receive FIFO
    input logic [2:0] rx_count_q,
    input logic [1:0] rx_read_ptr_q,
    input logic [1:0] rx_write_ptr_q,
    input logic [$bits(apy_pkg::flit_t)-1:0] rx_entries_q[4],
    input logic rx_held_q,
    // mask stage
    input logic valid_s1,
    input logic keep_s1,
    input apy_pkg::flit_hdr_t hdr_s1,
    // response queue
    input logic [1:0] rsp_count_q,
    input logic rsp_read_ptr_q,
    input logic rsp_write_ptr_q,
    input logic [$bits(apy_pkg::flit_hdr_t)+apy_pkg::LINE_W-1:0] rsp_entries_q[2],
    // output register
    input logic out_valid_q,
    input logic second_pending_q,
    input apy_pkg::flit_t out_flit_q,
    input logic [255:0] second_data_q
);

  import apy_pkg::*;

  function automatic logic response_ok(input flit_hdr_t hdr);
    return ((hdr.ftype == FLIT_KEY_RD_DATA) && !hdr.last) ||
        ((hdr.ftype == FLIT_KEY_WR_ACK) && hdr.last);
  endfunction

  function automatic logic known(input node_t node);
    return (node == nodes[0]) || (node == nodes[1]);
  endfunction

  flit_hdr_t [3:0]             rx_hdr_q;
  flit_hdr_t [1:0]             rsp_hdr_q;
  logic      [1:0][LINE_W-1:0] rsp_data_q;
  logic      [3:0]             rx_held;
  logic      [1:0]             rsp_held;

  // Headers and data of the FIFO entries
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      flit_t flit;
      flit = flit_t'(rx_entries_q[k]);
      rx_hdr_q[k] = flit.hdr;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      {rsp_hdr_q[k], rsp_data_q[k]} = rsp_entries_q[k];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) rx_held[k] = (2'(k - 32'(rx_read_ptr_q)) < rx_count_q);
    for (int unsigned k = 0; k < 2; k++) begin
      rsp_held[k] = (rsp_count_q == 2'd2) || ((rsp_count_q == 2'd1) && (rsp_read_ptr_q == 1'(k)));
    end
  end

  always_comb begin
    if (rst_n) begin
      // The bank's view of the owner, a pending tag write included
      assert (owner_q == ((tag_write_q && (tag_index_q == watched_line)) ?
                          tag_value_q : tags_q[watched_line]));

      // FIFO bookkeeping
      assert (rx_count_q <= 3'd4);
      assert (rx_write_ptr_q == 2'(rx_read_ptr_q + rx_count_q));
      assert (rx_held_q == (rx_count_q != '0));
      assert (rsp_count_q <= 2'd2);
      assert (rsp_write_ptr_q == 1'(rsp_read_ptr_q + rsp_count_q));

      // A response is one flit or the first of two until it leaves
      if (valid_s1) assert (response_ok(hdr_s1));
      if (valid_s1 && keep_s1) assert (hdr_s1.ftype == FLIT_KEY_RD_DATA);
      for (int unsigned k = 0; k < 2; k++) begin
        if (rsp_held[k]) assert (response_ok(rsp_hdr_q[k]));
      end

      // Stamped nodes
      if (STAMPED) begin
        for (int unsigned k = 0; k < 4; k++) begin
          if (rx_held[k]) assert (known(rx_hdr_q[k].src));
        end
        if (valid_s1) assert (known(hdr_s1.dst));
        for (int unsigned k = 0; k < 2; k++) begin
          if (rsp_held[k]) assert (known(rsp_hdr_q[k].dst));
        end
        if (out_valid_q || second_pending_q) assert (known(out_flit_q.hdr.dst));
      end

      // Requests of the watched node carry its context, and so do its responses
      for (int unsigned k = 0; k < 4; k++) begin
        if (rx_held[k] && (rx_hdr_q[k].src == watched_node)) begin
          assert (rx_hdr_q[k].ctx == watched_ctx);
        end
      end
      if (valid_s1 && (hdr_s1.dst == watched_node)) assert (hdr_s1.ctx == watched_ctx);
      for (int unsigned k = 0; k < 2; k++) begin
        if (rsp_held[k] && (rsp_hdr_q[k].dst == watched_node)) begin
          assert (rsp_hdr_q[k].ctx == watched_ctx);
        end
      end
      if ((out_valid_q || second_pending_q) && (out_flit_q.hdr.dst == watched_node)) begin
        assert (out_flit_q.hdr.ctx == watched_ctx);
      end

      // Nothing painted travels with the watched context
      if (valid_s1 && keep_s1 && (hdr_s1.ctx == watched_ctx)) assert (!painted_q);
      for (int unsigned k = 0; k < 2; k++) begin
        if (rsp_held[k] && (rsp_hdr_q[k].ctx == watched_ctx)) assert (rsp_data_q[k] == '0);
      end
      if (out_valid_q && (out_flit_q.hdr.ctx == watched_ctx)) assert (out_flit_q.data == '0);
      if (second_pending_q && (out_flit_q.hdr.ctx == watched_ctx)) assert (second_data_q == '0);
    end
  end

endmodule
