// Cuts one command into bursts of at most 16 beats that stay inside a 4 KiB page
module apy_dma_split
  import apy_pkg::*;
  import apy_dma_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    load_valid,
    input  logic [ HOST_BEAT_W-1:0] load_host_beat,
    input  logic [BEAT_COUNT_W-1:0] load_beats,
    input  logic [     LOCAL_W-1:0] load_local_addr,
    input  logic                    load_key,
    input  logic                    issue,
    input  logic                    drop,
    output logic                    busy,
    output logic                    ready,
    output logic [ HOST_BEAT_W-1:0] host_beat,
    output logic [     LOCAL_W-1:0] local_addr,
    output logic [ BURST_LEN_W-1:0] burst_len,
    output logic                    last_burst
);

  localparam int unsigned PAGE_W = HOST_BEAT_W - PAGE_BEAT_W;
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = PAGE_W / PIECES;

  typedef logic [PIECES-1:0][PIECE_W-1:0] page_t;

  logic                     busy_q;
  logic                     len_valid_q;
  logic                     key_q;
  logic  [ HOST_BEAT_W-1:0] host_beat_q;
  page_t                    page;
  page_t                    page_next;
  page_t                    piece_next_q;
  logic  [      PIECES-1:0] piece_full_q;
  logic  [BEAT_COUNT_W-1:0] beats_left_q;
  logic  [     LOCAL_W-1:0] local_q;
  logic  [ BURST_LEN_W-1:0] len_q;

  logic  [ PAGE_BEAT_W-1:0] page_offset;
  logic  [   PAGE_BEAT_W:0] page_room;
  logic  [   PAGE_BEAT_W:0] offset_sum;
  logic  [ BURST_LEN_W-1:0] next_len;
  logic  [     LOCAL_W-1:0] local_step;

  // Next burst length: the smallest of what is left, the page room and 16
  assign page_offset = host_beat_q[PAGE_BEAT_W-1:0];
  assign page_room   = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, page_offset};

  always_comb begin
    next_len = BURST_LEN_W'(MAX_BURST_BEATS);
    if (beats_left_q < BEAT_COUNT_W'(next_len)) next_len = BURST_LEN_W'(beats_left_q);
    if (page_room < (PAGE_BEAT_W + 1)'(next_len)) next_len = BURST_LEN_W'(page_room);
  end

  // Key commands count local addresses in 64-byte lines, two beats each
  assign local_step = key_q ? LOCAL_W'(len_q >> 1) : LOCAL_W'(len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      len_valid_q  <= 1'b0;
      key_q        <= 1'b0;
      beats_left_q <= '0;
      local_q      <= '0;
      len_q        <= '0;
    end else if (load_valid) begin
      busy_q       <= (load_beats != '0);
      len_valid_q  <= 1'b0;
      key_q        <= load_key;
      beats_left_q <= load_beats;
      local_q      <= load_local_addr;
    end else if (drop) begin
      busy_q      <= 1'b0;
      len_valid_q <= 1'b0;
    end else if (issue) begin
      busy_q       <= !last_burst;
      len_valid_q  <= 1'b0;
      beats_left_q <= beats_left_q - BEAT_COUNT_W'(len_q);
      local_q      <= local_q + local_step;
    end else if (busy_q && !len_valid_q) begin
      len_valid_q <= 1'b1;
      len_q       <= next_len;
    end
  end

  // Host address, data path. A burst never crosses a page, so only the beat
  // in the page is added to, and the page number steps by one when it wraps.
  // The next page number is prepared in four pieces, each incremented alone a
  // cycle ahead, and a piece takes its increment when every piece below it is
  // all ones. That keeps a 52-bit carry chain out of the issue cycle. The
  // pieces are never stale at an issue, because a new burst length takes a
  // cycle after every change of address.
  assign offset_sum = {1'b0, page_offset} + (PAGE_BEAT_W + 1)'(len_q);
  assign page = host_beat_q[HOST_BEAT_W-1:PAGE_BEAT_W];

  always_ff @(posedge clk) begin
    for (int i = 0; i < PIECES; i++) begin
      piece_next_q[i] <= page[i] + 1'b1;
      piece_full_q[i] <= &page[i];
    end
  end

  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int i = 0; i < PIECES; i++) begin
      page_next[i] = carry ? piece_next_q[i] : page[i];
      carry = carry && piece_full_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      host_beat_q <= load_host_beat;
    end else if (issue) begin
      host_beat_q[PAGE_BEAT_W-1:0] <= offset_sum[PAGE_BEAT_W-1:0];
      if (offset_sum[PAGE_BEAT_W]) host_beat_q[HOST_BEAT_W-1:PAGE_BEAT_W] <= page_next;
    end
  end

  assign busy = busy_q;
  assign ready = busy_q && len_valid_q;
  assign host_beat = host_beat_q;
  assign local_addr = local_q;
  assign burst_len = len_q;
  assign last_burst = (beats_left_q == BEAT_COUNT_W'(len_q));

endmodule
