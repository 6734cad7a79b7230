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
    input logic         [$clog2(DESC_DEPTH+1)-1:0] desc_count
);

  localparam int unsigned LIVE_W = COUNT_W + 1;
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
        COUNT_W'(created_q[ring] - disp_regs_ring_status[ring].cq_tail) <= COUNT_W'(COMPL_DEPTH + 1))
    else $error("ring %0d: more completions written than queued", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        disp_regs_ring_status[ring].idle |->
        (live_q[ring] == '0) && (created_q[ring] == disp_regs_ring_status[ring].cq_tail))
    else $error("ring %0d: idle with a job still open", ring);
  end

  // Never more jobs fetched than free completion entries, as long as the host
  // has consumed no more completions than were written.
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_reserve
    ring_cfg_t                  cfg;
    ring_status_t               status;
    logic         [COUNT_W-1:0] limit;
    logic                       host_sane;

    assign cfg = regs_disp_ring_cfg[ring];
    assign status = disp_regs_ring_status[ring];
    assign limit = COUNT_W'(1) << cfg.size;
    assign host_sane = COUNT_W'(status.cq_tail - cfg.cq_head) <= limit;

    assert property (@(posedge clk) disable iff (!rst_n)
        status.enabled && host_sane |-> COUNT_W'(status.sq_head - cfg.cq_head) <= limit)
    else $error("ring %0d: fetched past its free completion entries", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        fetched_now[ring] && host_sane |-> COUNT_W'(status.sq_head - cfg.cq_head) < limit)
    else $error("ring %0d: fetch without a reserved completion entry", ring);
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

  // Control port, one command in flight
  logic ctl_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_open_q <= 1'b0;
    else if (disp_dma_ctl_valid && dma_disp_ctl_ready) ctl_open_q <= 1'b1;
    else if (dma_disp_rsp_valid && dma_disp_rsp.last) ctl_open_q <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dma_ctl_valid && !dma_disp_ctl_ready |=> disp_dma_ctl_valid && $stable(
      disp_dma_ctl
  ))
  else $error("control command dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) disp_dma_ctl_valid |-> !ctl_open_q)
  else $error("second control command while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) dma_disp_rsp_valid |-> ctl_open_q)
  else $error("control response with no command open");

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
) u_dispatch_sva (.*);
