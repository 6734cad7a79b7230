// Assertions on the key port of a core
// The checker reads a few header fields of whole flits, and sees rst_n in both the
// asynchronous flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_keyport_sva
  import apy_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     noc_core_rsp_valid,
    input flit_t                                                    noc_core_rsp_flit,
    input logic                                                     rx_push_ready,
    input logic      [$clog2(CORE_INIT_RX_DEPTH+1)-1:0]             rx_count,
    input logic      [$clog2(CORE_INIT_RX_DEPTH+1)-1:0]             rx_room_q,
    input logic                                                     rx_pop,
    input logic                                                     core_noc_rsp_credit,
    input logic                                                     req_send,
    input logic      [      $clog2(NOC_IN_DEPTH+1)-1:0]             req_credits,
    input logic                                                     noc_core_req_credit,
    input logic                                                     core_noc_req_valid,
    input flit_t                                                    core_noc_req_flit,
    input logic                                                     cmd_active_q,
    input logic      [                       CTX_W-1:0]             cmd_ctx_q,
    input logic                                                     cmd_job_id_q,
    input logic                                                     data_take,
    input flit_hdr_t                                                head_hdr,
    input logic      [                  SPAD_BANKS-1:0]             head_banks,
    input logic      [                  SPAD_BANKS-1:0]             wr_valid_q,
    input logic      [                  SPAD_BANKS-1:0][WORD_W-1:0] wr_data_q,
    input logic      [                  SPAD_BANKS-1:0]             key_spad_wr_req,
    input logic      [                  SPAD_BANKS-1:0]             spad_key_wr_grant,
    input logic      [                  SPAD_BANKS-1:0]             key_spad_rd_req,
    input logic      [                  SPAD_BANKS-1:0]             spad_key_rd_grant,
    input logic                                                     key_seq_done_valid,
    input cmd_done_t                                                key_seq_done,
    input logic                                                     cmd_accept,
    input flit_t                                                    rx_head
);

  flit_hdr_t                  req_hdr;
  flit_hdr_t                  rsp_hdr;
  flit_hdr_t                  req_hdr_q;
  flit_hdr_t                  rsp_hdr_q;
  logic                       req_first_q;
  logic                       rsp_first_q;
  logic                       rx_pop_q;
  logic                       cmd_active_seen_q;
  logic      [     CTX_W-1:0] cmd_ctx_seen_q;
  logic      [SPAD_BANKS-1:0] fault_banks_q;
  logic                       fault_words_zero;
  logic                       req_write_first;
  logic                       req_write_second;
  logic                       rsp_read_first;
  logic                       rsp_read_second;
  logic                       pop_fault;
  logic                       lowest_valid_q;
  logic      [KEY_LINE_W-1:0] lowest_line_q;

  assign req_hdr = core_noc_req_flit.hdr;
  assign rsp_hdr = noc_core_rsp_flit.hdr;
  assign req_write_first = core_noc_req_valid && (req_hdr.ftype == FLIT_KEY_WR) && !req_hdr.last;
  assign req_write_second = core_noc_req_valid && (req_hdr.ftype == FLIT_KEY_WR) && req_hdr.last;
  assign rsp_read_first = noc_core_rsp_valid && (rsp_hdr.ftype == FLIT_KEY_RD_DATA) && !rsp_hdr.last;
  assign rsp_read_second = noc_core_rsp_valid && (rsp_hdr.ftype == FLIT_KEY_RD_DATA) && rsp_hdr.last;

  // Previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_first_q       <= 1'b0;
      rsp_first_q       <= 1'b0;
      rx_pop_q          <= 1'b0;
      cmd_active_seen_q <= 1'b0;
    end else begin
      req_first_q       <= req_write_first;
      rsp_first_q       <= rsp_read_first;
      rx_pop_q          <= rx_pop;
      cmd_active_seen_q <= cmd_active_q;
    end
  end

  always_ff @(posedge clk) begin
    req_hdr_q      <= req_hdr;
    rsp_hdr_q      <= rsp_hdr;
    cmd_ctx_seen_q <= cmd_ctx_q;
  end

  // Banks loaded from a faulting flit in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fault_banks_q <= '0;
    else fault_banks_q <= (data_take && head_hdr.fault) ? head_banks : '0;
  end

  always_comb begin
    fault_words_zero = 1'b1;
    for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
      if (fault_banks_q[b] && (!wr_valid_q[b] || (wr_data_q[b] != '0))) fault_words_zero = 1'b0;
    end
  end

  // Lowest faulting line of the command, from the flits as they leave the receive FIFO
  assign pop_fault = rx_pop && rx_head.hdr.fault
      && (rx_head.hdr.ftype inside {FLIT_KEY_RD_DATA, FLIT_KEY_WR_ACK});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lowest_valid_q <= 1'b0;
      lowest_line_q  <= '0;
    end else if (cmd_accept) begin
      lowest_valid_q <= 1'b0;
    end else if (pop_fault
        && (!lowest_valid_q || (rx_head.hdr.addr[KEY_LINE_W-1:0] < lowest_line_q))) begin
      lowest_valid_q <= 1'b1;
      lowest_line_q  <= rx_head.hdr.addr[KEY_LINE_W-1:0];
    end
  end

  done_lowest_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_seq_done_valid |-> (key_seq_done.fault_line_valid == lowest_valid_q)
          && (!lowest_valid_q || (key_seq_done.fault_line == lowest_line_q)));

  // Receive FIFO and its reservation
  rx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) noc_core_rsp_valid |-> rx_push_ready);

  rx_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rx_room_q) <= CORE_INIT_RX_DEPTH);

  rx_reserved_covers_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rx_count) + 32'(rx_room_q) <= CORE_INIT_RX_DEPTH);

  rsp_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) core_noc_rsp_credit == rx_pop_q);

  // Request credits
  req_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(req_credits) <= NOC_IN_DEPTH);

  req_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_send |-> req_credits != '0);

  req_credit_not_above_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (noc_core_req_credit && !req_send) |-> (32'(req_credits) < NOC_IN_DEPTH));

  // Every request carries the bound context of the running command
  req_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_req_valid |-> (req_hdr.ctx == cmd_ctx_q) && (req_hdr.job_id == cmd_job_id_q));

  context_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_active_q && cmd_active_seen_q) |-> (cmd_ctx_q == cmd_ctx_seen_q));

  // Key writes leave as two flits on consecutive cycles, one address and context
  write_pair_out :
  assert property (@(posedge clk) disable iff (!rst_n) req_first_q |-> req_write_second);

  write_pair_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_write_second |-> req_first_q && (req_hdr.addr == req_hdr_q.addr)
          && (req_hdr.ctx == req_hdr_q.ctx) && (req_hdr.dst == req_hdr_q.dst));

  read_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_req_valid && (req_hdr.ftype == FLIT_KEY_RD) |->
          req_hdr.last && (req_hdr.dst.kind == NODE_BANK) && (req_hdr.dst.index == req_hdr.addr[3:0]));

  // Read responses arrive as two flits on consecutive cycles, one address and context
  read_pair_in :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_first_q |-> rsp_read_second);

  read_pair_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_read_second |-> rsp_first_q && (rsp_hdr.addr == rsp_hdr_q.addr)
          && (rsp_hdr.ctx == rsp_hdr_q.ctx));

  response_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) noc_core_rsp_valid |-> cmd_active_q);

  // A faulting response lands as zeros
  fault_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n) fault_words_zero);

  // Scratchpad handshakes
  wr_grant_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) (spad_key_wr_grant & ~key_spad_wr_req) == '0);

  rd_grant_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) (spad_key_rd_grant & ~key_spad_rd_req) == '0);

  done_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n) key_seq_done_valid |-> wr_valid_q == '0);

endmodule

bind apy_keyport apy_keyport_sva u_keyport_sva (.*);
