// Job dispatcher. Fetched descriptors wait in a small buffer and the head job
// goes to an idle core first, otherwise to a core whose pending slot is free,
// with a job_id that differs from the other job resident on that core. Ends
// reported by the cores, invalid descriptors and jobs of aborted rings become
// completion records, written by the ring engine in the order they are queued.
// We decide from a registered copy of the core states, so a core is left
// alone for a few cycles after each dispatch until its state shows the job.
module apy_dispatch
  import apy_pkg::*;
  import apy_host_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // host registers
    input  ring_cfg_t    [RINGS-1:0] regs_disp_ring_cfg,
    input  logic         [RINGS-1:0] regs_disp_enable_set,
    input  logic         [RINGS-1:0] regs_disp_enable_clear,
    input  logic         [RINGS-1:0] regs_disp_abort,
    input  logic                     regs_disp_release_valid,
    input  logic         [CTX_W-1:0] regs_disp_release_ctx,
    output ring_status_t [RINGS-1:0] disp_regs_ring_status,
    output logic         [RINGS-1:0] disp_regs_compl_written,
    output logic         [RINGS-1:0] disp_regs_ring_error,
    output logic                     disp_regs_reset_busy,
    output logic                     disp_regs_release_busy,
    output core_state_t  [CORES-1:0] disp_regs_core_state,
    // DMA control port
    output logic                     disp_dma_ctl_valid,
    input  logic                     dma_disp_ctl_ready,
    output ctl_cmd_t                 disp_dma_ctl,
    input  logic                     dma_disp_rsp_valid,
    input  ctl_rsp_t                 dma_disp_rsp,
    // cores
    output logic         [CORES-1:0] disp_core_job_valid,
    input  logic         [CORES-1:0] core_disp_job_ready,
    output job_t                     disp_core_job,
    input  logic         [CORES-1:0] core_disp_end_valid,
    output logic         [CORES-1:0] disp_core_end_ready,
    input  job_end_t     [CORES-1:0] core_disp_end,
    output logic         [CORES-1:0] disp_core_abort_valid,
    output logic         [CORES-1:0] disp_core_abort_job_id,
    input  core_state_t  [CORES-1:0] core_disp_state,
    // key memory
    output logic                     disp_key_release_valid,
    output logic         [      7:0] disp_key_release_ctx,
    input  logic                     key_disp_release_busy,
    input  logic                     key_disp_reset_busy
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned COMPL_DEPTH = 4;
  localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int unsigned SOURCES = CORES + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned SOURCE_BUFFER = CORES;

  // Cycles a core is skipped after a dispatch: one for the core to update its
  // state and one for our registered copy of it, plus one of margin.
  localparam int unsigned DISPATCH_GUARD = 3;
  localparam int unsigned GUARD_W = $clog2(DISPATCH_GUARD + 1);

  // Cycles we count a sweep as running before the key memory shows it busy
  localparam int unsigned SWEEP_GUARD = 4;
  localparam int unsigned SWEEP_GUARD_W = $clog2(SWEEP_GUARD + 1);

  // Ring engine
  logic         [               RINGS-1:0] ring_aborting;
  logic                                    ring_buf_push_valid;
  logic         [              LINE_W-1:0] ring_buf_push_desc;
  logic         [              RING_W-1:0] ring_buf_push_ring;
  fetched_job_t                            ring_buf_push_job;
  logic                                    cq_ring_valid;
  logic                                    ring_cq_pop;
  compl_entry_t                            cq_ring_entry;
  logic         [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  apy_dispatch_ring #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_ring (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_disp_ring_cfg     (regs_disp_ring_cfg),
      .regs_disp_enable_set   (regs_disp_enable_set),
      .regs_disp_enable_clear (regs_disp_enable_clear),
      .regs_disp_abort        (regs_disp_abort),
      .disp_regs_ring_status  (disp_regs_ring_status),
      .disp_regs_compl_written(disp_regs_compl_written),
      .disp_regs_ring_error   (disp_regs_ring_error),
      .disp_dma_ctl_valid     (disp_dma_ctl_valid),
      .dma_disp_ctl_ready     (dma_disp_ctl_ready),
      .disp_dma_ctl           (disp_dma_ctl),
      .dma_disp_rsp_valid     (dma_disp_rsp_valid),
      .dma_disp_rsp           (dma_disp_rsp),
      .ring_buf_push_valid    (ring_buf_push_valid),
      .ring_buf_push_desc     (ring_buf_push_desc),
      .ring_buf_push_ring     (ring_buf_push_ring),
      .buf_ring_count         (desc_count),
      .cq_ring_valid          (cq_ring_valid),
      .ring_cq_pop            (ring_cq_pop),
      .cq_ring_entry          (cq_ring_entry),
      .ring_aborting          (ring_aborting)
  );

  // Descriptor checks
  // Reserved descriptor fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  desc_log2n_ok;
  logic  desc_layers_ok;
  logic  desc_q_ok;
  logic  desc_length_ok;
  logic  desc_align_ok;

  assign desc = ring_buf_push_desc;
  assign desc_log2n_ok = (desc.log2n >= 4'(MIN_LOG2N)) && (desc.log2n <= 4'(MAX_LOG2N));
  assign desc_layers_ok = (desc.layers == desc.log2n) || (desc.layers == desc.log2n - 1'b1);
  assign desc_q_ok = desc.q[0] && (desc.q >= 32'd3) && !desc.q[31];
  assign desc_length_ok = (desc.prog_len != '0) && (desc.prog_len <= 9'(PROG_MAX));
  assign desc_align_ok = (desc.prog_addr[4:0] == '0) && (desc.seed_addr[4:0] == '0);

  always_comb begin
    ring_buf_push_job = '0;
    ring_buf_push_job.desc_error = !(desc_log2n_ok && desc_layers_ok && desc_q_ok &&
                                     desc_length_ok && desc_align_ok);
    ring_buf_push_job.job.job_tag = desc.job_tag;
    ring_buf_push_job.job.log2n = desc.log2n;
    ring_buf_push_job.job.layers = desc.layers;
    ring_buf_push_job.job.prog_len = desc.prog_len;
    ring_buf_push_job.job.prog_addr = desc.prog_addr;
    ring_buf_push_job.job.q = desc.q;
    ring_buf_push_job.job.qinv = desc.qinv;
    ring_buf_push_job.job.scale = desc.scale;
    ring_buf_push_job.job.seed_addr = desc.seed_addr;
    ring_buf_push_job.job.buf_addr = {desc.buf2_addr, desc.buf1_addr, desc.buf0_addr};
    ring_buf_push_job.job.ctx = regs_disp_ring_cfg[ring_buf_push_ring].ctx;
    ring_buf_push_job.job.ring = ring_buf_push_ring;
  end

  // Descriptor buffer. Every push has an entry reserved by its read, so the
  // ready is read only by the bound checker.
  logic         head_valid;
  logic         head_pop;
  fetched_job_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         buf_ring_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH($bits(fetched_job_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ring_buf_push_valid),
      .push_ready(buf_ring_push_ready),
      .push_data (ring_buf_push_job),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (desc_count)
  );

  // Sweeps
  logic [SWEEP_GUARD_W-1:0] reset_guard_q;
  logic [SWEEP_GUARD_W-1:0] release_guard_q;
  logic                     release_pulse_q;
  logic [        CTX_W-1:0] release_ctx_q;
  logic                     reset_busy;
  logic                     release_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_guard_q   <= SWEEP_GUARD_W'(SWEEP_GUARD);
      release_guard_q <= '0;
      release_pulse_q <= 1'b0;
      release_ctx_q   <= '0;
    end else begin
      if (reset_guard_q != '0) reset_guard_q <= reset_guard_q - 1'b1;

      release_pulse_q <= regs_disp_release_valid;
      if (regs_disp_release_valid) begin
        release_ctx_q   <= regs_disp_release_ctx;
        release_guard_q <= SWEEP_GUARD_W'(SWEEP_GUARD);
      end else if (release_guard_q != '0) begin
        release_guard_q <= release_guard_q - 1'b1;
      end
    end
  end

  assign reset_busy = key_disp_reset_busy || (reset_guard_q != '0);
  assign release_busy = key_disp_release_busy || (release_guard_q != '0);
  assign disp_key_release_valid = release_pulse_q;
  assign disp_key_release_ctx = release_ctx_q;
  assign disp_regs_reset_busy = reset_busy;
  assign disp_regs_release_busy = release_busy;

  // Registered view of the cores
  core_state_t [CORES-1:0] state_q;
  logic        [CORES-1:0] ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      ready_q <= '0;
    end else begin
      state_q <= core_disp_state;
      ready_q <= core_disp_job_ready;
    end
  end

  assign disp_regs_core_state = state_q;

  // Head of the buffer: retire it as a completion or dispatch it
  logic [CORES-1:0] job_valid_q;
  logic             dispatch_busy;
  logic             head_retire;
  logic             head_retire_grant;
  logic             head_blocked;
  logic             head_dispatchable;

  assign dispatch_busy = job_valid_q != '0;

  assign head_retire = head_valid && !dispatch_busy &&
      (head.desc_error || ring_aborting[head.job.ring]);
  assign head_blocked = reset_busy || (release_busy && (head.job.ctx == release_ctx_q));
  assign head_dispatchable = head_valid && !dispatch_busy && !head_retire && !head_blocked;

  // Core choice
  logic [ CORES-1:0] guard_clear;
  logic [ CORES-1:0] idle_cores;
  logic [ CORES-1:0] open_cores;
  logic [ CORES-1:0] idle_grant;
  logic [ CORES-1:0] open_grant;
  logic [CORE_W-1:0] idle_index;
  logic [CORE_W-1:0] open_index;
  logic              use_idle;
  logic              use_open;
  logic [CORE_W-1:0] target;
  logic              target_job_id;

  for (genvar core = 0; core < CORES; core++) begin : g_view
    assign idle_cores[core] = ready_q[core] && guard_clear[core] &&
        !state_q[core].current_valid && !state_q[core].pending_valid;
    assign open_cores[core] = ready_q[core] && guard_clear[core] &&
        state_q[core].current_valid && !state_q[core].pending_valid;
  end

  assign use_idle = head_dispatchable && (idle_cores != '0);
  assign use_open = head_dispatchable && (idle_cores == '0) && (open_cores != '0);

  apy_rr_arb #(
      .N(CORES)
  ) u_idle_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (idle_cores),
      .advance    (use_idle),
      .grant      (idle_grant),
      .grant_index(idle_index)
  );

  apy_rr_arb #(
      .N(CORES)
  ) u_open_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (open_cores),
      .advance    (use_open),
      .grant      (open_grant),
      .grant_index(open_index)
  );

  assign target = use_idle ? idle_index : open_index;

  // A single core is read without the index, whose one bit would pass the end
  // of the array. Only the current job of the chosen core is read.
  /* verilator lint_off UNUSEDSIGNAL */
  core_state_t target_state;
  /* verilator lint_on UNUSEDSIGNAL */

  if (CORES > 1) begin : g_target_several
    assign target_state = state_q[target];
  end else begin : g_target_single
    assign target_state = state_q[0];
  end

  assign target_job_id = target_state.current_valid ? !target_state.current_job_id : 1'b0;

  // Job bus, held until the chosen core takes it
  job_t             job_q;
  logic [CORES-1:0] job_take;
  logic             job_taken;

  assign job_take  = job_valid_q & core_disp_job_ready;
  assign job_taken = job_take != '0;
  assign head_pop  = job_taken || head_retire_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_valid_q <= '0;
    else if (use_idle || use_open) job_valid_q <= CORES'(1) << target;
    else if (job_taken) job_valid_q <= '0;
  end

  job_t job_next;

  always_comb begin
    job_next = head.job;
    job_next.job_id = target_job_id;
  end

  always_ff @(posedge clk) begin
    if (use_idle || use_open) job_q <= job_next;
  end

  assign disp_core_job_valid = job_valid_q;
  assign disp_core_job = job_q;

  // Per-core guard after each dispatch
  logic [GUARD_W-1:0] guard_q[CORES];

  for (genvar core = 0; core < CORES; core++) begin : g_guard
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) guard_q[core] <= '0;
      else if (job_take[core]) guard_q[core] <= GUARD_W'(DISPATCH_GUARD);
      else if (guard_q[core] != '0) guard_q[core] <= guard_q[core] - 1'b1;
    end

    assign guard_clear[core] = (guard_q[core] == '0) && !job_valid_q[core];
  end

  // Completion queue, fed by the cores and by the buffer head. The chosen
  // record waits a cycle in a register before it enters the queue, to keep the
  // source arbiter off the queue's write enables. The register counts as a
  // queue entry, so the queue always has room for it.
  localparam int unsigned ROOM_W = $clog2(COMPL_DEPTH + 1) + 1;

  logic [SOURCES-1:0] source_request;
  logic [SOURCES-1:0] source_grant;
  // The record takes its core number from the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SOURCE_W-1:0] source_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic source_ready;
  logic cq_push_valid;
  // The pushed record as one value, read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  compl_entry_t cq_push_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  compl_entry_t retire_entry;
  compl_entry_t end_entry;
  logic stage_valid_q;
  logic stage_retire_q;
  compl_entry_t stage_retire_entry_q;
  compl_entry_t stage_end_entry_q;
  compl_entry_t stage_entry;
  // The register's push always finds room, because the register counts as an entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(COMPL_DEPTH+1)-1:0] cq_count;

  assign source_request = {head_retire, core_disp_end_valid};
  assign source_ready = ROOM_W'(cq_count) + ROOM_W'(stage_valid_q) < ROOM_W'(COMPL_DEPTH);
  assign cq_push_valid = (source_request != '0) && source_ready;
  assign disp_core_end_ready = source_ready ? source_grant[CORES-1:0] : '0;
  assign head_retire_grant = source_ready && source_grant[SOURCE_BUFFER];

  apy_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (source_ready),
      .grant      (source_grant),
      .grant_index(source_index)
  );

  // Records of the two kinds of source
  always_comb begin
    retire_entry = '0;
    retire_entry.ring = head.job.ring;
    retire_entry.job_tag = head.job.job_tag;
    retire_entry.status = head.desc_error ? STATUS_DESC_ERROR : STATUS_ABORTED;
  end

  always_comb begin
    end_entry = '0;
    for (int unsigned core = 0; core < CORES; core++) begin
      if (source_grant[core]) begin
        end_entry.ring = end_entry.ring | core_disp_end[core].ring;
        end_entry.job_tag = end_entry.job_tag | core_disp_end[core].job_tag;
        end_entry.status = end_entry.status | core_disp_end[core].status;
        end_entry.instr_index = end_entry.instr_index | core_disp_end[core].instr_index;
        end_entry.core = end_entry.core | 8'(core);
        end_entry.fault_count = end_entry.fault_count | core_disp_end[core].fault_count;
        end_entry.fault_line_valid = end_entry.fault_line_valid |
            core_disp_end[core].fault_line_valid;
        end_entry.fault_line = end_entry.fault_line | core_disp_end[core].fault_line;
        end_entry.cycles = end_entry.cycles | core_disp_end[core].cycles;
      end
    end
  end

  assign cq_push_entry = source_grant[SOURCE_BUFFER] ? retire_entry : end_entry;

  // Both records are staged and the choice between them follows the register, which keeps
  // the heavily loaded grant of the buffer off the wide record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid_q <= 1'b0;
    else stage_valid_q <= cq_push_valid;
  end

  always_ff @(posedge clk) begin
    if (cq_push_valid) begin
      stage_retire_q <= source_grant[SOURCE_BUFFER];
      stage_retire_entry_q <= retire_entry;
      stage_end_entry_q <= end_entry;
    end
  end

  assign stage_entry = stage_retire_q ? stage_retire_entry_q : stage_end_entry_q;

  apy_fifo #(
      .WIDTH($bits(compl_entry_t)),
      .DEPTH(COMPL_DEPTH)
  ) u_compl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid_q),
      .push_ready(queue_push_ready),
      .push_data (stage_entry),
      .pop_valid (cq_ring_valid),
      .pop_ready (ring_cq_pop),
      .pop_data  (cq_ring_entry),
      .count     (cq_count)
  );

  // Abort of running and pending jobs. A job owes no abort once it has ended,
  // which keeps a stale view of its core from aborting it after its end.
  logic [CORES-1:0][1:0] abort_owed_q;
  logic [CORES-1:0]      abort_valid_q;
  logic [CORES-1:0]      abort_job_id_q;

  for (genvar core = 0; core < CORES; core++) begin : g_abort
    // Abort needs the valid, ring and job_id fields only
    /* verilator lint_off UNUSEDSIGNAL */
    core_state_t view;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        current_hit;
    logic        pending_hit;
    logic        end_taken;
    logic        end_job_id;
    logic        abort_job_id;

    assign view = state_q[core];
    assign current_hit = view.current_valid && ring_aborting[view.current_ring] &&
        abort_owed_q[core][view.current_job_id];
    assign pending_hit = view.pending_valid && ring_aborting[view.pending_ring] &&
        abort_owed_q[core][view.pending_job_id];
    assign abort_job_id = current_hit ? view.current_job_id : view.pending_job_id;
    assign end_taken = core_disp_end_valid[core] && disp_core_end_ready[core];
    assign end_job_id = core_disp_end[core].job_id;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_owed_q[core]   <= '0;
        abort_valid_q[core]  <= 1'b0;
        abort_job_id_q[core] <= 1'b0;
      end else begin
        abort_valid_q[core] <= current_hit || pending_hit;
        if (current_hit || pending_hit) begin
          abort_job_id_q[core] <= abort_job_id;
          abort_owed_q[core][abort_job_id] <= 1'b0;
        end
        if (end_taken) abort_owed_q[core][end_job_id] <= 1'b0;
        if (job_take[core]) abort_owed_q[core][job_q.job_id] <= 1'b1;
      end
    end
  end

  assign disp_core_abort_valid  = abort_valid_q;
  assign disp_core_abort_job_id = abort_job_id_q;

  // One-hot grants are not needed here
  logic unused_grants;
  assign unused_grants = ^{idle_grant, open_grant};

endmodule
