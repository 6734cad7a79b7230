// Core sequencer: holds a current and a pending job, fetches the current job's
// program into the instruction queue and issues it in order to the compute
// pipeline, the key port and the DMA. Jobs sit in a table indexed by job_id, so
// promotion only moves a pointer and every notice finds its job by job_id and
// tag. A job ends once it has issued its whole program, stopped or been
// aborted, and nothing of it is left in flight. With MASKED set it runs the
// masked instruction set, holds a job's first issue until the mask unit is
// keyed and counts a job's cycles from its first issue.
module apy_seq #(
    parameter bit MASKED = 1'b0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // dispatcher
    input  logic                         disp_core_job_valid,
    output logic                         core_disp_job_ready,
    input  apy_pkg::job_t                disp_core_job,
    input  logic                         disp_core_job_share_misaligned,
    output logic                         core_disp_end_valid,
    input  logic                         disp_core_end_ready,
    output apy_pkg::job_end_t            core_disp_end,
    input  logic                         disp_core_abort_valid,
    input  logic                         disp_core_abort_job_id,
    output apy_pkg::core_state_t         core_disp_state,
    // DMA command queues: current job, and the lower-priority seed queue
    output logic                         core_dma_cmd_valid,
    input  logic                         dma_core_cmd_ready,
    output apy_pkg::dma_cmd_t            core_dma_cmd,
    output logic                         core_dma_seed_valid,
    input  logic                         dma_core_seed_ready,
    output apy_pkg::dma_cmd_t            core_dma_seed,
    output logic                         core_dma_abort_valid,
    output logic                         core_dma_abort_job_id,
    input  logic                         dma_core_abort_done,
    input  logic                 [  1:0] dma_core_bus_error,
    // current job constants for the datapath
    output logic                 [  3:0] seq_exec_log2n,
    output logic                 [  3:0] seq_exec_layers,
    output logic                 [ 31:0] seq_exec_q,
    output logic                 [ 31:0] seq_exec_qinv,
    output logic                 [ 31:0] seq_exec_scale,
    output logic                         seq_exec_seed_buffer,
    output logic                 [  7:0] seq_key_ctx,
    output logic                         seq_key_job_id,
    // compute pipeline
    output logic                         seq_exec_cmd_valid,
    input  logic                         exec_seq_cmd_ready,
    output apy_pkg::exec_cmd_t           seq_exec_cmd,
    input  logic                         exec_seq_done_valid,
    input  logic                 [  3:0] exec_seq_done_tag,
    input  logic                         exec_seq_idle,
    // key port
    output logic                         seq_key_cmd_valid,
    input  logic                         key_seq_cmd_ready,
    output apy_pkg::key_cmd_t            seq_key_cmd,
    input  logic                         key_seq_done_valid,
    // The key port reports faults and never sets the error bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apy_pkg::cmd_done_t           key_seq_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         key_seq_idle,
    // program beats and DMA notices from the target port
    input  logic                         mover_seq_prog_valid,
    input  logic                         mover_seq_prog_job_id,
    input  logic                 [255:0] mover_seq_prog_data,
    input  logic                         mover_seq_notice_valid,
    input  apy_pkg::cmd_done_t           mover_seq_notice,
    // mask unit keyed, and the current job waiting for it
    input  logic                         mask_seq_keyed,
    output logic                         seq_key_wait
);

  import apy_pkg::*;
  import apy_seq_pkg::*;

  localparam int unsigned JOBS = 2;
  localparam int unsigned INDEX_W = $clog2(PROG_MAX + 1);
  localparam int unsigned FAULT_W = 16;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SEED_BEAT_W = $clog2(SEED_BEATS);
  localparam int unsigned SUM_W = FAULT_W + 2;

  typedef struct packed {
    logic [3:0]         log2n;
    logic [3:0]         layers;
    logic [INDEX_W-1:0] prog_len;
    logic [CTX_W-1:0]   ctx;
    logic [2:0]         ring;
    logic               share_misaligned;
  } job_ctrl_t;

  typedef struct packed {
    logic [31:0]                 job_tag;
    logic [HOST_ADDR_W-1:0]      prog_addr;
    logic [31:0]                 q;
    logic [31:0]                 qinv;
    logic [31:0]                 scale;
    logic [2:0][HOST_ADDR_W-1:0] buf_addr;
  } job_data_t;

  // Job table, indexed by job_id
  logic      [         JOBS-1:0] job_valid_q;
  logic      [         JOBS-1:0] job_generation_q;
  job_ctrl_t                     job_ctrl_q         [JOBS];
  job_data_t                     job_data_q         [JOBS];

  // Residency
  logic                          current_valid_q;
  logic                          current_id_q;
  logic                          pending_valid_q;
  logic                          pending_id_q;
  logic                          start_q;

  // Copies of current_id_q. The job table's data mux loads current_data_id_q
  // with several hundred bits, and current_flag_id_q picks only the flags that
  // decide issue, so neither load sits on the issue enables. keep stops
  // synthesis from joining the registers.
  (* keep *)
  logic                          current_data_id_q;
  (* keep *)
  logic                          current_flag_id_q;

  // Seed fetch of each job
  logic      [         JOBS-1:0] seed_queued_q;
  logic      [         JOBS-1:0] seed_wait_q;
  logic      [         JOBS-1:0] seed_ok_q;
  logic      [         JOBS-1:0] seed_error_q;

  // Bus error seen by the DMA, ahead of the failing command's notice
  logic      [         JOBS-1:0] bus_error_q;

  // Abort of each job, one DMA abort at a time
  logic      [         JOBS-1:0] abort_request_q;
  logic      [         JOBS-1:0] abort_sent_q;
  logic      [         JOBS-1:0] abort_done_q;
  logic                          abort_busy_q;
  logic                          abort_id_q;
  logic                          abort_pulse_q;

  // Record of the current job
  status_e                       status_q;
  logic      [              7:0] instr_index_q;
  logic      [      FAULT_W-1:0] fault_count_q;
  logic                          fault_line_valid_q;
  logic      [   KEY_LINE_W-1:0] fault_line_q;
  logic      [              7:0] fault_index_q;
  logic      [      CYCLE_W-1:0] cycles_q;
  logic                          end_valid_q;

  // Job handshakes
  logic                          job_accept;
  logic                          accept_id;
  logic                          accept_current;
  logic                          become_current;
  logic                          end_fire;
  job_ctrl_t                     current_ctrl;
  job_data_t                     current_data;

  // Command queues
  dma_cmd_t                      seed_cmd;
  logic                          seed_push_ready;
  logic                          seed_pop;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [QUEUE_COUNT_W-1:0] seed_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          cmd_push_valid;
  logic                          cmd_push_ready;
  dma_cmd_t                      cmd_push_data;
  dma_cmd_t                      cmd_head;
  logic      [QUEUE_COUNT_W-1:0] cmd_count;

  // Fetch and issue
  logic                          run;
  logic                          fetch_cmd_valid;
  logic                          fetch_cmd_grant;
  dma_cmd_t                      fetch_cmd;
  logic                          fetch_outstanding;
  logic                          fetch_drained;
  logic                          head_valid;
  instr_t                        head_instr;
  logic      [              7:0] head_index;
  logic                          head_pop;
  logic                          issue_dma_valid;
  logic                          issue_dma_ready;
  dma_cmd_t                      issue_dma_cmd;
  logic                          illegal_valid;
  logic      [              7:0] illegal_index;
  logic                          pipe_empty;
  logic                          score_empty;
  logic                          job_issued;
  logic                          job_first_issue;

  // Notices and completions
  logic                          notice_id;
  logic                          notice_current;
  logic                          seed_hit;
  logic                          prog_hit;
  logic                          dma_hit;
  logic      [              7:0] dma_index;
  logic                          key_hit;
  logic      [              7:0] key_index;
  logic      [        SUM_W-1:0] fault_sum;

  // First faulting instruction
  logic                          key_fault_new;
  logic                          dma_fault_new;
  logic                          key_before_record;
  logic                          dma_before_record;
  logic                          key_before_dma;
  logic                          key_fault_take;
  logic                          dma_fault_take;

  // Stop, abort and end
  logic                          stopped;
  logic                          abort_accept;
  logic                          abort_hits_current;
  logic      [         JOBS-1:0] abort_ready;
  logic                          abort_send;
  logic                          abort_send_id;
  logic                          abort_complete;
  logic                          abort_done_current;
  logic                          drained;
  logic                          finished;
  logic                          end_now;

  // Job handshakes
  assign job_accept = disp_core_job_valid && core_disp_job_ready;
  assign accept_id = disp_core_job.job_id;
  assign end_fire = end_valid_q && disp_core_end_ready;
  assign accept_current = job_accept && (!current_valid_q || end_fire);
  assign become_current = accept_current || (end_fire && pending_valid_q);

  assign core_disp_job_ready = !pending_valid_q && seed_push_ready;

  assign current_ctrl = job_ctrl_q[current_id_q];
  assign current_data = job_data_q[current_data_id_q];

  // Residency and the job table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q   <= 1'b0;
      current_id_q      <= 1'b0;
      current_data_id_q <= 1'b0;
      current_flag_id_q <= 1'b0;
      pending_valid_q   <= 1'b0;
      pending_id_q      <= 1'b0;
      start_q           <= 1'b0;
    end else begin
      start_q <= become_current;
      if (end_fire) begin
        if (pending_valid_q) begin
          current_id_q      <= pending_id_q;
          current_data_id_q <= pending_id_q;
          current_flag_id_q <= pending_id_q;
          pending_valid_q   <= 1'b0;
        end else begin
          current_valid_q <= 1'b0;
        end
      end
      if (job_accept) begin
        if (accept_current) begin
          current_valid_q   <= 1'b1;
          current_id_q      <= accept_id;
          current_data_id_q <= accept_id;
          current_flag_id_q <= accept_id;
        end else begin
          pending_valid_q <= 1'b1;
          pending_id_q    <= accept_id;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q      <= '0;
      job_generation_q <= '0;
      for (int unsigned j = 0; j < JOBS; j++) job_ctrl_q[j] <= '0;
    end else begin
      if (end_fire) job_valid_q[current_id_q] <= 1'b0;
      if (job_accept) begin
        job_valid_q[accept_id] <= 1'b1;
        job_generation_q[accept_id] <= !job_generation_q[accept_id];
        job_ctrl_q[accept_id] <= '{
            log2n: disp_core_job.log2n,
            layers: disp_core_job.layers,
            prog_len: disp_core_job.prog_len,
            ctx: disp_core_job.ctx,
            ring: disp_core_job.ring,
            share_misaligned: disp_core_job_share_misaligned
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_data_q[accept_id] <= '{
          job_tag: disp_core_job.job_tag,
          prog_addr: disp_core_job.prog_addr,
          q: disp_core_job.q,
          qinv: disp_core_job.qinv,
          scale: disp_core_job.scale,
          buf_addr: disp_core_job.buf_addr
      };
    end
  end

  // Seed fetch, queued as the job arrives
  always_comb begin
    seed_cmd            = '0;
    seed_cmd.op         = DMA_SEED;
    seed_cmd.job_id     = accept_id;
    seed_cmd.tag        = seed_tag(!job_generation_q[accept_id], accept_id);
    seed_cmd.host_addr  = disp_core_job.seed_addr;
    seed_cmd.beats      = BEAT_COUNT_W'(SEED_BEATS);
    seed_cmd.local_addr = 16'(accept_id) << SEED_BEAT_W;
    seed_cmd.ctx        = disp_core_job.ctx;
  end

  apy_fifo #(
      .WIDTH($bits(dma_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_seed_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_accept),
      .push_ready(seed_push_ready),
      .push_data (seed_cmd),
      .pop_valid (core_dma_seed_valid),
      .pop_ready (dma_core_seed_ready),
      .pop_data  (core_dma_seed),
      .count     (seed_count)
  );

  assign seed_pop = core_dma_seed_valid && dma_core_seed_ready;

  // Notices, routed by job_id and tag
  assign notice_id = mover_seq_notice.job_id;
  assign notice_current = mover_seq_notice_valid && current_valid_q && (notice_id == current_id_q);
  assign seed_hit = mover_seq_notice_valid && job_valid_q[notice_id] && seed_wait_q[notice_id]
      && (mover_seq_notice.tag == seed_tag(
      job_generation_q[notice_id], notice_id
  ));
  assign prog_hit = notice_current && fetch_outstanding
      && (mover_seq_notice.tag == {job_generation_q[current_id_q], TAG_PROG});
  assign key_hit = key_seq_done_valid && current_valid_q && (key_seq_done.job_id == current_id_q)
      && (key_seq_done.tag == 4'(ENTRY_KEY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_queued_q <= '0;
      seed_wait_q   <= '0;
      seed_ok_q     <= '0;
      seed_error_q  <= '0;
    end else begin
      if (seed_pop) begin
        seed_queued_q[core_dma_seed.job_id] <= 1'b0;
        seed_wait_q[core_dma_seed.job_id]   <= 1'b1;
      end
      if (seed_hit) begin
        seed_wait_q[notice_id]  <= 1'b0;
        seed_ok_q[notice_id]    <= !mover_seq_notice.error;
        seed_error_q[notice_id] <= mover_seq_notice.error;
      end
      if (abort_complete) seed_wait_q[abort_id_q] <= 1'b0;
      if (job_accept) begin
        seed_queued_q[accept_id] <= 1'b1;
        seed_wait_q[accept_id]   <= 1'b0;
        seed_ok_q[accept_id]     <= 1'b0;
        seed_error_q[accept_id]  <= 1'b0;
      end
    end
  end

  // Current queue, shared by program fetch and issue. Fetch goes first because
  // it has at most one command in flight and the queue ahead of issue must not run dry.
  assign fetch_cmd_grant = fetch_cmd_valid && cmd_push_ready;
  assign issue_dma_ready = cmd_push_ready && !fetch_cmd_valid;
  assign cmd_push_valid  = fetch_cmd_grant || issue_dma_valid;
  assign cmd_push_data   = fetch_cmd_valid ? fetch_cmd : issue_dma_cmd;

  apy_fifo #(
      .WIDTH($bits(dma_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_cmd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_push_valid),
      .push_ready(cmd_push_ready),
      .push_data (cmd_push_data),
      .pop_valid (core_dma_cmd_valid),
      .pop_ready (dma_core_cmd_ready),
      .pop_data  (cmd_head),
      .count     (cmd_count)
  );

  // Commands still queued when a bus error is reported leave with no beats.
  // The engine's DMA takes a command only when its splitter for the queue is
  // free, so these would otherwise go on the bus after the error. Each still
  // gets its notice, which clears its scoreboard entry or the outstanding
  // fetch. The masked DMA takes no empty command, so the masked core sends
  // them whole.
  always_comb begin
    core_dma_cmd = cmd_head;
    if (!MASKED && bus_error_q[current_flag_id_q]) core_dma_cmd.beats = '0;
  end

  // The DMA reports a bus error as soon as the response arrives, while the
  // failing command's notice waits for the rest of its transfer. Each job keeps
  // its own flag, so an error of a pending job's seed read stops that job once
  // it is current. A report for a job_id with no job is dropped. The DMA
  // reports only for commands still held, and a job ends only after every one
  // of them, so no report outlives its job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_error_q <= '0;
    end else begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        if (job_accept && (accept_id == 1'(j))) bus_error_q[j] <= 1'b0;
        else if (dma_core_bus_error[j] && job_valid_q[j]) bus_error_q[j] <= 1'b1;
      end
    end
  end

  // Fetch and issue run only while the job is live, and halt on the report itself
  assign stopped = (status_q != STATUS_OK) || seed_error_q[current_flag_id_q]
      || bus_error_q[current_flag_id_q] || abort_request_q[current_flag_id_q];
  assign run = current_valid_q && !start_q && !end_valid_q && !stopped
      && !dma_core_bus_error[current_flag_id_q];

  apy_seq_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_start            (start_q),
      .fetch_enable         (run),
      .job_prog_len         (current_ctrl.prog_len),
      .job_prog_addr        (current_data.prog_addr),
      .job_id               (current_id_q),
      .job_generation       (job_generation_q[current_id_q]),
      .job_ctx              (current_ctrl.ctx),
      .fetch_cmd_valid      (fetch_cmd_valid),
      .fetch_cmd_grant      (fetch_cmd_grant),
      .fetch_cmd            (fetch_cmd),
      .fetch_outstanding    (fetch_outstanding),
      .prog_notice_valid    (prog_hit),
      .prog_notice_error    (mover_seq_notice.error),
      .prog_cancel          (abort_done_current),
      .mover_seq_prog_valid (mover_seq_prog_valid),
      .mover_seq_prog_job_id(mover_seq_prog_job_id),
      .mover_seq_prog_data  (mover_seq_prog_data),
      .head_valid           (head_valid),
      .head_instr           (head_instr),
      .head_index           (head_index),
      .head_pop             (head_pop),
      .fetch_drained        (fetch_drained)
  );

  apy_seq_issue #(
      .MASKED(MASKED)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_start           (start_q),
      .issue_enable        (run),
      .seed_ready          (seed_ok_q[current_flag_id_q]),
      .job_log2n           (current_ctrl.log2n),
      .job_layers          (current_ctrl.layers),
      .job_buf_addr        (current_data.buf_addr),
      .job_id              (current_id_q),
      .job_generation      (job_generation_q[current_id_q]),
      .job_ctx             (current_ctrl.ctx),
      .job_share_misaligned(current_ctrl.share_misaligned),
      .keys_ready          (mask_seq_keyed),
      .job_issued          (job_issued),
      .job_first_issue     (job_first_issue),
      .head_valid          (head_valid),
      .head_instr          (head_instr),
      .head_index          (head_index),
      .head_pop            (head_pop),
      .seq_exec_cmd_valid  (seq_exec_cmd_valid),
      .exec_seq_cmd_ready  (exec_seq_cmd_ready),
      .seq_exec_cmd        (seq_exec_cmd),
      .exec_seq_done_valid (exec_seq_done_valid),
      .exec_seq_done_tag   (exec_seq_done_tag),
      .seq_key_cmd_valid   (seq_key_cmd_valid),
      .key_seq_cmd_ready   (key_seq_cmd_ready),
      .seq_key_cmd         (seq_key_cmd),
      .key_seq_done_valid  (key_hit),
      .key_index           (key_index),
      .issue_dma_valid     (issue_dma_valid),
      .issue_dma_ready     (issue_dma_ready),
      .issue_dma_cmd       (issue_dma_cmd),
      .notice_valid        (notice_current),
      .notice_tag          (mover_seq_notice.tag),
      .notice_hit          (dma_hit),
      .notice_index        (dma_index),
      .dma_flush           (abort_done_current),
      .illegal_valid       (illegal_valid),
      .illegal_index       (illegal_index),
      .pipe_empty          (pipe_empty),
      .score_empty         (score_empty)
  );

  // Abort requests from the dispatcher. An abort that meets a job whose end is
  // already presented is dropped, and that job completes with its own status.
  assign abort_accept = disp_core_abort_valid && job_valid_q[disp_core_abort_job_id]
      && !(end_valid_q && (current_id_q == disp_core_abort_job_id));
  assign abort_hits_current = abort_accept && current_valid_q
      && (current_id_q == disp_core_abort_job_id);

  // The DMA drops commands of a job under abort as they reach the head of our
  // queues, so the abort goes out at once. A seed command of the job may sit
  // behind the other job's, out of the DMA's sight, so the abort waits for it.
  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      abort_ready[j] = abort_request_q[j] && !abort_sent_q[j] && !seed_queued_q[j];
    end
  end

  assign abort_send = !abort_busy_q && (abort_ready != '0);
  assign abort_send_id = !abort_ready[0];
  assign abort_complete = abort_busy_q && dma_core_abort_done;
  assign abort_done_current = abort_complete && current_valid_q && (abort_id_q == current_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_request_q <= '0;
      abort_sent_q    <= '0;
      abort_done_q    <= '0;
      abort_busy_q    <= 1'b0;
      abort_id_q      <= 1'b0;
      abort_pulse_q   <= 1'b0;
    end else begin
      abort_pulse_q <= abort_send;
      if (abort_accept) abort_request_q[disp_core_abort_job_id] <= 1'b1;
      if (abort_send) begin
        abort_busy_q                <= 1'b1;
        abort_id_q                  <= abort_send_id;
        abort_sent_q[abort_send_id] <= 1'b1;
      end
      if (abort_complete) begin
        abort_busy_q             <= 1'b0;
        abort_done_q[abort_id_q] <= 1'b1;
      end
      if (job_accept) begin
        abort_request_q[accept_id] <= 1'b0;
        abort_sent_q[accept_id]    <= 1'b0;
        abort_done_q[accept_id]    <= 1'b0;
      end
    end
  end

  assign core_dma_abort_valid = abort_pulse_q;
  assign core_dma_abort_job_id = abort_id_q;

  // Job end
  assign drained = score_empty && !fetch_outstanding && (cmd_count == '0)
      && !seed_queued_q[current_id_q] && !seed_wait_q[current_id_q] && exec_seq_idle
      && key_seq_idle;
  assign finished = abort_request_q[current_id_q] ? abort_done_q[current_id_q] :
      (stopped || (fetch_drained && pipe_empty));
  assign end_now = current_valid_q && !start_q && !end_valid_q && !abort_hits_current && drained
      && finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (end_fire) begin
      end_valid_q <= 1'b0;
    end else if (end_now) begin
      end_valid_q <= 1'b1;
    end
  end

  // Status. An abort decides at the end. Otherwise the first bus error wins,
  // and it replaces an ILLEGAL found earlier, because the refusal of an
  // instruction can come before the write response of a store ahead of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= STATUS_OK;
      instr_index_q <= '0;
    end else if (start_q) begin
      status_q      <= STATUS_OK;
      instr_index_q <= '0;
    end else if (current_valid_q && !end_valid_q) begin
      if (abort_request_q[current_id_q]) begin
        if (end_now) begin
          status_q      <= STATUS_ABORTED;
          instr_index_q <= '0;
        end
      end else if (status_q != STATUS_BUS_ERROR) begin
        if (dma_hit && mover_seq_notice.error) begin
          status_q      <= STATUS_BUS_ERROR;
          instr_index_q <= dma_index;
        end else if ((prog_hit && mover_seq_notice.error) || seed_error_q[current_id_q]) begin
          status_q      <= STATUS_BUS_ERROR;
          instr_index_q <= '0;
        end else if (illegal_valid && (status_q == STATUS_OK)) begin
          status_q      <= STATUS_ILLEGAL;
          instr_index_q <= illegal_index;
        end
      end
    end
  end

  // Earliest faulting instruction wins. Notices of key reads that run side by side (a KLOAD
  // beside KEYSTOREs, or several KEYSTOREs) arrive in any order, so each fault is ranked by the
  // index of its instruction, which the scoreboard entry holds. Issue is in order and a program
  // has at most 256 instructions, so the index never wraps within a job. A key done and a DMA
  // notice can arrive together.
  assign key_fault_new = key_hit && key_seq_done.fault_line_valid;
  assign dma_fault_new = dma_hit && mover_seq_notice.fault_line_valid;
  assign key_before_record = !fault_line_valid_q || (key_index < fault_index_q);
  assign dma_before_record = !fault_line_valid_q || (dma_index < fault_index_q);
  assign key_before_dma = key_index < dma_index;
  assign key_fault_take = key_fault_new && key_before_record && !(dma_fault_new && !key_before_dma);
  assign dma_fault_take = dma_fault_new && dma_before_record && !(key_fault_new && key_before_dma);

  // Key faults of the current job, saturating
  assign fault_sum = SUM_W'(fault_count_q) + SUM_W'(key_hit ? key_seq_done.fault_count : '0)
      + SUM_W'(dma_hit ? mover_seq_notice.fault_count : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_count_q      <= '0;
      fault_line_valid_q <= 1'b0;
      fault_line_q       <= '0;
      fault_index_q      <= '0;
    end else if (start_q) begin
      fault_count_q      <= '0;
      fault_line_valid_q <= 1'b0;
      fault_line_q       <= '0;
      fault_index_q      <= '0;
    end else begin
      fault_count_q <= (fault_sum[SUM_W-1:FAULT_W] != '0) ? '1 : fault_sum[FAULT_W-1:0];
      if (key_fault_take) begin
        fault_line_valid_q <= 1'b1;
        fault_line_q       <= key_seq_done.fault_line;
        fault_index_q      <= key_index;
      end else if (dma_fault_take) begin
        fault_line_valid_q <= 1'b1;
        fault_line_q       <= mover_seq_notice.fault_line;
        fault_index_q      <= dma_index;
      end
    end
  end

  // Cycles from becoming current, or in the masked core from the first
  // issue, to the end, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (start_q) begin
      cycles_q <= CYCLE_W'(!MASKED);
    end else if (MASKED && job_first_issue) begin
      cycles_q <= CYCLE_W'(1'b1);
    end else if (current_valid_q && !end_valid_q && (!MASKED || job_issued) && (cycles_q != '1)) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign seq_key_wait = MASKED && run && !job_issued && !mask_seq_keyed;

  // Outputs to the dispatcher
  always_comb begin
    core_disp_end                  = '0;
    core_disp_end.job_tag          = current_data.job_tag;
    core_disp_end.ring             = current_ctrl.ring;
    core_disp_end.job_id           = current_id_q;
    core_disp_end.status           = status_q;
    core_disp_end.instr_index      = instr_index_q;
    core_disp_end.fault_count      = fault_count_q;
    core_disp_end.fault_line_valid = fault_line_valid_q;
    core_disp_end.fault_line       = fault_line_q;
    core_disp_end.cycles           = cycles_q;
  end

  assign core_disp_end_valid = end_valid_q;

  // Ring and context read as zero while their slot is empty
  always_comb begin
    core_disp_state                = '0;
    core_disp_state.current_valid  = current_valid_q;
    core_disp_state.current_job_id = current_id_q;
    core_disp_state.pending_valid  = pending_valid_q;
    core_disp_state.pending_job_id = pending_id_q;
    if (current_valid_q) begin
      core_disp_state.current_ring = current_ctrl.ring;
      core_disp_state.current_ctx  = current_ctrl.ctx;
    end
    if (pending_valid_q) begin
      core_disp_state.pending_ring = job_ctrl_q[pending_id_q].ring;
      core_disp_state.pending_ctx  = job_ctrl_q[pending_id_q].ctx;
    end
  end

  // Constants of the current job
  assign seq_exec_log2n       = current_ctrl.log2n;
  assign seq_exec_layers      = current_ctrl.layers;
  assign seq_exec_q           = current_data.q;
  assign seq_exec_qinv        = current_data.qinv;
  assign seq_exec_scale       = current_data.scale;
  assign seq_exec_seed_buffer = current_id_q;
  assign seq_key_ctx          = current_ctrl.ctx;
  assign seq_key_job_id       = current_id_q;

endmodule
