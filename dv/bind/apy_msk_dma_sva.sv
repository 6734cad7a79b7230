// Checker of the masked DMA, bound into apy_msk_dma. Besides the port rules
// it keeps a shadow tag (share, beat of the slot) for every storage element
// that both shares pass through, the R register, the answer FIFO and the W
// register, and fails when an element goes from share 0 of a beat straight to
// share 1 of the same beat, or holds data while its tag says it is empty. The
// tags also follow every beat and ask to its target port, whose landing FIFO
// must never take share 1 of a beat after share 0 of it.
// Some ports are whole structs of which the checker reads a few fields, and
// rst_n feeds both the checker's flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_msk_dma_sva
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned ANSWERS  = 32,
    parameter int unsigned ANSWER_W = 256,
    parameter int unsigned LAND_W   = 9
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // AXI
    input logic           [                3:0]             m_axi_awid,
    input logic           [               63:0]             m_axi_awaddr,
    input logic           [                7:0]             m_axi_awlen,
    input logic                                             m_axi_awvalid,
    input logic                                             m_axi_awready,
    input logic           [              255:0]             m_axi_wdata,
    input logic           [               31:0]             m_axi_wstrb,
    input logic                                             m_axi_wlast,
    input logic                                             m_axi_wvalid,
    input logic                                             m_axi_wready,
    input logic           [                3:0]             m_axi_arid,
    input logic           [               63:0]             m_axi_araddr,
    input logic           [                7:0]             m_axi_arlen,
    input logic                                             m_axi_arvalid,
    input logic                                             m_axi_arready,
    input logic                                             ctrl_dma_ctl_valid,
    input logic                                             dma_ctrl_ctl_ready,
    input ctl_cmd_t                                         ctrl_dma_ctl,
    // read half
    input logic                                             rd_req_fire,
    input msk_read_req_t                                    rd_req,
    input logic                                             rd_burst_fire,
    input msk_read_req_t                                    rd_current,
    input logic           [                4:0]             rd_burst_len,
    input logic                                             r_valid,
    input logic                                             r_take,
    input logic           [              255:0]             r_data,
    input msk_read_kind_e                                   r_kind,
    input logic                                             r_share,
    input logic           [   LOCAL_BEAT_W-1:0]             r_beat,
    input logic           [         SHARES-1:0]             pending_push,
    input logic           [         SHARES-1:0]             pending_push_ready,
    input logic           [         SHARES-1:0]             pending_pop,
    input logic           [         SHARES-1:0]             pending_valid,
    input logic                                             zero_fire,
    input logic           [   LOCAL_BEAT_W-1:0]             zero_beat,
    input logic           [         SHARES-1:0]             rd_notice_phase,
    input logic           [         SHARES-1:0]             rd_flit_valid,
    // write half
    input logic                                             wr_req_fire,
    input msk_write_req_t                                   wr_req,
    input logic                                             answer_push,
    input logic                                             answer_push_ready,
    input logic                                             answer_pop,
    input logic           [         SHARES-1:0]             rsp_valid,
    input flit_t          [         SHARES-1:0]             rsp_flit,
    input logic           [$clog2(ANSWERS)-1:0]             answer_write_ptr,
    input logic           [$clog2(ANSWERS)-1:0]             answer_read_ptr,
    input logic           [       ANSWER_W-1:0]             answer_entries_0  [ANSWERS/2],
    input logic           [       ANSWER_W-1:0]             answer_entries_1  [ANSWERS/2],
    input logic                                             w_valid,
    input logic                                             w_load,
    input logic                                             w_ctl,
    input logic                                             w_stop,
    input logic           [              255:0]             w_data,
    input logic           [         SHARES-1:0]             wr_flit_valid,
    input flit_t          [         SHARES-1:0]             wr_flit,
    input logic                                             ask_share,
    // target port requests
    input logic           [         SHARES-1:0]             dma_core_req_valid,
    input flit_t          [         SHARES-1:0]             dma_core_req_flit,
    // landing credits
    input logic           [         SHARES-1:0][LAND_W-1:0] land_used,
    // work in flight of each job, and the FIFOs it is counted against
    input logic           [                1:0][       4:0] rd_job_routes,
    input logic           [                1:0][       4:0] rd_job_flits,
    input logic           [                4:0]             route_count,
    input logic           [         SHARES-1:0][       3:0] pending_count,
    input logic           [                1:0][       4:0] wr_job_bursts,
    input logic           [                1:0][       2:0] wr_job_notices,
    input logic           [                1:0]             wr_job_busy,
    input logic           [                2:0]             issue_count,
    input logic           [                4:0]             w_order_count,
    input logic           [                4:0]             b_order_count,
    input logic           [                2:0]             notice_count,
    input logic           [                5:0]             answer_count,
    input logic           [                5:0]             asked,
    // early bus-error report
    input logic           [                1:0]             m_axi_rresp,
    input logic                                             m_axi_rvalid,
    input logic           [                1:0]             m_axi_bresp,
    input logic                                             m_axi_bvalid,
    input logic                                             dma_core_abort_done,
    input logic                                             core_dma_abort_job_id,
    input logic           [                1:0]             dma_core_bus_error
);

  typedef struct packed {
    logic                    valid;
    logic                    share;
    logic [LOCAL_BEAT_W-1:0] beat;
  } tag_t;

  function automatic logic crosses(input tag_t earlier, input tag_t later);
    return earlier.valid && later.valid && !earlier.share && later.share && (earlier.beat == later.beat);
  endfunction

  // Reset: no transfer offered
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !dma_ctrl_ctl_ready)
  else $error("DMA transfer offered in reset");

  // AXI handshakes hold until taken, bursts of ID 0 inside a 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("AR dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arid == '0) && (m_axi_arlen < 8'd16) && ({1'b0, m_axi_araddr[11:5]} + m_axi_arlen < 8'd128))
  else $error("read burst of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awid == '0) && (m_axi_awlen < 8'd16) && ({1'b0, m_axi_awaddr[11:5]} + m_axi_awlen < 8'd128))
  else $error("write burst of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_ctl_valid && !dma_ctrl_ctl_ready |=> ctrl_dma_ctl_valid && $stable(
      ctrl_dma_ctl
  ))
  else $error("control command dropped or changed");

  // W has no gap inside a burst
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid)
  else $error("W paused inside a burst");

  // FIFOs never overflow and credits stay in range
  assert property (@(posedge clk) disable iff (!rst_n) (pending_push & ~pending_push_ready) == '0)
  else $error("a pending flit FIFO overflowed");

  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_push_ready)
  else $error("the answer FIFO overflowed");

  assert property (@(posedge clk) disable iff (!rst_n) !(&rsp_valid))
  else $error("both target ports answered at once");

  for (genvar s = 0; s < SHARES; s++) begin : g_credit
    assert property (@(posedge clk) disable iff (!rst_n) 32'(land_used[s]) <= MSK_LAND_DEPTH)
    else $error("landing credits of a target port overdrawn");
  end

  // Work in flight of each job adds up to what the FIFOs hold. Control
  // bursts share the route, issue and B FIFOs and are not counted per job.
  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(rd_job_routes[0]) + 6'(rd_job_routes[1])) <= 6'(route_count))
  else $error("read bursts of the jobs exceed the route FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(rd_job_flits[0]) + 6'(rd_job_flits[1])) == (6'(pending_count[0]) + 6'(pending_count[1])))
  else $error("pending flits of the jobs differ from the pending FIFOs");

  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(wr_job_bursts[0]) + 6'(wr_job_bursts[1])) <= (6'(issue_count) + 6'(b_order_count)))
  else $error("write bursts of the jobs exceed the issue and B FIFOs");

  assert property (@(posedge clk) disable iff (!rst_n) w_order_count <= b_order_count)
  else $error("W order holds a burst that B order does not");

  assert property (@(posedge clk) disable iff (!rst_n)
      (4'(wr_job_notices[0]) + 4'(wr_job_notices[1])) == 4'(notice_count))
  else $error("store notices of the jobs differ from the notice FIFO");

  // Asks and answers belong to counted bursts, so none is left once neither
  // job has write work
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_job_busy == '0) |-> (asked == '0) && (answer_count == '0))
  else $error("asks or answers left with no write work of either job");

  // A bus-error report follows an error response, an R beat two cycles
  // before or a B response one cycle before
  logic [1:0] r_error_past_q;
  logic       b_error_past_q;
  logic [1:0] error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_error_past_q <= '0;
      b_error_past_q <= 1'b0;
    end else begin
      r_error_past_q <= {r_error_past_q[0], m_axi_rvalid && m_axi_rresp[1]};
      b_error_past_q <= m_axi_bvalid && m_axi_bresp[1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_core_bus_error != '0) |-> r_error_past_q[1] || b_error_past_q)
  else $error("bus error reported without an error response");

  // No notice of a job reports an error that the job's early report missed.
  // The flag is kept from the report until the job's abort is answered, which
  // makes the check weaker for a reused job_id but never wrong.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (dma_core_bus_error[j]) error_seen_q[j] <= 1'b1;
        else if (dma_core_abort_done && (core_dma_abort_job_id == 1'(j))) error_seen_q[j] <= 1'b0;
      end
    end
  end

  for (genvar p = 0; p < SHARES; p++) begin : g_error_notice
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_core_req_valid[p] && (dma_core_req_flit[p].hdr.ftype == FLIT_NOTICE)
        && dma_core_req_flit[p].data[0] |-> error_seen_q[dma_core_req_flit[p].hdr.job_id])
    else $error("error notice without an early bus-error report");
  end

  // Share order of loads: no share-1 burst while share-0 beats are due
  logic [9:0] share0_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share0_due_q <= '0;
    end else begin
      share0_due_q <= share0_due_q
          + ((rd_burst_fire && (rd_current.kind == READ_LOAD) && !rd_current.share) ? 10'(rd_burst_len) : '0)
          - ((r_take && (r_kind == READ_LOAD) && !r_share) ? 10'd1 : '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_burst_fire && (rd_current.kind == READ_LOAD) && rd_current.share |-> share0_due_q == '0)
  else $error("share 1 of a load issued before share 0 had landed");

  // R register
  tag_t r_tag;
  tag_t r_tag_q;

  assign r_tag = '{
          valid: r_take && (r_kind inside {READ_LOAD, READ_ZERO}),
          share: r_share,
          beat: r_beat
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_tag_q <= '0;
    else r_tag_q <= r_tag;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !crosses(r_tag_q, r_tag))
  else $error("R register went from share 0 to share 1 of one beat");

  assert property (@(posedge clk) disable iff (!rst_n) !r_valid |-> (r_data == '0))
  else $error("R register holds data without a beat");

  // Answer FIFO
  tag_t answer_tag[ANSWERS];
  tag_t answer_push_tag;
  logic [4:0] answer_store[ANSWERS];
  logic [4:0] answer_push_store;
  logic [4:0] head_store;

  assign answer_push_tag = '{
          valid: 1'b1,
          share: rsp_valid[1],
          beat:
          rsp_valid[1]
          ?
          rsp_flit[1].hdr.addr[LOCAL_BEAT_W-1:0]
          :
          rsp_flit[0].hdr.addr[LOCAL_BEAT_W-1:0]
      };

  // The store an answer belongs to, as job_id and tag
  assign answer_push_store = rsp_valid[1] ? {rsp_flit[1].hdr.job_id, rsp_flit[1].hdr.tag} :
      {rsp_flit[0].hdr.job_id, rsp_flit[0].hdr.tag};
  assign head_store = answer_store[answer_read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < ANSWERS; e++) begin
        answer_tag[e]   <= '0;
        answer_store[e] <= '0;
      end
    end else begin
      if (answer_pop) answer_tag[answer_read_ptr] <= '0;
      if (answer_push) begin
        answer_tag[answer_write_ptr]   <= answer_push_tag;
        answer_store[answer_write_ptr] <= answer_push_store;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> !crosses(
      answer_tag[answer_write_ptr], answer_push_tag
  ))
  else $error("answer FIFO entry went from share 0 to share 1 of one beat");

  // Entries are checked once they have held an answer, since power-up
  // contents are no share
  logic [ANSWERS-1:0] answer_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_used_q <= '0;
    else if (answer_push) answer_used_q[answer_write_ptr] <= 1'b1;
  end

  // Entry e of the answer FIFO is row e / 2 of FIFO half e % 2
  for (genvar e = 0; e < ANSWERS; e++) begin : g_answer
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_used_q[e] && !answer_tag[e].valid |->
        (((e % 2) ? answer_entries_1[e/2] : answer_entries_0[e/2]) == '0))
    else $error("answer FIFO entry holds data after it was consumed");
  end

  // W register, and the order of a store's shares on W
  tag_t w_tag_q;
  tag_t w_tag_d;
  logic [1:0][15:0] share1_sent_q;

  always_comb begin
    w_tag_d = w_tag_q;
    if (!w_valid || m_axi_wready) begin
      w_tag_d = '0;
      if (w_load && !w_ctl && !w_stop) w_tag_d = answer_tag[answer_read_ptr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_tag_q <= '0;
    else w_tag_q <= w_tag_d;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !crosses(w_tag_q, w_tag_d))
  else $error("W register went from share 0 to share 1 of one beat");

  assert property (@(posedge clk) disable iff (!rst_n) !w_valid |-> (w_data == '0))
  else $error("W register holds data without a beat");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share1_sent_q <= '0;
    end else begin
      if (w_load && !w_ctl && answer_tag[answer_read_ptr].share) begin
        share1_sent_q[head_store[4]][head_store[3:0]] <= 1'b1;
      end
      if (wr_req_fire && !wr_req.ctl && !wr_req.share)
        share1_sent_q[wr_req.job_id][wr_req.tag] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      w_load && !w_ctl && !answer_tag[answer_read_ptr].share |->
      !share1_sent_q[head_store[4]][head_store[3:0]])
  else $error("a store sent share 0 after share 1");

  // Tags on the way to the target ports. A beat's tag follows it through its
  // port's pending FIFO and the flit register, an ask's straight from the
  // walker, and both meet in the DMA's output register.
  tag_t pending_push_tag[SHARES];
  tag_t pending_tag[SHARES][FLIT_DEPTH];
  logic [$clog2(FLIT_DEPTH)-1:0] pending_write_q[SHARES];
  logic [$clog2(FLIT_DEPTH)-1:0] pending_read_q[SHARES];
  tag_t rd_flit_tag_q[SHARES];
  tag_t out_tag_q[SHARES];
  logic [SHARES-1:0][(1 << LOCAL_BEAT_W)-1:0] port_share0_q;
  logic [SHARES-1:0] port_beat;

  always_comb begin
    for (int unsigned p = 0; p < SHARES; p++) begin
      pending_push_tag[p] = '{valid: 1'b1, share: r_share, beat: r_beat};
      if (zero_fire && (p == 1))
        pending_push_tag[p] = '{valid: 1'b1, share: 1'b1, beat: zero_beat};
    end
  end

  for (genvar p = 0; p < SHARES; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_write_q[p] <= '0;
        pending_read_q[p]  <= '0;
        rd_flit_tag_q[p]   <= '0;
        out_tag_q[p]       <= '0;
        port_share0_q[p]   <= '0;
        for (int unsigned e = 0; e < FLIT_DEPTH; e++) pending_tag[p][e] <= '0;
      end else begin
        if (pending_push[p]) begin
          pending_tag[p][pending_write_q[p]] <= pending_push_tag[p];
          pending_write_q[p] <= pending_write_q[p] + 1'b1;
        end
        if (pending_pop[p]) pending_read_q[p] <= pending_read_q[p] + 1'b1;
        rd_flit_tag_q[p] <= '0;
        if (pending_valid[p] && !rd_notice_phase[p])
          rd_flit_tag_q[p] <= pending_tag[p][pending_read_q[p]];
        out_tag_q[p] <= '0;
        if (rd_flit_valid[p]) begin
          out_tag_q[p] <= rd_flit_tag_q[p];
        end else if (wr_flit_valid[p] && (wr_flit[p].hdr.ftype == FLIT_SPAD_RD)) begin
          out_tag_q[p] <= '{
              valid: 1'b1,
              share: ask_share,
              beat: wr_flit[p].hdr.addr[LOCAL_BEAT_W-1:0]
          };
        end
        if (port_beat[p] && !out_tag_q[p].share) begin
          port_share0_q[p][out_tag_q[p].beat] <= 1'b1;
        end
      end
    end

    // Scratchpad beats and asks only, seeds and program beats have no share
    assign port_beat[p] = dma_core_req_valid[p]
        && (dma_core_req_flit[p].hdr.ftype inside {FLIT_SPAD_WR, FLIT_SPAD_RD});

    assert property (@(posedge clk) disable iff (!rst_n) port_beat[p] |-> out_tag_q[p].valid)
    else $error("a beat or ask reached a target port without its tag");

    assert property (@(posedge clk) disable iff (!rst_n)
        port_beat[p] && out_tag_q[p].share |-> !port_share0_q[p][out_tag_q[p].beat])
    else $error("a target port took share 1 of a beat after share 0 of it");
  end

endmodule

bind apy_msk_dma apy_msk_dma_sva #(
    .ANSWERS (2 * apy_dma_pkg::MAX_BURST_BEATS),
    .ANSWER_W(apy_pkg::BEAT_W),
    .LAND_W  (LAND_W)
) u_msk_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .ctrl_dma_ctl_valid(ctrl_dma_ctl_valid),
    .dma_ctrl_ctl_ready(dma_ctrl_ctl_ready),
    .ctrl_dma_ctl(ctrl_dma_ctl),
    .rd_req_fire(u_rd.req_valid && u_rd.req_ready),
    .rd_req(u_rd.req),
    .rd_burst_fire(u_rd.burst_fire),
    .rd_current(u_rd.current_q),
    .rd_burst_len(u_rd.burst_len),
    .r_valid(u_rd.r_valid_q),
    .r_take(u_rd.r_take),
    .r_data(u_rd.r_data_q),
    .r_kind(u_rd.route_head.kind),
    .r_share(u_rd.route_head.share),
    .r_beat(u_rd.r_pending.local_beat),
    .pending_push(u_rd.pending_push),
    .pending_push_ready(u_rd.pending_push_ready),
    .pending_pop(u_rd.pending_pop),
    .pending_valid(u_rd.pending_valid),
    .zero_fire(u_rd.zero_fire),
    .zero_beat(u_rd.current_q.local_beat),
    .rd_notice_phase(u_rd.notice_phase_q),
    .rd_flit_valid(rd_flit_valid),
    .wr_req_fire(u_wr.req_valid && u_wr.req_ready),
    .wr_req(u_wr.req),
    .answer_push(u_wr.answer_push),
    .answer_push_ready(u_wr.answer_push_ready[u_wr.answer_push_side_q]),
    .answer_pop(u_wr.answer_pop),
    .rsp_valid(core_dma_rsp_valid),
    .rsp_flit(core_dma_rsp_flit),
    .answer_write_ptr  (u_wr.answer_push_side_q ? {u_wr.g_answer[1].u_fifo.write_ptr_q, 1'b1} :
                            {u_wr.g_answer[0].u_fifo.write_ptr_q, 1'b0}),
    .answer_read_ptr   (u_wr.answer_pop_side_q ? {u_wr.g_answer[1].u_fifo.read_ptr_q, 1'b1} :
                            {u_wr.g_answer[0].u_fifo.read_ptr_q, 1'b0}),
    .answer_entries_0(u_wr.g_answer[0].u_fifo.entries_q),
    .answer_entries_1(u_wr.g_answer[1].u_fifo.entries_q),
    .w_valid(u_wr.w_valid_q),
    .w_load(u_wr.w_load),
    .w_ctl(u_wr.w_order_head.ctl),
    .w_stop(u_wr.w_stop),
    .w_data(u_wr.w_data_q),
    .wr_flit_valid(wr_flit_valid),
    .wr_flit(wr_flit),
    .ask_share(u_wr.current_q.share),
    .dma_core_req_valid(dma_core_req_valid),
    .dma_core_req_flit(dma_core_req_flit),
    .land_used(land_used_q),
    .rd_job_routes(u_rd.job_routes_q),
    .rd_job_flits(u_rd.job_flits_q),
    .route_count(u_rd.route_count),
    .pending_count(u_rd.pending_count),
    .wr_job_bursts(u_wr.job_bursts_q),
    .wr_job_notices(u_wr.job_notices_q),
    .wr_job_busy(wr_job_busy),
    .issue_count(u_wr.issue_count),
    .w_order_count(u_wr.w_order_count),
    .b_order_count(u_wr.b_order_count),
    .notice_count(u_wr.notice_count),
    .answer_count(u_wr.answer_count),
    .asked(u_wr.asked_q),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .dma_core_abort_done(dma_core_abort_done),
    .core_dma_abort_job_id(core_dma_abort_job_id),
    .dma_core_bus_error(dma_core_bus_error)
);
