// Proof harness of key isolation in one key bank. The network stamps every request with the
// port it came in on, so here any request from the watched initiator carries the watched context.
module apy_keymem_bank_fv (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_send,
    input apy_pkg::flit_hdr_t                      req_hdr,
    input logic                                    rsp_pop,
    input logic                                    release_start,
    input logic               [apy_pkg::CTX_W-1:0] release_ctx,
    input apy_pkg::node_t                          watched_node,
    input logic               [apy_pkg::CTX_W-1:0] watched_ctx,
    input logic               [               7:0] watched_line
);

  import apy_pkg::*;

  flit_t             req_flit;
  logic              req_valid;
  logic              req_credit;
  flit_t             rsp_flit;
  logic              rsp_valid;
  logic              rsp_credit;
  logic              bank_release_start;
  logic  [CTX_W-1:0] release_ctx_q;
  logic              release_busy;
  logic              reset_busy;

  apy_keymem_bank #(
      .BANK(0)
  ) u_bank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .noc_bank_req_flit     (req_flit),
      .noc_bank_req_valid    (req_valid),
      .bank_noc_req_credit   (req_credit),
      .bank_noc_rsp_flit     (rsp_flit),
      .bank_noc_rsp_valid    (rsp_valid),
      .noc_bank_rsp_credit   (rsp_credit),
      .key_bank_release_start(bank_release_start),
      .key_bank_release_ctx  (release_ctx_q),
      .bank_key_release_busy (release_busy),
      .bank_key_reset_busy   (reset_busy)
  );

  apy_keymem_fv_setup #(
      .WIDTH($bits({watched_node, watched_ctx, watched_line}))
  ) u_setup (
      .clk               (clk),
      .rst_n             (rst_n),
      .choice            ({watched_node, watched_ctx, watched_line}),
      .watched_ctx       (watched_ctx),
      .release_start     (release_start),
      .release_ctx       (release_ctx),
      .release_busy      (release_busy),
      .reset_busy        (reset_busy),
      .bank_release_start(bank_release_start),
      .bank_release_ctx  (release_ctx_q)
  );

  // Requests
  apy_keymem_fv_requester #(
      .CREDITS(BANK_RX_DEPTH),
      .HELD   (NOC_IN_DEPTH)
  ) u_requester (
      .clk       (clk),
      .rst_n     (rst_n),
      .send      (req_send),
      .hdr       (req_hdr),
      .req_flit  (req_flit),
      .req_valid (req_valid),
      .req_credit(req_credit),
      .rsp_valid (rsp_valid),
      .pop       (rsp_pop),
      .rsp_credit(rsp_credit)
  );

  always_comb begin
    if (req_valid && (req_flit.hdr.src == watched_node)) assume (req_flit.hdr.ctx == watched_ctx);
  end

  // Owner and paint of the watched line
  logic [CTX_W-1:0] owner_q;
  logic             painted_q;

  apy_keymem_fv_owner u_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .watched_line(watched_line),
      .watched_ctx (watched_ctx),
      .tag_write   (u_bank.tag_write),
      .tag_value   (u_bank.tag_value),
      .ram_read    (u_bank.ram_enable && !u_bank.ram_write),
      .ram_index   (u_bank.ram_index),
      .owner_q     (owner_q),
      .painted_q   (painted_q)
  );

  // Invariants that make the property inductive
  apy_keymem_fv_invariants u_invariants (
      .clk             (clk),
      .rst_n           (rst_n),
      .watched_node    (watched_node),
      .watched_ctx     (watched_ctx),
      .watched_line    (watched_line),
      .nodes           ('0),
      .owner_q         (owner_q),
      .painted_q       (painted_q),
      .tags_q          (u_bank.tags_q),
      .tag_write_q     (u_bank.tag_write_q),
      .tag_index_q     (u_bank.tag_index_q),
      .tag_value_q     (u_bank.tag_value_q),
      .rx_count_q      (u_bank.u_rx_fifo.count_q),
      .rx_read_ptr_q   (u_bank.u_rx_fifo.read_ptr_q),
      .rx_write_ptr_q  (u_bank.u_rx_fifo.write_ptr_q),
      .rx_entries_q    (u_bank.u_rx_fifo.entries_q),
      .rx_held_q       (u_bank.rx_held_q),
      .valid_s1        (u_bank.valid_s1),
      .keep_s1         (u_bank.keep_s1),
      .hdr_s1          (u_bank.hdr_s1),
      .rsp_count_q     (u_bank.u_rsp_fifo.count_q),
      .rsp_read_ptr_q  (u_bank.u_rsp_fifo.read_ptr_q),
      .rsp_write_ptr_q (u_bank.u_rsp_fifo.write_ptr_q),
      .rsp_entries_q   (u_bank.u_rsp_fifo.entries_q),
      .out_valid_q     (u_bank.out_valid_q),
      .second_pending_q(u_bank.second_pending_q),
      .out_flit_q      (u_bank.out_flit_q),
      .second_data_q   (u_bank.second_data_q)
  );

  // Nothing painted leaves for the watched initiator
  always_comb begin
    if (rst_n && rsp_valid && (rsp_flit.hdr.dst == watched_node)) assert (rsp_flit.data == '0);
    cover (rsp_valid && (rsp_flit.hdr.dst != watched_node) && (rsp_flit.data != '0));
  end

endmodule
