module apy_rns_obuf
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // MAC array results, one row of MACS words, blocks in order
    input  logic                    mac_obuf_write_valid,
    input  logic [     GROUP_W-1:0] mac_obuf_write_row,
    input  logic                    mac_obuf_write_last,
    input  logic [ MACS*COEF_W-1:0] mac_obuf_write_data,
    output logic                    obuf_mac_freed,
    // DMA, head block
    output logic                    obuf_dma_block_valid,
    input  logic                    dma_obuf_read_valid,
    input  logic [BEAT_INDEX_W-1:0] dma_obuf_read_beat,
    output logic [      BEAT_W-1:0] obuf_dma_read_data,
    input  logic                    dma_obuf_pop
);

endmodule
