// Checker of the DMA, bound into apy_dma
// Some ports are whole structs or buses of which the checker reads a few bits,
// and rst_n feeds both the checker's asynchronous flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_dma_sva
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic  [            3:0]             m_axi_awid,
    input logic  [           63:0]             m_axi_awaddr,
    input logic  [            7:0]             m_axi_awlen,
    input logic  [            2:0]             m_axi_awsize,
    input logic  [            1:0]             m_axi_awburst,
    input logic  [            3:0]             m_axi_awcache,
    input logic  [            2:0]             m_axi_awprot,
    input logic                                m_axi_awvalid,
    input logic                                m_axi_awready,
    input logic  [          255:0]             m_axi_wdata,
    input logic  [           31:0]             m_axi_wstrb,
    input logic                                m_axi_wlast,
    input logic                                m_axi_wvalid,
    input logic                                m_axi_wready,
    input logic  [            3:0]             m_axi_bid,
    input logic                                m_axi_bvalid,
    input logic                                m_axi_bready,
    input logic  [            3:0]             m_axi_arid,
    input logic  [           63:0]             m_axi_araddr,
    input logic  [            7:0]             m_axi_arlen,
    input logic  [            2:0]             m_axi_arsize,
    input logic  [            1:0]             m_axi_arburst,
    input logic  [            3:0]             m_axi_arcache,
    input logic  [            2:0]             m_axi_arprot,
    input logic                                m_axi_arvalid,
    input logic                                m_axi_arready,
    input logic  [            3:0]             m_axi_rid,
    input logic                                m_axi_rlast,
    input logic                                m_axi_rvalid,
    input logic                                m_axi_rready,
    input logic                                dma_disp_ctl_ready,
    input logic                                dma_disp_rsp_valid,
    input logic  [      CORES-1:0]             dma_core_cmd_ready,
    input logic  [      CORES-1:0]             dma_core_seed_ready,
    input logic  [      CORES-1:0]             core_dma_land_credit,
    input logic  [      CORES-1:0]             core_dma_abort_valid,
    input logic  [      CORES-1:0]             core_dma_abort_job_id,
    input logic  [      CORES-1:0]             dma_core_abort_done,
    input flit_t                               dma_noc_req_flit,
    input logic                                out_cmd_notice_grant,
    input flit_t                               cmd_out_notice_flit,
    input logic                                dma_noc_req_valid,
    input logic                                noc_dma_req_credit,
    input logic                                noc_dma_rsp_valid,
    input logic                                dma_noc_rsp_credit,
    // internal state
    input logic  [      CORES-1:0][LAND_W-1:0] land_count,
    input logic  [      CORES-1:0][       1:0] abort_pending,
    input logic  [BURST_SLOTS-1:0]             slot_aborted,
    input logic  [CMD_ENTRIES-1:0]             entry_stop,
    input logic  [BURST_SLOTS-1:0]             slot_live,
    input slot_info_t [BURST_SLOTS-1:0]        slot_info,
    input logic  [     SLOT_W-1:0]             w_head_slot,
    input logic                                ar_push,
    input logic                                ar_push_ready,
    input logic                                ctl_push,
    input logic                                ctl_push_ready,
    input logic                                rsp_push_ready,
    input logic                                aw_push,
    input logic                                aw_push_ready,
    input logic                                w_order_push_ready,
    input logic                                w_push,
    input logic                                w_push_ready,
    input logic                                out_push,
    input logic                                out_push_ready,
    input logic                                out_send_lock,
    input logic                                out_queue_valid,
    input logic  [BURST_SLOTS-1:0]             rd_alloc,
    input logic  [BURST_SLOTS-1:0][BURST_LEN_W-1:0] rd_avail,
    input logic                                rd_pair,
    input logic  [     SLOT_W-1:0]             rd_pair_slot,
    input logic                                rd_arrive,
    input logic  [     SLOT_W-1:0]             rd_arrive_slot,
    input logic  [      CORES-1:0]             land_take,
    input logic  [      CORES-1:0]             land_avail
);

  localparam int unsigned IDS = 16;
  localparam int unsigned SENT_W = LAND_W + 1;
  localparam int unsigned NOC_W = $clog2(NOC_IN_DEPTH + 1) + 1;

  // Channels hold their payload until the handshake
  logic [ 87:0] ar_payload;
  logic [ 87:0] aw_payload;
  logic [288:0] w_payload;
  logic [ 87:0] ar_payload_q;
  logic [ 87:0] aw_payload_q;
  logic [288:0] w_payload_q;
  logic         ar_held;
  logic         aw_held;
  logic         w_held;

  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  assign aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  always_ff @(posedge clk) begin
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q  <= w_payload;
  end

  assign ar_held = m_axi_arvalid && (ar_payload == ar_payload_q);
  assign aw_held = m_axi_awvalid && (aw_payload == aw_payload_q);
  assign w_held  = m_axi_wvalid && (w_payload == w_payload_q);

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> ar_held)
  else $error("AR dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> aw_held)
  else $error("AW dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> w_held)
  else $error("W dropped or changed before its handshake");

  // Burst shape: 32-byte INCR beats, at most 16, inside one 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arlen < 8'd16) && (m_axi_arsize == 3'd5) &&
      (m_axi_arburst == 2'b01) && (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000) &&
      (m_axi_araddr[4:0] == 5'd0) && ({1'b0, m_axi_araddr[11:5]} + m_axi_arlen < 8'd128))
  else $error("AR burst shape: addr %h len %0d", m_axi_araddr, m_axi_arlen);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen < 8'd16) && (m_axi_awsize == 3'd5) &&
      (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) && (m_axi_awprot == 3'b000) &&
      (m_axi_awaddr[4:0] == 5'd0) && ({1'b0, m_axi_awaddr[11:5]} + m_axi_awlen < 8'd128))
  else $error("AW burst shape: addr %h len %0d", m_axi_awaddr, m_axi_awlen);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> (m_axi_wstrb == '1) || (m_axi_wstrb == '0))
  else $error("partial write strobe");

  // IDs in flight, reads until RLAST, writes until B
  logic [IDS-1:0] id_busy_q;
  logic           ar_fire;
  logic           aw_fire;
  logic           w_fire;
  logic           r_done;
  logic           b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign r_done  = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if ((ar_fire && (m_axi_arid == 4'(i))) || (aw_fire && (m_axi_awid == 4'(i)))) begin
          id_busy_q[i] <= 1'b1;
        end else if ((r_done && (m_axi_rid == 4'(i))) || (b_fire && (m_axi_bid == 4'(i)))) begin
          id_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !id_busy_q[m_axi_arid])
  else $error("AR ID %0d already in flight", m_axi_arid);

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !id_busy_q[m_axi_awid])
  else $error("AW ID %0d already in flight", m_axi_awid);

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && aw_fire |-> (m_axi_arid != m_axi_awid))
  else $error("AR and AW with one ID in one cycle");

  // WLAST on the last beat of the oldest AW, and W never ahead of its AW
  logic [IDS-1:0][7:0] aw_len_q;
  logic [    3:0]      aw_head_q;
  logic [    3:0]      aw_tail_q;
  logic [    4:0]      aw_open_q;
  logic [    7:0]      w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      aw_open_q <= '0;
      w_beat_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_tail_q] <= m_axi_awlen;
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) aw_head_q <= aw_head_q + 1'b1;
      aw_open_q <= aw_open_q + 5'(aw_fire) - 5'(w_fire && m_axi_wlast);
      if (w_fire) w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (aw_open_q != '0))
  else $error("W beat before its AW");

  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> (m_axi_wlast == (w_beat_q == aw_len_q[aw_head_q])))
  else $error("WLAST on beat %0d of a burst of %0d", w_beat_q, aw_len_q[aw_head_q] + 1);

  // The block itself puts no gap inside a write burst
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !m_axi_wlast |=> m_axi_wvalid)
  else $error("gap inside a write burst");

  // Flits toward a core never exceed its landing buffer
  for (genvar c = 0; c < CORES; c++) begin : g_land
    logic [SENT_W-1:0] in_flight_q;
    logic              sent;

    assign sent = dma_noc_req_valid && (dma_noc_req_flit.hdr.dst.kind == NODE_CORE) &&
        (dma_noc_req_flit.hdr.dst.index == 4'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) in_flight_q <= '0;
      else in_flight_q <= in_flight_q + SENT_W'(sent) - SENT_W'(core_dma_land_credit[c]);
    end

    assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= SENT_W'(LANDING_CREDITS))
    else $error("core %0d: %0d flits beyond its landing buffer", c, in_flight_q);

    assert property (@(posedge clk) disable iff (!rst_n) land_count[c] <= LAND_W'(LANDING_CREDITS))
    else $error("core %0d: landing credit count %0d out of range", c, land_count[c]);

    // The registered flag agrees with the count less the pending take
    assert property (@(posedge clk) disable iff (!rst_n)
        land_avail[c] == ((land_count[c] - LAND_W'(land_take[c])) != '0))
    else $error("core %0d: landing credit flag disagrees with the count", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        core_dma_land_credit[c] |-> (in_flight_q != '0))
    else $error("core %0d: landing credit returned for no flit", c);
  end

  // A read slot's address and counters are set in the cycle after allocation,
  // so no beat of the slot may arrive or leave in that cycle
  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_read_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_alloc[s] |-> (rd_avail[s] == '0) && !(rd_pair && (rd_pair_slot == SLOT_W'(s))) &&
            !(rd_arrive && (rd_arrive_slot == SLOT_W'(s))))
    else $error("read slot %0d: beat moved before the slot was set up", s);
  end

  // Network input credits
  logic [NOC_W-1:0] noc_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) noc_in_flight_q <= '0;
    else begin
      noc_in_flight_q <= noc_in_flight_q + NOC_W'(dma_noc_req_valid) - NOC_W'(noc_dma_req_credit);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) noc_in_flight_q <= NOC_W'(NOC_IN_DEPTH))
  else $error("more flits sent than network credits");

  // Key lines leave as two flits back to back with one line and context
  flit_hdr_t        out_hdr;
  logic             key_first;
  logic             key_second;
  logic             single_flit;
  logic      [29:0] line_id;
  logic      [29:0] line_id_q;

  assign out_hdr = dma_noc_req_flit.hdr;
  assign key_first = dma_noc_req_valid && (out_hdr.ftype == FLIT_KEY_WR) && !out_hdr.last;
  assign key_second = dma_noc_req_valid && (out_hdr.ftype == FLIT_KEY_WR) && out_hdr.last;
  assign single_flit = dma_noc_req_valid && !is_two_flit(out_hdr.ftype);
  assign line_id = {out_hdr.addr, out_hdr.ctx, out_hdr.dst};

  always_ff @(posedge clk) line_id_q <= line_id;

  assert property (@(posedge clk) disable iff (!rst_n) key_first |=> key_second && (line_id == line_id_q))
  else $error("key line split");

  assert property (@(posedge clk) disable iff (!rst_n) key_second |-> $past(key_first))
  else $error("second flit of a key line without its first");

  assert property (@(posedge clk) disable iff (!rst_n) single_flit |-> out_hdr.last)
  else $error("single flit without last");

  // Abort done never outnumbers aborts, and no notice is granted for a job under abort
  for (genvar c = 0; c < CORES; c++) begin : g_abort
    logic [7:0] open_q;
    logic       notice_here;
    logic       notice_job;

    assign notice_here = out_cmd_notice_grant && (cmd_out_notice_flit.hdr.dst.index == 4'(c));
    assign notice_job  = cmd_out_notice_flit.hdr.job_id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) open_q <= '0;
      else open_q <= open_q + 8'(core_dma_abort_valid[c]) - 8'(dma_core_abort_done[c]);
    end

    assert property (@(posedge clk) disable iff (!rst_n) dma_core_abort_done[c] |-> (open_q != '0))
    else $error("core %0d: abort done without an abort", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        notice_here |-> !abort_pending[c][notice_job] &&
        !(core_dma_abort_valid[c] && (core_dma_abort_job_id[c] == notice_job)))
    else $error("core %0d: notice granted for a job under abort", c);
  end

  // After an abort, no burst of the job starts on the bus and no beat of it
  // newly shown carries strobes
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
      aw_wait_q <= m_axi_awvalid && !m_axi_awready;
      w_wait_q  <= m_axi_wvalid && !m_axi_wready;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !ar_wait_q |-> !slot_aborted[m_axi_arid])
  else $error("AR of ID %0d issued after its abort", m_axi_arid);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !aw_wait_q |-> !slot_aborted[m_axi_awid])
  else $error("AW of ID %0d issued after its abort", m_axi_awid);

  // Nor does a burst of a command stopped behind a bus error, from the cycle
  // after the error response on
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !ar_wait_q && !slot_info[m_axi_arid].ctl |->
      !entry_stop[slot_info[m_axi_arid].entry])
  else $error("AR of ID %0d offered after a bus error stopped its command", m_axi_arid);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !aw_wait_q && !slot_info[m_axi_awid].ctl |->
      !entry_stop[slot_info[m_axi_awid].entry])
  else $error("AW of ID %0d offered after a bus error stopped its command", m_axi_awid);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !w_wait_q && slot_aborted[w_head_slot] |-> (m_axi_wstrb == '0))
  else $error("write beat of aborted ID %0d has strobes", w_head_slot);

  // Internal queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) ar_push |-> ar_push_ready)
  else $error("AR queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) ctl_push |-> ctl_push_ready)
  else $error("control order queue overflow");

  // Control bursts: eight at most, one per command in flight, and never aborted
  logic [BURST_SLOTS-1:0] ctl_slot;

  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_ctl_slot
    assign ctl_slot[s] = slot_live[s] && slot_info[s].ctl;

    assert property (@(posedge clk) disable iff (!rst_n) ctl_slot[s] |-> !slot_aborted[s])
    else $error("control burst in slot %0d marked aborted", s);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(ctl_slot) <= 8)
  else $error("more than eight control bursts hold tracking slots");

  assert property (@(posedge clk) disable iff (!rst_n) noc_dma_rsp_valid |-> rsp_push_ready)
  else $error("response receive FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_push_ready && w_order_push_ready)
  else $error("AW or W order queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_push_ready)
  else $error("W data queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("network output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) out_send_lock |-> out_queue_valid)
  else $error("second flit of a key line missing from the output queue");

  // Quiet during reset, sampled between edges so the first reset edge has passed
  always @(negedge clk) begin
    if (!rst_n) begin
      assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
              !m_axi_bready && !dma_noc_req_valid && !dma_disp_rsp_valid &&
              !dma_disp_ctl_ready && (dma_core_cmd_ready == '0) && (dma_core_seed_ready == '0) &&
              (dma_core_abort_done == '0) && !dma_noc_rsp_credit)
      else $error("DMA active during reset");
    end
  end

endmodule

bind apy_dma apy_dma_sva #(
    .CORES(CORES)
) u_dma_sva (
    .land_count        (u_issue.land_q),
    .abort_pending     (u_cmd.abort_pending_q),
    .slot_aborted      (u_issue.slot_aborted_q),
    .entry_stop        (u_cmd.entry_stop),
    .slot_live         (u_issue.slot_live_q),
    .slot_info         (u_issue.slot_info_q),
    .w_head_slot       (u_wr.w_head.slot),
    .ar_push           (u_rd.ar_push),
    .ar_push_ready     (u_rd.ar_push_ready),
    .ctl_push          (u_rd.ctl_push),
    .ctl_push_ready    (u_rd.ctl_push_ready),
    .rsp_push_ready    (u_wr.rsp_push_ready),
    .aw_push           (u_wr.fill_complete),
    .aw_push_ready     (u_wr.aw_push_ready),
    .w_order_push_ready(u_wr.w_order_push_ready),
    .w_push            (u_wr.w_valid_s1),
    .w_push_ready      (u_wr.w_push_ready),
    .out_push          (u_out.valid_s2),
    .out_push_ready    (u_out.queue_push_ready),
    .out_send_lock     (u_out.send_lock_q),
    .out_queue_valid   (u_out.queue_valid),
    .rd_alloc          (u_rd.alloc_q),
    .rd_avail          (u_rd.avail_q),
    .rd_pair           (u_rd.pair_q),
    .rd_pair_slot      (u_rd.pair_slot_q),
    .rd_arrive         (u_rd.r_valid_s1),
    .rd_arrive_slot    (u_rd.r_id_s1),
    .land_take         (u_issue.take_q),
    .land_avail        (u_issue.issue_land_avail),
    .*
);
