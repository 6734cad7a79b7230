// Write half of the RNS DMA. Completion writes and output blocks share the AW channel by
// round robin. An output block issues its AW and then streams its eight beats out of the
// output buffer through a small W FIFO, so the burst has no gaps of its own making. B
// responses return in issue order on ID 0 and are matched against a FIFO of issued bursts,
// and a job's end marker waits, by burst count, until every write before it is answered and
// no data error of its job is still to be reported.
module apy_rns_dma_wr
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned BURSTS = WRITE_BURSTS
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic           [        JOBS-1:0] job_stopped,
    input  logic           [        JOBS-1:0] job_error_open,
    // completion writes of the control port
    input  logic                              ctl_wr_valid,
    output logic                              ctl_wr_ready,
    input  logic           [            63:5] ctl_wr_addr,
    input  logic           [      BEAT_W-1:0] ctl_wr_data,
    output logic                              wr_ctl_done_valid,
    output logic                              wr_ctl_done_error,
    // output blocks and end markers
    input  logic                              ctrl_dma_write_valid,
    output logic                              dma_ctrl_write_ready,
    input  rns_write_req_t                    ctrl_dma_write,
    output logic                              dma_ctrl_writes_done_valid,
    output rns_job_event_t                    dma_ctrl_writes_done,
    output logic                              wr_error_valid,
    output logic           [       JOB_W-1:0] wr_error_job,
    // output buffer
    input  logic                              obuf_dma_block_valid,
    output logic                              dma_obuf_read_valid,
    output logic           [BEAT_INDEX_W-1:0] dma_obuf_read_beat,
    input  logic           [      BEAT_W-1:0] obuf_dma_read_data,
    output logic                              dma_obuf_pop,
    // AXI4 write channels
    output logic           [             3:0] m_axi_awid,
    output logic           [            63:0] m_axi_awaddr,
    output logic           [             7:0] m_axi_awlen,
    output logic           [             2:0] m_axi_awsize,
    output logic           [             1:0] m_axi_awburst,
    output logic           [             3:0] m_axi_awcache,
    output logic           [             2:0] m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic           [      BEAT_W-1:0] m_axi_wdata,
    output logic           [            31:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic                              b_error,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SRC_CTL = 0;
  localparam int unsigned SRC_DATA = 1;
  localparam int unsigned COUNT_W = $clog2(BURSTS + 1);
  // Burst sequence numbers wrap well past the bursts in flight
  localparam int unsigned SEQ_W = COUNT_W + 1;
  localparam int unsigned W_DEPTH = apy_dma_pkg::W_FIFO_DEPTH;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned HOST_BEAT_W = apy_dma_pkg::HOST_BEAT_W;
  localparam int unsigned BURST_LEN_W = apy_dma_pkg::BURST_LEN_W;
  localparam int unsigned MARKERS = JOBS;

  // Issued burst awaiting its B response
  typedef struct packed {
    logic             ctl;
    logic [JOB_W-1:0] job;
  } burst_t;

  // W beat
  typedef struct packed {
    logic              ctl;
    logic [JOB_W-1:0]  job;
    logic              last;
    logic [BEAT_W-1:0] data;
  } wbeat_t;

  // End of a job's writes, closed once the bursts before it are answered
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [SEQ_W-1:0] seq;
  } marker_t;

  // Issue
  logic    [          SOURCES-1:0] source_request;
  logic    [          SOURCES-1:0] source_grant;
  // The grant index is not needed beside the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            source_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            idle;
  logic                            bus_free;
  logic                            write_stopped;
  logic                            w_strobe_off;
  logic                            w_shown_q;
  logic                            w_strobe_off_q;
  logic                            data_can;
  logic                            ctl_fire;
  logic                            data_fire;
  logic                            block_fire;
  logic                            drop_fire;
  logic                            marker_fire;
  logic                            aw_push;
  logic    [      HOST_BEAT_W-1:0] aw_host_beat;
  logic    [      BURST_LEN_W-1:0] aw_len;
  // The AW register always takes the burst, because a burst issues only while it is free
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            aw_load;
  /* verilator lint_on UNUSEDSIGNAL */

  // Block streaming
  logic                            stream_active_q;
  logic    [     BEAT_INDEX_W-1:0] stream_beat_q;
  logic    [            JOB_W-1:0] stream_job_q;
  logic                            stream_read;
  logic                            read_pending_s1;
  logic                            read_last_s1;
  logic                            pop_s1;

  // W FIFO
  logic                            w_push;
  wbeat_t                          w_push_beat;
  // Ready is implied by the count check before every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            w_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            w_head_valid;
  wbeat_t                          w_head;
  logic    [        W_COUNT_W-1:0] w_count;
  logic                            w_fire;
  logic    [          COUNT_W-1:0] aw_ahead_q;
  logic                            aw_fire;
  logic                            wlast_fire;

  // Responses
  logic                            b_push_ready;
  burst_t                          b_head;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            b_head_valid;
  logic    [          COUNT_W-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            b_fire;
  logic    [            SEQ_W-1:0] issued_q;
  logic    [            SEQ_W-1:0] answered_q;
  logic                            marker_push_ready;
  logic                            marker_head_valid;
  marker_t                         marker_head;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(MARKERS+1)-1:0] marker_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            marker_done;
  logic    [            SEQ_W-1:0] marker_ahead;
  logic    [             JOBS-1:0] job_error_q;
  logic                            ctl_done_q;
  logic                            ctl_error_q;
  logic                            data_error_q;
  logic    [            JOB_W-1:0] data_error_job_q;

  // Issue conditions. A new write starts only when the previous block has been read and
  // popped, so W beats enter their FIFO in AW order.
  assign idle = !stream_active_q && !pop_s1;
  assign bus_free = idle && !m_axi_awvalid && b_push_ready && (w_count < W_COUNT_W'(W_DEPTH));
  assign write_stopped = job_stopped[ctrl_dma_write.job];

  always_comb begin
    if (ctrl_dma_write.end_marker) begin
      data_can = marker_push_ready;
    end else begin
      data_can = obuf_dma_block_valid && idle && (write_stopped || bus_free);
    end
  end

  assign source_request[SRC_CTL]  = rst_n && ctl_wr_valid && bus_free;
  assign source_request[SRC_DATA] = rst_n && ctrl_dma_write_valid && data_can;

  apy_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (ctl_fire || data_fire),
      .grant      (source_grant),
      .grant_index(source_grant_index)
  );

  assign ctl_wr_ready = source_grant[SRC_CTL];
  assign dma_ctrl_write_ready = source_grant[SRC_DATA];
  assign ctl_fire = source_grant[SRC_CTL];
  assign data_fire = source_grant[SRC_DATA];
  assign marker_fire = data_fire && ctrl_dma_write.end_marker;
  assign drop_fire = data_fire && !ctrl_dma_write.end_marker && write_stopped;
  assign block_fire = data_fire && !ctrl_dma_write.end_marker && !write_stopped;

  // Address channel
  assign aw_push = ctl_fire || block_fire;
  assign aw_host_beat = ctl_fire ? ctl_wr_addr[63:5] : {ctrl_dma_write.host_addr, 3'b000};
  assign aw_len = ctl_fire ? BURST_LEN_W'(1) : BURST_LEN_W'(TILE_BEATS);

  apy_dma_axi_addr u_aw (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (aw_push),
      .head_slot     ('0),
      .head_host_beat(aw_host_beat),
      .head_len      (aw_len),
      .head_pop      (aw_load),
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

  // Block streaming: one read a cycle while the W FIFO has room for its data
  assign stream_read = stream_active_q &&
      ((w_count + W_COUNT_W'(read_pending_s1)) < W_COUNT_W'(W_DEPTH));
  assign dma_obuf_read_valid = stream_read;
  assign dma_obuf_read_beat = stream_beat_q;
  assign dma_obuf_pop = pop_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_active_q <= 1'b0;
      stream_beat_q   <= '0;
      stream_job_q    <= '0;
      read_pending_s1 <= 1'b0;
      read_last_s1    <= 1'b0;
      pop_s1          <= 1'b0;
    end else begin
      read_pending_s1 <= stream_read;
      read_last_s1 <= stream_read && (stream_beat_q == BEAT_INDEX_W'(TILE_BEATS - 1));
      pop_s1 <= drop_fire || (stream_read && (stream_beat_q == BEAT_INDEX_W'(TILE_BEATS - 1)));
      if (block_fire) begin
        stream_active_q <= 1'b1;
        stream_beat_q   <= '0;
        stream_job_q    <= ctrl_dma_write.job;
      end else if (stream_read) begin
        stream_active_q <= (stream_beat_q != BEAT_INDEX_W'(TILE_BEATS - 1));
        stream_beat_q   <= stream_beat_q + 1'b1;
      end
    end
  end

  // W beats: a completion record goes in at issue, a block's beats as they are read
  always_comb begin
    w_push_beat = '0;
    if (ctl_fire) begin
      w_push_beat.ctl  = 1'b1;
      w_push_beat.last = 1'b1;
      w_push_beat.data = ctl_wr_data;
    end else begin
      w_push_beat.job  = stream_job_q;
      w_push_beat.last = read_last_s1;
      w_push_beat.data = obuf_dma_read_data;
    end
  end

  assign w_push = ctl_fire || read_pending_s1;

  apy_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_push),
      .push_ready(w_push_ready),
      .push_data (w_push_beat),
      .pop_valid (w_head_valid),
      .pop_ready (m_axi_wready && (aw_ahead_q != '0)),
      .pop_data  (w_head),
      .count     (w_count)
  );

  // A burst's beats follow its AW. Beats of a job stopped after its AW go out with no
  // byte enabled, which keeps the burst whole on the bus.
  assign m_axi_wvalid = w_head_valid && (aw_ahead_q != '0);
  assign m_axi_wdata = w_head.data;
  assign m_axi_wlast = w_head.last;
  assign m_axi_wstrb = w_strobe_off ? '0 : '1;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign wlast_fire = w_fire && w_head.last;

  // A beat keeps the strobes it was first shown with until it is taken
  assign w_strobe_off = w_shown_q ? w_strobe_off_q : !w_head.ctl && job_stopped[w_head.job];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_shown_q      <= 1'b0;
      w_strobe_off_q <= 1'b0;
    end else begin
      w_shown_q      <= m_axi_wvalid && !m_axi_wready;
      w_strobe_off_q <= w_strobe_off;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_fire != wlast_fire) begin
      aw_ahead_q <= aw_fire ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  // Bursts awaiting B, in issue order
  apy_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURSTS)
  ) u_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_push),
      .push_ready(b_push_ready),
      .push_data ({ctl_fire, ctl_fire ? JOB_W'(0) : ctrl_dma_write.job}),
      .pop_valid (b_head_valid),
      .pop_ready (b_fire),
      .pop_data  (b_head),
      .count     (b_count)
  );

  assign m_axi_bready = rst_n;
  assign b_fire = m_axi_bvalid && rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q         <= '0;
      answered_q       <= '0;
      ctl_done_q       <= 1'b0;
      ctl_error_q      <= 1'b0;
      data_error_q     <= 1'b0;
      data_error_job_q <= '0;
    end else begin
      if (aw_push) issued_q <= issued_q + 1'b1;
      if (b_fire) answered_q <= answered_q + 1'b1;
      ctl_done_q   <= b_fire && b_head.ctl;
      data_error_q <= b_fire && !b_head.ctl && b_error;
      if (b_fire) begin
        ctl_error_q      <= b_error;
        data_error_job_q <= b_head.job;
      end
    end
  end

  assign wr_ctl_done_valid = ctl_done_q;
  assign wr_ctl_done_error = ctl_error_q;
  assign wr_error_valid = data_error_q;
  assign wr_error_job = data_error_job_q;

  // End markers
  apy_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(MARKERS)
  ) u_marker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(marker_fire),
      .push_ready(marker_push_ready),
      .push_data ({ctrl_dma_write.job, issued_q}),
      .pop_valid (marker_head_valid),
      .pop_ready (marker_done),
      .pop_data  (marker_head),
      .count     (marker_count)
  );

  // Two markers of one count can stand back to back, and an answer in the cycle
  // the first completes moves the count past the second, so a marker is done
  // once the answers have reached its count, not only when they equal it
  assign marker_ahead = marker_head.seq - answered_q;
  assign marker_done = marker_head_valid && !job_error_open[marker_head.job] &&
      ((marker_ahead == '0) || marker_ahead[SEQ_W-1]);
  assign dma_ctrl_writes_done_valid = marker_done;
  assign dma_ctrl_writes_done.job = marker_head.job;

  // A marker waits while an error of its job is open, so the flag already holds every error
  assign dma_ctrl_writes_done.error = job_error_q[marker_head.job];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_error_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        if (marker_done && (marker_head.job == JOB_W'(job))) begin
          job_error_q[job] <= 1'b0;
        end else if (data_error_q && (data_error_job_q == JOB_W'(job))) begin
          job_error_q[job] <= 1'b1;
        end
      end
    end
  end

endmodule
