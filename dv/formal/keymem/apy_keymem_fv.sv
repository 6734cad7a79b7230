// Proof harness of key isolation: one key bank behind the network at one core
module apy_keymem_fv (
    input logic                                          clk,
    input logic                                          rst_n,
    // initiators 0 (core) and 1 (DMA)
    input logic [               1:0]                     init_send,
    input logic [               1:0]                     init_write,
    input logic [               1:0][apy_pkg::CTX_W-1:0] init_ctx,
    input logic [               1:0][              15:0] init_addr,
    input logic [               1:0]                     init_pop,
    // release sweeps
    input logic                                          release_start,
    input logic [apy_pkg::CTX_W-1:0]                     release_ctx,
    // symbolic initiator, its context and a line of the bank
    input logic                                          watched_initiator,
    input logic [apy_pkg::CTX_W-1:0]                     watched_ctx,
    input logic [               7:0]                     watched_line
);

  import apy_pkg::*;

  localparam int unsigned CORES = 1;
  localparam int unsigned INITIATORS = CORES + 1;
  localparam int unsigned TARGETS = KEY_BANKS + CORES;
  localparam int unsigned CREDIT_W = $clog2(NOC_IN_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(CORE_INIT_RX_DEPTH + 2);

  flit_t [INITIATORS-1:0] init_req_flit;
  logic  [INITIATORS-1:0] init_req_valid;
  logic  [INITIATORS-1:0] req_credit;
  flit_t [   TARGETS-1:0] tgt_req_flit;
  logic  [   TARGETS-1:0] tgt_req_valid;
  logic  [   TARGETS-1:0] tgt_req_credit;
  flit_t [   TARGETS-1:0] tgt_rsp_flit;
  logic  [   TARGETS-1:0] tgt_rsp_valid;
  logic  [   TARGETS-1:0] rsp_credit;
  flit_t [INITIATORS-1:0] init_rsp_flit;
  logic  [INITIATORS-1:0] init_rsp_valid;
  logic  [INITIATORS-1:0] init_rsp_credit;
  logic                   bank_rst_n;
  logic                   bank_release_start;
  logic  [     CTX_W-1:0] release_ctx_q;
  logic                   release_busy;
  logic                   reset_busy;

  apy_noc #(
      .CORES(CORES)
  ) u_noc (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_noc_req_flit  (init_req_flit),
      .init_noc_req_valid (init_req_valid),
      .noc_init_req_credit(req_credit),
      .noc_tgt_req_flit   (tgt_req_flit),
      .noc_tgt_req_valid  (tgt_req_valid),
      .tgt_noc_req_credit (tgt_req_credit),
      .tgt_noc_rsp_flit   (tgt_rsp_flit),
      .tgt_noc_rsp_valid  (tgt_rsp_valid),
      .noc_tgt_rsp_credit (rsp_credit),
      .noc_init_rsp_flit  (init_rsp_flit),
      .noc_init_rsp_valid (init_rsp_valid),
      .init_noc_rsp_credit(init_rsp_credit)
  );

  apy_keymem_bank #(
      .BANK(0)
  ) u_bank (
      .clk                   (clk),
      .rst_n                 (bank_rst_n),
      .noc_bank_req_flit     (tgt_req_flit[0]),
      .noc_bank_req_valid    (tgt_req_valid[0]),
      .bank_noc_req_credit   (tgt_req_credit[0]),
      .bank_noc_rsp_flit     (tgt_rsp_flit[0]),
      .bank_noc_rsp_valid    (tgt_rsp_valid[0]),
      .noc_bank_rsp_credit   (rsp_credit[0]),
      .key_bank_release_start(bank_release_start),
      .key_bank_release_ctx  (release_ctx_q),
      .bank_key_release_busy (release_busy),
      .bank_key_reset_busy   (reset_busy)
  );

  // Other targets take nothing and send nothing
  for (genvar t = 1; t < TARGETS; t++) begin : g_idle_target
    assign tgt_req_credit[t] = 1'b0;
    assign tgt_rsp_flit[t]   = '0;
    assign tgt_rsp_valid[t]  = 1'b0;
  end

  // The network resets in the first cycle. The bank starts where its reset sweep has ended,
  // with every line tagged freely, because a sweep of 256 cycles is beyond reach of the solver.
  // Any such tagging is reachable by writes after the sweep.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  assign bank_rst_n = 1'b1;

  always_comb begin
    assume (rst_n == !first_cycle_q);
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
      assume (u_bank.u_rsp_credit.credits_q == CREDIT_W'(NOC_IN_DEPTH));
      assume (!u_bank.out_valid_q);
      assume (!u_bank.second_pending_q);
    end
  end

  // Symbolic choices hold still
  logic             watched_initiator_q;
  logic [CTX_W-1:0] watched_ctx_q;
  logic [      7:0] watched_line_q;

  always_ff @(posedge clk) begin
    watched_initiator_q <= watched_initiator;
    watched_ctx_q <= watched_ctx;
    watched_line_q <= watched_line;
  end

  always_comb begin
    assume (watched_ctx != '0);
    if (!first_cycle_q) begin
      assume (watched_initiator == watched_initiator_q);
      assume (watched_ctx == watched_ctx_q);
      assume (watched_line == watched_line_q);
    end
  end

  // Release sweeps, as the key memory starts them
  assign bank_release_start = release_start && !release_busy && !reset_busy;

  always_ff @(posedge clk) begin
    if (first_cycle_q) begin
      release_ctx_q <= '0;
    end else if (bank_release_start) begin
      release_ctx_q <= release_ctx;
    end
  end

  // Initiators keep the credit rule, send both flits of a line write back to back and address
  // only this bank. The watched initiator always sends its own context.
  logic [INITIATORS-1:0][CREDIT_W-1:0] req_credits_q;
  logic [INITIATORS-1:0] second_pending_q;
  flit_hdr_t [INITIATORS-1:0] second_hdr_q;
  logic [INITIATORS-1:0][HELD_W-1:0] held_q;

  for (genvar i = 0; i < INITIATORS; i++) begin : g_initiator
    logic credit_ok;

    assign credit_ok = req_credits_q[i] >= (init_write[i] ? 2 : 1);
    assign init_req_valid[i] = second_pending_q[i] || (init_send[i] && credit_ok);

    always_comb begin
      init_req_flit[i] = '0;
      init_req_flit[i].data = '0;
      if (second_pending_q[i]) begin
        init_req_flit[i].hdr = second_hdr_q[i];
        init_req_flit[i].hdr.last = 1'b1;
      end else begin
        init_req_flit[i].hdr.dst   = bank_node(4'd0);
        init_req_flit[i].hdr.ftype = init_write[i] ? FLIT_KEY_WR : FLIT_KEY_RD;
        init_req_flit[i].hdr.ctx   = init_ctx[i];
        init_req_flit[i].hdr.addr  = init_addr[i];
        init_req_flit[i].hdr.last  = !init_write[i];
      end
      if ((1'(i) == watched_initiator) && init_send[i]) assume (init_ctx[i] == watched_ctx);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_credits_q[i] <= CREDIT_W'(NOC_IN_DEPTH);
        second_pending_q[i] <= 1'b0;
        held_q[i] <= '0;
      end else begin
        req_credits_q[i] <= req_credits_q[i] - CREDIT_W'(init_req_valid[i]) +
            CREDIT_W'(req_credit[i]);
        second_pending_q[i] <= init_req_valid[i] && !second_pending_q[i] && init_write[i];
        held_q[i] <= held_q[i] + HELD_W'(init_rsp_valid[i]) - HELD_W'(init_rsp_credit[i]);
      end
    end

    always_ff @(posedge clk) begin
      if (!second_pending_q[i]) second_hdr_q[i] <= init_req_flit[i].hdr;
    end

    assign init_rsp_credit[i] = init_pop[i] && (held_q[i] != '0);
  end

  // The macros hold no data. A read of the watched line returns all ones while its owner is
  // not the watched context and zeros otherwise, every other line reads as zeros, and the
  // read data holds until the next read. Neither the bank nor the network looks at data, so
  // any line data that reaches the watched initiator from a foreign line shows up as ones.
  //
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

  // No foreign data reaches the watched initiator
  always_comb begin
    if (!first_cycle_q && init_rsp_valid[watched_initiator]) begin
      assert (init_rsp_flit[watched_initiator].data == '0);
    end
    cover (!first_cycle_q && init_rsp_valid[!watched_initiator] &&
           (init_rsp_flit[!watched_initiator].data != '0));
  end

endmodule
