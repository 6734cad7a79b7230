// Burst issue of the DMA. Each core has a splitter for its current queue and
// one for its seed queue, and the dispatcher's control port has a third kind.
// Requesters are served round-robin one burst at a time, a core's seed burst
// only while its current queue is empty. A burst takes a free tracking slot,
// and a read that lands in a core first reserves landing credits for all of
// its beats.
module apy_dma_issue
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // commands accepted from the core queues
    input  logic                             cmd_issue_load_valid,
    input  logic       [$clog2(2*CORES)-1:0] cmd_issue_load_requester,
    input  dma_cmd_t                         cmd_issue_load_cmd,
    input  logic       [        ENTRY_W-1:0] cmd_issue_load_entry,
    output logic       [        2*CORES-1:0] issue_cmd_idle,
    output logic                             issue_cmd_burst_valid,
    output logic       [        ENTRY_W-1:0] issue_cmd_burst_entry,
    output logic                             issue_cmd_burst_last,
    output logic       [    CMD_ENTRIES-1:0] issue_cmd_entry_busy,
    input  logic       [          CORES-1:0] core_dma_cmd_valid,
    input  logic                             cmd_issue_entry_free,
    input  logic       [          CORES-1:0] cmd_issue_notice_wait,
    input  logic       [    CMD_ENTRIES-1:0] cmd_issue_entry_stop,
    input  logic       [          CORES-1:0] core_dma_abort_valid,
    input  logic       [          CORES-1:0] core_dma_abort_job_id,
    // dispatcher control port
    input  logic                             disp_dma_ctl_valid,
    output logic                             dma_disp_ctl_ready,
    input  ctl_cmd_t                         disp_dma_ctl,
    input  logic                             rd_issue_ctl_room,
    // tracking slots
    output slot_info_t [    BURST_SLOTS-1:0] issue_slot_info,
    output logic       [    BURST_SLOTS-1:0] issue_slot_live,
    output logic       [    BURST_SLOTS-1:0] issue_slot_aborted,
    output logic       [    BURST_SLOTS-1:0] issue_slot_aborting,
    output logic                             issue_alloc_valid,
    output logic       [         SLOT_W-1:0] issue_alloc_slot,
    output slot_info_t                       issue_alloc_info,
    output logic       [         BEAT_W-1:0] issue_alloc_data,
    input  logic       [    BURST_SLOTS-1:0] rd_issue_free,
    input  logic       [    BURST_SLOTS-1:0] wr_issue_free,
    // landing credits
    input  logic       [          CORES-1:0] core_dma_land_credit,
    input  logic       [          CORES-1:0] rd_issue_refund,
    input  logic       [          CORES-1:0] out_issue_land_take,
    output logic       [          CORES-1:0] issue_land_avail
);

  localparam int unsigned CORE_REQUESTERS = 2 * CORES;
  localparam int unsigned REQUESTERS = CORE_REQUESTERS + 1;
  localparam int unsigned CTL = CORE_REQUESTERS;
  localparam int unsigned CORE_REQ_W = $clog2(CORE_REQUESTERS);
  localparam int unsigned ARB_W = $clog2(CORES + 1);
  localparam int unsigned CORE_W = 4;
  localparam int unsigned LAND_SUM_W = LAND_W + 2;

  // Splitters, the last one serves the control port
  logic       [     REQUESTERS-1:0]                   split_load;
  logic       [     REQUESTERS-1:0][ HOST_BEAT_W-1:0] split_load_host_beat;
  logic       [     REQUESTERS-1:0][BEAT_COUNT_W-1:0] split_load_beats;
  logic       [     REQUESTERS-1:0][     LOCAL_W-1:0] split_load_local;
  logic       [     REQUESTERS-1:0]                   split_load_key;
  logic       [     REQUESTERS-1:0]                   split_issue;
  logic       [     REQUESTERS-1:0]                   split_drop;
  logic       [     REQUESTERS-1:0]                   split_busy;
  logic       [     REQUESTERS-1:0]                   split_ready;
  logic       [     REQUESTERS-1:0][ HOST_BEAT_W-1:0] split_host_beat;
  logic       [     REQUESTERS-1:0][     LOCAL_W-1:0] split_local;
  logic       [     REQUESTERS-1:0][ BURST_LEN_W-1:0] split_len;
  logic       [     REQUESTERS-1:0]                   split_last;

  // Registered command load
  logic                                               load_valid_q;
  logic       [     CORE_REQ_W-1:0]                   load_requester_q;
  // the tag stays in the command table
  /* verilator lint_off UNUSEDSIGNAL */
  dma_cmd_t                                           load_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        ENTRY_W-1:0]                   load_entry_q;
  logic       [CORE_REQUESTERS-1:0]                   load_pending;

  // Command attributes per core requester
  dma_op_e    [CORE_REQUESTERS-1:0]                   op_q;
  logic       [CORE_REQUESTERS-1:0]                   job_id_q;
  logic       [CORE_REQUESTERS-1:0][     ENTRY_W-1:0] entry_q;
  logic       [CORE_REQUESTERS-1:0][             7:0] ctx_q;
  logic                                               ctl_write_q;
  logic       [      CTL_TAG_W-1:0]                   ctl_tag_q;
  logic       [         BEAT_W-1:0]                   ctl_data_q;
  logic                                               ctl_accept;
  logic                                               running_q;

  // Arbitration
  logic       [CORE_REQUESTERS-1:0]                   can_issue;
  logic       [          CORES-1:0]                   current_empty;
  logic       [            CORES:0]                   issue_request;
  logic       [            CORES:0]                   issue_grant;
  // the grant picks the offer itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          ARB_W-1:0]                   issue_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [          CORES-1:0]                   pick_seed;
  logic       [          CORES-1:0]                   core_go;
  logic                                               issue_fire;
  logic                                               issue_blocked;
  logic                                               issue_ctl;
  slot_info_t                                         issue_info;
  logic                                               issue_last;

  // Burst each core offers, current or seed, chosen before arbitration. The
  // control port's burst is offer CORES.
  slot_info_t [            CORES:0]                   offer_info;
  logic       [            CORES:0]                   offer_last;
  logic       [          CORES-1:0]                   offer_lands;
  logic       [          CORES-1:0]                   store_issue;

  // Slots and credits
  slot_info_t [    BURST_SLOTS-1:0]                   slot_info_q;
  logic       [    BURST_SLOTS-1:0]                   slot_live_q;
  logic       [    BURST_SLOTS-1:0]                   slot_aborted_q;
  logic       [    BURST_SLOTS-1:0]                   slot_abort_hit;
  logic       [    BURST_SLOTS-1:0]                   slot_free;
  logic                                               slot_free_any;
  logic       [         SLOT_W-1:0]                   slot_free_index;
  logic       [          CORES-1:0][      LAND_W-1:0] land_q;
  logic       [          CORES-1:0]                   prog_busy_q;
  logic       [          CORES-1:0]                   prog_free_q;
  logic       [          CORES-1:0]                   land_spare;
  logic       [          CORES-1:0]                   store_next;
  logic       [          CORES-1:0]                   store_spare_q;
  logic       [          CORES-1:0]                   take_q;
  logic       [          CORES-1:0]                   land_avail_q;
  logic       [          CORES-1:0]                   refund_q;
  logic       [    BURST_SLOTS-1:0][       CORES-1:0] slot_store_core_q;

  // Command loads. An accepted command is registered before it loads its
  // splitter, to keep the acceptance arbiter off the splitter's wide load. The
  // requester counts as busy meanwhile, and an abort in that cycle cancels the
  // load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_valid_q <= 1'b0;
    else load_valid_q <= cmd_issue_load_valid;
  end

  // Taken in every cycle and used only under load_valid_q, so the acceptance
  // reaches these flops as data and not through an enable tree
  always_ff @(posedge clk) begin
    load_requester_q <= cmd_issue_load_requester;
    load_cmd_q       <= cmd_issue_load_cmd;
    load_entry_q     <= cmd_issue_load_entry;
  end

  for (genvar r = 0; r < CORE_REQUESTERS; r++) begin : g_core_load
    assign load_pending[r] = load_valid_q && (load_requester_q == CORE_REQ_W'(r));
    assign split_load[r] = load_pending[r] && !(core_dma_abort_valid[r%CORES] &&
        (load_cmd_q.job_id == core_dma_abort_job_id[r%CORES]));
    assign split_load_host_beat[r] = load_cmd_q.host_addr[HOST_ADDR_W-1:BEAT_BYTES_W];
    assign split_load_beats[r] = load_cmd_q.beats;
    assign split_load_local[r] = load_cmd_q.local_addr;
    assign split_load_key[r] = op_is_key(load_cmd_q.op);

    // Abort drops the splitter's remaining bursts, and so does a stop behind a
    // bus error
    assign split_drop[r] = split_busy[r] && ((core_dma_abort_valid[r%CORES] &&
        (job_id_q[r] == core_dma_abort_job_id[r%CORES])) || cmd_issue_entry_stop[entry_q[r]]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_q[r]     <= DMA_HLOAD;
        job_id_q[r] <= 1'b0;
        entry_q[r]  <= '0;
        ctx_q[r]    <= '0;
      end else if (split_load[r]) begin
        op_q[r]     <= load_cmd_q.op;
        job_id_q[r] <= load_cmd_q.job_id;
        entry_q[r]  <= load_entry_q;
        ctx_q[r]    <= load_cmd_q.ctx;
      end
    end
  end

  assign issue_cmd_idle = ~split_busy[CORE_REQUESTERS-1:0] & ~load_pending;

  // Control port, one command in the splitter at a time and none during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign dma_disp_ctl_ready = running_q && !split_busy[CTL] && rd_issue_ctl_room;
  assign ctl_accept = disp_dma_ctl_valid && dma_disp_ctl_ready;
  assign split_load[CTL] = ctl_accept;
  assign split_load_host_beat[CTL] = disp_dma_ctl.host_addr[HOST_ADDR_W-1:BEAT_BYTES_W];
  assign split_load_beats[CTL] = disp_dma_ctl.write ? BEAT_COUNT_W'(1) :
      BEAT_COUNT_W'(disp_dma_ctl.beats);
  assign split_load_local[CTL] = '0;
  assign split_load_key[CTL] = 1'b0;
  assign split_drop[CTL] = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_write_q <= 1'b0;
      ctl_tag_q   <= '0;
    end else if (ctl_accept) begin
      ctl_write_q <= disp_dma_ctl.write;
      ctl_tag_q   <= disp_dma_ctl.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_accept) ctl_data_q <= disp_dma_ctl.data;
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_split
    apy_dma_split u_split (
        .clk            (clk),
        .rst_n          (rst_n),
        .load_valid     (split_load[r]),
        .load_host_beat (split_load_host_beat[r]),
        .load_beats     (split_load_beats[r]),
        .load_local_addr(split_load_local[r]),
        .load_key       (split_load_key[r]),
        .issue          (split_issue[r]),
        .drop           (split_drop[r]),
        .busy           (split_busy[r]),
        .ready          (split_ready[r]),
        .host_beat      (split_host_beat[r]),
        .local_addr     (split_local[r]),
        .burst_len      (split_len[r]),
        .last_burst     (split_last[r])
    );
  end

  // The output can take one landing credit in the same cycle as a reservation,
  // for a notice or a scratchpad read. While a core may have either kind
  // waiting, its reservations leave one credit spare. The flags are registered
  // and cover the slot allocated in the cycle before.
  always_comb begin
    store_next = store_issue;
    for (int s = 0; s < BURST_SLOTS; s++) begin
      if (slot_live_q[s]) store_next = store_next | slot_store_core_q[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_spare_q <= '0;
    else store_spare_q <= store_next;
  end

  assign land_spare = cmd_issue_notice_wait | store_spare_q;

  // Resources each core requester needs for its next burst. The landing test
  // is made against the count with and without the pending take, and take_q
  // only picks the answer, to keep the subtraction off the arbiter's inputs.
  for (genvar r = 0; r < CORE_REQUESTERS; r++) begin : g_can
    localparam int unsigned CORE = r % CORES;
    logic [LAND_W-1:0] len;
    logic [LAND_W-1:0] land_less_take;
    logic [       3:0] land_enough;
    logic              lands;
    logic              land_ok;
    logic              prog_ok;

    assign len = LAND_W'(split_len[r]);
    assign land_less_take = land_q[CORE] - 1'b1;

    // Indexed by {spare, take}
    assign land_enough[0] = land_q[CORE] >= len;
    assign land_enough[1] = land_less_take >= len;
    assign land_enough[2] = land_q[CORE] > len;
    assign land_enough[3] = land_less_take > len;

    assign lands = op_lands(op_q[r]);
    assign land_ok = !lands || land_enough[{land_spare[CORE], take_q[CORE]}];
    assign prog_ok = (op_q[r] != DMA_PROG) || !prog_busy_q[CORE] || prog_free_q[CORE];
    assign can_issue[r] = split_ready[r] && land_ok && prog_ok;
  end

  // A current command that waits for a table entry does not hold back the
  // seed burst, because the seed command may be what holds the last entry.
  for (genvar c = 0; c < CORES; c++) begin : g_core_request
    assign current_empty[c] = !split_busy[c] && !load_pending[c] &&
        !(core_dma_cmd_valid[c] && cmd_issue_entry_free);
    assign pick_seed[c] = !can_issue[c];
    assign issue_request[c] = slot_free_any &&
        (can_issue[c] || (current_empty[c] && can_issue[CORES+c]));
  end

  assign issue_request[CORES] = slot_free_any && split_ready[CTL];

  // Each core's offer is chosen beside the arbiter, which then only picks a core
  for (genvar c = 0; c < CORES; c++) begin : g_offer
    localparam int unsigned SEED = CORES + c;
    localparam int unsigned CURRENT = c;

    always_comb begin
      offer_info[c]      = '0;
      offer_info[c].core = CORE_W'(c);
      if (pick_seed[c]) begin
        offer_info[c].write      = op_is_write(op_q[SEED]);
        offer_info[c].op         = op_q[SEED];
        offer_info[c].job_id     = job_id_q[SEED];
        offer_info[c].entry      = entry_q[SEED];
        offer_info[c].ctx        = ctx_q[SEED];
        offer_info[c].host_beat  = split_host_beat[SEED];
        offer_info[c].len        = split_len[SEED];
        offer_info[c].local_addr = split_local[SEED];
        offer_last[c]            = split_last[SEED];
      end else begin
        offer_info[c].write      = op_is_write(op_q[CURRENT]);
        offer_info[c].op         = op_q[CURRENT];
        offer_info[c].job_id     = job_id_q[CURRENT];
        offer_info[c].entry      = entry_q[CURRENT];
        offer_info[c].ctx        = ctx_q[CURRENT];
        offer_info[c].host_beat  = split_host_beat[CURRENT];
        offer_info[c].len        = split_len[CURRENT];
        offer_info[c].local_addr = split_local[CURRENT];
        offer_last[c]            = split_last[CURRENT];
      end
    end

    assign offer_lands[c] = op_lands(offer_info[c].op);
  end

  always_comb begin
    offer_info[CORES]            = '0;
    offer_info[CORES].host_beat  = split_host_beat[CTL];
    offer_info[CORES].len        = split_len[CTL];
    offer_info[CORES].local_addr = split_local[CTL];
    offer_info[CORES].write      = ctl_write_q;
    offer_info[CORES].ctl        = 1'b1;
    offer_info[CORES].ctl_last   = split_last[CTL];
    offer_info[CORES].ctl_tag    = ctl_tag_q;
    offer_info[CORES].op         = ctl_write_q ? DMA_HSTORE : DMA_HLOAD;
    offer_last[CORES]            = split_last[CTL];
  end

  // No burst issues for a core in the cycle of its abort. The abort is applied
  // after the choice, to keep it off the arbiter, and that cycle issues nothing.
  apy_rr_arb #(
      .N(CORES + 1)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (!issue_blocked),
      .grant      (issue_grant),
      .grant_index(issue_index)
  );

  // The grant has at most one bit set, so a core issues when it holds the
  // grant and has no abort, and the control port whenever it holds the grant.
  assign core_go = issue_grant[CORES-1:0] & ~core_dma_abort_valid;
  assign issue_blocked = (issue_grant[CORES-1:0] & core_dma_abort_valid) != '0;
  assign issue_fire = (core_go != '0) || issue_grant[CORES];
  assign issue_ctl = issue_grant[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_issue
    assign split_issue[c] = core_go[c] && !pick_seed[c];
    assign split_issue[CORES+c] = core_go[c] && pick_seed[c];
    assign store_issue[c] = core_go[c] && (offer_info[c].op == DMA_HSTORE);
  end

  assign split_issue[CTL] = issue_ctl;

  // Slot record of the granted burst, an OR of the offers under the one-hot
  // grant. It is only used with issue_fire, so the abort does not gate it.
  always_comb begin
    issue_info = '0;
    issue_last = 1'b0;
    for (int k = 0; k <= CORES; k++) begin
      issue_info = issue_info | (offer_info[k] & {$bits(slot_info_t){issue_grant[k]}});
      issue_last = issue_last | (offer_last[k] && issue_grant[k]);
    end
  end

  assign issue_cmd_burst_valid = issue_fire && !issue_ctl;
  assign issue_cmd_burst_entry = issue_info.entry;
  assign issue_cmd_burst_last = issue_last;

  // Lowest free slot
  always_comb begin
    slot_free_any   = 1'b0;
    slot_free_index = '0;
    for (int s = BURST_SLOTS - 1; s >= 0; s--) begin
      if (!slot_live_q[s]) begin
        slot_free_any   = 1'b1;
        slot_free_index = SLOT_W'(s);
      end
    end
  end

  assign slot_free = rd_issue_free | wr_issue_free;

  for (genvar s = 0; s < BURST_SLOTS; s++) begin : g_slot
    logic alloc;
    logic record;
    logic abort_hit;

    assign alloc = issue_fire && (slot_free_index == SLOT_W'(s));

    // The lowest free slot takes the offered record in every cycle, whether
    // or not a burst issues, so the grant reaches its flops as data and not
    // through the enable tree of some 100 bits. A free slot's record is read
    // by nobody until the slot is live.
    assign record = slot_free_any && (slot_free_index == SLOT_W'(s));
    always_comb begin
      abort_hit = 1'b0;
      for (int c = 0; c < CORES; c++) begin
        if (core_dma_abort_valid[c] && (slot_info_q[s].core == CORE_W'(c)) &&
            (slot_info_q[s].job_id == core_dma_abort_job_id[c])) begin
          abort_hit = 1'b1;
        end
      end
    end

    // Scratchpad reads of a store burst take landing credits of its core
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_store_core_q[s] <= '0;
        slot_info_q[s]       <= '0;
      end else if (record) begin
        slot_store_core_q[s] <= store_issue;
        slot_info_q[s]       <= issue_info;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_live_q[s]    <= 1'b0;
        slot_aborted_q[s] <= 1'b0;
      end else if (alloc) begin
        slot_live_q[s]    <= 1'b1;
        slot_aborted_q[s] <= 1'b0;
      end else begin
        if (slot_free[s]) slot_live_q[s] <= 1'b0;
        if (slot_abort_hit[s]) slot_aborted_q[s] <= 1'b1;
      end
    end

    assign slot_abort_hit[s] = slot_live_q[s] && !slot_info_q[s].ctl &&
        (abort_hit || cmd_issue_entry_stop[slot_info_q[s].entry]);
  end

  assign issue_slot_info    = slot_info_q;
  assign issue_slot_live    = slot_live_q;
  assign issue_slot_aborted = slot_aborted_q;
  // The AR and AW queues drop a burst already in the cycle of its abort
  assign issue_slot_aborting = slot_aborted_q | slot_abort_hit;
  assign issue_alloc_valid  = issue_fire;
  assign issue_alloc_slot   = slot_free_index;
  assign issue_alloc_info   = issue_info;
  assign issue_alloc_data   = ctl_data_q;

  // Commands that still own a slot
  always_comb begin
    issue_cmd_entry_busy = '0;
    for (int s = 0; s < BURST_SLOTS; s++) begin
      if (slot_live_q[s] && !slot_info_q[s].ctl) begin
        issue_cmd_entry_busy[slot_info_q[s].entry] = 1'b1;
      end
    end
  end

  // Landing credits and program order per core. A credit taken by the output
  // is subtracted one cycle late, to keep the output's arbitration off this
  // adder, so every check looks at the count less that pending take. The count
  // less the offered length is formed before the grant, which then picks it.
  for (genvar c = 0; c < CORES; c++) begin : g_core
    logic reserve;
    logic prog_issue;
    logic prog_free;
    logic land_avail_next;
    logic [LAND_W-1:0] kept_count;
    logic [LAND_W-1:0] reserved_count;
    // The carry bits only matter if the count leaves its range, which the
    // bound checker watches on land_q.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LAND_SUM_W-1:0] land_kept;
    logic [LAND_SUM_W-1:0] land_reserved;
    logic [LAND_SUM_W-1:0] land_next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign reserve = core_go[c] && offer_lands[c];
    assign land_kept = LAND_SUM_W'(land_q[c]) + LAND_SUM_W'(core_dma_land_credit[c]) +
        LAND_SUM_W'(refund_q[c]) - LAND_SUM_W'(take_q[c]);
    assign land_reserved = land_kept - LAND_SUM_W'(offer_info[c].len);
    assign land_next = reserve ? land_reserved : land_kept;

    // Program beats must reach the sequencer in order, so one program burst
    // per core is in flight at a time. The free of its slot is registered and
    // lets the next burst go in the cycle after, as a clear flag would, which
    // keeps the output's grant off this flag.
    assign prog_issue = reserve && (offer_info[c].op == DMA_PROG);
    always_comb begin
      prog_free = 1'b0;
      for (int s = 0; s < BURST_SLOTS; s++) begin
        if (slot_free[s] && !slot_info_q[s].ctl && (slot_info_q[s].op == DMA_PROG) &&
            (slot_info_q[s].core == CORE_W'(c))) begin
          prog_free = 1'b1;
        end
      end
    end

    // Whether the next count less the next pending take is above zero, registered for the
    // output's sources, whose arbitration it would otherwise lengthen. The tests are made
    // on both counts, and the grant and the output's take only pick one.
    assign kept_count = LAND_W'(land_kept);
    assign reserved_count = LAND_W'(land_reserved);
    assign land_avail_next = out_issue_land_take[c] ?
        (reserve ? (reserved_count != LAND_W'(1)) : (kept_count != LAND_W'(1))) :
        (reserve ? (reserved_count != '0) : (kept_count != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        land_q[c]       <= LAND_W'(LANDING_CREDITS);
        take_q[c]       <= 1'b0;
        land_avail_q[c] <= 1'b1;
        refund_q[c]     <= 1'b0;
        prog_busy_q[c]  <= 1'b0;
        prog_free_q[c]  <= 1'b0;
      end else begin
        land_q[c]       <= LAND_W'(land_next);
        take_q[c]       <= out_issue_land_take[c];
        land_avail_q[c] <= land_avail_next;
        refund_q[c]     <= rd_issue_refund[c];
        prog_free_q[c]  <= prog_free;
        if (prog_issue) prog_busy_q[c] <= 1'b1;
        else if (prog_free_q[c]) prog_busy_q[c] <= 1'b0;
      end
    end

    assign issue_land_avail[c] = land_avail_q[c];
  end

endmodule
