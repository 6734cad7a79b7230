// Checkers of the RNS table store, tile buffer, key FIFO and output buffer

// Table store: one answer per check, landing and reads only of settled slots
module apy_rns_table_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               dma_table_land_valid,
    input rns_table_land_t                    dma_table_land,
    input logic                               ctrl_table_check_valid,
    input rns_table_check_t                   ctrl_table_check,
    input logic                               table_ctrl_checked_valid,
    input logic                               table_ctrl_checked_slot,
    input logic                               table_ctrl_checked_error,
    input logic                               mac_table_read_valid,
    input logic                               mac_table_read_slot,
    input logic             [TABLE_ROW_W-1:0] mac_table_read_row
);

  // Longest check: S = 32, T = 64 walks 32 + 64 * 5 steps, and a second
  // check may wait behind one of those
  localparam int unsigned CHECK_LIMIT = 2 * (MAX_SOURCES + MAX_TARGETS * 5) + 32;

  logic        [TABLE_SLOTS-1:0] outstanding_q;
  logic        [TABLE_SLOTS-1:0] good_q;
  int unsigned                   age_q         [TABLE_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      good_q <= '0;
      for (int slot = 0; slot < TABLE_SLOTS; slot++) age_q[slot] <= 0;
    end else begin
      for (int slot = 0; slot < TABLE_SLOTS; slot++) begin
        age_q[slot] <= outstanding_q[slot] ? age_q[slot] + 1 : 0;
      end
      if (dma_table_land_valid) good_q[dma_table_land.slot] <= 1'b0;
      if (ctrl_table_check_valid) begin
        outstanding_q[ctrl_table_check.slot] <= 1'b1;
        good_q[ctrl_table_check.slot] <= 1'b0;
      end
      if (table_ctrl_checked_valid) begin
        outstanding_q[table_ctrl_checked_slot] <= 1'b0;
        good_q[table_ctrl_checked_slot] <= !table_ctrl_checked_error;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dma_table_land_valid, ctrl_table_check_valid, table_ctrl_checked_valid, mac_table_read_valid}
  ))
  else $error("table: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) table_ctrl_checked_valid |-> !$isunknown(
      {table_ctrl_checked_slot, table_ctrl_checked_error}
  ))
  else $error("table: answer unknown");

  // One check per slot at a time, each answered once
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_table_check_valid |-> !outstanding_q[ctrl_table_check.slot])
  else $error("table: second check of slot %0d before its answer", ctrl_table_check.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    table_ctrl_checked_valid |-> outstanding_q[table_ctrl_checked_slot])
  else $error("table: answer for slot %0d without a check", table_ctrl_checked_slot);

  for (genvar slot = 0; slot < TABLE_SLOTS; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n) age_q[slot] < CHECK_LIMIT)
    else $error("table: check of slot %0d unanswered after %0d cycles", slot, CHECK_LIMIT);
  end

  // Sizes within the ranges of the operation
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_table_check_valid |-> (ctrl_table_check.op == OP_BCONV) ?
      (ctrl_table_check.terms inside {[1 : MAX_SOURCES]}) &&
      (ctrl_table_check.limbs inside {[1 : MAX_TARGETS]}) :
    (ctrl_table_check.op == OP_KSIP) ?
      (ctrl_table_check.terms inside {[1 : MAX_DIGITS]}) &&
      (ctrl_table_check.limbs inside {[1 : MAX_LIMBS]}) :
    (ctrl_table_check.op == OP_LINCOMB) &&
      (ctrl_table_check.terms inside {[1 : MAX_OPERANDS]}) &&
      (ctrl_table_check.limbs inside {[1 : MAX_LIMBS]}))
  else $error("table: check of unknown operation or sizes out of range");

  // A slot lands only while it is neither checked nor read
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_table_land_valid |-> !outstanding_q[dma_table_land.slot] &&
                             !(mac_table_read_valid && (mac_table_read_slot == dma_table_land.slot)))
  else $error("table: landing into slot %0d while it is checked or read", dma_table_land.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_table_land_valid |-> (32'(dma_table_land.row) < TABLE_ROWS))
  else $error("table: landing row %0d past the table", dma_table_land.row);

  // The MAC array reads only a slot that checked good and has not landed since
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_table_read_valid |-> good_q[mac_table_read_slot] && (32'(mac_table_read_row) < TABLE_ROWS))
  else
    $error(
        "table: read of slot %0d row %0d before a good check",
        mac_table_read_slot,
        mac_table_read_row
    );

endmodule

// Tile buffer: beats of a tile in order, tiles in ring order, no landing
// beat in a write-back cycle
module apy_rns_tile_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         dma_tile_land_valid,
    input rns_tile_land_t               dma_tile_land,
    input logic                         mac_tile_wb_valid,
    input logic                         mac_tile_read_valid,
    input logic           [BLOCK_W-1:0] mac_tile_wb_block,
    input logic           [BLOCK_W-1:0] mac_tile_read_block
);

  logic                    in_tile_q;
  logic [     BLOCK_W-1:0] next_block_q;
  logic [BEAT_INDEX_W-1:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile_q <= 1'b0;
      next_block_q <= '0;
      next_beat_q <= '0;
    end else if (dma_tile_land_valid) begin
      in_tile_q   <= !dma_tile_land.last;
      next_beat_q <= dma_tile_land.beat + 1'b1;
      if (dma_tile_land.last) next_block_q <= dma_tile_land.block + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dma_tile_land_valid, mac_tile_wb_valid, mac_tile_read_valid}
  ))
  else $error("tile: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) dma_tile_land_valid |-> !$isunknown(
      {dma_tile_land.write, dma_tile_land.last, dma_tile_land.block, dma_tile_land.beat}
  ))
  else $error("tile: landing beat unknown");

  assert property (@(posedge clk) disable iff (!rst_n) mac_tile_wb_valid |-> !$isunknown(
      mac_tile_wb_block
  ))
  else $error("tile: write-back block unknown");

  assert property (@(posedge clk) disable iff (!rst_n) mac_tile_read_valid |-> !$isunknown(
      mac_tile_read_block
  ))
  else $error("tile: read block unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(mac_tile_wb_valid && dma_tile_land_valid && dma_tile_land.write))
  else $error("tile: landing beat and write-back in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tile_land_valid |-> (dma_tile_land.block == next_block_q))
  else $error("tile: landing block %0d, expected %0d", dma_tile_land.block, next_block_q);

  // A tile is beats 0 to 7 with last on 7, of which a stopped job's write
  // nothing, or one drained beat with last
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tile_land_valid && in_tile_q |-> (dma_tile_land.beat == next_beat_q) &&
      (dma_tile_land.last == (dma_tile_land.beat == BEAT_INDEX_W'(TILE_BEATS - 1))))
  else $error("tile: beat %0d out of order", dma_tile_land.beat);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tile_land_valid && !in_tile_q |-> ((dma_tile_land.beat == '0) && !dma_tile_land.last) ||
      (!dma_tile_land.write && dma_tile_land.last))
  else $error("tile: tile starts at beat %0d", dma_tile_land.beat);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tile_land_valid && dma_tile_land.write |->
      (dma_tile_land.last == (dma_tile_land.beat == BEAT_INDEX_W'(TILE_BEATS - 1))))
  else $error("tile: last on beat %0d", dma_tile_land.beat);


endmodule

// Key FIFO: beats of a tile in order
module apy_rns_keyfifo_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           dma_key_land_valid,
    input rns_key_land_t                  dma_key_land,
    input logic                           mac_key_read_valid,
    input logic          [KEY_TILE_W-1:0] mac_key_read_tile
);

  logic                    in_tile_q;
  logic [BEAT_INDEX_W-1:0] next_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile_q   <= 1'b0;
      next_beat_q <= '0;
    end else if (dma_key_land_valid) begin
      in_tile_q   <= !dma_key_land.last;
      next_beat_q <= dma_key_land.beat + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dma_key_land_valid, mac_key_read_valid}
  ))
  else $error("key FIFO: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) dma_key_land_valid |-> !$isunknown(
      {dma_key_land.write, dma_key_land.last, dma_key_land.beat}
  ))
  else $error("key FIFO: landing beat unknown");

  assert property (@(posedge clk) disable iff (!rst_n) mac_key_read_valid |-> !$isunknown(
      mac_key_read_tile
  ))
  else $error("key FIFO: read tile unknown");

  // A tile is beats 0 to 7 with last on 7, of which a stopped job's write
  // nothing, or one drained beat with last
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_key_land_valid && in_tile_q |-> (dma_key_land.beat == next_beat_q) &&
      (dma_key_land.last == (dma_key_land.beat == BEAT_INDEX_W'(TILE_BEATS - 1))))
  else $error("key FIFO: beat %0d out of order", dma_key_land.beat);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_key_land_valid && !in_tile_q |-> ((dma_key_land.beat == '0) && !dma_key_land.last) ||
      (!dma_key_land.write && dma_key_land.last))
  else $error("key FIFO: tile starts at beat %0d", dma_key_land.beat);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_key_land_valid && dma_key_land.write |->
      (dma_key_land.last == (dma_key_land.beat == BEAT_INDEX_W'(TILE_BEATS - 1))))
  else $error("key FIFO: last on beat %0d", dma_key_land.beat);


endmodule

// Output buffer: no write into a full ring, no read or pop of an empty one
module apy_rns_obuf_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              mac_obuf_write_valid,
    input logic [               GROUP_W-1:0] mac_obuf_write_row,
    input logic                              mac_obuf_write_last,
    input logic                              obuf_mac_freed,
    input logic                              obuf_dma_block_valid,
    input logic                              dma_obuf_read_valid,
    input logic                              dma_obuf_pop,
    input logic [$clog2(OUT_BLOCKS + 1)-1:0] complete_q
);

  localparam int unsigned ROW_GROUPS = TILE_WORDS / MACS;

  logic [GROUP_W-1:0] next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
    end else if (mac_obuf_write_valid) begin
      next_row_q <= mac_obuf_write_last ? '0 : mac_obuf_write_row + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mac_obuf_write_valid,
        obuf_mac_freed,
        obuf_dma_block_valid,
        dma_obuf_read_valid,
        dma_obuf_pop
      }
  ))
  else $error("output buffer: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
    mac_obuf_write_valid |-> (32'(complete_q) < OUT_BLOCKS))
  else $error("output buffer: write while every block waits for the DMA");

  assert property (@(posedge clk) disable iff (!rst_n)
    mac_obuf_write_valid |-> (mac_obuf_write_row == next_row_q) &&
                             (mac_obuf_write_last == (mac_obuf_write_row == GROUP_W'(ROW_GROUPS - 1))))
  else $error("output buffer: row %0d out of order", mac_obuf_write_row);

  assert property (@(posedge clk) disable iff (!rst_n)
    dma_obuf_read_valid || dma_obuf_pop |-> obuf_dma_block_valid)
  else $error("output buffer: read or pop without a complete block");

  assert property (@(posedge clk) disable iff (!rst_n) obuf_mac_freed == $past(dma_obuf_pop))
  else $error("output buffer: freed does not follow the pop");

endmodule

// Across the units: landing and write-back, live tile blocks and key tiles
module apy_rns_stores_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n_sync,
    input logic                            dma_tile_land_valid,
    input rns_tile_land_t                  dma_tile_land,
    input logic                            mac_tile_wb_valid,
    input logic           [   BLOCK_W-1:0] mac_tile_wb_block,
    input logic                            mac_tile_read_valid,
    input logic           [   BLOCK_W-1:0] mac_tile_read_block,
    input logic                            mac_dma_rhold,
    input logic           [   TERMS_W-1:0] mac_ctrl_tiles_freed,
    input logic                            dma_key_land_valid,
    input rns_key_land_t                   dma_key_land,
    input logic                            mac_key_read_valid,
    input logic           [KEY_TILE_W-1:0] mac_key_read_tile,
    input logic                            mac_ctrl_key_freed
);

  logic        [TILE_BLOCKS-1:0] landed_q;
  logic        [    BLOCK_W-1:0] free_block_q;
  logic        [TILE_BLOCKS-1:0] freeing;
  int unsigned                   keys_landed_q;
  int unsigned                   keys_freed_q;
  int unsigned                   keys_held;
  int unsigned                   read_offset;

  // Blocks freed in this cycle, counted from the oldest in ring order
  always_comb begin
    for (int block = 0; block < TILE_BLOCKS; block++) begin
      freeing[block] = (BLOCK_W'(BLOCK_W'(block) - free_block_q) < mac_ctrl_tiles_freed) &&
          (mac_ctrl_tiles_freed != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      landed_q <= '0;
      free_block_q <= '0;
      keys_landed_q <= 0;
      keys_freed_q <= 0;
    end else begin
      landed_q <= landed_q & ~freeing;
      if (dma_tile_land_valid && dma_tile_land.last) landed_q[dma_tile_land.block] <= 1'b1;
      free_block_q <= free_block_q + BLOCK_W'(mac_ctrl_tiles_freed);
      if (dma_key_land_valid && dma_key_land.last) keys_landed_q <= keys_landed_q + 1;
      if (mac_ctrl_key_freed) keys_freed_q <= keys_freed_q + 1;
    end
  end

  assign keys_held   = keys_landed_q - keys_freed_q;
  assign read_offset = int'(KEY_TILE_W'(mac_key_read_tile - KEY_TILE_W'(keys_freed_q)));

  // Write-back only in the cycle after the hold, and never beside a landing beat
  assert property (@(posedge clk) disable iff (!rst_n_sync) mac_tile_wb_valid |-> $past(
      mac_dma_rhold
  ) && !(dma_tile_land_valid && dma_tile_land.write))
  else $error("stores: write-back without the hold of the cycle before, or beside a landing beat");

  // Tile blocks: land only into a free block, read and write back only landed ones
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    dma_tile_land_valid |-> !landed_q[dma_tile_land.block])
  else $error("stores: landing into block %0d, which holds a live tile", dma_tile_land.block);

  assert property (@(posedge clk) disable iff (!rst_n_sync)
    mac_tile_read_valid |-> landed_q[mac_tile_read_block])
  else $error("stores: read of block %0d before it landed", mac_tile_read_block);

  assert property (@(posedge clk) disable iff (!rst_n_sync)
    mac_tile_wb_valid |-> landed_q[mac_tile_wb_block])
  else $error("stores: write-back into block %0d, which is not landed", mac_tile_wb_block);

  assert property (@(posedge clk) disable iff (!rst_n_sync)
    (mac_ctrl_tiles_freed != '0) |-> ((landed_q & freeing) == freeing))
  else $error("stores: %0d blocks freed beyond the landed ones", mac_ctrl_tiles_freed);

  // Key FIFO never over- or underflows, and reads only held tiles
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    dma_key_land_valid |-> (keys_held < KEY_TILES))
  else $error("stores: key tile lands into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n_sync) mac_ctrl_key_freed |-> (keys_held > 0))
  else $error("stores: key tile freed from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
    mac_key_read_valid |-> (read_offset < keys_held))
  else $error("stores: read of key slot %0d, which holds no landed tile", mac_key_read_tile);

endmodule

bind apy_rns_table apy_rns_table_sva u_table_sva (.*);

bind apy_rns_tile apy_rns_tile_sva u_tile_sva (.*);

bind apy_rns_keyfifo apy_rns_keyfifo_sva u_keyfifo_sva (.*);

bind apy_rns_obuf apy_rns_obuf_sva #(.MACS(MACS)) u_obuf_sva (.*);

bind apy_rns_top apy_rns_stores_sva u_stores_sva (.*);
