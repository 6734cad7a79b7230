// Checker of the dispatcher, bound into apy_dispatch
// Some ports are whole structs of which the checker reads a few fields, and
// rst_n is read both by asynchronous flops and by the properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_dispatch_sva
  import apy_pkg::*;
  import apy_host_pkg::*;
#(
    parameter int unsigned CORES = 8,
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned COMPL_DEPTH = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input ring_cfg_t    [               RINGS-1:0] regs_disp_ring_cfg,
    input logic         [               RINGS-1:0] regs_disp_enable_set,
    input ring_status_t [               RINGS-1:0] disp_regs_ring_status,
    input logic                                    disp_dma_ctl_valid,
    input logic                                    dma_disp_ctl_ready,
    input ctl_cmd_t                                disp_dma_ctl,
    input logic                                    dma_disp_rsp_valid,
    input ctl_rsp_t                                dma_disp_rsp,
    input logic         [               CORES-1:0] disp_core_job_valid,
    input logic         [               CORES-1:0] core_disp_job_ready,
    input job_t                                    disp_core_job,
    input logic         [               CORES-1:0] core_disp_end_valid,
    input logic         [               CORES-1:0] disp_core_end_ready,
    input job_end_t     [               CORES-1:0] core_disp_end,
    input logic         [               CORES-1:0] disp_core_abort_valid,
    input logic         [               CORES-1:0] disp_core_abort_job_id,
    input core_state_t  [               CORES-1:0] core_disp_state,
    input logic                                    disp_key_release_valid,
    input logic                                    key_disp_release_busy,
    input logic                                    reset_busy,
    input logic                                    release_busy,
    input logic         [               CTX_W-1:0] release_ctx_q,
    input logic                                    ring_buf_push_valid,
    input fetched_job_t                            ring_buf_push_job,
    input logic                                    cq_push_valid,
    input compl_entry_t                            cq_push_entry,
    input logic         [$clog2(DESC_DEPTH+1)-1:0] desc_count,
    input logic                                    buf_ring_push_ready,
    // ring engine state
    input logic         [               RINGS-1:0] read_chosen,
    input logic         [               RINGS-1:0] write_chosen,
    input logic                                    read_pushed,
    input logic         [              RING_W-1:0] read_pushed_ring,
    input logic         [               RINGS-1:0] tail_advance,
    input logic         [       COUNT_W-1:0] fetch_pointer[RINGS],
    input logic         [       COUNT_W-1:0] write_pointer[RINGS],
    input logic         [                     2:0] read_held,
    input logic         [                     2:0] write_held
);

  localparam int unsigned LIVE_W = COUNT_W + 1;
  localparam int unsigned WRITES = 4;
  localparam int unsigned RESIDENT_W = 2;

  // Jobs fetched and not yet turned into a completion record, per ring
  logic [LIVE_W-1:0] live_q[RINGS];
  logic [COUNT_W-1:0] created_q[RINGS];
  logic [RINGS-1:0] fetched_now;
  logic [RINGS-1:0] created_now;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_live
    assign fetched_now[ring] = ring_buf_push_valid && (ring_buf_push_job.job.ring == RING_W'(ring));
    assign created_now[ring] = cq_push_valid && (cq_push_entry.ring == RING_W'(ring));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[ring]    <= '0;
        created_q[ring] <= '0;
      end else if (regs_disp_enable_set[ring]) begin
        live_q[ring]    <= '0;
        created_q[ring] <= '0;
      end else begin
        live_q[ring]    <= live_q[ring] + LIVE_W'(fetched_now[ring]) - LIVE_W'(created_now[ring]);
        created_q[ring] <= created_q[ring] + COUNT_W'(created_now[ring]);
      end
    end

    // One completion per fetched job
    assert property (@(posedge clk) disable iff (!rst_n)
        created_now[ring] |-> (live_q[ring] != '0) || fetched_now[ring])
    else $error("ring %0d: completion without a fetched job", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(created_q[ring] - disp_regs_ring_status[ring].cq_tail) <=
        COUNT_W'(COMPL_DEPTH + 1 + WRITES))
    else $error("ring %0d: more completions written than queued", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        disp_regs_ring_status[ring].idle |->
        (live_q[ring] == '0) && (created_q[ring] == disp_regs_ring_status[ring].cq_tail))
    else $error("ring %0d: idle with a job still open", ring);
  end

  // Never more jobs fetched or being fetched than free completion entries, as
  // long as the host has consumed no entry that was not assigned.
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_reserve
    ring_cfg_t                  cfg;
    ring_status_t               status;
    logic         [COUNT_W-1:0] limit;
    logic                       host_sane;

    assign cfg = regs_disp_ring_cfg[ring];
    assign status = disp_regs_ring_status[ring];
    assign limit = COUNT_W'(1) << cfg.size;
    assign host_sane = COUNT_W'(write_pointer[ring] - cfg.cq_head) <= limit;

    assert property (@(posedge clk) disable iff (!rst_n)
        status.enabled && host_sane |-> COUNT_W'(fetch_pointer[ring] - cfg.cq_head) <= limit)
    else $error("ring %0d: fetched past its free completion entries", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        read_chosen[ring] && host_sane |-> COUNT_W'(fetch_pointer[ring] - cfg.cq_head) < limit)
    else $error("ring %0d: read chosen without a reserved completion entry", ring);
  end

  // Pointers against the commands of each ring in flight: F - SQ_HEAD counts
  // reads from choice to push or drop, W - CQ_TAIL writes from choice to
  // response, and W never passes SQ_HEAD.
  logic [2:0] reads_open_q [RINGS];
  logic [2:0] writes_open_q[RINGS];

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_pointer
    ring_status_t status;
    logic         read_closed;

    assign status = disp_regs_ring_status[ring];
    assign read_closed = read_pushed && (read_pushed_ring == RING_W'(ring));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_open_q[ring]  <= '0;
        writes_open_q[ring] <= '0;
      end else begin
        reads_open_q[ring] <= reads_open_q[ring] + 3'(read_chosen[ring]) - 3'(read_closed);
        writes_open_q[ring] <= writes_open_q[ring] + 3'(write_chosen[ring]) -
            3'(tail_advance[ring]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(fetch_pointer[ring] - status.sq_head) == COUNT_W'(reads_open_q[ring]))
    else $error("ring %0d: F is not SQ_HEAD plus the reads in flight", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(write_pointer[ring] - status.cq_tail) == COUNT_W'(writes_open_q[ring]))
    else $error("ring %0d: W is not CQ_TAIL plus the writes in flight", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(write_pointer[ring] - status.cq_tail) <=
        COUNT_W'(status.sq_head - status.cq_tail))
    else $error("ring %0d: completion write chosen for a job never fetched", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        status.idle |-> (reads_open_q[ring] == '0) && (writes_open_q[ring] == '0))
    else $error("ring %0d: idle with a control command open", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        tail_advance[ring] |-> writes_open_q[ring] != '0)
    else $error("ring %0d: completion write answered that was never chosen", ring);
  end

  // Jobs resident on each core, and conservation of jobs
  logic [RESIDENT_W-1:0] resident_q[CORES];
  logic [CORES-1:0] job_take;
  logic [CORES-1:0] end_take;
  logic [LIVE_W+4:0] live_total;
  logic [LIVE_W+4:0] held_total;

  assign job_take = disp_core_job_valid & core_disp_job_ready;
  assign end_take = core_disp_end_valid & disp_core_end_ready;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) resident_q[core] <= '0;
      else
        resident_q[core] <= resident_q[core] + RESIDENT_W'(job_take[core]) -
            RESIDENT_W'(end_take[core]);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        (resident_q[core] <= 2'd2) && (end_take[core] -> resident_q[core] != '0))
    else $error("core %0d: job count out of range", core);

    assert property (@(posedge clk) disable iff (!rst_n)
        job_take[core] && core_disp_state[core].current_valid |->
        disp_core_job.job_id != core_disp_state[core].current_job_id)
    else $error("core %0d: job_id equal to the current job's", core);

    assert property (@(posedge clk) disable iff (!rst_n)
        job_take[core] |-> !core_disp_state[core].pending_valid)
    else $error("core %0d: job given with the pending slot full", core);

    assert property (@(posedge clk) disable iff (!rst_n) disp_core_abort_valid[core] && $past(
        disp_core_abort_valid[core]
    ) |-> disp_core_abort_job_id[core] != $past(
        disp_core_abort_job_id[core]
    ))
    else $error("core %0d: one job aborted twice in a row", core);
  end

  always_comb begin
    live_total = '0;
    held_total = (LIVE_W + 5)'(desc_count);
    for (int unsigned ring = 0; ring < RINGS; ring++) live_total += (LIVE_W + 5)'(live_q[ring]);
    for (int unsigned core = 0; core < CORES; core++) held_total += (LIVE_W + 5)'(resident_q[core]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) live_total == held_total)
  else $error("fetched jobs not in the buffer or on a core");

  // Job bus
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(disp_core_job_valid))
  else $error("job offered to two cores");

  assert property (@(posedge clk) disable iff (!rst_n)
      (disp_core_job_valid & ~core_disp_job_ready) != '0 |=>
      disp_core_job_valid == $past(
      disp_core_job_valid
  ) && $stable(
      disp_core_job
  ))
  else $error("job dropped or changed before the core took it");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      |disp_core_job_valid
  ) |-> $past(
      !reset_busy
  ) && !($past(
      release_busy
  ) && (disp_core_job.ctx == $past(
      release_ctx_q
  ))))
  else $error("job dispatched during a sweep of its context");

  // Descriptor buffer: a read tag or a buffered entry per descriptor, four at most
  assert property (@(posedge clk) disable iff (!rst_n) ring_buf_push_valid |-> buf_ring_push_ready)
  else $error("descriptor pushed into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      4'(desc_count) + 4'(read_held) <= 4'(DESC_DEPTH))
  else $error("read tags and buffered descriptors exceed the buffer");

  assert property (@(posedge clk) disable iff (!rst_n) write_held <= 3'd4)
  else $error("more than four completion writes in flight");

  // Control port. Commands in flight are kept in the order of their
  // handshakes, and every response beat must carry the tag of the oldest.
  localparam int unsigned OPEN = 8;

  logic     [CTL_TAG_W-1:0] open_tag_q    [OPEN];
  logic     [          2:0] open_head_q;
  logic     [          2:0] open_tail_q;
  logic     [          3:0] open_count_q;
  logic     [          1:0] read_issued_q;
  logic     [          1:0] write_issued_q;
  logic                     rsp_half_q;
  logic                     ctl_fire;
  logic                     rsp_close;
  logic     [CTL_TAG_W-1:0] open_head_tag;
  logic                     tag_open;

  assign ctl_fire = disp_dma_ctl_valid && dma_disp_ctl_ready;
  assign rsp_close = dma_disp_rsp_valid && dma_disp_rsp.last;
  assign open_head_tag = open_tag_q[open_head_q];

  always_comb begin
    tag_open = 1'b0;
    for (int unsigned i = 0; i < OPEN; i++) begin
      if ((4'(i) < open_count_q) && (open_tag_q[3'(open_head_q+3'(i))] == disp_dma_ctl.tag)) begin
        tag_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head_q    <= '0;
      open_tail_q    <= '0;
      open_count_q   <= '0;
      read_issued_q  <= '0;
      write_issued_q <= '0;
      rsp_half_q     <= 1'b0;
    end else begin
      if (ctl_fire) begin
        open_tag_q[open_tail_q] <= disp_dma_ctl.tag;
        open_tail_q <= open_tail_q + 1'b1;
        if (disp_dma_ctl.write) write_issued_q <= write_issued_q + 1'b1;
        else read_issued_q <= read_issued_q + 1'b1;
      end
      if (rsp_close) open_head_q <= open_head_q + 1'b1;
      open_count_q <= open_count_q + 4'(ctl_fire) - 4'(rsp_close);
      if (dma_disp_rsp_valid) rsp_half_q <= !dma_disp_rsp.last;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dma_ctl_valid && !dma_disp_ctl_ready |=> disp_dma_ctl_valid && $stable(
      disp_dma_ctl
  ))
  else $error("control command dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dma_ctl_valid |-> (disp_dma_ctl.tag[CTL_TAG_W-1] == disp_dma_ctl.write) &&
      (disp_dma_ctl.beats == (disp_dma_ctl.write ? 2'd1 : 2'd2)))
  else $error("control command with a tag or length of the wrong kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_fire |-> (disp_dma_ctl.tag[1:0] == (disp_dma_ctl.write ? write_issued_q : read_issued_q))
      && !tag_open && (open_count_q < 4'(OPEN)))
  else $error("control tag %0d out of rotation or still in use", disp_dma_ctl.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_disp_rsp_valid |-> (open_count_q != '0) && (dma_disp_rsp.tag == open_head_tag))
  else $error("control response tag %0d out of command order", dma_disp_rsp.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      dma_disp_rsp_valid |->
      (dma_disp_rsp.last == (dma_disp_rsp.tag[CTL_TAG_W-1] || rsp_half_q)))
  else $error("control response with the wrong number of beats");

  // The key memory shows a release sweep soon after it is started
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_key_release_valid |-> ##[0:3] key_disp_release_busy)
  else $error("release sweep not shown busy within the guard");

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind apy_dispatch apy_dispatch_sva #(
    .CORES      (CORES),
    .DESC_DEPTH (DESC_DEPTH),
    .COMPL_DEPTH(COMPL_DEPTH)
) u_dispatch_sva (
    .read_chosen     (u_ring.read_chosen),
    .write_chosen    (u_ring.write_chosen),
    .read_pushed     (u_ring.push_valid_q),
    .read_pushed_ring(u_ring.push_ring_q),
    .tail_advance    (u_ring.tail_advance),
    .fetch_pointer   (u_ring.fetch_q),
    .write_pointer   (u_ring.write_q),
    .read_held       (u_ring.read_held_q),
    .write_held      (u_ring.write_held_q),
    .*
);
