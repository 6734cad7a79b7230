// Performance monitors, each printing PERF lines of key=value fields

// The monitors and their binds are kept together in this one file
// verilator lint_off DECLFILENAME

// Butterfly utilization of one core's compute pipeline. A command's span runs
// from its first scratchpad read access to its last write, and its issue count
// is the number of cycles in which its steps drive the lanes, every lane of
// such a step doing useful work. Commands whose spans overlap also form a
// session, and a session of two or more commands gets a line of its own, with
// the cycles from its first read to the second command's first read.
// Only a few fields of the flow and command structs are read
// verilator lint_off UNUSEDSIGNAL
module apy_perf_exec_monitor #(
    parameter int unsigned LANES = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                [3:0] log2n,
    input logic                [1:0] stream_start,
    input logic                [1:0] stream_finish,
    input logic                [1:0] stream_busy,
    input apy_pkg::exec_cmd_t        start_cmd,
    input logic                      mover_exec_steal,
    input logic                      access_valid,
    input apy_exec_pkg::flow_t       access_flow,
    input logic                      operand_valid,
    input apy_exec_pkg::flow_t       operand_flow,
    input logic                      write_valid,
    input apy_exec_pkg::flow_t       write_flow
);

  import apy_pkg::*;

  localparam int unsigned STREAMS = 2;

  string           unit;
  longint unsigned cycle;

  // Per stream
  string           op_name            [STREAMS];
  bit              reading            [STREAMS];
  bit              shared             [STREAMS];
  longint unsigned first_read         [STREAMS];
  longint unsigned last_write         [STREAMS];
  longint unsigned issue              [STREAMS];
  longint unsigned steals             [STREAMS];
  int unsigned     points             [STREAMS];

  // Session of overlapping commands
  bit              session_open;
  int unsigned     session_commands;
  string           session_ops;
  int unsigned     session_points;
  longint unsigned session_first_read;
  longint unsigned session_stagger;
  longint unsigned session_last_write;
  longint unsigned session_issue;
  longint unsigned session_steals;

  function automatic string opcode_name(input opcode_e op);
    case (op)
      OP_NTT:     return "NTT";
      OP_INTT:    return "INTT";
      OP_PMUL:    return "PMUL";
      OP_PADD:    return "PADD";
      OP_PSUB:    return "PSUB";
      OP_BASEMUL: return "BASEMUL";
      default:    return $sformatf("op%02x", op);
    endcase
  endfunction

  initial unit = $sformatf("%m");

  function automatic real percent(input longint unsigned part, input longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < STREAMS; k++) begin
        reading[k] = 1'b0;
        shared[k]  = 1'b0;
        issue[k]   = 0;
        steals[k]  = 0;
      end
      session_open = 1'b0;
    end else begin
      cycle++;

      // Command intake
      for (int k = 0; k < STREAMS; k++) begin
        if (stream_start[k]) begin
          op_name[k] = opcode_name(start_cmd.op);
          points[k]  = 1 << log2n;
          reading[k] = 1'b0;
          shared[k]  = 1'b0;
          issue[k]   = 0;
          steals[k]  = 0;
        end
      end

      // First read access opens the span and joins or opens a session
      if (access_valid && access_flow.read && !reading[access_flow.stream]) begin
        int k;
        k = int'(access_flow.stream);
        reading[k] = 1'b1;
        first_read[k] = cycle;
        last_write[k] = cycle;
        if (!session_open) begin
          session_open = 1'b1;
          session_commands = 0;
          session_ops = "";
          session_points = points[k];
          session_first_read = cycle;
          session_last_write = cycle;
          session_issue = 0;
          session_steals = 0;
        end
        if (session_commands == 1) session_stagger = cycle - session_first_read;
        session_ops = (session_commands == 0) ? op_name[k] : {session_ops, "+", op_name[k]};
        session_commands++;
      end

      // Lane work, writes and stolen cycles
      if (operand_valid && operand_flow.compute) begin
        issue[operand_flow.stream]++;
        if (session_open) session_issue++;
      end
      if (write_valid && write_flow.write) begin
        last_write[write_flow.stream] = cycle;
        session_last_write = cycle;
      end
      if (mover_exec_steal) begin
        for (int k = 0; k < STREAMS; k++) begin
          if (reading[k]) steals[k]++;
        end
        if (session_open) session_steals++;
      end

      // A span is shared when the other stream reads, computes or writes in it
      for (int k = 0; k < STREAMS; k++) begin
        if (reading[k] &&
            ((access_valid && (int'(access_flow.stream) != k)) ||
             (operand_valid && (int'(operand_flow.stream) != k)) ||
             (write_valid && (int'(write_flow.stream) != k)))) begin
          shared[k] = 1'b1;
        end
      end

      // Completion, one cycle after the last write
      for (int k = 0; k < STREAMS; k++) begin
        if (stream_finish[k]) begin
          longint unsigned span;
          span = last_write[k] - first_read[k] + 1;
          $display(
              "PERF utilization unit=%s op=%s n=%0d lanes=%0d stream=%0d alone=%0d start=%0d issue=%0d span=%0d steals=%0d value=%0.1f",
              unit, op_name[k], points[k], LANES, k, !shared[k], first_read[k], issue[k], span,
              steals[k], percent(issue[k], span));
          reading[k] = 1'b0;
          if (session_open && !stream_busy[1-k] && !stream_start[1-k]) begin
            session_open = 1'b0;
            if (session_commands > 1) begin
              span = session_last_write - session_first_read + 1;
              $display(
                  "PERF utilization_interleaved unit=%s ops=%s n=%0d lanes=%0d commands=%0d start=%0d stagger=%0d issue=%0d span=%0d steals=%0d value=%0.1f",
                  unit, session_ops, session_points, LANES, session_commands, session_first_read,
                  session_stagger, session_issue, span, session_steals, percent(session_issue, span
                  ));
            end
          end
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

// Key-memory read latency, counted in cycles from the one in which the request
// is at the initiator's network port to the one in which its second response
// flit is there, both included, as the latency budget counts. A read counts
// as unloaded when, at its request, no other key request is in flight at its
// bank or from its initiator, every response flit already delivered to the
// initiator has been popped, and no sweep runs, and when no other response
// reaches the initiator before its own last flit. Responses of one bank to one
// initiator keep their order, so requests are matched per bank and initiator.
// Flit data is never read
// verilator lint_off UNUSEDSIGNAL
module apy_perf_key_monitor #(
    parameter int unsigned CORES = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input apy_pkg::flit_t [CORES:0] init_noc_req_flit,
    input logic           [CORES:0] init_noc_req_valid,
    input apy_pkg::flit_t [CORES:0] noc_init_rsp_flit,
    input logic           [CORES:0] noc_init_rsp_valid,
    input logic           [CORES:0] init_noc_rsp_credit,
    input logic                     key_disp_release_busy,
    input logic                     key_disp_reset_busy
);

  import apy_pkg::*;

  localparam int unsigned INITIATORS = CORES + 1;

  typedef struct {
    longint unsigned issue;
    bit              clean;
    longint unsigned responses;
    longint unsigned sweeps;
  } read_t;

  longint unsigned cycle;
  longint unsigned sweep_cycles;
  read_t           in_flight      [INITIATORS] [KEY_BANKS][$];
  int unsigned     bank_requests  [ KEY_BANKS];
  int unsigned     init_requests  [INITIATORS];
  longint unsigned init_responses [INITIATORS];
  int              init_uncredited[INITIATORS];

  // Results
  longint unsigned reads;
  longint unsigned unloaded;
  longint unsigned latency_min;
  longint unsigned latency_max;
  longint unsigned unloaded_min;
  longint unsigned unloaded_max;
  longint unsigned unloaded_sum;

  function automatic bit request_head(input flit_hdr_t hdr);
    return (hdr.dst.kind == NODE_BANK) &&
        ((hdr.ftype == FLIT_KEY_RD) || ((hdr.ftype == FLIT_KEY_WR) && !hdr.last));
  endfunction

  function automatic bit response_end(input flit_hdr_t hdr);
    return (hdr.src.kind == NODE_BANK) &&
        (((hdr.ftype == FLIT_KEY_RD_DATA) && hdr.last) || (hdr.ftype == FLIT_KEY_WR_ACK));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < INITIATORS; i++) begin
        for (int b = 0; b < KEY_BANKS; b++) in_flight[i][b].delete();
        init_requests[i]   = 0;
        init_uncredited[i] = 0;
      end
      for (int b = 0; b < KEY_BANKS; b++) bank_requests[b] = 0;
    end else begin
      int unsigned     new_requests    [ KEY_BANKS];
      int unsigned     ended           [ KEY_BANKS];
      int unsigned     init_ended      [INITIATORS];
      longint unsigned responses_before[INITIATORS];
      bit              sweeping;

      cycle++;
      sweeping = key_disp_release_busy || key_disp_reset_busy;
      for (int b = 0; b < KEY_BANKS; b++) begin
        new_requests[b] = 0;
        ended[b] = 0;
      end
      for (int i = 0; i < INITIATORS; i++) begin
        init_ended[i] = 0;
        responses_before[i] = init_responses[i];
      end
      for (int i = 0; i < INITIATORS; i++) begin
        if (init_noc_req_valid[i] && request_head(init_noc_req_flit[i].hdr)) begin
          new_requests[init_noc_req_flit[i].hdr.dst.index]++;
        end
      end

      // Requests, judged against what was in flight before this cycle
      for (int i = 0; i < INITIATORS; i++) begin
        if (init_noc_req_valid[i] && request_head(init_noc_req_flit[i].hdr)) begin
          int b;
          b = int'(init_noc_req_flit[i].hdr.dst.index);
          if (init_noc_req_flit[i].hdr.ftype == FLIT_KEY_RD) begin
            read_t entry;
            entry.issue = cycle;
            entry.clean = (bank_requests[b] == 0) && (new_requests[b] == 1) &&
                (init_requests[i] == 0) && (init_uncredited[i] == 0) && !sweeping;
            entry.responses = responses_before[i];
            entry.sweeps = sweep_cycles;
            in_flight[i][b].push_back(entry);
          end
        end
      end

      // Responses at the initiators' ports
      for (int i = 0; i < INITIATORS; i++) begin
        if (noc_init_rsp_valid[i]) begin
          flit_hdr_t hdr;
          hdr = noc_init_rsp_flit[i].hdr;
          init_responses[i]++;
          init_uncredited[i]++;
          if (response_end(hdr)) begin
            ended[hdr.src.index]++;
            init_ended[i]++;
          end
          if (response_end(hdr) && (hdr.ftype == FLIT_KEY_RD_DATA)) begin
            if (in_flight[i][hdr.src.index].size() == 0) begin
              $error("key monitor: read response to initiator %0d from bank %0d without request",
                     i, hdr.src.index);
            end else begin
              read_t entry;
              longint unsigned latency;
              entry   = in_flight[i][hdr.src.index].pop_front();
              latency = cycle - entry.issue + 1;
              reads++;
              if (reads == 1 || latency < latency_min) latency_min = latency;
              if (latency > latency_max) latency_max = latency;
              if (entry.clean && (responses_before[i] - entry.responses == 1) &&
                  (sweep_cycles == entry.sweeps) && !sweeping) begin
                unloaded++;
                unloaded_sum += latency;
                if (unloaded == 1 || latency < unloaded_min) unloaded_min = latency;
                if (latency > unloaded_max) unloaded_max = latency;
              end
            end
          end
        end
        if (init_noc_rsp_credit[i]) init_uncredited[i]--;
      end

      // In-flight counts for the next cycle
      for (int b = 0; b < KEY_BANKS; b++) bank_requests[b] += new_requests[b] - ended[b];
      for (int i = 0; i < INITIATORS; i++) begin
        if (init_noc_req_valid[i] && request_head(init_noc_req_flit[i].hdr)) init_requests[i]++;
        init_requests[i] -= init_ended[i];
      end
      if (sweeping) sweep_cycles++;
    end
  end

  final begin
    int unsigned pending;
    pending = 0;
    for (int i = 0; i < INITIATORS; i++) begin
      for (int b = 0; b < KEY_BANKS; b++) pending += in_flight[i][b].size();
    end
    if (unloaded == 0) begin
      $display("PERF key_read_latency reads=%0d pending=%0d min=%0d max=%0d unloaded=0 cycles=none",
               reads, pending, latency_min, latency_max);
    end else begin
      $display(
          "PERF key_read_latency reads=%0d pending=%0d min=%0d max=%0d unloaded=%0d unloaded_min=%0d unloaded_max=%0d unloaded_mean=%0.2f cycles=%0d",
          reads, pending, latency_min, latency_max, unloaded, unloaded_min, unloaded_max,
          real'(unloaded_sum) / real'(unloaded), unloaded_max);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

// Cores busy. A core is busy from the cycle its job becomes current until the
// cycle its completion is queued. A window opens at a dispatch while every
// core is idle and closes once every core is idle again with no job on the
// dispatch bus, and covers the cycles from its first dispatch to its last
// completion.
// Only the valid bits of the core states are read
// verilator lint_off UNUSEDSIGNAL
module apy_perf_busy_monitor #(
    parameter int unsigned CORES = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                 [CORES-1:0] disp_core_job_valid,
    input logic                 [CORES-1:0] core_disp_job_ready,
    input apy_pkg::core_state_t [CORES-1:0] core_disp_state,
    input logic                 [CORES-1:0] core_disp_end_valid,
    input logic                 [CORES-1:0] disp_core_end_ready
);

  longint unsigned cycle;
  bit              window_open;
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned busy_cycles;
  longint unsigned busy_at_last;
  int unsigned     dispatches;
  int unsigned     completions;

  // A window that a reset cut before any completion has nothing to show
  function automatic void show_window();
    longint unsigned window;
    if (completions == 0) return;
    window = window_last - window_first + 1;
    $display("PERF cores_busy cores=%0d jobs=%0d completions=%0d window=%0d busy=%0d value=%0.1f",
             CORES, dispatches, completions, window, busy_at_last,
             100.0 * real'(busy_at_last) / real'(CORES * window));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (window_open) show_window();
      window_open = 1'b0;
    end else begin
      bit any_busy;
      cycle++;
      any_busy = (disp_core_job_valid != '0);
      for (int c = 0; c < CORES; c++) begin
        if (core_disp_state[c].current_valid || core_disp_state[c].pending_valid) any_busy = 1'b1;
      end

      if (!window_open && ((disp_core_job_valid & core_disp_job_ready) != '0)) begin
        window_open  = 1'b1;
        window_first = cycle;
        window_last  = cycle;
        busy_cycles  = 0;
        busy_at_last = 0;
        dispatches   = 0;
        completions  = 0;
      end

      if (window_open) begin
        for (int c = 0; c < CORES; c++) begin
          if (core_disp_state[c].current_valid) busy_cycles++;
        end
        dispatches += $countones(disp_core_job_valid & core_disp_job_ready);
        if ((core_disp_end_valid & disp_core_end_ready) != '0) begin
          completions += $countones(core_disp_end_valid & disp_core_end_ready);
          window_last  = cycle;
          busy_at_last = busy_cycles;
        end
        if (!any_busy && (cycle != window_first)) begin
          window_open = 1'b0;
          show_window();
        end
      end
    end
  end

  final begin
    if (window_open) show_window();
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

// Start-up of every job on one core. A job becomes current in the cycle after
// the handshake that dispatches or promotes it. Its line, printed as it
// completes, gives the cycles from then to its first transform's first
// scratchpad read and when its seeds arrived. It also counts the cycles in
// which a compute instruction at issue waited only for the seeds, and those
// before that first read in which one waited for a hazard on its slots, such
// as the job's own loads. Each transform gets a line with its first read and
// last write.
// All cycle numbers count from the same reset as the other monitors.
// Only a few fields of the job, command and flow structs are read
// verilator lint_off UNUSEDSIGNAL
module apy_perf_job_monitor #(
    parameter int unsigned CORE_ID = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    // dispatcher
    input logic                           job_valid,
    input logic                           job_ready,
    input apy_pkg::job_t                  job,
    input logic                           end_valid,
    input logic                           end_ready,
    input apy_pkg::job_end_t              job_end,
    input apy_pkg::core_state_t           state,
    // seed fetch
    input logic                           seed_cmd_valid,
    input logic                           seed_cmd_ready,
    input apy_pkg::dma_cmd_t              seed_cmd,
    input logic                           seed_beat_valid,
    input logic                     [4:0] seed_beat_addr,
    input logic                     [1:0] seed_ok,
    // issue stage of the sequencer
    input logic                           issue_valid,
    input apy_seq_pkg::decoded_t          issue_instr,
    input logic                           issue_enable,
    input logic                           issue_illegal,
    input logic                           issue_hazard,
    input apy_seq_pkg::entry_mask_t       issue_entries,
    input logic                           issue_cmd_busy,
    input logic                           issue_seed_ready,
    // compute pipeline
    input logic                     [1:0] stream_start,
    input logic                     [1:0] stream_finish,
    input apy_pkg::exec_cmd_t             start_cmd,
    input logic                           access_valid,
    input apy_exec_pkg::flow_t            access_flow,
    input logic                           write_valid,
    input apy_exec_pkg::flow_t            write_flow
);

  import apy_pkg::*;
  import apy_seq_pkg::*;

  localparam int unsigned JOBS = 2;
  localparam int unsigned STREAMS = 2;
  localparam longint NONE = -1;

  typedef struct {
    bit          valid;
    bit          promoted;
    logic [31:0] tag;
    int unsigned points;
    longint      accept;
    longint      current;
    longint      seed_taken;
    longint      seed_first;
    longint      seed_last;
    longint      seed_ready;
    longint      previous_write;
    longint      first_transform;
    longint      seed_wait;
    longint      hazard_wait;
  } job_record_t;

  longint      cycle;
  longint      last_write;
  job_record_t jobs            [   JOBS];

  // Per stream
  bit          stream_active   [STREAMS];
  bit          stream_transform[STREAMS];
  bit          stream_read     [STREAMS];
  int unsigned stream_job      [STREAMS];
  opcode_e     stream_op       [STREAMS];
  longint      stream_first    [STREAMS];
  longint      stream_last     [STREAMS];

  function automatic string show(input longint value);
    return (value == NONE) ? "none" : $sformatf("%0d", value);
  endfunction

  // Each literal is returned on its own, because a conditional between two
  // literals is padded to the longer one in Verilator
  function automatic string transform_name(input opcode_e op);
    if (op == OP_INTT) return "INTT";
    return "NTT";
  endfunction

  function automatic string since(input longint later, input longint earlier);
    return (later == NONE || earlier == NONE) ? "none" : $sformatf("%0d", later - earlier);
  endfunction

  function automatic void report(input int unsigned id, input logic [7:0] status);
    job_record_t record;
    bit seeds_early;
    string lane_gap;
    record = jobs[id];
    seeds_early = (record.seed_ready != NONE) && (record.seed_ready <= record.current);
    lane_gap = (record.previous_write == NONE) ? "none" :
        since(record.first_transform, record.previous_write + 1);
    $display(
        "PERF job core=%0d tag=0x%08x n=%0d status=%0d promoted=%0d accept=%0d current=%0d seed_taken=%s seed_first=%s seed_last=%s seed_ready=%s seeds_early=%0d first_transform=%s to_transform=%s previous_write=%s lane_gap=%s seed_wait=%0d hazard_wait=%0d end=%0d",
        CORE_ID, record.tag, record.points, status, record.promoted, record.accept, record.current,
        show(record.seed_taken), show(record.seed_first), show(record.seed_last), show(
        record.seed_ready), seeds_early, show(record.first_transform), since(
        record.first_transform, record.current), show(record.previous_write), lane_gap,
        record.seed_wait, record.hazard_wait, cycle);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < JOBS; j++) jobs[j].valid = 1'b0;
      for (int k = 0; k < STREAMS; k++) begin
        stream_active[k] = 1'b0;
        stream_read[k]   = 1'b0;
      end
      last_write = NONE;
    end else begin
      bit accept;
      bit end_fire;
      bit accept_current;
      bit become;
      int unsigned current_id;
      int unsigned new_id;

      cycle++;
      accept = job_valid && job_ready;
      end_fire = end_valid && end_ready;
      accept_current = accept && (!state.current_valid || end_fire);
      become = accept_current || (end_fire && state.pending_valid);
      current_id = int'(state.current_job_id);
      new_id = accept_current ? int'(job.job_id) : int'(state.pending_job_id);

      // Completion of the current job
      if (end_fire && jobs[current_id].valid) begin
        report(current_id, job_end.status);
        jobs[current_id].valid = 1'b0;
      end

      // Seeds usable, judged before an accept in this cycle resets the flag
      for (int j = 0; j < JOBS; j++) begin
        if (jobs[j].valid && (jobs[j].seed_ready == NONE) && seed_ok[j]) jobs[j].seed_ready = cycle;
      end

      // Dispatch
      if (accept) begin
        job_record_t record;
        record.valid           = 1'b1;
        record.promoted        = 1'b0;
        record.tag             = job.job_tag;
        record.points          = 1 << job.log2n;
        record.accept          = cycle;
        record.current         = NONE;
        record.seed_taken      = NONE;
        record.seed_first      = NONE;
        record.seed_last       = NONE;
        record.seed_ready      = NONE;
        record.previous_write  = NONE;
        record.first_transform = NONE;
        record.seed_wait       = 0;
        record.hazard_wait     = 0;
        jobs[job.job_id]       = record;
      end

      // Seed command and beats
      if (seed_cmd_valid && seed_cmd_ready && jobs[seed_cmd.job_id].valid &&
          (jobs[seed_cmd.job_id].seed_taken == NONE)) begin
        jobs[seed_cmd.job_id].seed_taken = cycle;
      end
      if (seed_beat_valid && jobs[seed_beat_addr[4]].valid) begin
        if (jobs[seed_beat_addr[4]].seed_first == NONE) jobs[seed_beat_addr[4]].seed_first = cycle;
        jobs[seed_beat_addr[4]].seed_last = cycle;
      end

      // Issue stalls of the current job's compute instructions
      if (state.current_valid && jobs[current_id].valid && !end_fire && issue_valid &&
          issue_enable && !issue_illegal && (issue_instr.unit == UNIT_COMPUTE)) begin
        if (issue_hazard) begin
          if (jobs[current_id].first_transform == NONE) jobs[current_id].hazard_wait++;
        end else if (!issue_seed_ready && !issue_cmd_busy &&
                     !(issue_entries[ENTRY_COMPUTE0] && issue_entries[ENTRY_COMPUTE1])) begin
          jobs[current_id].seed_wait++;
        end
      end

      // Promotion or direct start
      if (become && jobs[new_id].valid) begin
        jobs[new_id].current        = cycle + 1;
        jobs[new_id].promoted       = !accept_current;
        jobs[new_id].previous_write = last_write;
      end

      // Compute streams
      for (int k = 0; k < STREAMS; k++) begin
        if (stream_start[k]) begin
          stream_active[k]    = 1'b1;
          stream_read[k]      = 1'b0;
          stream_job[k]       = current_id;
          stream_op[k]        = start_cmd.op;
          stream_transform[k] = (start_cmd.op == OP_NTT) || (start_cmd.op == OP_INTT);
          stream_first[k]     = NONE;
          stream_last[k]      = NONE;
        end
      end
      if (access_valid && access_flow.read && stream_active[access_flow.stream] &&
          !stream_read[access_flow.stream]) begin
        int k;
        int unsigned id;
        k = int'(access_flow.stream);
        id = stream_job[k];
        stream_read[k] = 1'b1;
        stream_first[k] = cycle;
        if (stream_transform[k] && jobs[id].valid && (jobs[id].first_transform == NONE)) begin
          jobs[id].first_transform = cycle;
        end
      end
      if (write_valid && write_flow.write) begin
        last_write = cycle;
        stream_last[write_flow.stream] = cycle;
      end
      for (int k = 0; k < STREAMS; k++) begin
        if (stream_finish[k] && stream_active[k]) begin
          if (stream_transform[k]) begin
            $display("PERF transform core=%0d tag=0x%08x op=%s n=%0d first_read=%s last_write=%s",
                     CORE_ID, jobs[stream_job[k]].tag, transform_name(stream_op[k]),
                     jobs[stream_job[k]].points, show(stream_first[k]), show(stream_last[k]));
          end
          stream_active[k] = 1'b0;
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

// Host loads as seen at every core's target port. A load is the N/8 scratchpad
// beats of one HLOAD, found by core, job_id and slot, because the data flits
// carry the DMA's own entry number rather than the core's tag. Its line gives
// its rate from first to last beat and the manager port's read beats counted
// before its first beat and through its last, so that the rate of the whole
// port can be taken over any group of loads.
// Flit data and most job fields are never read
// verilator lint_off UNUSEDSIGNAL
module apy_perf_load_monitor #(
    parameter int unsigned CORES = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [                   CORES-1:0] job_valid,
    input logic           [                   CORES-1:0] job_ready,
    input apy_pkg::job_t                                 job,
    input apy_pkg::flit_t [apy_pkg::KEY_BANKS+CORES-1:0] tgt_req_flit,
    input logic           [apy_pkg::KEY_BANKS+CORES-1:0] tgt_req_valid,
    input logic                                          read_valid,
    input logic                                          read_ready
);

  import apy_pkg::*;

  localparam int unsigned JOBS = 2;
  localparam int unsigned SLOT_CODES = 4;

  typedef struct {
    bit              open;
    longint unsigned beats;
    longint unsigned first;
    longint unsigned last;
    longint unsigned port_before;
    longint unsigned port_through;
  } load_t;

  longint unsigned        cycle;
  longint unsigned        port_beats;
  logic            [31:0] job_tag    [CORES][JOBS];
  longint unsigned        job_beats  [CORES][JOBS];
  load_t                  loads      [CORES][JOBS] [SLOT_CODES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        for (int j = 0; j < JOBS; j++) begin
          job_beats[c][j] = 0;
          for (int s = 0; s < SLOT_CODES; s++) loads[c][j][s].open = 1'b0;
        end
      end
    end else begin
      longint unsigned port_earlier;
      cycle++;
      port_earlier = port_beats;
      if (read_valid && read_ready) port_beats++;

      // A job's loads start afresh when it is dispatched
      for (int c = 0; c < CORES; c++) begin
        if (job_valid[c] && job_ready[c]) begin
          job_tag[c][job.job_id]   = job.job_tag;
          job_beats[c][job.job_id] = 64'd1 << (job.log2n - 3);
          for (int s = 0; s < SLOT_CODES; s++) loads[c][job.job_id][s].open = 1'b0;
        end
      end

      for (int c = 0; c < CORES; c++) begin
        if (tgt_req_valid[KEY_BANKS+c] && (tgt_req_flit[KEY_BANKS+c].hdr.ftype == FLIT_SPAD_WR))
        begin
          int j;
          int s;
          j = int'(tgt_req_flit[KEY_BANKS+c].hdr.job_id);
          s = int'(tgt_req_flit[KEY_BANKS+c].hdr.addr[10:9]);
          if (!loads[c][j][s].open) begin
            loads[c][j][s].open        = 1'b1;
            loads[c][j][s].beats       = 0;
            loads[c][j][s].first       = cycle;
            loads[c][j][s].port_before = port_earlier;
          end
          loads[c][j][s].beats++;
          loads[c][j][s].last         = cycle;
          loads[c][j][s].port_through = port_beats;
          if (loads[c][j][s].beats == job_beats[c][j]) begin
            load_t load;
            load = loads[c][j][s];
            $display(
                "PERF load core=%0d tag=0x%08x job_id=%0d slot=%0d beats=%0d first=%0d last=%0d rate=%0.4f port_before=%0d port_through=%0d",
                c, job_tag[c][j], j, s, load.beats, load.first, load.last,
                real'(load.beats) / real'(load.last - load.first + 1), load.port_before,
                load.port_through);
            loads[c][j][s].open = 1'b0;
          end
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind apy_exec apy_perf_exec_monitor #(
    .LANES(LANES)
) u_perf_exec (
    .clk             (clk),
    .rst_n           (rst_n),
    .log2n           (log2n_q),
    .stream_start    (stream_start),
    .stream_finish   (stream_finish),
    .stream_busy     (stream_busy),
    .start_cmd       (seq_exec_cmd),
    .mover_exec_steal(mover_exec_steal),
    .access_valid    (flow_valid_q[STAGE_ACCESS]),
    .access_flow     (flow_q[STAGE_ACCESS]),
    .operand_valid   (flow_valid_q[STAGE_OPERAND]),
    .operand_flow    (operand_flow),
    .write_valid     (flow_valid_q[STAGE_WRITE]),
    .write_flow      (flow_q[STAGE_WRITE])
);

bind apy_top apy_perf_key_monitor #(
    .CORES(CORES)
) u_perf_key (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .init_noc_req_flit    (init_noc_req_flit),
    .init_noc_req_valid   (init_noc_req_valid),
    .noc_init_rsp_flit    (noc_init_rsp_flit),
    .noc_init_rsp_valid   (noc_init_rsp_valid),
    .init_noc_rsp_credit  (init_noc_rsp_credit),
    .key_disp_release_busy(key_disp_release_busy),
    .key_disp_reset_busy  (key_disp_reset_busy)
);

bind apy_top apy_perf_busy_monitor #(
    .CORES(CORES)
) u_perf_busy (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .disp_core_job_valid(disp_core_job_valid),
    .core_disp_job_ready(core_disp_job_ready),
    .core_disp_state    (core_disp_state),
    .core_disp_end_valid(core_disp_end_valid),
    .disp_core_end_ready(disp_core_end_ready)
);

bind apy_core apy_perf_job_monitor #(
    .CORE_ID(CORE_ID)
) u_perf_job (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (disp_core_job_valid),
    .job_ready       (core_disp_job_ready),
    .job             (disp_core_job),
    .end_valid       (core_disp_end_valid),
    .end_ready       (disp_core_end_ready),
    .job_end         (core_disp_end),
    .state           (core_disp_state),
    .seed_cmd_valid  (core_dma_seed_valid),
    .seed_cmd_ready  (dma_core_seed_ready),
    .seed_cmd        (core_dma_seed),
    .seed_beat_valid (mover_twid_seed_valid),
    .seed_beat_addr  (mover_twid_seed_addr),
    .seed_ok         (u_seq.seed_ok_q),
    .issue_valid     (u_seq.u_issue.s2_valid_q),
    .issue_instr     (u_seq.u_issue.s2_q),
    .issue_enable    (u_seq.u_issue.issue_enable),
    .issue_illegal   (u_seq.u_issue.illegal),
    .issue_hazard    (u_seq.u_issue.hazard),
    .issue_entries   (u_seq.u_issue.entry_valid),
    .issue_cmd_busy  (u_seq.u_issue.seq_exec_cmd_valid_q),
    .issue_seed_ready(u_seq.u_issue.seed_ready),
    .stream_start    (u_exec.stream_start),
    .stream_finish   (u_exec.stream_finish),
    .start_cmd       (seq_exec_cmd),
    .access_valid    (u_exec.flow_valid_q[u_exec.STAGE_ACCESS]),
    .access_flow     (u_exec.flow_q[u_exec.STAGE_ACCESS]),
    .write_valid     (u_exec.flow_valid_q[u_exec.STAGE_WRITE]),
    .write_flow      (u_exec.flow_q[u_exec.STAGE_WRITE])
);

bind apy_top apy_perf_load_monitor #(
    .CORES(CORES)
) u_perf_load (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .job_valid    (disp_core_job_valid),
    .job_ready    (core_disp_job_ready),
    .job          (disp_core_job),
    .tgt_req_flit (noc_tgt_req_flit),
    .tgt_req_valid(noc_tgt_req_valid),
    .read_valid   (m_axi_rvalid),
    .read_ready   (m_axi_rready)
);
