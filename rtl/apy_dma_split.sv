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

  logic                    busy_q;
  logic                    len_valid_q;
  logic                    key_q;
  logic [BEAT_COUNT_W-1:0] beats_left_q;
  logic [     LOCAL_W-1:0] local_q;
  logic [ BURST_LEN_W-1:0] len_q;

  logic [ PAGE_BEAT_W-1:0] page_offset;
  logic [   PAGE_BEAT_W:0] page_room;
  logic [   PAGE_BEAT_W:0] offset_sum;
  logic [ BURST_LEN_W-1:0] next_len;
  logic [     LOCAL_W-1:0] local_step;

  // Next burst length: the smallest of what is left, the page room and 16
  assign page_offset = host_beat[PAGE_BEAT_W-1:0];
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

  // Host address. A burst never crosses a page, so only the beat in the page
  // is added to, and the page number steps by one when it wraps. A new burst
  // length takes a cycle after every change of address, so no issue follows a
  // load or an issue in the next cycle, as the counter needs.
  assign offset_sum = {1'b0, page_offset} + (PAGE_BEAT_W + 1)'(len_q);

  apy_page_addr #(
      .WIDTH   (HOST_BEAT_W),
      .OFFSET_W(PAGE_BEAT_W)
  ) u_host_beat (
      .clk        (clk),
      .load       (load_valid),
      .load_addr  (load_host_beat),
      .step       (issue),
      .step_offset(offset_sum),
      .addr       (host_beat)
  );

  assign busy = busy_q;
  assign ready = busy_q && len_valid_q;
  assign local_addr = local_q;
  assign burst_len = len_q;
  assign last_burst = (beats_left_q == BEAT_COUNT_W'(len_q));

endmodule
