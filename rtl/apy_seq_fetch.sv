// Program fetch and instruction queue of the core sequencer.
// The queue holds four program beats of four instructions. We request beats
// with one DMA_PROG command at a time, sized to the rows that are free and
// never crossing a 4 KiB page, so each command is a single burst and its beats
// arrive in order. The beats of a command reach issue only after its notice
// reports success, so nothing from a failed read ever issues.
module apy_seq_fetch
  import apy_pkg::*;
  import apy_seq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // current job
    input  logic                              job_start,
    input  logic                              fetch_enable,
    input  logic     [$clog2(PROG_MAX+1)-1:0] job_prog_len,
    input  logic     [       HOST_ADDR_W-1:0] job_prog_addr,
    input  logic                              job_id,
    input  logic                              job_generation,
    input  logic     [             CTX_W-1:0] job_ctx,
    // program commands for the current queue
    output logic                              fetch_cmd_valid,
    input  logic                              fetch_cmd_grant,
    output dma_cmd_t                          fetch_cmd,
    output logic                              fetch_outstanding,
    input  logic                              prog_notice_valid,
    input  logic                              prog_notice_error,
    input  logic                              prog_cancel,
    // program beats from the target port
    input  logic                              mover_seq_prog_valid,
    input  logic                              mover_seq_prog_job_id,
    input  logic     [            BEAT_W-1:0] mover_seq_prog_data,
    // queue head
    output logic                              head_valid,
    output instr_t                            head_instr,
    output logic     [                   7:0] head_index,
    input  logic                              head_pop,
    output logic                              fetch_drained
);

  localparam int unsigned INSTR_W = $bits(instr_t);
  localparam int unsigned BEAT_INSTRS = BEAT_W / INSTR_W;
  localparam int unsigned ROWS = IQ_DEPTH / BEAT_INSTRS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned POSITION_W = $clog2(BEAT_INSTRS);
  localparam int unsigned INDEX_W = $clog2(PROG_MAX + 1);
  localparam int unsigned BEAT_INDEX_W = INDEX_W - POSITION_W;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned SPAN_W = PAGE_BEAT_W + 1;
  localparam int unsigned PAGE_SHIFT = BEAT_SHIFT + PAGE_BEAT_W;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [BEAT_INSTRS-1:0][INSTR_W-1:0] row_t;

  // Job constants
  logic        [    INDEX_W-1:0] prog_len_q;
  beat_index_t                   total_beats_q;

  // Beat counters, each running from 0 to total_beats_q
  beat_index_t                   request_beat_q;
  beat_index_t                   write_beat_q;
  beat_index_t                   commit_beat_q;
  beat_index_t                   pop_beat_q;
  logic                          outstanding_q;

  // Host address of the next request
  logic        [HOST_ADDR_W-1:0] request_addr;
  logic        [   PAGE_SHIFT:0] request_offset_sum;

  // Queue storage and read side
  row_t        [       ROWS-1:0] rows_q;
  logic        [    INDEX_W-1:0] read_index_q;

  beat_index_t                   rows_used;
  span_t                         rows_free;
  span_t                         beats_left;
  span_t                         page_left;
  span_t                         request_beats;
  span_t                         request_beats_q;
  logic                          sizing_valid_q;
  logic                          beat_take;
  logic                          row_done;
  logic        [      ROW_W-1:0] read_row;
  logic        [ POSITION_W-1:0] read_position;
  logic        [    INDEX_W-1:0] next_index;

  // Request sizing
  assign rows_used  = request_beat_q - pop_beat_q;
  assign rows_free  = span_t'(ROWS) - span_t'(rows_used);
  assign beats_left = span_t'(total_beats_q - request_beat_q);
  assign page_left  = span_t'(PAGE_BEATS) - span_t'(request_addr[BEAT_SHIFT+:PAGE_BEAT_W]);

  always_comb begin
    request_beats = rows_free;
    if (beats_left < request_beats) request_beats = beats_left;
    if (page_left < request_beats) request_beats = page_left;
  end

  // The size is registered a cycle ahead of the grant, to keep the minimum off
  // the address adder. A size taken before a pop is only smaller than the true
  // one, but one taken before a grant or a job start is stale and not used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_beats_q <= '0;
      sizing_valid_q  <= 1'b0;
    end else begin
      request_beats_q <= request_beats;
      sizing_valid_q  <= !job_start && !fetch_cmd_grant;
    end
  end

  assign fetch_cmd_valid = fetch_enable && !outstanding_q && sizing_valid_q &&
      (request_beats_q != '0);

  always_comb begin
    fetch_cmd            = '0;
    fetch_cmd.op         = DMA_PROG;
    fetch_cmd.job_id     = job_id;
    fetch_cmd.tag        = {job_generation, TAG_PROG};
    fetch_cmd.host_addr  = request_addr;
    fetch_cmd.beats      = BEAT_COUNT_W'(request_beats_q);
    fetch_cmd.local_addr = 16'(request_beat_q);
    fetch_cmd.ctx        = job_ctx;
  end

  assign fetch_outstanding = outstanding_q;

  // Beats of the command in flight
  assign beat_take = mover_seq_prog_valid && (mover_seq_prog_job_id == job_id) && outstanding_q
      && (write_beat_q != request_beat_q);

  // Queue head
  assign read_row = read_index_q[POSITION_W+:ROW_W];
  assign read_position = read_index_q[POSITION_W-1:0];
  assign next_index = read_index_q + 1'b1;
  assign head_valid = (read_index_q != prog_len_q)
      && (read_index_q[INDEX_W-1:POSITION_W] != commit_beat_q);
  assign head_instr = instr_t'(rows_q[read_row][read_position]);
  assign head_index = read_index_q[7:0];
  assign row_done = head_pop && ((read_position == '1) || (next_index == prog_len_q));
  assign fetch_drained = (read_index_q == prog_len_q);

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_len_q     <= '0;
      total_beats_q  <= '0;
      request_beat_q <= '0;
      write_beat_q   <= '0;
      commit_beat_q  <= '0;
      pop_beat_q     <= '0;
      outstanding_q  <= 1'b0;
      read_index_q   <= '0;
    end else if (job_start) begin
      prog_len_q     <= job_prog_len;
      total_beats_q  <= beat_index_t'((job_prog_len + INDEX_W'(BEAT_INSTRS - 1)) >> POSITION_W);
      request_beat_q <= '0;
      write_beat_q   <= '0;
      commit_beat_q  <= '0;
      pop_beat_q     <= '0;
      outstanding_q  <= 1'b0;
      read_index_q   <= '0;
    end else begin
      if (fetch_cmd_grant) begin
        request_beat_q <= request_beat_q + beat_index_t'(request_beats_q);
        outstanding_q  <= 1'b1;
      end
      if (beat_take) write_beat_q <= write_beat_q + 1'b1;
      if (prog_notice_valid) begin
        outstanding_q <= 1'b0;
        if (!prog_notice_error) commit_beat_q <= write_beat_q + beat_index_t'(beat_take);
      end
      if (prog_cancel) outstanding_q <= 1'b0;
      if (head_pop) read_index_q <= next_index;
      if (row_done) pop_beat_q <= pop_beat_q + 1'b1;
    end
  end

  // Host address of the next request. A request never crosses a page, so
  // only the offset in the page is added to, and the page number steps by one
  // when the offset wraps. No grant follows a job start or another grant in
  // the next cycle, as the counter needs.
  assign request_offset_sum = {1'b0, request_addr[PAGE_SHIFT-1:0]} +
      (PAGE_SHIFT + 1)'(HOST_ADDR_W'(request_beats_q) << BEAT_SHIFT);

  apy_page_addr #(
      .WIDTH   (HOST_ADDR_W),
      .OFFSET_W(PAGE_SHIFT)
  ) u_request_addr (
      .clk        (clk),
      .load       (job_start),
      .load_addr  (job_prog_addr),
      .step       (fetch_cmd_grant),
      .step_offset(request_offset_sum),
      .addr       (request_addr)
  );

  // Queue rows, one program beat each
  always_ff @(posedge clk) begin
    if (beat_take) rows_q[write_beat_q[ROW_W-1:0]] <= row_t'(mover_seq_prog_data);
  end

endmodule
