// Write side of the DMA. A write burst first gathers its beats into the
// gather buffer (16 rows per tracking slot) by sending scratchpad or key-line
// read requests, whose responses come back on the response plane. Once every
// beat is in, the burst's AW goes out and W follows without a gap, so the
// interconnect never waits on the network. Dispatcher writes carry their one
// beat inline.
module apy_dma_wr
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // AXI4 write channels
    output logic       [            3:0] m_axi_awid,
    output logic       [           63:0] m_axi_awaddr,
    output logic       [            7:0] m_axi_awlen,
    output logic       [            2:0] m_axi_awsize,
    output logic       [            1:0] m_axi_awburst,
    output logic       [            3:0] m_axi_awcache,
    output logic       [            2:0] m_axi_awprot,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic       [          255:0] m_axi_wdata,
    output logic       [           31:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic       [            3:0] m_axi_bid,
    // EXOKAY needs no handling
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [            1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    // tracking slots
    input  logic                         issue_alloc_valid,
    input  logic       [     SLOT_W-1:0] issue_alloc_slot,
    // only a few fields of the new slot are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_info_t                   issue_alloc_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [     BEAT_W-1:0] issue_alloc_data,
    input  slot_info_t [BURST_SLOTS-1:0] issue_slot_info,
    input  logic       [BURST_SLOTS-1:0] issue_slot_live,
    input  logic       [BURST_SLOTS-1:0] issue_slot_aborted,
    input  logic       [BURST_SLOTS-1:0] issue_slot_aborting,
    input  logic       [      CORES-1:0] issue_land_avail,
    output logic       [BURST_SLOTS-1:0] wr_issue_free,
    input  logic       [CMD_ENTRIES-1:0] cmd_entry_stopping,
    // command outcomes
    output logic                         wr_cmd_error_valid,
    output logic       [    ENTRY_W-1:0] wr_cmd_error_entry,
    output key_event_t                   wr_cmd_key,
    output logic       [BURST_SLOTS-1:0] wr_rd_ctl_done,
    output logic       [BURST_SLOTS-1:0] wr_rd_ctl_error,
    // gather requests
    output logic                         wr_out_valid,
    output flit_hdr_t                    wr_out_hdr,
    input  logic                         out_wr_grant,
    // response plane
    input  flit_t                        noc_dma_rsp_flit,
    input  logic                         noc_dma_rsp_valid,
    output logic                         dma_noc_rsp_credit
);

  localparam int unsigned W_COUNT_W = $clog2(W_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [SLOT_W-1:0] slot;
    logic              last;
  } w_entry_t;

  // Gather requests
  logic       [                BURST_SLOTS-1:0]                  write_slot;
  logic       [                BURST_SLOTS-1:0]                  gather_ready;
  // the arbiter's index is used, not its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [                BURST_SLOTS-1:0]                  gather_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                     SLOT_W-1:0]                  gather_index;
  logic                                                          gather_key;
  logic       [                BURST_SLOTS-1:0]                  key_slot;
  logic       [                BURST_SLOTS-1:0][    LOCAL_W-1:0] gather_addr_q;
  logic       [                BURST_SLOTS-1:0][    LOCAL_W-1:0] gather_addr;
  logic       [                BURST_SLOTS-1:0]                  alloc_q;
  logic       [                  MAX_CORES-1:0]                  land_avail_wide;
  logic       [                BURST_SLOTS-1:0][BURST_LEN_W-1:0] requested_q;
  logic       [                BURST_SLOTS-1:0][BURST_LEN_W-1:0] gathered_q;
  logic       [                BURST_SLOTS-1:0]                  aw_pushed_q;
  logic       [                BURST_SLOTS-1:0]                  aw_sent_q;
  logic       [                BURST_SLOTS-1:0]                  aw_dropped_q;
  logic       [                BURST_SLOTS-1:0]                  ctl_done_q;
  logic       [                BURST_SLOTS-1:0]                  ctl_error_q;

  // Response plane
  logic                                                          rsp_head_valid;
  flit_t                                                         rsp_head;
  logic                                                          rsp_pop;
  logic                                                          rsp_credit_q;
  logic                                                          ctl_insert;
  // A response needs only the local address and entry of its slot, and its
  // offset from the burst start always fits in the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  slot_info_t                                                    rsp_info;
  logic       [                    LOCAL_W-1:0]                  rsp_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // FIFO status that only the bound checker reads, and counts not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                          rsp_push_ready;
  logic                                                          aw_push_ready;
  logic                                                          w_order_push_ready;
  logic                                                          w_push_ready;
  logic       [$clog2(DMA_INIT_RX_DEPTH+1)-1:0]                  rsp_count;
  logic       [      $clog2(BURST_SLOTS+1)-1:0]                  aw_count;
  logic       [      $clog2(BURST_SLOTS+1)-1:0]                  w_order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                          rsp_is_data;
  logic                                                          rsp_is_key_data;
  logic                                                          rsp_is_ack;

  // Gather buffer write stage
  logic                                                          fill_valid_s1;
  logic       [                     SLOT_W-1:0]                  fill_slot_s1;
  logic       [               BURST_BEAT_W-1:0]                  fill_beat_s1;
  logic       [                     BEAT_W-1:0]                  fill_data_s1;
  logic                                                          fill_complete;
  key_event_t                                                    key_s1;

  // Address and data channels
  logic                                                          aw_head_valid;
  logic       [                     SLOT_W-1:0]                  aw_head;
  logic                                                          aw_pop;
  logic                                                          aw_send_pop;
  logic                                                          aw_skip;
  logic                                                          aw_hold;
  logic                                                          w_skip;
  logic                                                          w_order_valid;
  logic       [                     SLOT_W-1:0]                  w_order_head;
  logic                                                          w_order_pop;
  logic       [               BURST_BEAT_W-1:0]                  w_beat_q;
  logic                                                          w_issue;
  logic                                                          w_last;
  logic                                                          w_valid_s1;
  logic                                                          w_last_s1;
  logic       [                     SLOT_W-1:0]                  w_slot_s1;
  logic                                                          w_strobe;
  logic                                                          w_shown_q;
  logic                                                          w_shown_strobe_q;
  logic       [                  W_COUNT_W-1:0]                  w_count;
  w_entry_t                                                      w_push_entry;
  w_entry_t                                                      w_head;
  logic                                                          bready;

  logic       [                     BEAT_W-1:0]                  buffer_read_data;

  // Slots that still need requests sent
  assign land_avail_wide = MAX_CORES'(issue_land_avail);

  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_ready
    assign key_slot[s] = (issue_slot_info[s].op == DMA_KEYSTORE);
    assign write_slot[s] = issue_slot_live[s] && issue_slot_info[s].write &&
        !issue_slot_info[s].ctl;
    assign gather_ready[s] = write_slot[s] && !issue_slot_aborted[s] &&
        (requested_q[s] < issue_slot_info[s].len) &&
        (key_slot[s] || land_avail_wide[issue_slot_info[s].core]);
  end

  apy_rr_arb #(
      .N(BURST_SLOTS)
  ) u_gather_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (gather_ready),
      .advance    (out_wr_grant),
      .grant      (gather_grant),
      .grant_index(gather_index)
  );

  assign gather_key = (issue_slot_info[gather_index].op == DMA_KEYSTORE);

  // Scratchpad and key reads carry the slot as tag, so responses find their rows
  always_comb begin
    wr_out_hdr        = '0;
    wr_out_hdr.src    = dma_node();
    wr_out_hdr.ctx    = issue_slot_info[gather_index].ctx;
    wr_out_hdr.job_id = issue_slot_info[gather_index].job_id;
    wr_out_hdr.tag    = gather_index;
    wr_out_hdr.last   = 1'b1;
    if (gather_key) begin
      wr_out_hdr.dst   = bank_node(gather_addr[gather_index][3:0]);
      wr_out_hdr.ftype = FLIT_KEY_RD;
      wr_out_hdr.addr  = gather_addr[gather_index];
    end else begin
      wr_out_hdr.dst   = core_node(issue_slot_info[gather_index].core);
      wr_out_hdr.ftype = FLIT_SPAD_RD;
      wr_out_hdr.addr  = gather_addr[gather_index];
    end
  end

  assign wr_out_valid = (gather_ready != '0);

  // Response receive FIFO, drained every cycle but one per dispatcher write
  apy_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(DMA_INIT_RX_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(noc_dma_rsp_valid),
      .push_ready(rsp_push_ready),
      .push_data (noc_dma_rsp_flit),
      .pop_valid (rsp_head_valid),
      .pop_ready (rsp_pop),
      .pop_data  (rsp_head),
      .count     (rsp_count)
  );

  assign ctl_insert = issue_alloc_valid && issue_alloc_info.ctl && issue_alloc_info.write;
  assign rsp_pop = rsp_head_valid && !ctl_insert;
  assign rsp_info = issue_slot_info[rsp_head.hdr.tag];
  assign rsp_offset = rsp_head.hdr.addr - rsp_info.local_addr;
  assign rsp_is_data = (rsp_head.hdr.ftype == FLIT_SPAD_RD_DATA);
  assign rsp_is_key_data = (rsp_head.hdr.ftype == FLIT_KEY_RD_DATA);
  assign rsp_is_ack = (rsp_head.hdr.ftype == FLIT_KEY_WR_ACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credit_q  <= 1'b0;
      fill_valid_s1 <= 1'b0;
      fill_slot_s1  <= '0;
      fill_beat_s1  <= '0;
      key_s1        <= '0;
    end else begin
      rsp_credit_q  <= rsp_pop;
      fill_valid_s1 <= ctl_insert || (rsp_pop && (rsp_is_data || rsp_is_key_data));
      if (ctl_insert) begin
        fill_slot_s1 <= issue_alloc_slot;
        fill_beat_s1 <= '0;
      end else if (rsp_pop) begin
        fill_slot_s1 <= rsp_head.hdr.tag;
        fill_beat_s1 <= rsp_is_key_data ? {rsp_offset[BURST_BEAT_W-2:0], rsp_head.hdr.last} :
            rsp_offset[BURST_BEAT_W-1:0];
      end

      // Faults count once per key line, on its second flit
      key_s1.valid <= rsp_pop && (rsp_is_ack || (rsp_is_key_data && rsp_head.hdr.last));
      key_s1.ack   <= rsp_is_ack;
      key_s1.fault <= rsp_head.hdr.fault;
      key_s1.entry <= rsp_is_ack ? rsp_head.hdr.tag : rsp_info.entry;
      key_s1.line  <= rsp_head.hdr.addr[11:0];
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_insert) fill_data_s1 <= issue_alloc_data;
    else if (rsp_pop) fill_data_s1 <= rsp_head.data;
  end

  assign dma_noc_rsp_credit = rsp_credit_q;
  assign wr_cmd_key = key_s1;

  // A burst is complete when its last beat is written
  assign fill_complete = fill_valid_s1 && !issue_slot_aborted[fill_slot_s1] &&
      (gathered_q[fill_slot_s1] + 1'b1 == issue_slot_info[fill_slot_s1].len);

  // Per-slot state
  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_slot
    logic alloc;
    logic request_sent;
    logic fill;
    logic b_hit;

    assign alloc = issue_alloc_valid && (issue_alloc_slot == SLOT_W'(s));
    assign request_sent = out_wr_grant && (gather_index == SLOT_W'(s));
    assign fill = fill_valid_s1 && (fill_slot_s1 == SLOT_W'(s));
    assign b_hit = m_axi_bvalid && bready && (m_axi_bid == SLOT_W'(s));

    // Next beat or key line to ask for. The start is taken from the slot
    // record in the cycle after allocation, to keep the issue choice off these
    // registers, and a request in that cycle reads the record directly.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) alloc_q[s] <= 1'b0;
      else alloc_q[s] <= alloc;
    end

    assign gather_addr[s] = alloc_q[s] ? issue_slot_info[s].local_addr : gather_addr_q[s];

    always_ff @(posedge clk) begin
      if (request_sent) gather_addr_q[s] <= gather_addr[s] + 1'b1;
      else if (alloc_q[s]) gather_addr_q[s] <= issue_slot_info[s].local_addr;
    end

    // An aborted burst that never reached the AW queue is freed once its
    // responses are in, and one dropped from the queue once its turn for W is
    // passed, so the slot is not reused while the W order still names it.
    assign wr_issue_free[s] = (b_hit && !issue_slot_info[s].ctl) ||
        (write_slot[s] && issue_slot_aborted[s] && !aw_pushed_q[s] &&
         (gathered_q[s] == requested_q[s])) ||
        (w_skip && (w_order_head == SLOT_W'(s)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        requested_q[s] <= '0;
        gathered_q[s] <= '0;
        aw_pushed_q[s] <= 1'b0;
        aw_sent_q[s] <= 1'b0;
        aw_dropped_q[s] <= 1'b0;
        ctl_done_q[s] <= 1'b0;
        ctl_error_q[s] <= 1'b0;
      end else if (alloc) begin
        requested_q[s] <= '0;
        gathered_q[s] <= '0;
        aw_pushed_q[s] <= 1'b0;
        aw_sent_q[s] <= 1'b0;
        aw_dropped_q[s] <= 1'b0;
        ctl_done_q[s] <= 1'b0;
        ctl_error_q[s] <= 1'b0;
      end else begin
        if (request_sent) begin
          requested_q[s] <= requested_q[s] + (key_slot[s] ? BURST_LEN_W'(2) : BURST_LEN_W'(1));
        end
        if (fill) gathered_q[s] <= gathered_q[s] + 1'b1;
        if (fill_complete && (fill_slot_s1 == SLOT_W'(s))) aw_pushed_q[s] <= 1'b1;
        if (m_axi_awvalid && m_axi_awready && (m_axi_awid == SLOT_W'(s))) aw_sent_q[s] <= 1'b1;
        if (aw_skip && (aw_head == SLOT_W'(s))) aw_dropped_q[s] <= 1'b1;
        if (b_hit) begin
          ctl_done_q[s]  <= 1'b1;
          ctl_error_q[s] <= m_axi_bresp[1];
        end
      end
    end
  end

  assign wr_rd_ctl_done  = ctl_done_q;
  assign wr_rd_ctl_error = ctl_error_q;

  // Address channel
  apy_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(BURST_SLOTS)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_complete),
      .push_ready(aw_push_ready),
      .push_data (fill_slot_s1),
      .pop_valid (aw_head_valid),
      .pop_ready (aw_pop),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  // A burst aborted while queued leaves the queue without an AW
  assign aw_skip = aw_head_valid && issue_slot_aborting[aw_head];
  assign aw_pop  = aw_send_pop || aw_skip;

  // Held back in the cycle of an error response that stops its command, as on AR
  assign aw_hold = cmd_entry_stopping[issue_slot_info[aw_head].entry] &&
      !issue_slot_info[aw_head].ctl;

  apy_dma_axi_addr u_aw (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (aw_head_valid && !issue_slot_aborting[aw_head] && !aw_hold),
      .head_slot     (aw_head),
      .head_host_beat(issue_slot_info[aw_head].host_beat),
      .head_len      (issue_slot_info[aw_head].len),
      .head_pop      (aw_send_pop),
      .axi_id        (m_axi_awid),
      .axi_addr      (m_axi_awaddr),
      .axi_len       (m_axi_awlen),
      .axi_size      (m_axi_awsize),
      .axi_burst     (m_axi_awburst),
      .axi_cache     (m_axi_awcache),
      .axi_prot      (m_axi_awprot),
      .axi_valid     (m_axi_awvalid),
      .axi_ready     (m_axi_awready)
  );

  // Write data in AW order, each burst only after its own AW. A burst whose AW
  // was dropped is passed over.
  apy_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(BURST_SLOTS)
  ) u_w_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_complete),
      .push_ready(w_order_push_ready),
      .push_data (fill_slot_s1),
      .pop_valid (w_order_valid),
      .pop_ready (w_order_pop),
      .pop_data  (w_order_head),
      .count     (w_order_count)
  );

  assign w_issue = w_order_valid && aw_sent_q[w_order_head] &&
      (W_COUNT_W'(w_count) + W_COUNT_W'(w_valid_s1) < W_COUNT_W'(W_FIFO_DEPTH));
  assign w_last = (BURST_LEN_W'(w_beat_q) + 1'b1 == issue_slot_info[w_order_head].len);
  assign w_skip = w_order_valid && aw_dropped_q[w_order_head];
  assign w_order_pop = (w_issue && w_last) || w_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q   <= '0;
      w_valid_s1 <= 1'b0;
      w_last_s1  <= 1'b0;
      w_slot_s1  <= '0;
    end else begin
      w_valid_s1 <= w_issue;
      if (w_issue) begin
        w_beat_q  <= w_last ? '0 : w_beat_q + 1'b1;
        w_last_s1 <= w_last;
        w_slot_s1 <= w_order_head;
      end
    end
  end

  assign w_push_entry = '{data: buffer_read_data, slot: w_slot_s1, last: w_last_s1};

  apy_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_valid_s1),
      .push_ready(w_push_ready),
      .push_data (w_push_entry),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     (w_count)
  );

  // Strobes are decided on the way out, so beats queued when their burst is
  // aborted lose them. The slot stays allocated, and its abort flag set, until
  // its last beat has left. A beat already on the bus keeps the strobe it was
  // shown with, because AXI holds it stable until WREADY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_shown_q        <= 1'b0;
      w_shown_strobe_q <= 1'b0;
    end else begin
      w_shown_q        <= m_axi_wvalid && !m_axi_wready;
      w_shown_strobe_q <= w_strobe;
    end
  end

  assign w_strobe = w_shown_q ? w_shown_strobe_q : !issue_slot_aborted[w_head.slot];

  assign m_axi_wdata = w_head.data;
  assign m_axi_wstrb = {32{w_strobe}};
  assign m_axi_wlast = w_head.last;

  // Write responses, BREADY high from the first cycle out of reset
  assign bready = rst_n;

  assign m_axi_bready = bready;
  assign wr_cmd_error_valid = m_axi_bvalid && bready && m_axi_bresp[1] &&
      !issue_slot_info[m_axi_bid].ctl;
  assign wr_cmd_error_entry = issue_slot_info[m_axi_bid].entry;

  // Gather buffer
  apy_ram_1r1w #(
      .DEPTH (BUFFER_ROWS),
      .WIDTH (BEAT_W),
      .MASK_W(1)
  ) u_buffer (
      .clk         (clk),
      .write_enable(fill_valid_s1),
      .write_addr  ({fill_slot_s1, fill_beat_s1}),
      .write_mask  (1'b1),
      .write_data  (fill_data_s1),
      .read_enable (w_issue),
      .read_addr   ({w_order_head, w_beat_q}),
      .read_data   (buffer_read_data)
  );

endmodule
