// Checker of the RNS MAC array
module apy_rns_mac_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16,
    parameter int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS),
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_mac_op_valid,
    input logic                         mac_ctrl_op_ready,
    input rns_op_t                      ctrl_mac_op,
    input logic                         mac_ctrl_job_done_valid,
    input logic    [         JOB_W-1:0] mac_ctrl_job_done_job,
    input logic    [       TERMS_W-1:0] mac_ctrl_tiles_freed,
    input logic                         mac_ctrl_key_freed,
    input logic                         dma_mac_tile_landed,
    input logic                         dma_mac_key_landed,
    input logic                         mac_dma_rhold,
    input logic                         mac_tile_read_valid,
    input logic    [       BLOCK_W-1:0] mac_tile_read_block,
    input logic                         mac_tile_wb_valid,
    input logic    [       BLOCK_W-1:0] mac_tile_wb_block,
    input logic    [TILE_ROW_SEL_W-1:0] mac_tile_wb_row,
    input logic                         mac_key_read_valid,
    input logic    [    KEY_TILE_W-1:0] mac_key_read_tile,
    input logic    [       GROUP_W-1:0] mac_key_read_row,
    input logic                         mac_table_read_valid,
    input logic    [   TABLE_ROW_W-1:0] mac_table_read_row,
    input logic                         mac_obuf_write_valid,
    input logic    [       GROUP_W-1:0] mac_obuf_write_row,
    input logic                         mac_obuf_write_last,
    input logic                         obuf_mac_freed,
    input logic                         mac_lanes_busy,
    // internals
    input logic                         issue,
    input rns_op_t                      head,
    input logic                         cur_valid_q,
    input logic                         cur_last_cycle,
    input rns_op_t                      cur_op_q,
    input logic    [         BLOCK_W:0] freed_count_q,
    input logic    [          MACS-1:0] lane_out_valid,
    input logic                         lane_results_due
);

  localparam int unsigned GROUP_COUNT = TILE_WORDS / MACS;
  localparam int unsigned LAST_ROW = TILE_WORDS / TILE_ROW_WORDS - 1;
  localparam int unsigned COUNT_W = 16;

  // Own counts of the interface events
  logic [COUNT_W-1:0] tiles_landed_q;
  logic [COUNT_W-1:0] tiles_freed_q;
  logic [COUNT_W-1:0] keys_landed_q;
  logic [COUNT_W-1:0] keys_freed_q;
  logic [COUNT_W-1:0] blocks_written_q;
  logic [COUNT_W-1:0] blocks_freed_q;
  logic [COUNT_W-1:0] blocks_reserved_q;
  logic [BLOCK_W-1:0] read_offset;
  logic [JOB_W-1:0] markers[$];

  assign read_offset = mac_tile_read_block - BLOCK_W'(tiles_freed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_landed_q <= '0;
      tiles_freed_q <= '0;
      keys_landed_q <= '0;
      keys_freed_q <= '0;
      blocks_written_q <= '0;
      blocks_freed_q <= '0;
      blocks_reserved_q <= '0;
      markers.delete();
    end else begin
      tiles_landed_q <= tiles_landed_q + COUNT_W'(dma_mac_tile_landed);
      tiles_freed_q <= tiles_freed_q + COUNT_W'(mac_ctrl_tiles_freed);
      keys_landed_q <= keys_landed_q + COUNT_W'(dma_mac_key_landed);
      keys_freed_q <= keys_freed_q + COUNT_W'(mac_ctrl_key_freed);
      blocks_written_q <= blocks_written_q + COUNT_W'(mac_obuf_write_valid && mac_obuf_write_last);
      blocks_freed_q <= blocks_freed_q + COUNT_W'(obuf_mac_freed);
      blocks_reserved_q <= blocks_reserved_q + COUNT_W'(issue && !head.writeback);
      if (ctrl_mac_op_valid && mac_ctrl_op_ready && ctrl_mac_op.end_marker) begin
        markers.push_back(ctrl_mac_op.job);
      end
      if (mac_ctrl_job_done_valid && (markers.size() != 0)) void'(markers.pop_front());
    end
  end

  // Operation handshake
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mac_op_valid && !mac_ctrl_op_ready |=> ctrl_mac_op_valid && $stable(
      ctrl_mac_op
  ))
  else $error("rns mac: operation withdrawn or changed before it was taken");

  a_op_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mac_op_valid && !ctrl_mac_op.end_marker |->
      (ctrl_mac_op.terms >= TERMS_W'(1)) && (ctrl_mac_op.terms <= TERMS_W'(MAX_TERMS)) &&
      (!ctrl_mac_op.writeback || (ctrl_mac_op.terms == TERMS_W'(1))) &&
      ((ctrl_mac_op.b_source != B_KEY) || (ctrl_mac_op.terms <= TERMS_W'(KEY_TILES))))
  else $error("rns mac: operation with %0d terms", ctrl_mac_op.terms);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mac_ctrl_op_ready,
        mac_ctrl_job_done_valid,
        mac_ctrl_tiles_freed,
        mac_ctrl_key_freed,
        mac_dma_rhold,
        mac_tile_read_valid,
        mac_tile_wb_valid,
        mac_key_read_valid,
        mac_table_read_valid,
        mac_obuf_write_valid,
        mac_lanes_busy
      }
  ))
  else $error("rns mac: control output unknown");

  // Released blocks are the oldest in the ring
  // (the operation in its last stage-0 cycle may free blocks in this cycle)
  logic [BLOCK_W-1:0] release_pointer;

  assign release_pointer = freed_count_q[BLOCK_W-1:0] +
      ((cur_last_cycle && cur_op_q.release_blocks) ? BLOCK_W'(cur_op_q.terms) : '0);

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && head.release_blocks |-> (head.block == release_pointer))
  else $error("rns mac: release of block %0d out of ring order", head.block);

  // Reads only of landed and unfreed space
  a_tile_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_tile_read_valid |-> (COUNT_W'(read_offset) < tiles_landed_q - tiles_freed_q))
  else $error("rns mac: read of tile block %0d before it landed", mac_tile_read_block);

  a_tiles_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tiles_landed_q - tiles_freed_q) <= COUNT_W'(TILE_BLOCKS))
  else $error("rns mac: more tile blocks landed than the ring holds");

  // A key tile's freed pulse comes in the cycle after its last read, when the next tile's reads
  // have begun
  logic [COUNT_W-1:0] keys_consumed;

  assign keys_consumed = keys_freed_q + COUNT_W'(mac_ctrl_key_freed);

  a_key_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_key_read_valid |-> (keys_landed_q != keys_consumed) &&
      (mac_key_read_tile == KEY_TILE_W'(keys_consumed)))
  else $error("rns mac: key tile %0d read out of order or before it landed", mac_key_read_tile);

  a_keys_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (keys_landed_q - keys_freed_q) <= COUNT_W'(KEY_TILES))
  else $error("rns mac: more key tiles landed than the FIFO holds");

  a_key_freed_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_key_read_valid && (mac_key_read_row == GROUP_W'(GROUP_COUNT - 1)) |=> mac_ctrl_key_freed)
  else $error("rns mac: key tile read to its end but not freed");

  a_table_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_table_read_valid |-> (mac_table_read_row < TABLE_ROW_W'(TABLE_ROWS)))
  else $error("rns mac: table row %0d out of range", mac_table_read_row);

  // Lanes never stall: an operation runs its cycles back to back, and every read cycle is a lane
  // cycle two cycles later
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q && !cur_last_cycle |=> cur_valid_q && $stable(
      cur_op_q
  ))
  else $error("rns mac: operation interrupted in stage 0");

  a_lane_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tile_read_valid |-> ##2 mac_lanes_busy)
  else $error("rns mac: read cycle without its lane cycle");

  a_lane_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mac_lanes_busy |-> $past(
      mac_tile_read_valid, 2
  ))
  else $error("rns mac: lane cycle without a read");

  a_lane_results :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_out_valid == {MACS{lane_results_due}}))
  else $error("rns mac: lane results out of step with their tags");

  // Write-back and rhold
  a_rhold_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) mac_dma_rhold |=> mac_tile_wb_valid)
  else $error("rns mac: rhold without a write-back in the next cycle");

  a_writeback_held :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tile_wb_valid |-> $past(mac_dma_rhold))
  else $error("rns mac: write-back of block %0d without rhold", mac_tile_wb_block);

  // A block's write-back rows follow each other in order, at most one cycle apart
  logic writeback_open_q;
  logic [TILE_ROW_SEL_W-1:0] writeback_next_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_open_q <= 1'b0;
      writeback_next_row_q <= '0;
    end else if (mac_tile_wb_valid) begin
      writeback_open_q <= (mac_tile_wb_row != TILE_ROW_SEL_W'(LAST_ROW));
      writeback_next_row_q <= mac_tile_wb_row + 1'b1;
    end
  end

  a_writeback_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_tile_wb_valid |-> (mac_tile_wb_row == (writeback_open_q ? writeback_next_row_q : '0)))
  else $error("rns mac: write-back row %0d out of order", mac_tile_wb_row);

  a_writeback_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_open_q && !mac_tile_wb_valid |=> mac_tile_wb_valid)
  else $error("rns mac: write-back rows more than one cycle apart");

  // Output buffer: rows in order, and never more blocks than reserved
  a_obuf_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_obuf_write_valid && !mac_obuf_write_last |=>
      mac_obuf_write_valid && (mac_obuf_write_row == $past(
      mac_obuf_write_row
  ) + 1'b1))
  else $error("rns mac: output rows out of order");

  a_obuf_first :
  assert property (@(posedge clk) disable iff (!rst_n) mac_obuf_write_valid && !$past(
      mac_obuf_write_valid && !mac_obuf_write_last
  ) |-> (mac_obuf_write_row == '0))
  else $error("rns mac: output block starts at row %0d", mac_obuf_write_row);

  a_obuf_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (blocks_reserved_q - blocks_freed_q) <= COUNT_W'(OUT_BLOCKS))
  else $error("rns mac: more than %0d output blocks reserved", OUT_BLOCKS);

  a_obuf_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (blocks_written_q - blocks_freed_q) <= (blocks_reserved_q - blocks_freed_q))
  else $error("rns mac: output block written without a reservation");

  a_obuf_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
    obuf_mac_freed |-> (blocks_written_q != blocks_freed_q))
  else $error("rns mac: output block freed that was not written");

  // Job done, once per end marker and in marker order
  a_done_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_ctrl_job_done_valid |-> (markers.size() != 0) && (mac_ctrl_job_done_job == markers[0]))
  else $error("rns mac: job %0d done without its end marker", mac_ctrl_job_done_job);

endmodule

bind apy_rns_mac apy_rns_mac_sva #(
    .MACS(MACS)
) u_rns_mac_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_mac_op_valid      (ctrl_mac_op_valid),
    .mac_ctrl_op_ready      (mac_ctrl_op_ready),
    .ctrl_mac_op            (ctrl_mac_op),
    .mac_ctrl_job_done_valid(mac_ctrl_job_done_valid),
    .mac_ctrl_job_done_job  (mac_ctrl_job_done_job),
    .mac_ctrl_tiles_freed   (mac_ctrl_tiles_freed),
    .mac_ctrl_key_freed     (mac_ctrl_key_freed),
    .dma_mac_tile_landed    (dma_mac_tile_landed),
    .dma_mac_key_landed     (dma_mac_key_landed),
    .mac_dma_rhold          (mac_dma_rhold),
    .mac_tile_read_valid    (mac_tile_read_valid),
    .mac_tile_read_block    (mac_tile_read_block),
    .mac_tile_wb_valid      (mac_tile_wb_valid),
    .mac_tile_wb_block      (mac_tile_wb_block),
    .mac_tile_wb_row        (mac_tile_wb_row),
    .mac_key_read_valid     (mac_key_read_valid),
    .mac_key_read_tile      (mac_key_read_tile),
    .mac_key_read_row       (mac_key_read_row),
    .mac_table_read_valid   (mac_table_read_valid),
    .mac_table_read_row     (mac_table_read_row),
    .mac_obuf_write_valid   (mac_obuf_write_valid),
    .mac_obuf_write_row     (mac_obuf_write_row),
    .mac_obuf_write_last    (mac_obuf_write_last),
    .obuf_mac_freed         (obuf_mac_freed),
    .mac_lanes_busy         (mac_lanes_busy),
    .issue                  (issue),
    .head                   (head),
    .cur_valid_q            (cur_valid_q),
    .cur_last_cycle         (cur_last_cycle),
    .cur_op_q               (cur_op_q),
    .freed_count_q          (freed_count_q),
    .lane_out_valid         (lane_out_valid),
    .lane_results_due       (result_valid_q[LANE_OUT_STAGE])
);
