// Assertions on the core sequencer
// The checker sees rst_n in both the asynchronous flops and disable iff.
/* verilator lint_off SYNCASYNCNET */
module apy_seq_sva
  import apy_pkg::*;
  import apy_seq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // ports
    input logic                      disp_core_job_valid,
    input logic                      core_disp_job_ready,
    input logic                      disp_core_job_id,
    input logic        [        8:0] disp_core_job_prog_len,
    input logic                      core_disp_end_valid,
    input logic                      disp_core_end_ready,
    input job_end_t                  core_disp_end,
    input logic                      core_dma_cmd_valid,
    input logic                      dma_core_cmd_ready,
    input dma_cmd_t                  core_dma_cmd,
    input logic                      core_dma_seed_valid,
    input logic                      dma_core_seed_ready,
    input dma_cmd_t                  core_dma_seed,
    input logic                      core_dma_abort_valid,
    input logic                      dma_core_abort_done,
    input logic        [        3:0] seq_exec_log2n,
    input logic        [        3:0] seq_exec_layers,
    input logic        [       31:0] seq_exec_q,
    input logic        [       31:0] seq_exec_qinv,
    input logic        [       31:0] seq_exec_scale,
    input logic                      seq_exec_seed_buffer,
    input logic        [        7:0] seq_key_ctx,
    input logic                      seq_key_job_id,
    input logic                      seq_exec_cmd_valid,
    input logic                      exec_seq_cmd_ready,
    input exec_cmd_t                 seq_exec_cmd,
    input logic                      exec_seq_done_valid,
    input logic        [        3:0] exec_seq_done_tag,
    input logic                      exec_seq_idle,
    input logic                      seq_key_cmd_valid,
    input logic                      key_seq_cmd_ready,
    input key_cmd_t                  seq_key_cmd,
    input logic                      key_seq_done_valid,
    input logic                      key_seq_idle,
    // job state
    input logic        [        1:0] job_valid_q,
    input logic                      current_valid_q,
    input logic                      pending_valid_q,
    input logic                      abort_busy_q,
    input logic        [        1:0] seed_count,
    input logic                      current_bus_error,
    input logic                      current_abort,
    // instruction queue
    input logic                      beat_take,
    input logic        [        6:0] write_beat_q,
    input logic        [        6:0] pop_beat_q,
    input logic        [        6:0] request_beat_q,
    // issue and scoreboard
    input logic                      issue_fire,
    input logic        [ENTRY_W-1:0] issue_entry,
    input logic        [        7:0] issue_index,
    input logic                      issue_illegal,
    input resource_t                 issue_reads,
    input resource_t                 issue_writes,
    input logic        [  SLOTS-1:0] written_q,
    input entry_mask_t               entry_valid_q,
    input resource_t                 entry_reads_q         [ENTRIES],
    input resource_t                 entry_writes_q        [ENTRIES],
    input logic        [        7:0] key_index,
    // fault record
    input logic                      start_q,
    input logic                      key_hit,
    input cmd_done_t                 key_seq_done,
    input logic                      dma_hit,
    input logic        [        7:0] dma_index,
    input cmd_done_t                 mover_seq_notice
);

  localparam int unsigned IQ_ROWS = IQ_DEPTH / 4;

  logic      key_busy;
  logic      exec_busy;
  resource_t reads_live;
  resource_t writes_live;

  assign key_busy = seq_key_cmd_valid || !key_seq_idle || entry_valid_q[ENTRY_KEY];
  assign exec_busy = seq_exec_cmd_valid || !exec_seq_idle
      || ((entry_valid_q & COMPUTE_ENTRIES) != '0);

  // Fault record rebuilt from instruction indices
  logic                  model_fault_valid_q;
  logic [           7:0] model_fault_index_q;
  logic [KEY_LINE_W-1:0] model_fault_line_q;
  logic                  model_key_new;
  logic                  model_dma_new;
  logic                  model_key_wins;
  logic [           7:0] model_index;
  logic [KEY_LINE_W-1:0] model_line;

  // Resources held in flight, gathered entry by entry
  always_comb begin
    reads_live  = '0;
    writes_live = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid_q[e]) begin
        reads_live  = reads_live | entry_reads_q[e];
        writes_live = writes_live | entry_writes_q[e];
      end
    end
  end

  // Earliest faulting instruction of the current job, by its index in the program
  assign model_key_new = key_hit && key_seq_done.fault_line_valid;
  assign model_dma_new = dma_hit && mover_seq_notice.fault_line_valid;
  assign model_key_wins = model_key_new && (!model_dma_new || (key_index < dma_index));
  assign model_index = model_key_wins ? key_index : dma_index;
  assign model_line = model_key_wins ? key_seq_done.fault_line : mover_seq_notice.fault_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fault_valid_q <= 1'b0;
      model_fault_index_q <= '0;
      model_fault_line_q  <= '0;
    end else if (start_q) begin
      model_fault_valid_q <= 1'b0;
    end else if ((model_key_new || model_dma_new)
        && (!model_fault_valid_q || (model_index < model_fault_index_q))) begin
      model_fault_valid_q <= 1'b1;
      model_fault_index_q <= model_index;
      model_fault_line_q  <= model_line;
    end
  end

  fault_line_by_program_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid |-> (core_disp_end.fault_line_valid == model_fault_valid_q)
          && (!model_fault_valid_q || (core_disp_end.fault_line == model_fault_line_q)));

  // Faults are ranked by instruction index, which must rise from one issue to the next
  logic       issued_q;
  logic [7:0] issued_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q       <= 1'b0;
      issued_index_q <= '0;
    end else if (start_q) begin
      issued_q <= 1'b0;
    end else if (issue_fire) begin
      issued_q       <= 1'b1;
      issued_index_q <= issue_index;
    end
  end

  issue_index_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire && issued_q |-> (issue_index > issued_index_q));

  // Handshakes hold until taken
  end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid && !disp_core_end_ready |=> core_disp_end_valid
          && $stable(
      core_disp_end
  ));

  // A command waiting when a bus error is reported drops its beats to zero
  dma_cmd_t dma_cmd_no_beats;

  always_comb begin
    dma_cmd_no_beats       = core_dma_cmd;
    dma_cmd_no_beats.beats = '0;
  end

  dma_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_cmd_valid && !dma_core_cmd_ready |=> core_dma_cmd_valid
          && ($stable(
      core_dma_cmd
  ) || (current_bus_error && (core_dma_cmd.beats == '0) && $stable(
      dma_cmd_no_beats
  ))));

  dma_seed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_seed_valid && !dma_core_seed_ready |=> core_dma_seed_valid
          && $stable(
      core_dma_seed
  ));

  exec_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_exec_cmd_valid && !exec_seq_cmd_ready |=> seq_exec_cmd_valid
          && $stable(
      seq_exec_cmd
  ));

  key_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_key_cmd_valid && !key_seq_cmd_ready |=> seq_key_cmd_valid && $stable(
      seq_key_cmd
  ));

  // Jobs from the dispatcher
  job_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_core_job_valid && core_disp_job_ready |-> !job_valid_q[disp_core_job_id]);

  job_prog_len_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_core_job_valid |-> (32'(disp_core_job_prog_len) <= PROG_MAX));

  pending_needs_current :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q |-> current_valid_q);

  seed_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seed_count <= 2'd2);

  // A bus error seen by the DMA stops issue at once and decides the status
  no_issue_after_bus_error :
  assert property (@(posedge clk) disable iff (!rst_n) current_bus_error |-> !issue_fire);

  bus_error_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid && current_bus_error && !current_abort
      |-> (core_disp_end.status == STATUS_BUS_ERROR));

  end_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid |-> exec_seq_idle && key_seq_idle && (entry_valid_q == '0));

  // DMA abort, one at a time
  abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_abort_valid |=> !core_dma_abort_valid);

  abort_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_core_abort_done |-> abort_busy_q);

  // Instruction queue
  iq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> ((write_beat_q - pop_beat_q) < 7'(IQ_ROWS)));

  iq_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request_beat_q - pop_beat_q) <= 7'(IQ_ROWS));

  // Issue and scoreboard
  issue_no_raw_waw :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire |-> ((writes_live & (issue_reads | issue_writes)) == '0));

  issue_no_war :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire |-> ((reads_live & issue_writes) == '0));

  issue_reads_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire |-> ((issue_reads[RES_SLOT0+:SLOTS] & ~written_q) == '0));

  issue_legal :
  assert property (@(posedge clk) disable iff (!rst_n) issue_fire |-> !issue_illegal);

  issue_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_fire |-> !entry_valid_q[issue_entry]);

  exec_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_seq_done_valid |-> COMPUTE_ENTRIES[exec_seq_done_tag[ENTRY_W-1:0]]
          && (exec_seq_done_tag[3:ENTRY_W] == '0)
          && entry_valid_q[exec_seq_done_tag[ENTRY_W-1:0]]);

  key_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_seq_done_valid |-> entry_valid_q[ENTRY_KEY]);

  // Job constants hold while work that uses them is in flight
  key_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n) key_busy |=> $stable(
      seq_key_ctx
  ) && $stable(
      seq_key_job_id
  ));

  exec_constants_stable :
  assert property (@(posedge clk) disable iff (!rst_n) exec_busy |=> $stable(
      seq_exec_log2n
  ) && $stable(
      seq_exec_layers
  ) && $stable(
      seq_exec_q
  ) && $stable(
      seq_exec_qinv
  ) && $stable(
      seq_exec_scale
  ) && $stable(
      seq_exec_seed_buffer
  ));

