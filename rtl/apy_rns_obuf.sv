// Output buffer: a ring of OUT_BLOCKS blocks that the MAC array fills one row
// of MACS words at a time and the DMA empties one beat of eight words at a
// time. A row is MACS / 8 beats wide, so the buffer is built of that many
// banks of one beat each: a row write goes to every bank and a beat read to
// one. Blocks complete in order, and the head block leaves on a pop.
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

  localparam int unsigned BANKS = MACS / BEAT_WORDS;
  localparam int unsigned BANK_SHIFT = $clog2(BANKS);
  localparam int unsigned BANK_W = (BANKS > 1) ? BANK_SHIFT : 1;
  localparam int unsigned OUT_BLOCK_W = $clog2(OUT_BLOCKS);
  localparam int unsigned COUNT_W = $clog2(OUT_BLOCKS + 1);
  localparam int unsigned BANK_ROWS = OUT_BLOCKS * (TILE_WORDS / MACS);

  // Depth in whole register-file macros when the bank is large enough to
  // leave flops, because the RAM wrapper maps only multiples of 128 rows
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned RAM_DEPTH = (BANK_ROWS * BEAT_W > 4096) ?
      ((BANK_ROWS + MACRO_ROWS - 1) / MACRO_ROWS) * MACRO_ROWS : BANK_ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic [OUT_BLOCK_W-1:0] write_block_q;
  logic [OUT_BLOCK_W-1:0] read_block_q;
  logic [    COUNT_W-1:0] complete_q;
  logic                   block_done;

  function automatic logic [OUT_BLOCK_W-1:0] next_block(input logic [OUT_BLOCK_W-1:0] block);
    return (block == OUT_BLOCK_W'(OUT_BLOCKS - 1)) ? '0 : block + 1'b1;
  endfunction

  // Ring pointers and complete blocks
  assign block_done = mac_obuf_write_valid && mac_obuf_write_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_block_q  <= '0;
      read_block_q   <= '0;
      complete_q     <= '0;
      obuf_mac_freed <= 1'b0;
    end else begin
      if (block_done) write_block_q <= next_block(write_block_q);
      if (dma_obuf_pop) read_block_q <= next_block(read_block_q);
      if (block_done != dma_obuf_pop) begin
        complete_q <= block_done ? complete_q + 1'b1 : complete_q - 1'b1;
      end
      obuf_mac_freed <= dma_obuf_pop;
    end
  end

  assign obuf_dma_block_valid = (complete_q != '0);

  // Banks: beat b of a block is bank b mod BANKS, row b / BANKS
  logic [  BANKS-1:0][BEAT_W-1:0] bank_read_data;
  logic [GROUP_W-1:0]             read_row;
  logic [ BANK_W-1:0]             read_bank;

  assign read_row = GROUP_W'(dma_obuf_read_beat >> BANK_SHIFT);

  if (BANKS > 1) begin : g_bank_select
    assign read_bank = dma_obuf_read_beat[BANK_W-1:0];
  end else begin : g_one_bank
    assign read_bank = '0;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    apy_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH (BEAT_W),
        .MASK_W(1)
    ) u_ram (
        .clk         (clk),
        .read_enable (dma_obuf_read_valid && (read_bank == BANK_W'(bank))),
        .read_addr   (RAM_ADDR_W'({read_block_q, read_row})),
        .read_data   (bank_read_data[bank]),
        .write_enable(mac_obuf_write_valid),
        .write_addr  (RAM_ADDR_W'({write_block_q, mac_obuf_write_row})),
        .write_data  (mac_obuf_write_data[bank*BEAT_W+:BEAT_W]),
        .write_mask  (1'b1)
    );
  end

  if (BANKS > 1) begin : g_read_select
    logic [BANK_W-1:0] read_bank_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_q <= '0;
      end else if (dma_obuf_read_valid) begin
        read_bank_q <= read_bank;
      end
    end

    assign obuf_dma_read_data = bank_read_data[read_bank_q];
  end else begin : g_read_one
    assign obuf_dma_read_data = bank_read_data[0];
  end

endmodule
