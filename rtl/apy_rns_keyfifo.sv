// Key FIFO: KEY_TILES key tiles in rows of MACS words, so that one read gives
// a coefficient group of one tile. Tiles are written in landing order into
// slot (landed count mod KEY_TILES), and the MAC array names the slot it
// reads, in the order it consumes them.
module apy_rns_keyfifo
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // landing, tiles in order
    input  logic                            dma_key_land_valid,
    input  rns_key_land_t                   dma_key_land,
    // read of one row of MACS words, data one cycle later
    input  logic                            mac_key_read_valid,
    input  logic          [ KEY_TILE_W-1:0] mac_key_read_tile,
    input  logic          [    GROUP_W-1:0] mac_key_read_row,
    output logic          [MACS*COEF_W-1:0] key_mac_read_data
);

  localparam int unsigned ROW_W = MACS * COEF_W;
  localparam int unsigned ROWS = KEY_TILES * TILE_WORDS / MACS;
  localparam int unsigned BEATS_PER_ROW = MACS / BEAT_WORDS;
  localparam int unsigned PART_SHIFT = $clog2(BEATS_PER_ROW);
  localparam int unsigned PART_W = (BEATS_PER_ROW > 1) ? PART_SHIFT : 1;

  // Depth in whole register-file macros when the array is large enough to
  // leave flops, because the RAM wrapper maps only multiples of 128 rows
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned RAM_DEPTH = (ROWS * ROW_W > 4096) ?
      ((ROWS + MACRO_ROWS - 1) / MACRO_ROWS) * MACRO_ROWS : ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic [KEY_TILE_W-1:0] land_tile_q;
  logic [   GROUP_W-1:0] land_row;
  logic [BEATS_PER_ROW-1:0] write_mask;

  // Landing slot, one tile per landing beat with last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_tile_q <= '0;
    end else if (dma_key_land_valid && dma_key_land.last) begin
      land_tile_q <= (land_tile_q == KEY_TILE_W'(KEY_TILES - 1)) ? '0 : land_tile_q + 1'b1;
    end
  end

  // Beat b goes to row 8b / MACS, part b mod BEATS_PER_ROW
  assign land_row = GROUP_W'(dma_key_land.beat >> PART_SHIFT);

  if (BEATS_PER_ROW > 1) begin : g_parts
    logic [PART_W-1:0] land_part;
    assign land_part  = dma_key_land.beat[PART_W-1:0];
    assign write_mask = BEATS_PER_ROW'(1) << land_part;
  end else begin : g_whole_row
    assign write_mask = '1;
  end

  apy_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (ROW_W),
      .MASK_W(BEATS_PER_ROW)
  ) u_ram (
      .clk         (clk),
      .read_enable (mac_key_read_valid),
      .read_addr   (RAM_ADDR_W'({mac_key_read_tile, mac_key_read_row})),
      .read_data   (key_mac_read_data),
      .write_enable(dma_key_land_valid && dma_key_land.write),
      .write_addr  (RAM_ADDR_W'({land_tile_q, land_row})),
      .write_data  ({BEATS_PER_ROW{dma_key_land.data}}),
      .write_mask  (write_mask)
  );

endmodule