endmodule

bind apy_seq apy_seq_sva u_apy_seq_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .disp_core_job_valid   (disp_core_job_valid),
    .core_disp_job_ready   (core_disp_job_ready),
    .disp_core_job_id      (disp_core_job.job_id),
    .disp_core_job_prog_len(disp_core_job.prog_len),
    .core_disp_end_valid   (core_disp_end_valid),
    .disp_core_end_ready   (disp_core_end_ready),
    .core_disp_end         (core_disp_end),
    .core_dma_cmd_valid    (core_dma_cmd_valid),
    .dma_core_cmd_ready    (dma_core_cmd_ready),
    .core_dma_cmd          (core_dma_cmd),
    .core_dma_seed_valid   (core_dma_seed_valid),
    .dma_core_seed_ready   (dma_core_seed_ready),
    .core_dma_seed         (core_dma_seed),
    .core_dma_abort_valid  (core_dma_abort_valid),
    .dma_core_abort_done   (dma_core_abort_done),
    .seq_exec_log2n        (seq_exec_log2n),
    .seq_exec_layers       (seq_exec_layers),
    .seq_exec_q            (seq_exec_q),
    .seq_exec_qinv         (seq_exec_qinv),
    .seq_exec_scale        (seq_exec_scale),
    .seq_exec_seed_buffer  (seq_exec_seed_buffer),
    .seq_key_ctx           (seq_key_ctx),
    .seq_key_job_id        (seq_key_job_id),
    .seq_exec_cmd_valid    (seq_exec_cmd_valid),
    .exec_seq_cmd_ready    (exec_seq_cmd_ready),
    .seq_exec_cmd          (seq_exec_cmd),
    .exec_seq_done_valid   (exec_seq_done_valid),
    .exec_seq_done_tag     (exec_seq_done_tag),
    .exec_seq_idle         (exec_seq_idle),
    .seq_key_cmd_valid     (seq_key_cmd_valid),
    .key_seq_cmd_ready     (key_seq_cmd_ready),
    .seq_key_cmd           (seq_key_cmd),
    .key_seq_done_valid    (key_seq_done_valid),
    .key_seq_idle          (key_seq_idle),
    .job_valid_q           (job_valid_q),
    .current_valid_q       (current_valid_q),
    .pending_valid_q       (pending_valid_q),
    .abort_busy_q          (abort_busy_q),
    .seed_count            (seed_count),
    .current_bus_error     (bus_error_q[current_id_q]),
    .current_abort         (abort_request_q[current_id_q]),
    .beat_take             (u_fetch.beat_take),
    .write_beat_q          (u_fetch.write_beat_q),
    .pop_beat_q            (u_fetch.pop_beat_q),
    .request_beat_q        (u_fetch.request_beat_q),
    .issue_fire            (u_issue.issue_fire),
    .issue_entry           (u_issue.issue_entry),
    .issue_index           (u_issue.s2_q.index),
    .issue_illegal         (u_issue.s2_q.illegal),
    .issue_reads           (u_issue.s2_q.reads),
    .issue_writes          (u_issue.s2_q.writes),
    .written_q             (u_issue.written_q),
    .entry_valid_q         (u_issue.u_score.valid_q),
    .entry_reads_q         (u_issue.u_score.reads_q),
    .entry_writes_q        (u_issue.u_score.writes_q),
    .key_index             (key_index),
    .start_q               (start_q),
    .key_hit               (key_hit),
    .key_seq_done          (key_seq_done),
    .dma_hit               (dma_hit),
    .dma_index             (dma_index),
    .mover_seq_notice      (mover_seq_notice)
);
