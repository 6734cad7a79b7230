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

  apy_keymem_fv_setup #(
      .WIDTH($bits({watched_initiator, watched_ctx, watched_line}))
  ) u_setup (
      .clk               (clk),
      .rst_n             (rst_n),
      .choice            ({watched_initiator, watched_ctx, watched_line}),
      .watched_ctx       (watched_ctx),
      .release_start     (release_start),
      .release_ctx       (release_ctx),
      .release_busy      (release_busy),
      .reset_busy        (reset_busy),
      .bank_release_start(bank_release_start),
      .bank_release_ctx  (release_ctx_q)
  );

  // The cover starts the bank where its reset sweep has ended, with every line free, because
  // a sweep of 256 cycles is beyond reach of the solver there. The proofs reset it.
`ifdef APY_FV_AFTER_SWEEP
  assign bank_rst_n = 1'b1;

  always_comb begin
    if (u_setup.first_cycle_q) begin
      assume (u_bank.tags_q == '0);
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
      assume (u_bank.u_rsp_credit.credits_q == NOC_IN_DEPTH);
      assume (!u_bank.out_valid_q);
      assume (!u_bank.second_pending_q);
    end
  end
`else
  assign bank_rst_n = rst_n;
`endif

  // Initiators address only this bank, and the watched one always sends its own context
  for (genvar i = 0; i < INITIATORS; i++) begin : g_initiator
    flit_hdr_t hdr;

    always_comb begin
      hdr       = '0;
      hdr.dst   = bank_node(4'd0);
      hdr.ftype = init_write[i] ? FLIT_KEY_WR : FLIT_KEY_RD;
      hdr.ctx   = init_ctx[i];
      hdr.addr  = init_addr[i];
      if ((1'(i) == watched_initiator) && init_send[i]) assume (init_ctx[i] == watched_ctx);
    end

    apy_keymem_fv_requester #(
        .CREDITS(NOC_IN_DEPTH),
        .HELD   (CORE_INIT_RX_DEPTH)
    ) u_requester (
        .clk       (clk),
        .rst_n     (rst_n),
        .send      (init_send[i]),
        .hdr       (hdr),
        .req_flit  (init_req_flit[i]),
        .req_valid (init_req_valid[i]),
        .req_credit(req_credit[i]),
        .rsp_valid (init_rsp_valid[i]),
        .pop       (init_pop[i]),
        .rsp_credit(init_rsp_credit[i])
    );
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

  // Invariants of the bank
  node_t watched_node;

  assign watched_node = watched_initiator ? dma_node() : core_node(4'd0);

  apy_keymem_fv_invariants #(
      .STAMPED(1'b1)
  ) u_invariants (
      .clk             (clk),
      .rst_n           (rst_n),
      .watched_node    (watched_node),
      .watched_ctx     (watched_ctx),
      .watched_line    (watched_line),
      .nodes           ({dma_node(), core_node(4'd0)}),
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

  // Invariants of the network. Each plane's input FIFOs keep their count and pointers
  // consistent and packet pairs together, a locked output has the second flit at the head of
  // its input, and senders, FIFOs and returning credits add up to the FIFO depth.
  localparam int unsigned REQ_ROUTE_W = $clog2(TARGETS + 1);
  localparam int unsigned RSP_ROUTE_W = $clog2(INITIATORS + 1);
  localparam int unsigned FLIT_W = $bits(flit_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(NOC_IN_DEPTH + 1);

  for (genvar i = 0; i < INITIATORS; i++) begin : g_request_input
    logic      [3:0][REQ_ROUTE_W-1:0] route;
    flit_t     [3:0]                  flit;
    logic      [3:0]                  held;
    logic                             tail_two_start;
    flit_hdr_t                        tail_hdr;

    always_comb begin
      for (int unsigned k = 0; k < 4; k++) begin
        {route[k], flit[k]} = u_noc.u_request_plane.g_input[i].u_fifo.entries_q[k];
      end
    end

    apy_keymem_fv_queue #(
        .ROUTE_W(REQ_ROUTE_W),
        .OUTPUTS(TARGETS)
    ) u_queue (
        .rst_n         (rst_n),
        .count_q       (u_noc.u_request_plane.g_input[i].u_fifo.count_q),
        .read_ptr_q    (u_noc.u_request_plane.g_input[i].u_fifo.read_ptr_q),
        .write_ptr_q   (u_noc.u_request_plane.g_input[i].u_fifo.write_ptr_q),
        .route_q       (route),
        .flit_q        (flit),
        .info_q        (u_noc.u_request_plane.queue_info_q[i]),
        .ready_q       (u_noc.u_request_plane.ready_q[i]),
        .waiting_q     (u_noc.u_request_plane.waiting_q[i]),
        .hold_q        (u_noc.u_request_plane.input_hold_q[i]),
        .held          (held),
        .tail_two_start(tail_two_start),
        .tail_hdr      (tail_hdr)
    );

    always_comb begin
      if (rst_n) begin
        assert (32'(g_initiator[i].u_requester.credits_q) +
                32'(u_noc.u_request_plane.g_input[i].u_fifo.count_q) +
                32'(u_noc.u_request_plane.input_credit_q[i]) == NOC_IN_DEPTH);
        assert (tail_two_start == g_initiator[i].u_requester.second_pending_q);
        if (g_initiator[i].u_requester.second_pending_q) begin
          assert (g_initiator[i].u_requester.credits_q != '0);
          assert (g_initiator[i].u_requester.second_hdr_q.dst == tail_hdr.dst);
        end
        for (int unsigned k = 0; k < 4; k++) begin
          if (held[k]) assert (flit[k].hdr.src == ((i == CORES) ? dma_node() : core_node(4'(i))));
          if (held[k] && (flit[k].hdr.src == watched_node)) assert (flit[k].hdr.ctx == watched_ctx);
        end
      end
    end
  end

  for (genvar t = 0; t < TARGETS; t++) begin : g_response_input
    logic      [3:0][RSP_ROUTE_W-1:0] route;
    flit_t     [3:0]                  flit;
    logic      [3:0]                  held;
    logic                             tail_two_start;
    flit_hdr_t                        tail_hdr;

    always_comb begin
      for (int unsigned k = 0; k < 4; k++) begin
        {route[k], flit[k]} = u_noc.u_response_plane.g_input[t].u_fifo.entries_q[k];
      end
    end

    apy_keymem_fv_queue #(
        .ROUTE_W(RSP_ROUTE_W),
        .OUTPUTS(INITIATORS)
    ) u_queue (
        .rst_n         (rst_n),
        .count_q       (u_noc.u_response_plane.g_input[t].u_fifo.count_q),
        .read_ptr_q    (u_noc.u_response_plane.g_input[t].u_fifo.read_ptr_q),
        .write_ptr_q   (u_noc.u_response_plane.g_input[t].u_fifo.write_ptr_q),
        .route_q       (route),
        .flit_q        (flit),
        .info_q        (u_noc.u_response_plane.queue_info_q[t]),
        .ready_q       (u_noc.u_response_plane.ready_q[t]),
        .waiting_q     (u_noc.u_response_plane.waiting_q[t]),
        .hold_q        (u_noc.u_response_plane.input_hold_q[t]),
        .held          (held),
        .tail_two_start(tail_two_start),
        .tail_hdr      (tail_hdr)
    );

    always_comb begin
      if (rst_n) begin
        for (int unsigned k = 0; k < 4; k++) begin
          if (held[k] && (route[k] == RSP_ROUTE_W'(watched_initiator))) assert (flit[k].data == '0);
        end
        if (t == 0) begin
          assert (32'(u_bank.u_rsp_credit.credits_q) + 32'(u_bank.out_valid_q) +
                  32'(u_noc.u_response_plane.g_input[t].u_fifo.count_q) +
                  32'(u_noc.u_response_plane.input_credit_q[t]) == NOC_IN_DEPTH);
          assert (u_bank.second_pending_q == (u_bank.out_valid_q && !u_bank.out_flit_q.hdr.last &&
                                              (u_bank.out_flit_q.hdr.ftype == FLIT_KEY_RD_DATA)));
          if (u_bank.second_pending_q) assert (u_bank.u_rsp_credit.credits_q != '0);
          assert (tail_two_start == (u_bank.out_valid_q &&
                  (u_bank.out_flit_q.hdr.ftype == FLIT_KEY_RD_DATA) && u_bank.out_flit_q.hdr.last));
          if (tail_two_start) assert (tail_hdr.dst == u_bank.out_flit_q.hdr.dst);
        end else begin
          assert (u_noc.u_response_plane.g_input[t].u_fifo.count_q == '0);
        end
      end
    end
  end

  // A locked output takes the second flit of its packet from the head of the locked input
  for (genvar o = 0; o < TARGETS; o++) begin : g_request_lock
    always_comb begin
      if (rst_n && u_noc.u_request_plane.output_lock_q[o]) begin
        assert (u_noc.u_request_plane.output_lock_index_q[o] < INITIATORS);
        assert (u_noc.u_request_plane.head_valid[u_noc.u_request_plane.output_lock_index_q[o]]);
        assert (u_noc.u_request_plane.head_route[u_noc.u_request_plane.output_lock_index_q[o]] ==
                REQ_ROUTE_W'(o));
      end
    end
  end

  for (genvar o = 0; o < INITIATORS; o++) begin : g_response_lock
    always_comb begin
      if (rst_n && u_noc.u_response_plane.output_lock_q[o]) begin
        assert (u_noc.u_response_plane.output_lock_index_q[o] < TARGETS);
        assert (u_noc.u_response_plane.head_valid[u_noc.u_response_plane.output_lock_index_q[o]]);
        assert (u_noc.u_response_plane.head_route[u_noc.u_response_plane.output_lock_index_q[o]] ==
                RSP_ROUTE_W'(o));
      end
    end
  end

  // Requests of the watched initiator reach the bank with its context
  always_comb begin
    if (rst_n && u_noc.u_request_plane.output_valid_q[0]) begin
      assert ((u_noc.u_request_plane.output_flit_q[0].hdr.src == dma_node()) ||
              (u_noc.u_request_plane.output_flit_q[0].hdr.src == core_node(4'd0)));
    end
    if (rst_n && u_noc.u_request_plane.output_valid_q[0] &&
        (u_noc.u_request_plane.output_flit_q[0].hdr.src == watched_node)) begin
      assert (u_noc.u_request_plane.output_flit_q[0].hdr.ctx == watched_ctx);
    end
  end

  // No foreign data reaches the watched initiator
  always_comb begin
    if (rst_n && init_rsp_valid[watched_initiator]) begin
      assert (init_rsp_flit[watched_initiator].data == '0);
    end
    cover (rst_n && init_rsp_valid[!watched_initiator] &&
           (init_rsp_flit[!watched_initiator].data != '0));
  end

endmodule
