// Checker of the RNS control unit, bound into apy_rns_ctrl
// Several ports are whole structs of which a few fields are read, and rst_n is
// read both by asynchronous flops and by the properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_rns_ctrl_sva
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    // streams
    input logic                                         ctrl_dma_table_valid,
    input logic                                         dma_ctrl_table_ready,
    input rns_table_req_t                               ctrl_dma_table,
    input logic                                         ctrl_dma_read_valid,
    input logic                                         dma_ctrl_read_ready,
    input rns_read_req_t                                ctrl_dma_read,
    input logic                                         ctrl_dma_write_valid,
    input logic                                         dma_ctrl_write_ready,
    input rns_write_req_t                               ctrl_dma_write,
    input logic                                         ctrl_mac_op_valid,
    input logic                                         mac_ctrl_op_ready,
    input rns_op_t                                      ctrl_mac_op,
    input logic                                         ctrl_table_check_valid,
    input rns_table_check_t                             ctrl_table_check,
    input logic             [                 JOBS-1:0] ctrl_dma_stop,
    // events
    input logic                                         dma_ctrl_table_done_valid,
    input rns_job_event_t                               dma_ctrl_table_done,
    input logic                                         dma_ctrl_data_error_valid,
    input rns_job_event_t                               dma_ctrl_data_error,
    input logic                                         table_ctrl_checked_valid,
    input logic                                         mac_ctrl_job_done_valid,
    input logic             [                JOB_W-1:0] mac_ctrl_job_done_job,
    input logic                                         dma_ctrl_writes_done_valid,
    input rns_job_event_t                               dma_ctrl_writes_done,
    input logic             [              TERMS_W-1:0] mac_ctrl_tiles_freed,
    input logic                                         mac_ctrl_key_freed,
    // internal state
    input logic                                         desc_push_valid,
    input logic                                         desc_push_ready,
    input logic             [                 JOBS-1:0] job_valid,
    input logic             [                 JOBS-1:0] job_walked,
    input logic             [                 JOBS-1:0] job_finished,
    input logic             [                 JOBS-1:0] job_mac_done,
    input logic             [          TABLE_SLOTS-1:0] slot_busy,
    input logic                                         complete,
    input logic             [                JOB_W-1:0] head,
    input logic             [$clog2(TILE_BLOCKS+1)-1:0] blocks_free,
    input logic             [  $clog2(KEY_TILES+1)-1:0] keys_free,
    input logic                                         unit_token_push,
    input logic                                         unit_token_ready,
    input logic                                         output_token_push,
    input logic                                         output_token_ready,
    input logic             [                      7:0] unit_margin
);

  // Requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_table_valid && !dma_ctrl_table_ready |=> ctrl_dma_table_valid && $stable(
      ctrl_dma_table
  ))
  else $error("table request dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_read_valid && !dma_ctrl_read_ready |=> ctrl_dma_read_valid && $stable(
      ctrl_dma_read
  ))
  else $error("read request dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_write_valid && !dma_ctrl_write_ready |=> ctrl_dma_write_valid && $stable(
      ctrl_dma_write
  ))
  else $error("write request dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_mac_op_valid && !mac_ctrl_op_ready |=> ctrl_mac_op_valid && $stable(
      ctrl_mac_op
  ))
  else $error("block operation dropped or changed before its handshake");

  // Token FIFOs and the descriptor queue never see a push they cannot take
  assert property (@(posedge clk) disable iff (!rst_n) desc_push_valid |-> desc_push_ready)
  else $error("descriptor pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) output_token_push |-> output_token_ready)
  else $error("output token pushed into a full queue");

  // Table reads: bursts of one to eight rows, a table never past its limit
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_table_valid |-> (32'(ctrl_dma_table.row) + 32'(ctrl_dma_table.beats_minus_one) <
      32'(TABLE_ROWS)) && (ctrl_dma_table.row[2:0] == '0) &&
      (ctrl_dma_table.last || (ctrl_dma_table.beats_minus_one == 3'd7)))
  else $error("table burst outside the table or not aligned to eight rows");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_table_valid |-> job_valid[ctrl_dma_table.job] &&
      slot_busy[ctrl_dma_table.slot])
  else $error("table read for a free job index or slot");

  // One check at a time, after a table done
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_table_check_valid |=> !ctrl_table_check_valid)
  else $error("table check held for two cycles");

  // Operations and reads only for jobs whose table checked good
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_mac_op_valid |-> job_valid[ctrl_mac_op.job] && job_walked[ctrl_mac_op.job])
  else $error("operation of job %0d before its table checked good", ctrl_mac_op.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_read_valid |-> job_valid[ctrl_dma_read.job] && job_walked[ctrl_dma_read.job])
  else $error("read of job %0d before its table checked good", ctrl_dma_read.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_write_valid |-> job_valid[ctrl_dma_write.job] && job_walked[ctrl_dma_write.job])
  else $error("write of job %0d before its table checked good", ctrl_dma_write.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_mac_op_valid && !ctrl_mac_op.end_marker |-> (ctrl_mac_op.terms != '0) &&
      (ctrl_mac_op.terms <= TERMS_W'(MAX_TERMS)) && !(ctrl_mac_op.writeback &&
      ctrl_mac_op.release_blocks))
  else $error("operation with a bad term count or flags");

  // Landing space: never more freed than reserved, keys only into reserved tiles
  assert property (@(posedge clk) disable iff (!rst_n) (blocks_free <= TILE_BLOCKS) &&
                                                         (keys_free <= KEY_TILES))
  else $error("more tile blocks or key tiles free than exist");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(blocks_free) + 32'(mac_ctrl_tiles_freed) <= 32'(TILE_BLOCKS))
  else $error("tile blocks freed that were not reserved");

  assert property (@(posedge clk) disable iff (!rst_n) mac_ctrl_key_freed |-> keys_free < KEY_TILES)
  else $error("key tile freed that was not reserved");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_read_valid && (ctrl_dma_read.dest == READ_KEY) |-> keys_free != '0)
  else $error("key read without a reserved key tile");

  // Tile reads fill the ring in order
  logic [BLOCK_W-1:0] block_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_expected_q <= '0;
    else if (ctrl_dma_read_valid && dma_ctrl_read_ready && (ctrl_dma_read.dest == READ_TILE)) begin
      block_expected_q <= block_expected_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_read_valid && (ctrl_dma_read.dest == READ_TILE) |->
      ctrl_dma_read.block == block_expected_q)
  else $error("tile read out of ring order");

  // Slots: walked jobs hold theirs until the MAC array is done with them
  logic [JOBS-1:0] holding;

  for (genvar job = 0; job < JOBS; job++) begin : g_holding
    assign holding[job] = job_valid[job] && job_walked[job] && !job_mac_done[job];
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(holding) <= $countones(slot_busy))
  else $error("more walked jobs hold a table than slots are busy");

  // Stops fall only when the job index is free again
  for (genvar job = 0; job < JOBS; job++) begin : g_stop
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        ctrl_dma_stop[job]
    ) |-> $past(
        complete && (head == JOB_W'(job))
    ))
    else $error("stop of job %0d fell before the job ended", job);

    assert property (@(posedge clk) disable iff (!rst_n) ctrl_dma_stop[job] |-> job_valid[job])
    else $error("stop raised for free job index %0d", job);
  end

  // Events name open jobs
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_ctrl_job_done_valid |-> job_valid[mac_ctrl_job_done_job] &&
      job_walked[mac_ctrl_job_done_job])
  else $error("MAC job done for job %0d that sent no operation", mac_ctrl_job_done_job);

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_ctrl_writes_done_valid |-> job_valid[dma_ctrl_writes_done.job] &&
      job_walked[dma_ctrl_writes_done.job])
  else $error("writes done for job %0d that sent no write", dma_ctrl_writes_done.job);

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_ctrl_table_done_valid |-> job_valid[dma_ctrl_table_done.job])
  else $error("table done for free job index %0d", dma_ctrl_table_done.job);

  // A data error reaches its job before the job can end, so its stop is raised
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_ctrl_data_error_valid |-> job_valid[dma_ctrl_data_error.job] &&
      job_walked[dma_ctrl_data_error.job] && !job_finished[dma_ctrl_data_error.job])
  else $error("data error for job %0d that has ended or sent no read", dma_ctrl_data_error.job);

  // Completions leave in job order from the head
  assert property (@(posedge clk) disable iff (!rst_n)
      complete |-> job_valid[head] && job_finished[head])
  else $error("completion of an open or free job");

  // The write walker reads the difference of its unit counts by sign, which
  // holds while the tile ring and the output buffer bound it
  logic signed [7:0] margin;
  assign margin = unit_margin;

  assert property (@(posedge clk) disable iff (!rst_n)
      (margin >= -int'(TILE_BLOCKS)) && (margin <= int'(TILE_BLOCKS + OUT_BLOCKS)))
  else $error("units answered %0d apart from the unit being written", margin);

  // Output tokens follow operations one to one
  assert property (@(posedge clk) disable iff (!rst_n)
      output_token_push |-> ctrl_mac_op_valid && mac_ctrl_op_ready &&
      (ctrl_mac_op.end_marker || !ctrl_mac_op.writeback))
  else $error("output token without an operation to the output buffer");

  // Cover points
  cover_unit_tokens_full :
  cover property (@(posedge clk) disable iff (!rst_n) !unit_token_ready);
  cover_tile_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) blocks_free == '0);
  cover_key_tiles_full :
  cover property (@(posedge clk) disable iff (!rst_n) keys_free == '0);
  cover_both_slots :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == '1);
  cover_stop :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_dma_stop != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind apy_rns_ctrl apy_rns_ctrl_sva u_ctrl_sva (
    .desc_push_valid   (u_jobs.ring_jobs_push_valid),
    .desc_push_ready   (u_jobs.desc_push_ready),
    .job_valid         (u_jobs.valid_q),
    .job_walked        (u_jobs.walked_q),
    .job_finished      (u_jobs.finished),
    .job_mac_done      (u_jobs.mac_done_q),
    .slot_busy         (u_jobs.slot_busy_q),
    .complete          (u_jobs.complete),
    .head              (u_jobs.head_q),
    .blocks_free       (u_read_walk.blocks_free_q),
    .keys_free         (u_read_walk.keys_free_q),
    .unit_token_push   (read_op_token_valid),
    .unit_token_ready  (op_read_token_ready),
    .output_token_push (op_write_token_valid),
    .output_token_ready(write_op_token_ready),
    .unit_margin       (u_write_walk.unit_margin),
    .*
);
