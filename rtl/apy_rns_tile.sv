// Tile buffer: a ring of 64 blocks of 64 words in rows of TILE_ROW_WORDS
// words, on one register file with one read and one write port. A landing
// beat writes its eight words under the mask, and the write-back writes a
// whole row and wins the port; the DMA holds its beats back in those cycles.
module apy_rns_tile
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16,
    parameter int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS)
) (
    input  logic                                       clk,
    // The buffer holds no control state
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                       rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    // landing; last completes the tile for the MAC array, not here
    input  logic                                       dma_tile_land_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rns_tile_land_t                             dma_tile_land,
    /* verilator lint_on UNUSEDSIGNAL */
    // write-back, never in a cycle with a landing beat
    input  logic                                       mac_tile_wb_valid,
    input  logic           [              BLOCK_W-1:0] mac_tile_wb_block,
    input  logic           [       TILE_ROW_SEL_W-1:0] mac_tile_wb_row,
    input  logic           [TILE_ROW_WORDS*COEF_W-1:0] mac_tile_wb_data,
    // read, data one cycle later
    input  logic                                       mac_tile_read_valid,
    input  logic           [              BLOCK_W-1:0] mac_tile_read_block,
    input  logic           [       TILE_ROW_SEL_W-1:0] mac_tile_read_row,
    output logic           [TILE_ROW_WORDS*COEF_W-1:0] tile_mac_read_data
);

  localparam int unsigned ROW_W = TILE_ROW_WORDS * COEF_W;
  localparam int unsigned ROWS = TILE_BLOCKS * TILE_WORDS / TILE_ROW_WORDS;
  localparam int unsigned ADDR_W = $clog2(ROWS);
  localparam int unsigned BEATS_PER_ROW = TILE_ROW_WORDS / BEAT_WORDS;
  localparam int unsigned PART_W = $clog2(BEATS_PER_ROW);

  logic                      land_write;
  logic [TILE_ROW_SEL_W-1:0] land_row;
  logic [        PART_W-1:0] land_part;
  logic                      write_enable;
  logic [        ADDR_W-1:0] write_addr;
  logic [         ROW_W-1:0] write_data;
  logic [ BEATS_PER_ROW-1:0] write_mask;

  // Landing beat b goes to row 8b / TILE_ROW_WORDS, part b mod BEATS_PER_ROW
  assign land_write = dma_tile_land_valid && dma_tile_land.write;
  assign land_row = TILE_ROW_SEL_W'(dma_tile_land.beat >> PART_W);
  assign land_part = dma_tile_land.beat[PART_W-1:0];

  // Write-back first
  assign write_enable = mac_tile_wb_valid || land_write;
  assign write_addr = mac_tile_wb_valid ? {mac_tile_wb_block, mac_tile_wb_row} :
      {dma_tile_land.block, land_row};
  assign write_data = mac_tile_wb_valid ? mac_tile_wb_data : {BEATS_PER_ROW{dma_tile_land.data}};
  assign write_mask = mac_tile_wb_valid ? '1 : BEATS_PER_ROW'(1) << land_part;

  apy_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (ROW_W),
      .MASK_W(BEATS_PER_ROW)
  ) u_ram (
      .clk         (clk),
      .read_enable (mac_tile_read_valid),
      .read_addr   ({mac_tile_read_block, mac_tile_read_row}),
      .read_data   (tile_mac_read_data),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .write_mask  (write_mask)
  );

endmodule
