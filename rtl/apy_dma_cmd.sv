// Command table of the DMA. Every core command accepted from a current or seed
// queue takes one of 16 entries, which gathers its bus errors, key faults and
// outstanding key acknowledges until the last burst is done. We then send the
// command's notice to the core, or free the entry silently when its job was
// aborted, and report an abort done once no command of the aborted job is
// queued or holds an entry and its flits have left the core's landing buffer.
// A bus error is also reported to the core at once, so its job stops issuing
// while the failing command still drains, and every later command of the job
// in the DMA is stopped like an aborted one but still sends its notice.
module apy_dma_cmd
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // core queues
    input  logic       [          CORES-1:0]      core_dma_cmd_valid,
    output logic       [          CORES-1:0]      dma_core_cmd_ready,
    input  dma_cmd_t   [          CORES-1:0]      core_dma_cmd,
    input  logic       [          CORES-1:0]      core_dma_seed_valid,
    output logic       [          CORES-1:0]      dma_core_seed_ready,
    input  dma_cmd_t   [          CORES-1:0]      core_dma_seed,
    input  logic       [          CORES-1:0]      core_dma_abort_valid,
    input  logic       [          CORES-1:0]      core_dma_abort_job_id,
    output logic       [          CORES-1:0]      dma_core_abort_done,
    output logic       [          CORES-1:0][1:0] dma_core_bus_error,
    input  logic       [          CORES-1:0]      core_dma_land_credit,
    // splitter loads
    output logic                                  cmd_issue_load_valid,
    output logic       [$clog2(2*CORES)-1:0]      cmd_issue_load_requester,
    output dma_cmd_t                              cmd_issue_load_cmd,
    output logic       [        ENTRY_W-1:0]      cmd_issue_load_entry,
    output logic                                  cmd_issue_entry_free,
    output logic       [          CORES-1:0]      cmd_issue_notice_wait,
    output logic       [    CMD_ENTRIES-1:0]      cmd_issue_entry_stop,
    output logic       [    CMD_ENTRIES-1:0]      cmd_entry_stopping,
    input  logic       [        2*CORES-1:0]      issue_cmd_idle,
    input  logic                                  issue_cmd_burst_valid,
    input  logic       [        ENTRY_W-1:0]      issue_cmd_burst_entry,
    input  logic                                  issue_cmd_burst_last,
    input  logic       [    CMD_ENTRIES-1:0]      issue_cmd_entry_busy,
    input  logic       [          CORES-1:0]      issue_land_avail,
    // outcomes reported by the read and write sides
    input  logic                                  rd_cmd_error_valid,
    input  logic       [        ENTRY_W-1:0]      rd_cmd_error_entry,
    input  logic                                  rd_cmd_key_sent_valid,
    input  logic       [        ENTRY_W-1:0]      rd_cmd_key_sent_entry,
    input  logic                                  wr_cmd_error_valid,
    input  logic       [        ENTRY_W-1:0]      wr_cmd_error_entry,
    input  key_event_t                            wr_cmd_key,
    // notices and flits granted toward each core
    output logic                                  cmd_out_notice_valid,
    output flit_t                                 cmd_out_notice_flit,
    input  logic                                  out_cmd_notice_grant,
    input  logic       [          CORES-1:0]      out_cmd_core_sent
);

  localparam int unsigned REQUESTERS = 2 * CORES;
  localparam int unsigned REQ_W = $clog2(REQUESTERS);
  localparam int unsigned FAULT_W = 16;
  localparam int unsigned CORE_W = 4;
  localparam int unsigned CORE_IDX_W = (CORES > 1) ? $clog2(CORES) : 1;

  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic              job_id;
    logic [3:0]        tag;
    logic [7:0]        ctx;
  } entry_info_t;

  // Entry state
  logic        [CMD_ENTRIES-1:0]                  live_q;
  logic        [CMD_ENTRIES-1:0]                  aborted_q;
  logic        [CMD_ENTRIES-1:0]                  issued_q;
  logic                                           last_burst_q;
  logic        [    ENTRY_W-1:0]                  last_burst_entry_q;
  logic        [CMD_ENTRIES-1:0]                  done_q;
  logic        [CMD_ENTRIES-1:0]                  error_q;
  logic        [CMD_ENTRIES-1:0]                  error_seen;
  logic        [      CORES-1:0][            1:0] bus_error_next;
  logic        [      CORES-1:0][            1:0] bus_error_q;

  // Command order within a job, and commands stopped behind a bus error
  logic                                           alloc_q;
  logic        [    ENTRY_W-1:0]                  alloc_entry_q;
  logic        [CMD_ENTRIES-1:0]                  alloc_job_older;
  logic        [CMD_ENTRIES-1:0][CMD_ENTRIES-1:0] older_q;
  logic        [CMD_ENTRIES-1:0]                  stopped_q;
  logic        [CMD_ENTRIES-1:0]                  entry_stop;
  logic        [CMD_ENTRIES-1:0]                  entry_stopping;
  logic        [CMD_ENTRIES-1:0]                  fault_line_valid_q;
  logic        [CMD_ENTRIES-1:0][    FAULT_W-1:0] fault_count_q;
  logic        [CMD_ENTRIES-1:0][           11:0] fault_line_q;
  logic        [CMD_ENTRIES-1:0][ACK_COUNT_W-1:0] acks_q;
  entry_info_t [CMD_ENTRIES-1:0]                  info_q;

  // Acceptance
  logic        [ REQUESTERS-1:0]                  request_valid;
  dma_cmd_t    [ REQUESTERS-1:0]                  request_cmd;
  logic        [ REQUESTERS-1:0]                  request_drop;
  logic        [ REQUESTERS-1:0]                  accept_request;
  logic        [ REQUESTERS-1:0]                  accept_grant;
  logic        [      REQ_W-1:0]                  accept_index;
  logic                                           accept_fire;
  logic                                           accept_blocked;
  logic                                           entry_free_any;
  logic        [    ENTRY_W-1:0]                  entry_free_index;
  dma_cmd_t                                       accept_cmd;
  logic        [     CORE_W-1:0]                  accept_core;

  // Abort
  logic        [      CORES-1:0][            1:0] abort_pending_q;
  logic        [      CORES-1:0]                  abort_done_q;
  logic        [      CORES-1:0][            1:0] job_live;
  logic        [      CORES-1:0][            1:0] job_queued;
  logic        [      CORES-1:0][            1:0] abort_finish;
  logic        [CMD_ENTRIES-1:0]                  abort_hit;
  logic        [      CORES-1:0]                  sent_q;
  logic        [      CORES-1:0]                  abort_seen_q;
  logic        [      CORES-1:0][     LAND_W-1:0] outstanding_q;
  logic        [      CORES-1:0][     LAND_W-1:0] fence_q;
  logic        [      CORES-1:0]                  fence_clear;

  // Notices
  logic        [CMD_ENTRIES-1:0]                  notice_request;
  logic        [CMD_ENTRIES-1:0]                  notice_grant;
  logic        [    ENTRY_W-1:0]                  notice_index;
  logic        [CMD_ENTRIES-1:0]                  free_now;
  logic        [CMD_ENTRIES-1:0]                  entry_finished;
  logic        [      CORES-1:0]                  notice_next;
  logic        [      CORES-1:0]                  notice_wait_q;
  logic        [  MAX_CORES-1:0]                  land_avail_wide;
  notice_t                                        notice_data;

  // Requesters 0 to CORES-1 are current queues, the rest seed queues
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_request
    localparam int unsigned CORE = r % CORES;
    if (r < CORES) begin : g_current
      assign request_valid[r] = core_dma_cmd_valid[CORE];
      assign request_cmd[r]   = core_dma_cmd[CORE];
    end else begin : g_seed
      assign request_valid[r] = core_dma_seed_valid[CORE];
      assign request_cmd[r]   = core_dma_seed[CORE];
    end

    // Commands of a job under abort are taken and dropped
    assign request_drop[r] = request_valid[r] && abort_pending_q[CORE][request_cmd[r].job_id];
    assign accept_request[r] = request_valid[r] && !request_drop[r] && issue_cmd_idle[r] &&
        entry_free_any;
  end

  for (genvar c = 0; c < CORES; c++) begin : g_ready
    assign dma_core_cmd_ready[c] = (accept_grant[c] && !accept_blocked) || request_drop[c];
    assign dma_core_seed_ready[c] = (accept_grant[CORES+c] && !accept_blocked) ||
        request_drop[CORES+c];
  end

  // Nothing is taken from a core in the cycle of its abort. The abort is
  // applied after the choice, to keep it off the arbiter, and that cycle takes
  // no command at all.
  apy_rr_arb #(
      .N(REQUESTERS)
  ) u_accept_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (accept_request),
      .advance    (!accept_blocked),
      .grant      (accept_grant),
      .grant_index(accept_index)
  );

  assign accept_blocked = ((accept_grant[CORES-1:0] | accept_grant[REQUESTERS-1:CORES]) &
      core_dma_abort_valid) != '0;
  assign accept_fire = (accept_request != '0) && !accept_blocked;
  // The command is picked with the one-hot grant, which keeps the encoded index
  // and its wide select trees off the path into the splitter load
  always_comb begin
    accept_cmd = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      accept_cmd = accept_cmd | (request_cmd[r] & {$bits(dma_cmd_t){accept_grant[r]}});
    end
  end
  assign accept_core = (accept_index >= REQ_W'(CORES)) ? CORE_W'(accept_index - REQ_W'(CORES)) :
      CORE_W'(accept_index);

  // Lowest free entry
  always_comb begin
    entry_free_any   = 1'b0;
    entry_free_index = '0;
    for (int e = CMD_ENTRIES - 1; e >= 0; e--) begin
      if (!live_q[e]) begin
        entry_free_any   = 1'b1;
        entry_free_index = ENTRY_W'(e);
      end
    end
  end

  assign cmd_issue_load_valid     = accept_fire;
  assign cmd_issue_load_requester = accept_index;
  assign cmd_issue_load_cmd       = accept_cmd;
  assign cmd_issue_load_entry     = entry_free_index;
  assign cmd_issue_entry_free     = entry_free_any;

  // Entries of a job named by this cycle's abort
  always_comb begin
    for (int e = 0; e < CMD_ENTRIES; e++) begin
      abort_hit[e] = 1'b0;
      for (int c = 0; c < CORES; c++) begin
        if (core_dma_abort_valid[c] && (info_q[e].core == CORE_W'(c)) &&
            (info_q[e].job_id == core_dma_abort_job_id[c])) begin
          abort_hit[e] = 1'b1;
        end
      end
    end
  end

  // Notice choice among finished commands whose core has a landing credit.
  // When this cycle's abort names the chosen entry, no notice goes out in this
  // cycle, so the core never sees a notice of a job it has started to abort.
  // The abort is applied after the choice to keep it off the arbiter.
  assign land_avail_wide = MAX_CORES'(issue_land_avail);

  always_comb begin
    for (int e = 0; e < CMD_ENTRIES; e++) begin
      notice_request[e] = done_q[e] && !aborted_q[e] && land_avail_wide[info_q[e].core];
    end
  end

  apy_rr_arb #(
      .N(CMD_ENTRIES)
  ) u_notice_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (notice_request),
      .advance    (out_cmd_notice_grant),
      .grant      (notice_grant),
      .grant_index(notice_index)
  );

  assign free_now = (notice_grant & {CMD_ENTRIES{out_cmd_notice_grant}}) | (done_q & aborted_q);

  always_comb begin
    notice_data                  = '0;
    notice_data.error            = error_q[notice_index] && !entry_stop[notice_index];
    notice_data.fault_count      = fault_count_q[notice_index];
    notice_data.fault_line_valid = fault_line_valid_q[notice_index];
    notice_data.fault_line       = fault_line_q[notice_index];
  end

  always_comb begin
    cmd_out_notice_flit            = '0;
    cmd_out_notice_flit.hdr.src    = dma_node();
    cmd_out_notice_flit.hdr.dst    = core_node(info_q[notice_index].core);
    cmd_out_notice_flit.hdr.ftype  = FLIT_NOTICE;
    cmd_out_notice_flit.hdr.ctx    = info_q[notice_index].ctx;
    cmd_out_notice_flit.hdr.job_id = info_q[notice_index].job_id;
    cmd_out_notice_flit.hdr.tag    = info_q[notice_index].tag;
    cmd_out_notice_flit.hdr.last   = 1'b1;
    cmd_out_notice_flit.data       = notice_data;
  end

  assign cmd_out_notice_valid = (notice_request != '0) && ((notice_grant & abort_hit) == '0);

  // Cores that may send a notice in the next cycle, so that issue keeps a
  // landing credit spare for it. Every entry with done_q set was finished the
  // cycle before, so this registered flag covers them all.
  always_comb begin
    notice_next = '0;
    for (int e = 0; e < CMD_ENTRIES; e++) begin
      if (entry_finished[e]) notice_next[info_q[e].core[CORE_IDX_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) notice_wait_q <= '0;
    else notice_wait_q <= notice_next;
  end

  assign cmd_issue_notice_wait = notice_wait_q;

  // A command's last burst is noted a cycle late, to keep the issue arbiter
  // off the table. That only delays the finish, because the burst's slot is
  // live by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_burst_q       <= 1'b0;
      last_burst_entry_q <= '0;
    end else begin
      last_burst_q       <= issue_cmd_burst_valid && issue_cmd_burst_last;
      last_burst_entry_q <= issue_cmd_burst_entry;
    end
  end

  // Entry control state
  for (genvar e = 0; e < CMD_ENTRIES; e++) begin : g_entry
    logic alloc;
    logic ack_up;
    logic ack_down;
    logic fault_seen;
    logic fault_lower;

    assign alloc = accept_fire && (entry_free_index == ENTRY_W'(e));
    assign ack_up = rd_cmd_key_sent_valid && (rd_cmd_key_sent_entry == ENTRY_W'(e));
    assign ack_down = wr_cmd_key.valid && wr_cmd_key.ack && (wr_cmd_key.entry == ENTRY_W'(e));
    assign fault_seen = wr_cmd_key.valid && wr_cmd_key.fault && (wr_cmd_key.entry == ENTRY_W'(e));
    assign fault_lower = wr_cmd_key.line < fault_line_q[e];
    assign error_seen[e] = (rd_cmd_error_valid && (rd_cmd_error_entry == ENTRY_W'(e))) ||
        (wr_cmd_error_valid && (wr_cmd_error_entry == ENTRY_W'(e)));
    assign entry_finished[e] = live_q[e] && (issued_q[e] || aborted_q[e] || stopped_q[e]) &&
        !issue_cmd_entry_busy[e] && (acks_q[e] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[e]             <= 1'b0;
        aborted_q[e]          <= 1'b0;
        issued_q[e]           <= 1'b0;
        done_q[e]             <= 1'b0;
        error_q[e]            <= 1'b0;
        stopped_q[e]          <= 1'b0;
        fault_line_valid_q[e] <= 1'b0;
        fault_count_q[e]      <= '0;
        fault_line_q[e]       <= '0;
        info_q[e]             <= '0;
      end else if (alloc) begin
        live_q[e]             <= 1'b1;
        aborted_q[e]          <= 1'b0;
        issued_q[e]           <= (accept_cmd.beats == '0);
        done_q[e]             <= 1'b0;
        error_q[e]            <= 1'b0;
        stopped_q[e]          <= 1'b0;
        fault_line_valid_q[e] <= 1'b0;
        fault_count_q[e]      <= '0;
        info_q[e].core        <= accept_core;
        info_q[e].job_id      <= accept_cmd.job_id;
        info_q[e].tag         <= accept_cmd.tag;
        info_q[e].ctx         <= accept_cmd.ctx;
      end else begin
        if (free_now[e]) live_q[e] <= 1'b0;
        if (live_q[e] && abort_hit[e]) aborted_q[e] <= 1'b1;
        if (last_burst_q && (last_burst_entry_q == ENTRY_W'(e))) issued_q[e] <= 1'b1;

        // Finished is final, so one registered cycle of lag is safe
        done_q[e] <= entry_finished[e] && !free_now[e];

        if (error_seen[e]) error_q[e] <= 1'b1;
        if (entry_stop[e]) stopped_q[e] <= 1'b1;

        // Saturating count and the lowest faulting line, because bursts and banks answer
        // out of order
        if (fault_seen) begin
          if (fault_count_q[e] != '1) fault_count_q[e] <= fault_count_q[e] + 1'b1;
          if (!fault_line_valid_q[e] || fault_lower) begin
            fault_line_valid_q[e] <= 1'b1;
            fault_line_q[e]       <= wr_cmd_key.line;
          end
        end
      end
    end

    // Key acks in flight. An entry is freed only with none left, so a new
    // command finds the count at zero and the allocation need not clear it,
    // which keeps the acceptance off this counter.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acks_q[e] <= '0;
      end else begin
        if (ack_up && !ack_down) acks_q[e] <= acks_q[e] + 1'b1;
        else if (ack_down && !ack_up) acks_q[e] <= acks_q[e] - 1'b1;
      end
    end
  end

  // Bus errors by core and job, registered toward the cores. An aborted
  // command ends ABORTED and is not reported.
  always_comb begin
    bus_error_next = '0;
    for (int c = 0; c < CORES; c++) begin
      for (int e = 0; e < CMD_ENTRIES; e++) begin
        if (error_seen[e] && live_q[e] && !aborted_q[e] && (info_q[e].core == CORE_W'(c))) begin
          bus_error_next[c][info_q[e].job_id] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_error_q <= '0;
    else bus_error_q <= bus_error_next;
  end

  assign dma_core_bus_error = bus_error_q;

  // Each entry keeps the entries of its own job that were live when it was
  // allocated, so an error marks exactly the commands that came after the
  // failing one. The order is written a cycle after the allocation, to keep
  // it off the acceptance arbiter, and the new entry is held unstopped in
  // that cycle while its row is still the old one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q       <= 1'b0;
      alloc_entry_q <= '0;
    end else begin
      alloc_q <= accept_fire;
      if (accept_fire) alloc_entry_q <= entry_free_index;
    end
  end

  always_comb begin
    for (int e = 0; e < CMD_ENTRIES; e++) begin
      alloc_job_older[e] = live_q[e] && (ENTRY_W'(e) != alloc_entry_q) &&
          (info_q[e].core == info_q[alloc_entry_q].core) &&
          (info_q[e].job_id == info_q[alloc_entry_q].job_id);
    end
  end

  for (genvar e = 0; e < CMD_ENTRIES; e++) begin : g_order
    logic fresh;

    assign fresh = alloc_q && (alloc_entry_q == ENTRY_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) older_q[e] <= '0;
      else if (fresh) older_q[e] <= alloc_job_older;
      else if (alloc_q) older_q[e][alloc_entry_q] <= 1'b0;
    end

    // A command behind one that met a bus error is stopped for good. Its
    // splitter and its bursts not yet on the bus are dropped as under an
    // abort, and its notice goes out without the error. The stop acts in the
    // cycle after the B or R handshake in error. A command taken from the
    // core's queue up to then reaches its splitter a cycle later and offers
    // its first burst two cycles after that, so it is always dropped whole,
    // and the sequencer empties the commands it sends after that. In the
    // response cycle itself the AR and AW queues hold back the head burst of
    // a command about to be stopped (entry_stopping), so none of its bursts
    // reaches an address register after the response.
    assign entry_stop[e] = stopped_q[e] ||
        (live_q[e] && !fresh && ((older_q[e] & error_q) != '0));
    assign entry_stopping[e] = live_q[e] && !fresh && ((older_q[e] & error_seen) != '0);
  end

  assign cmd_issue_entry_stop = entry_stop;
  assign cmd_entry_stopping   = entry_stopping;

  // Live entries per core and job
  always_comb begin
    job_live = '0;
    for (int c = 0; c < CORES; c++) begin
      for (int e = 0; e < CMD_ENTRIES; e++) begin
        if (live_q[e] && (info_q[e].core == CORE_W'(c))) begin
          job_live[c][info_q[e].job_id] = 1'b1;
        end
      end
    end
  end

  // Flits granted toward a core may still sit in the output queue or the
  // core's landing buffer when the last burst of an aborted job is done. We
  // count the core's landing credits still out at the abort and hold the done
  // pulse until that many have come back, so that no flit of the job reaches
  // the core after it. Credits return in flit order, which makes this exact.
  for (genvar c = 0; c < CORES; c++) begin : g_fence
    logic [LAND_W-1:0] outstanding_next;

    assign outstanding_next = outstanding_q[c] + LAND_W'(sent_q[c]) -
        LAND_W'(core_dma_land_credit[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q[c]        <= 1'b0;
        abort_seen_q[c]  <= 1'b0;
        outstanding_q[c] <= '0;
        fence_q[c]       <= '0;
      end else begin
        sent_q[c]        <= out_cmd_core_sent[c];
        abort_seen_q[c]  <= core_dma_abort_valid[c];
        outstanding_q[c] <= outstanding_next;
        if (abort_seen_q[c]) fence_q[c] <= outstanding_next;
        else if ((fence_q[c] != '0) && core_dma_land_credit[c]) fence_q[c] <= fence_q[c] - 1'b1;
      end
    end

    assign fence_clear[c] = !abort_seen_q[c] && (fence_q[c] == '0);
  end

  // Commands of the job still queued in the core, dropped one a cycle
  for (genvar c = 0; c < CORES; c++) begin : g_queued
    for (genvar j = 0; j < 2; j++) begin : g_job
      assign job_queued[c][j] =
          (request_valid[c] && (request_cmd[c].job_id == 1'(j))) ||
          (request_valid[CORES+c] && (request_cmd[CORES+c].job_id == 1'(j)));
    end
  end

  // One done pulse a cycle per core, job 0 first when both finish together
  for (genvar c = 0; c < CORES; c++) begin : g_abort
    assign abort_finish[c][0] = abort_pending_q[c][0] && !job_live[c][0] &&
        !job_queued[c][0] && fence_clear[c];
    assign abort_finish[c][1] = abort_pending_q[c][1] && !job_live[c][1] &&
        !job_queued[c][1] && fence_clear[c] && !abort_finish[c][0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_pending_q[c] <= '0;
        abort_done_q[c]    <= 1'b0;
      end else begin
        abort_done_q[c] <= |abort_finish[c];
        for (int j = 0; j < 2; j++) begin
          if (core_dma_abort_valid[c] && (core_dma_abort_job_id[c] == 1'(j))) begin
            abort_pending_q[c][j] <= 1'b1;
          end else if (abort_finish[c][j]) begin
            abort_pending_q[c][j] <= 1'b0;
          end
        end
      end
    end
  end

  assign dma_core_abort_done = abort_done_q;

endmodule
