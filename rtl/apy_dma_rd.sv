// Read side of the DMA. Read bursts go out on AR in issue order, and RREADY
// stays high because every beat has a row waiting for it in the staging
// buffer, 16 rows per tracking slot. Beats leave the buffer as network flits
// (one per beat, or both halves of a key line together), as dispatcher
// responses in command order, or are dropped when their job was aborted.
module apy_dma_rd
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // AXI4 read channels
    output logic       [            3:0] m_axi_arid,
    output logic       [           63:0] m_axi_araddr,
    output logic       [            7:0] m_axi_arlen,
    output logic       [            2:0] m_axi_arsize,
    output logic       [            1:0] m_axi_arburst,
    output logic       [            3:0] m_axi_arcache,
    output logic       [            2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    input  logic       [            3:0] m_axi_rid,
    input  logic       [          255:0] m_axi_rdata,
    // EXOKAY needs no handling, and RLAST is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [            1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    // tracking slots
    input  logic                         issue_alloc_valid,
    input  logic       [     SLOT_W-1:0] issue_alloc_slot,
    // only a few fields of the new slot are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_info_t                   issue_alloc_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_info_t [BURST_SLOTS-1:0] issue_slot_info,
    input  logic       [BURST_SLOTS-1:0] issue_slot_live,
    input  logic       [BURST_SLOTS-1:0] issue_slot_aborted,
    input  logic       [BURST_SLOTS-1:0] issue_slot_aborting,
    output logic       [BURST_SLOTS-1:0] rd_issue_free,
    output logic       [      CORES-1:0] rd_issue_refund,
    output logic                         rd_issue_ctl_room,
    input  logic       [CMD_ENTRIES-1:0] cmd_entry_stopping,
    // command outcomes
    output logic                         rd_cmd_error_valid,
    output logic       [    ENTRY_W-1:0] rd_cmd_error_entry,
    output logic                         rd_cmd_key_sent_valid,
    output logic       [    ENTRY_W-1:0] rd_cmd_key_sent_entry,
    // network flits
    output logic                         rd_out_valid,
    output flit_hdr_t                    rd_out_hdr,
    output logic                         rd_out_pair,
    input  logic                         out_rd_grant,
    output logic       [     BEAT_W-1:0] rd_out_data,
    // control port write responses
    input  logic       [BURST_SLOTS-1:0] wr_rd_ctl_done,
    input  logic       [BURST_SLOTS-1:0] wr_rd_ctl_error,
    output logic                         dma_disp_rsp_valid,
    output ctl_rsp_t                     dma_disp_rsp
);

  localparam int unsigned CTL_COUNT_W = $clog2(CTL_ORDER_DEPTH + 1);
  localparam int unsigned CORE_W = 4;

  // Address channel
  logic                                                   ar_push;
  logic                                                   ar_pop;
  logic                                                   ar_send_pop;
  logic                                                   ar_skip;
  logic                                                   ar_hold;
  logic                                                   ar_head_valid;
  // FIFO status that only the bound checker reads, and a count not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   ar_push_ready;
  logic      [$clog2(BURST_SLOTS+1)-1:0]                  ar_count;
  logic                                                   ctl_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [               SLOT_W-1:0]                  ar_head;

  // Data capture
  logic                                                   rready;
  logic                                                   r_valid_s1;
  logic      [               SLOT_W-1:0]                  r_id_s1;
  logic      [               BEAT_W-1:0]                  r_data_s1;
  logic                                                   r_error_s1;
  logic      [          BURST_SLOTS-1:0][BURST_LEN_W-1:0] arrived_q;
  logic      [          BURST_SLOTS-1:0][BURST_LEN_W-1:0] drained_q;
  logic      [          BURST_SLOTS-1:0]                  error_q;

  // Drain
  logic      [          BURST_SLOTS-1:0][BURST_LEN_W-1:0] avail_q;
  logic      [          BURST_SLOTS-1:0]                  read_slot;
  logic      [          BURST_SLOTS-1:0]                  net_ready;
  logic      [          BURST_SLOTS-1:0]                  discard_ready;
  logic      [          BURST_SLOTS-1:0]                  net_grant;
  logic      [               SLOT_W-1:0]                  net_index;
  logic                                                   net_fire;
  logic                                                   net_key;
  logic                                                   discard_fire;
  logic                                                   discard_lands;
  logic      [               SLOT_W-1:0]                  discard_index;
  logic                                                   pair_q;
  logic      [               SLOT_W-1:0]                  pair_slot_q;
  flit_hdr_t                                              pair_hdr_q;
  flit_hdr_t                                              net_hdr;
  flit_hdr_t [          BURST_SLOTS-1:0]                  slot_hdr;
  logic      [          BURST_SLOTS-1:0]                  slot_key;
  logic      [          BURST_SLOTS-1:0][    LOCAL_W-1:0] dest_addr_q;
  logic      [          BURST_SLOTS-1:0]                  alloc_q;

  // Control port order and responses
  logic                                                   ctl_push;
  logic                                                   ctl_pop;
  logic                                                   ctl_head_valid;
  logic      [               SLOT_W-1:0]                  ctl_head;
  logic      [          CTL_COUNT_W-1:0]                  ctl_count;
  logic                                                   ctl_read_fire;
  logic                                                   ctl_write_fire;
  logic                                                   ctl_last;
  logic                                                   ctl_error;
  logic                                                   ctl_error_acc_q;
  logic      [            CTL_TAG_W-1:0]                  ctl_tag_s1;
  logic      [            CTL_TAG_W-1:0]                  ctl_tag_s2;
  logic      [            CTL_TAG_W-1:0]                  disp_tag_q;
  logic                                                   ctl_valid_s1;
  logic                                                   ctl_read_s1;
  logic                                                   ctl_error_s1;
  logic                                                   ctl_last_s1;
  logic                                                   ctl_valid_s2;
  logic                                                   ctl_read_s2;
  logic                                                   ctl_error_s2;
  logic                                                   ctl_last_s2;
  logic                                                   disp_valid_q;
  logic                                                   disp_error_q;
  logic                                                   disp_last_q;
  logic      [               BEAT_W-1:0]                  disp_data_q;

  // Staging buffer
  logic                                                   buffer_read;
  logic      [               SLOT_W-1:0]                  buffer_read_slot;
  logic      [         BUFFER_ROW_W-1:0]                  buffer_read_row;
  logic                                                   buffer_read_q;
  logic      [         BUFFER_ROW_W-1:0]                  buffer_read_row_q;
  logic      [         BUFFER_ROW_W-1:0]                  buffer_write_row;
  logic      [               BEAT_W-1:0]                  buffer_read_data;

  // Address channel, one burst per slot in issue order
  assign ar_push = issue_alloc_valid && !issue_alloc_info.write;

  apy_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(BURST_SLOTS)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_push),
      .push_ready(ar_push_ready),
      .push_data (issue_alloc_slot),
      .pop_valid (ar_head_valid),
      .pop_ready (ar_pop),
      .pop_data  (ar_head),
      .count     (ar_count)
  );

  // A burst aborted while queued leaves the queue without an AR. Its beats
  // count as arrived, so the drain below discards them and gives back their
  // landing credits one a cycle, as for a burst that was read.
  assign ar_skip = ar_head_valid && issue_slot_aborting[ar_head];
  assign ar_pop  = ar_send_pop || ar_skip;

  // A burst of a command that an error response of this cycle stops is held
  // back, because its AR would be offered after the response. It leaves the
  // queue as a skip in the next cycle, once the stop has marked its slot.
  assign ar_hold = cmd_entry_stopping[issue_slot_info[ar_head].entry] &&
      !issue_slot_info[ar_head].ctl;

  apy_dma_axi_addr u_ar (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (ar_head_valid && !issue_slot_aborting[ar_head] && !ar_hold),
      .head_slot     (ar_head),
      .head_host_beat(issue_slot_info[ar_head].host_beat),
      .head_len      (issue_slot_info[ar_head].len),
      .head_pop      (ar_send_pop),
      .axi_id        (m_axi_arid),
      .axi_addr      (m_axi_araddr),
      .axi_len       (m_axi_arlen),
      .axi_size      (m_axi_arsize),
      .axi_burst     (m_axi_arburst),
      .axi_cache     (m_axi_arcache),
      .axi_prot      (m_axi_arprot),
      .axi_valid     (m_axi_arvalid),
      .axi_ready     (m_axi_arready)
  );

  // Read data capture. RREADY follows the synchronized reset directly so it
  // is high from the first cycle out of reset.
  assign rready = rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= m_axi_rvalid && rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready) begin
      r_id_s1    <= m_axi_rid;
      r_data_s1  <= m_axi_rdata;
      r_error_s1 <= m_axi_rresp[1];
    end
  end

  assign m_axi_rready = rready;
  assign buffer_write_row = {r_id_s1, arrived_q[r_id_s1][BURST_BEAT_W-1:0]};
  // Errors are reported from the R channel itself, so that a stop reaches the
  // address queues in the cycle after the beat
  assign rd_cmd_error_valid = m_axi_rvalid && rready && m_axi_rresp[1] &&
      !issue_slot_info[m_axi_rid].ctl;
  assign rd_cmd_error_entry = issue_slot_info[m_axi_rid].entry;

  // Beats ready to leave each slot. The count of beats waiting is kept in a
  // register of its own, to keep a subtraction off the drain arbiter.
  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_ready
    logic key;

    assign key = (issue_slot_info[s].op == DMA_KEYLOAD) && !issue_slot_info[s].ctl;
    assign read_slot[s] = issue_slot_live[s] && !issue_slot_info[s].write;
    assign net_ready[s] = read_slot[s] && !issue_slot_aborted[s] && !issue_slot_info[s].ctl &&
        (key ? (avail_q[s] >= BURST_LEN_W'(2)) : (avail_q[s] != '0));
    assign discard_ready[s] = read_slot[s] && issue_slot_aborted[s] && (avail_q[s] != '0) &&
        !(pair_q && (pair_slot_q == SLOT_W'(s)));
  end

  // Control port responses go in command order, from the head of the order FIFO
  assign ctl_push = issue_alloc_valid && issue_alloc_info.ctl;

  apy_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(CTL_ORDER_DEPTH)
  ) u_ctl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctl_push),
      .push_ready(ctl_push_ready),
      .push_data (issue_alloc_slot),
      .pop_valid (ctl_head_valid),
      .pop_ready (ctl_pop),
      .pop_data  (ctl_head),
      .count     (ctl_count)
  );

  // Room for both bursts of a two-beat read that crosses a page
  assign rd_issue_ctl_room = (ctl_count <= CTL_COUNT_W'(CTL_ORDER_DEPTH - 2));

  assign ctl_read_fire = !pair_q && ctl_head_valid && read_slot[ctl_head] &&
      (avail_q[ctl_head] != '0);
  assign ctl_write_fire = ctl_head_valid && issue_slot_live[ctl_head] &&
      issue_slot_info[ctl_head].write && wr_rd_ctl_done[ctl_head];
  assign ctl_last = ctl_write_fire || (issue_slot_info[ctl_head].ctl_last &&
      (drained_q[ctl_head] + 1'b1 == issue_slot_info[ctl_head].len));
  assign ctl_error = ctl_error_acc_q ||
      (ctl_write_fire ? wr_rd_ctl_error[ctl_head] : error_q[ctl_head]);
  assign ctl_pop = ctl_write_fire ||
      (ctl_read_fire && (drained_q[ctl_head] + 1'b1 == issue_slot_info[ctl_head].len));

  // Network drain, whenever no control read holds the buffer's read port
  apy_rr_arb #(
      .N(BURST_SLOTS)
  ) u_net_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (net_ready),
      .advance    (net_fire),
      .grant      (net_grant),
      .grant_index(net_index)
  );

  // Header of each slot's next flit, formed beside the arbiter, so that the
  // one-hot grant only has to pick one
  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_hdr
    assign slot_key[s] = (issue_slot_info[s].op == DMA_KEYLOAD);

    always_comb begin
      slot_hdr[s]        = '0;
      slot_hdr[s].src    = dma_node();
      slot_hdr[s].dst    = core_node(issue_slot_info[s].core);
      slot_hdr[s].ctx    = issue_slot_info[s].ctx;
      slot_hdr[s].job_id = issue_slot_info[s].job_id;
      slot_hdr[s].tag    = issue_slot_info[s].entry;
      slot_hdr[s].addr   = dest_addr_q[s];
      slot_hdr[s].last   = 1'b1;
      unique case (issue_slot_info[s].op)
        DMA_SEED: slot_hdr[s].ftype = FLIT_SEED_WR;
        DMA_PROG: slot_hdr[s].ftype = FLIT_PROG_WR;
        DMA_KEYLOAD: begin
          slot_hdr[s].ftype = FLIT_KEY_WR;
          slot_hdr[s].dst   = bank_node(dest_addr_q[s][3:0]);
          slot_hdr[s].last  = 1'b0;
        end
        default:  slot_hdr[s].ftype = FLIT_SPAD_WR;
      endcase
    end
  end

  always_comb begin
    net_key = 1'b0;
    net_hdr = '0;
    for (int s = 0; s < BURST_SLOTS; s++) begin
      net_key = net_key | (net_grant[s] && slot_key[s]);
      net_hdr = net_hdr | (slot_hdr[s] & {$bits(flit_hdr_t){net_grant[s]}});
    end
  end

  assign rd_out_valid          = pair_q || (!ctl_read_fire && (net_ready != '0));
  assign rd_out_hdr            = pair_q ? pair_hdr_q : net_hdr;
  assign rd_out_pair           = !pair_q && net_key;
  assign net_fire              = !pair_q && !ctl_read_fire && out_rd_grant;

  // A key line is counted when its second flit goes, which is always the cycle
  // after the first, to keep the output arbiter off the command table's
  // counters. The slot stays live through that cycle, so the command cannot
  // finish before the count is in.
  assign rd_cmd_key_sent_valid = pair_q;
  assign rd_cmd_key_sent_entry = pair_hdr_q.tag;

  // Beats of an aborted job are dropped, one a cycle
  always_comb begin
    discard_fire  = 1'b0;
    discard_index = '0;
    for (int s = BURST_SLOTS - 1; s >= 0; s--) begin
      if (discard_ready[s]) begin
        discard_fire  = 1'b1;
        discard_index = SLOT_W'(s);
      end
    end
  end

  // A dropped beat that had a landing credit reserved gives it back
  assign discard_lands = discard_fire && op_lands(issue_slot_info[discard_index].op);

  always_comb begin
    rd_issue_refund = '0;
    for (int c = 0; c < CORES; c++) begin
      if (discard_lands && (issue_slot_info[discard_index].core == CORE_W'(c))) begin
        rd_issue_refund[c] = 1'b1;
      end
    end
  end

  // Second flit of a key line follows the first in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q      <= 1'b0;
      pair_slot_q <= '0;
      pair_hdr_q  <= '0;
    end else if (pair_q) begin
      if (out_rd_grant) pair_q <= 1'b0;
    end else if (net_fire && net_key) begin
      pair_q          <= 1'b1;
      pair_slot_q     <= net_index;
      pair_hdr_q      <= net_hdr;
      pair_hdr_q.last <= 1'b1;
    end
  end

  // Slot allocated in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_q <= '0;
    else alloc_q <= issue_alloc_valid ? (BURST_SLOTS'(1) << issue_alloc_slot) : '0;
  end

  // Per-slot counters and frees
  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_slot
    logic take;
    logic arrive;

    assign take = (pair_q && out_rd_grant && (pair_slot_q == SLOT_W'(s))) ||
        (ctl_read_fire && (ctl_head == SLOT_W'(s))) || (net_fire && net_grant[s]) ||
        (discard_fire && (discard_index == SLOT_W'(s)));
    assign arrive = r_valid_s1 && (r_id_s1 == SLOT_W'(s));

    assign rd_issue_free[s] = (take && (drained_q[s] + 1'b1 == issue_slot_info[s].len)) ||
        (ctl_write_fire && (ctl_head == SLOT_W'(s)));

    // Local address of the next flit, a key line steps after its second beat. It is loaded
    // from the slot record a cycle after allocation, to keep the issue choice off these
    // registers. No beat can arrive or leave before, because the burst's AR has not gone
    // out and the previous burst left nothing waiting.
    always_ff @(posedge clk) begin
      if (alloc_q[s]) begin
        dest_addr_q[s] <= issue_slot_info[s].local_addr;
      end else if (take && ((issue_slot_info[s].op != DMA_KEYLOAD) || drained_q[s][0])) begin
        dest_addr_q[s] <= dest_addr_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrived_q[s] <= '0;
        drained_q[s] <= '0;
        avail_q[s]   <= '0;
        error_q[s]   <= 1'b0;
      end else if (alloc_q[s]) begin
        // Cleared a cycle after allocation, like the address above. The previous burst left
        // nothing waiting, and a skip of the new burst can already come in this cycle.
        arrived_q[s] <= '0;
        drained_q[s] <= '0;
        avail_q[s]   <= (ar_skip && (ar_head == SLOT_W'(s))) ? issue_slot_info[s].len : '0;
        error_q[s]   <= 1'b0;
      end else begin
        if (arrive) begin
          arrived_q[s] <= arrived_q[s] + 1'b1;
          if (r_error_s1) error_q[s] <= 1'b1;
        end
        if (take) drained_q[s] <= drained_q[s] + 1'b1;
        if (ar_skip && (ar_head == SLOT_W'(s))) avail_q[s] <= issue_slot_info[s].len;
        else if (arrive && !take) avail_q[s] <= avail_q[s] + 1'b1;
        else if (take && !arrive) avail_q[s] <= avail_q[s] - 1'b1;
      end
    end
  end

  // Staging buffer
  always_comb begin
    buffer_read_slot = net_index;
    if (pair_q) buffer_read_slot = pair_slot_q;
    else if (ctl_read_fire) buffer_read_slot = ctl_head;
  end

  assign buffer_read = pair_q || ctl_read_fire || net_fire;
  assign buffer_read_row = {buffer_read_slot, drained_q[buffer_read_slot][BURST_BEAT_W-1:0]};

  // The row is registered before the read, to keep the drain choice off the
  // macro's address setup. Data comes two cycles after the take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_read_q <= 1'b0;
    else buffer_read_q <= buffer_read;
  end

  always_ff @(posedge clk) begin
    if (buffer_read) buffer_read_row_q <= buffer_read_row;
  end

  apy_ram_1r1w #(
      .DEPTH (BUFFER_ROWS),
      .WIDTH (BEAT_W),
      .MASK_W(1)
  ) u_buffer (
      .clk         (clk),
      .write_enable(r_valid_s1),
      .write_addr  (buffer_write_row),
      .write_mask  (1'b1),
      .write_data  (r_data_s1),
      .read_enable (buffer_read_q),
      .read_addr   (buffer_read_row_q),
      .read_data   (buffer_read_data)
  );

  assign rd_out_data = buffer_read_data;

  // Dispatcher responses, aligned with the buffer's read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_error_acc_q <= 1'b0;
      ctl_tag_s1      <= '0;
      ctl_tag_s2      <= '0;
      disp_tag_q      <= '0;
      ctl_valid_s1    <= 1'b0;
      ctl_read_s1     <= 1'b0;
      ctl_error_s1    <= 1'b0;
      ctl_last_s1     <= 1'b0;
      ctl_valid_s2    <= 1'b0;
      ctl_read_s2     <= 1'b0;
      ctl_error_s2    <= 1'b0;
      ctl_last_s2     <= 1'b0;
      disp_valid_q    <= 1'b0;
      disp_error_q    <= 1'b0;
      disp_last_q     <= 1'b0;
    end else begin
      ctl_valid_s1 <= ctl_read_fire || ctl_write_fire;
      if (ctl_read_fire || ctl_write_fire) begin
        ctl_error_acc_q <= ctl_last ? 1'b0 : ctl_error;
        ctl_read_s1     <= ctl_read_fire;
        ctl_tag_s1      <= issue_slot_info[ctl_head].ctl_tag;
        ctl_error_s1    <= ctl_error;
        ctl_last_s1     <= ctl_last;
      end
      ctl_valid_s2 <= ctl_valid_s1;
      if (ctl_valid_s1) begin
        ctl_read_s2  <= ctl_read_s1;
        ctl_tag_s2   <= ctl_tag_s1;
        ctl_error_s2 <= ctl_error_s1;
        ctl_last_s2  <= ctl_last_s1;
      end
      disp_valid_q <= ctl_valid_s2;
      if (ctl_valid_s2) begin
        disp_tag_q   <= ctl_tag_s2;
        disp_error_q <= ctl_error_s2;
        disp_last_q  <= ctl_last_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_valid_s2) disp_data_q <= ctl_read_s2 ? buffer_read_data : '0;
  end

  assign dma_disp_rsp_valid = disp_valid_q;
  assign dma_disp_rsp = '{
          tag: disp_tag_q,
          error: disp_error_q,
          last: disp_last_q,
          data: disp_data_q
      };

endmodule
