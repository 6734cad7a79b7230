// Test-plan cover point of the burst splitter, bound into apy_dma_split
module apy_cover_split
  import apy_dma_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   issue,
    input logic                   drop,
    input logic                   last_burst,
    input logic [BURST_LEN_W-1:0] burst_len,
    input logic [  PAGE_BEAT_W:0] offset_sum
);

  // A short burst that reaches the page end with beats left was cut at 4 KiB
  cover_split_at_page :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !drop && !last_burst && offset_sum[PAGE_BEAT_W] &&
      burst_len < BURST_LEN_W'(MAX_BURST_BEATS));
  cover_full_burst_at_page :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !drop && !last_burst && offset_sum[PAGE_BEAT_W] &&
      burst_len == BURST_LEN_W'(MAX_BURST_BEATS));

endmodule

bind apy_dma_split apy_cover_split u_cover_split (
    .clk       (clk),
    .rst_n     (rst_n),
    .issue     (issue),
    .drop      (drop),
    .last_burst(last_burst),
    .burst_len (len_q),
    .offset_sum(offset_sum)
);
