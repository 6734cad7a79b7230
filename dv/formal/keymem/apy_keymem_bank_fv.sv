// Proof harness of key isolation in one key bank. The network stamps every request with the
// port it came in on, so here any request from the watched initiator carries the watched context.
module apy_keymem_bank_fv (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_send,
    input apy_pkg::flit_hdr_t                      req_hdr,
    input logic                                    rsp_credit,
    input logic                                    release_start,
    input logic               [apy_pkg::CTX_W-1:0] release_ctx,
    input apy_pkg::node_t                          watched_node,
    input logic               [apy_pkg::CTX_W-1:0] watched_ctx,
    input logic               [               7:0] watched_line
);

  import apy_pkg::*;

  localparam int unsigned CREDIT_W = $clog2(BANK_RX_DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(NOC_IN_DEPTH + 1);

  flit_t             req_flit;
  logic              req_valid;
  logic              req_credit;
  flit_t             rsp_flit;
  logic              rsp_valid;
  logic              bank_release_start;
  logic  [CTX_W-1:0] release_ctx_q;
  logic              release_busy;
  logic              reset_busy;
  logic              rsp_credit_return;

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
      .noc_bank_rsp_credit   (rsp_credit_return),
      .key_bank_release_start(bank_release_start),
      .key_bank_release_ctx  (release_ctx_q),
      .bank_key_release_busy (release_busy),
      .bank_key_reset_busy   (reset_busy)
  );

  // The bank starts where its reset sweep has ended, with every line tagged freely, as in the
  // end-to-end harness
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    assume (rst_n);
    if (first_cycle_q) begin
      assume (u_bank.u_rx_fifo.count_q == '0);
      assume (u_bank.u_rx_fifo.write_ptr_q == u_bank.u_rx_fifo.read_ptr_q);
      assume (!u_bank.rx_held_q);
      assume (!u_bank.bank_credit_q);
      assume (!u_bank.tag_write_q);
      assume (!u_bank.low_valid_q);
      assume (!u_bank.reset_sweep_q);
      assume (!u_bank.release_sweep_q);
      assume (u_bank.sweep_index_q == '0);
      assume (!u_bank.sweep_turn_q);
      assume (!u_bank.valid_s1);
      assume (u_bank.u_rsp_fifo.count_q == '0);
      assume (u_bank.u_rsp_fifo.write_ptr_q == u_bank.u_rsp_fifo.read_ptr_q);
      assume (u_bank.u_rsp_credit.credits_q == OUT_W'(NOC_IN_DEPTH));
      assume (!u_bank.out_valid_q);
      assume (!u_bank.second_pending_q);
    end
  end

  // Symbolic choices hold still
  apy_pkg::node_t             watched_node_q;
  logic           [CTX_W-1:0] watched_ctx_q;
  logic           [      7:0] watched_line_q;

  always_ff @(posedge clk) begin
    watched_node_q <= watched_node;
    watched_ctx_q  <= watched_ctx;
    watched_line_q <= watched_line;
  end

  always_comb begin
    assume (watched_ctx != '0);
`ifdef APY_FV_LINE
    assume (watched_line == `APY_FV_LINE);
`endif
    if (!first_cycle_q) begin
      assume ((watched_node == watched_node_q) && (watched_ctx == watched_ctx_q) &&
              (watched_line == watched_line_q));
    end
  end

  // Requests keep the credit rule and send both flits of a line write back to back
  logic      [CREDIT_W-1:0] req_credits_q;
  logic                     second_pending_q;
  flit_hdr_t                second_hdr_q;
  logic      [   OUT_W-1:0] held_q;

  assign req_valid = second_pending_q ||
      (req_send && (req_credits_q >= ((req_hdr.ftype == FLIT_KEY_WR) ? 2 : 1)));

  always_comb begin
    req_flit = '0;
    if (second_pending_q) begin
      req_flit.hdr = second_hdr_q;
      req_flit.hdr.last = 1'b1;
    end else begin
      req_flit.hdr = req_hdr;
      req_flit.hdr.last = (req_hdr.ftype != FLIT_KEY_WR);
    end
    if (req_valid && (req_flit.hdr.src == watched_node)) assume (req_flit.hdr.ctx == watched_ctx);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_credits_q <= CREDIT_W'(BANK_RX_DEPTH);
      second_pending_q <= 1'b0;
      held_q <= '0;
    end else begin
      req_credits_q <= req_credits_q - CREDIT_W'(req_valid) + CREDIT_W'(req_credit);
      second_pending_q <= req_valid && !second_pending_q && (req_hdr.ftype == FLIT_KEY_WR);
      held_q <= held_q + OUT_W'(rsp_valid) - OUT_W'(rsp_credit_return);
    end
  end

  always_ff @(posedge clk) begin
    if (!second_pending_q) second_hdr_q <= req_flit.hdr;
  end

  always_comb begin
    if (first_cycle_q)
      assume ((req_credits_q == CREDIT_W'(BANK_RX_DEPTH)) && !second_pending_q && (held_q == '0));
  end

  assign rsp_credit_return  = rsp_credit && (held_q != '0);

  // Release sweeps, as the key memory starts them
  assign bank_release_start = release_start && !release_busy && !reset_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ctx_q <= '0;
    end else if (bank_release_start) begin
      release_ctx_q <= release_ctx;
    end
  end

  // Owner of the watched line, kept apart from the bank: it follows every tag update the bank
  // decides, and a read of the line paints its data when the owner is not the watched context.
  logic [CTX_W-1:0] owner_q;
  logic             line_foreign;
  logic             painted_q;

  always_ff @(posedge clk) begin
    if (u_bank.tag_write && (u_bank.ram_index == watched_line)) owner_q <= u_bank.tag_value;
  end

  always_comb begin
    if (first_cycle_q) assume (owner_q == u_bank.tags_q[watched_line]);
  end

  assign line_foreign = (owner_q != watched_ctx);

  // The bank's own view of the owner, a pending tag write included, matches. Proven at each
  // step, this also carries the owner into the later steps of the solver.
  always_comb begin
    if (!first_cycle_q) begin
      assert (owner_q == ((u_bank.tag_write_q && (u_bank.tag_index_q == watched_line)) ?
                          u_bank.tag_value_q : u_bank.tags_q[watched_line]));
    end
  end

  always_ff @(posedge clk) begin
    if (u_bank.ram_enable && !u_bank.ram_write) begin
      painted_q <= (u_bank.ram_index == watched_line) && line_foreign;
    end
  end

  // Nothing painted leaves for the watched initiator
  always_comb begin
    if (rsp_valid && (rsp_flit.hdr.dst == watched_node)) assert (rsp_flit.data == '0);
    cover (rsp_valid && (rsp_flit.hdr.dst != watched_node) && (rsp_flit.data != '0));
  end

endmodule
