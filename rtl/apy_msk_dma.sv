// AXI4 manager of Apiary-Mask. Control reads and writes of the ring engine,
// and the core's program, seed, load and store commands, are turned into
// requests of the read and the write half, one control transfer at a time. A
// load becomes two read requests, share 0 and then share 1 (or its zero fill),
// and a two-share store two write requests. Landing credits of both target
// ports are kept here, and an abort stops its job's walks and waits for that
// job's own transfers to drain, whatever the other job is doing. A bus error
// cuts every command of its job taken after the failing one, in both halves.
module apy_msk_dma
  import apy_pkg::*;
  import apy_msk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // AXI4 manager
    output logic     [       3:0]       m_axi_awid,
    output logic     [      63:0]       m_axi_awaddr,
    output logic     [       7:0]       m_axi_awlen,
    output logic     [       2:0]       m_axi_awsize,
    output logic     [       1:0]       m_axi_awburst,
    output logic     [       3:0]       m_axi_awcache,
    output logic     [       2:0]       m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic     [     255:0]       m_axi_wdata,
    output logic     [      31:0]       m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic     [       3:0]       m_axi_bid,
    input  logic     [       1:0]       m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic     [       3:0]       m_axi_arid,
    output logic     [      63:0]       m_axi_araddr,
    output logic     [       7:0]       m_axi_arlen,
    output logic     [       2:0]       m_axi_arsize,
    output logic     [       1:0]       m_axi_arburst,
    output logic     [       3:0]       m_axi_arcache,
    output logic     [       2:0]       m_axi_arprot,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic     [       3:0]       m_axi_rid,
    input  logic     [     255:0]       m_axi_rdata,
    input  logic     [       1:0]       m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    // control port of the ring engine
    input  logic                        ctrl_dma_ctl_valid,
    output logic                        dma_ctrl_ctl_ready,
    input  ctl_cmd_t                    ctrl_dma_ctl,
    output logic                        dma_ctrl_rsp_valid,
    output ctl_rsp_t                    dma_ctrl_rsp,
    // share offset of each job
    input  logic     [       1:0][31:0] ctrl_dma_share_offset,
    // jobs of an aborting ring, ahead of the core's abort
    input  logic     [       1:0]       ctrl_dma_job_halt,
    // core command queues and abort
    input  logic                        core_dma_cmd_valid,
    output logic                        dma_core_cmd_ready,
    // no contexts here, and a seed's local beat and count are fixed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_cmd_t                    core_dma_cmd,
    input  logic                        core_dma_seed_valid,
    output logic                        dma_core_seed_ready,
    input  dma_cmd_t                    core_dma_seed,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        core_dma_abort_valid,
    input  logic                        core_dma_abort_job_id,
    output logic                        dma_core_abort_done,
    // bus error of a job's transfer, as its response arrives
    output logic     [       1:0]       dma_core_bus_error,
    // target ports of the core, one per share
    output flit_t    [SHARES-1:0]       dma_core_req_flit,
    output logic     [SHARES-1:0]       dma_core_req_valid,
    input  logic     [SHARES-1:0]       core_dma_land_credit,
    input  flit_t    [SHARES-1:0]       core_dma_rsp_flit,
    input  logic     [SHARES-1:0]       core_dma_rsp_valid,
    output logic     [SHARES-1:0]       dma_core_rsp_credit
);

  // Manager valids of the two halves
  logic rd_arvalid;
  logic wr_awvalid;
  logic wr_wvalid;

  localparam int unsigned LAND_W = $clog2(MSK_LAND_DEPTH + 1);
  localparam int unsigned JOBS = 2;

  // A command is known by its job_id and tag index: 0 for the program fetch
  // and 1 to 5 for the sequencer's DMA entries. The sequencer reuses an index
  // only after its notice, so no two commands of a job in the DMA share one.
  localparam int unsigned CMDS = apy_seq_pkg::ENTRY_DMA_LAST + 1;
  localparam int unsigned INDEX_W = apy_seq_pkg::TAG_INDEX_W;
  localparam int unsigned INDEXES = 1 << INDEX_W;

  // Landing credits
  logic [SHARES-1:0][LAND_W-1:0] land_used_q;
  logic [SHARES-1:0][LAND_W-1:0] land_free;
  logic [SHARES-1:0] land_room_write;
  // Only share 0's idle gates a load's second half
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHARES-1:0] land_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SHARES-1:0][LAND_W-1:0] rd_land_reserve;
  logic [SHARES-1:0][1:0] rd_land_release;
  logic [SHARES-1:0] wr_land_reserve;

  // Requests
  logic rd_req_valid;
  logic rd_req_ready;
  msk_read_req_t rd_req;
  logic wr_req_valid;
  logic wr_req_ready;
  msk_write_req_t wr_req;
  logic [JOBS-1:0] rd_job_busy;
  logic [JOBS-1:0] wr_job_busy;
  logic [JOBS-1:0] rd_job_error;
  logic [JOBS-1:0] wr_job_error;
  logic [JOBS-1:0] bus_error_q;
  // Generation bit of each job_id's latest command or seed read, and that of
  // the job whose error set the flag
  logic [JOBS-1:0] generation_q;
  logic [JOBS-1:0] failed_generation_q;
  // The flag by job_id and generation, so the head's test is one mux
  logic [JOBS-1:0][1:0] flagged_q;
  logic cmd_generation;
  logic seed_generation;
  logic cmd_flagged;
  logic prog_error;

  // Take order and cuts of each job's commands. Row i of after_q holds the
  // commands taken after command i.
  logic [JOBS-1:0][CMDS-1:0][CMDS-1:0] after_q;
  logic [JOBS-1:0][CMDS-1:0] cut_q;
  // Both read as zero for the indices of no command (the seed reads')
  logic [JOBS-1:0][INDEXES-1:0][INDEXES-1:0] after_read;
  logic [JOBS-1:0][INDEXES-1:0] cut_read;
  logic cmd_index_valid;
  logic [JOBS-1:0] error_now;
  logic [JOBS-1:0][CMDS-1:0] error_cuts;
  logic cmd_first_take;
  logic [INDEX_W-1:0] cmd_index;
  logic head_cut_q;
  logic head_cut;
  logic rd_error_valid;
  logic rd_error_job;
  logic [INDEX_W-1:0] rd_error_index;
  logic rd_error_all;
  logic rd_error_prog;
  logic wr_error_valid;
  logic wr_error_job;
  logic [INDEX_W-1:0] wr_error_index;
  logic w_head_valid;
  logic w_head_job;
  logic [INDEX_W-1:0] w_head_index;
  logic w_head_after_b;
  logic w_head_after_r;
  logic w_cut_now;

  // Control transfers, one at a time
  logic ctl_busy_q;
  logic [CTL_TAG_W-1:0] ctl_tag_q;
  logic rd_ctl_rsp_valid;
  ctl_rsp_t rd_ctl_rsp;
  logic wr_ctl_done_valid;
  logic wr_ctl_done_error;

  // Core commands. second_q marks a command whose share-0 half has gone.
  logic second_q;
  logic cmd_two_shares;
  logic cmd_stopped;
  logic cmd_dropped;
  logic seed_stopped;
  logic cmd_is_read;
  logic cmd_is_write;
  logic cmd_last_half;
  logic pick_ctl_read;
  logic pick_ctl_write;
  logic pick_cmd_read;
  logic pick_cmd_write;
  logic pick_seed;
  logic cmd_take;
  logic seed_take;
  // Beat addresses drop the byte offset, which alignment makes zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HOST_ADDR_W-1:0] share1_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Abort
  logic [JOBS-1:0] stop_q;
  logic [JOBS-1:0] job_halt;
  logic stop_any;
  logic stop_id;
  logic stop_done;
  logic abort_done_q;

  // Flits of both halves
  logic [SHARES-1:0] rd_flit_valid;
  flit_t [SHARES-1:0] rd_flit;
  logic [SHARES-1:0] wr_flit_valid;
  flit_t [SHARES-1:0] wr_flit;
  logic [SHARES-1:0] wr_flit_ready;
  logic [SHARES-1:0] out_valid_q;
  flit_t [SHARES-1:0] out_flit;
  flit_t [SHARES-1:0] out_flit_q;

  // Landing credits. The write half takes its one credit only while a whole
  // read burst and its notice would still fit, so both halves can take
  // credits in one cycle without the write half waiting for the read half's
  // reserve.
  for (genvar s = 0; s < SHARES; s++) begin : g_credit
    assign land_free[s] = LAND_W'(MSK_LAND_DEPTH) - land_used_q[s];
    assign land_room_write[s] = (land_free[s] > LAND_W'(MSK_BURST_BEATS + 1));
    assign land_idle[s] = (land_used_q[s] == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        land_used_q[s] <= '0;
      end else begin
        land_used_q[s] <= land_used_q[s] + rd_land_reserve[s] + LAND_W'(wr_land_reserve[s])
            - LAND_W'(core_dma_land_credit[s]) - LAND_W'(rd_land_release[s]);
      end
    end
  end

  // Abort of one job at a time, done once nothing of that job is in flight.
  // The other job's work is never waited for, because it may belong to the
  // same aborting ring and be halted until its own abort comes.
  assign stop_any = |stop_q;
  assign stop_id = stop_q[1];
  assign stop_done = stop_any && !rd_job_busy[stop_id] && !wr_job_busy[stop_id]
      && !(core_dma_cmd_valid && (core_dma_cmd.job_id == stop_id))
      && !(core_dma_seed_valid && (core_dma_seed.job_id == stop_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q       <= '0;
      abort_done_q <= 1'b0;
    end else begin
      abort_done_q <= stop_done;
      if (stop_done) stop_q <= '0;
      if (core_dma_abort_valid) stop_q[core_dma_abort_job_id] <= 1'b1;
    end
  end

  assign dma_core_abort_done = abort_done_q;

  // Bus errors of both halves, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_error_q <= '0;
    else bus_error_q <= rd_job_error | wr_job_error;
  end

  assign dma_core_bus_error = bus_error_q;

  always_comb begin
    after_read = '0;
    cut_read = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      cut_read[j][CMDS-1:0] = cut_q[j];
      for (int unsigned i = 0; i < CMDS; i++) after_read[j][i][CMDS-1:0] = after_q[j][i];
    end
  end

  // Error responses of each job in this cycle, as they are on the bus
  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      error_now[j] = (rd_error_valid && (rd_error_job == 1'(j)))
          || (wr_error_valid && (wr_error_job == 1'(j)));
      error_cuts[j] = '0;
      if (rd_error_valid && (rd_error_job == 1'(j))) begin
        error_cuts[j] = after_read[j][rd_error_index][CMDS-1:0];
        if (prog_error) error_cuts[j] = ~(CMDS'(1) << rd_error_index);
        if (rd_error_all) error_cuts[j] = '1;
      end
      if (wr_error_valid && (wr_error_job == 1'(j))) begin
        error_cuts[j] = error_cuts[j] | after_read[j][wr_error_index][CMDS-1:0];
      end
    end
  end

  // An error of the program fetch cuts every other command of the job, since
  // the instructions it brings follow all of them
  assign prog_error = rd_error_prog;

  // Take order. A command is taken with its first half, or as it is dropped.
  assign cmd_first_take = cmd_take && !second_q;
  assign cmd_index = core_dma_cmd.tag[INDEX_W-1:0];
  assign cmd_index_valid = (32'(cmd_index) < CMDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q <= '0;
    end else if (cmd_first_take && cmd_index_valid) begin
      for (int unsigned i = 0; i < CMDS; i++) begin
        after_q[core_dma_cmd.job_id][i][cmd_index] <= 1'b1;
      end
      after_q[core_dma_cmd.job_id][cmd_index] <= '0;
    end
  end

  // An error response cuts the commands taken after the failing one, and an
  // error of the seed read cuts them all. A command taken in the cycle of an
  // error of its job, or while its job is flagged, is cut as it is taken.
  // Otherwise a cut is only ever added, so a newer command's error and then an
  // older one's leave the cuts of the older.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      cut_q <= cut_q | error_cuts;
      if (cmd_first_take && cmd_index_valid) begin
        cut_q[core_dma_cmd.job_id][cmd_index] <= cmd_flagged || error_now[core_dma_cmd.job_id];
      end
    end
  end

  // A command whose share 0 has gone keeps its cut while it waits at the head,
  // and its share 1 starts its walk cut. The queue's word is read only while
  // it is valid.
  assign head_cut = second_q && (head_cut_q
      || (core_dma_cmd_valid && cut_read[core_dma_cmd.job_id][cmd_index]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_cut_q <= 1'b0;
    else head_cut_q <= head_cut && !(cmd_stopped || (cmd_take && cmd_last_half));
  end

  // The W head's command against this cycle's error responses of its job. The
  // relation comes from registers, so only the responses' valids are late.
  assign w_head_after_b = (wr_error_job == w_head_job)
      && after_read[w_head_job][wr_error_index][w_head_index];
  assign w_head_after_r = (rd_error_job == w_head_job)
      && (rd_error_all || prog_error || after_read[w_head_job][rd_error_index][w_head_index]);
  assign w_cut_now = w_head_valid && ((wr_error_valid && w_head_after_b)
      || (rd_error_valid && w_head_after_r));

  // A job with a bus error keeps its flag until a command or seed read of the
  // next job with its job_id is taken. The flag holds only for commands of the
  // failed job's generation, because the next job's program fetch can reach
  // the head before its own seed read is served. Two jobs of one job_id are
  // never in the DMA together, so the job_id's latest take names the
  // generation of the job whose error comes back.
  assign cmd_generation = core_dma_cmd.tag[INDEX_W];
  assign seed_generation = core_dma_seed.tag[INDEX_W];
  assign cmd_flagged = flagged_q[core_dma_cmd.job_id][cmd_generation];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else begin
      if (cmd_first_take) generation_q[core_dma_cmd.job_id] <= cmd_generation;
      if (seed_take || seed_stopped) generation_q[core_dma_seed.job_id] <= seed_generation;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_generation_q <= '0;
      flagged_q           <= '0;
    end else begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        if (error_now[j]) begin
          failed_generation_q[j] <= generation_q[j];
          flagged_q[j]           <= '0;
          flagged_q[j][generation_q[j]] <= 1'b1;
        end else if (((seed_take || seed_stopped) && (core_dma_seed.job_id == 1'(j))
            && (seed_generation != failed_generation_q[j]))
            || (cmd_first_take && (core_dma_cmd.job_id == 1'(j)) && !cmd_flagged)) begin
          flagged_q[j] <= '0;
        end
      end
    end
  end

  // New bursts and write strobes stop with the ring's abort
  assign job_halt = stop_q | ctrl_dma_job_halt;

  // Commands of a stopped job leave their queue unserved
  assign cmd_stopped = core_dma_cmd_valid && stop_q[core_dma_cmd.job_id];
  assign seed_stopped = core_dma_seed_valid && stop_q[core_dma_seed.job_id];
  assign cmd_two_shares = core_dma_cmd.local_addr[apy_seq_pkg::LOCAL_TWO_SHARES];

  // A command that reaches the head of the queue after its job's bus error is
  // dropped. It goes to the write half with no beats, which sends only its
  // notice, without the error, so the sequencer takes the job's status and
  // index from the failing command. Share 1 of a command whose share 0 has
  // gone still goes to its half, which ends it there if the command is cut.
  assign cmd_dropped = !second_q && cmd_flagged;
  assign cmd_is_read = (core_dma_cmd.op inside {DMA_PROG, DMA_HLOAD}) && !cmd_dropped;
  assign cmd_is_write = (core_dma_cmd.op == DMA_HSTORE) || cmd_dropped;
  assign cmd_last_half = second_q || (core_dma_cmd.op == DMA_PROG)
      || (cmd_is_write && !cmd_two_shares) || cmd_dropped;
  assign share1_addr = core_dma_cmd.host_addr + HOST_ADDR_W'(ctrl_dma_share_offset[core_dma_cmd.job_id]);

  // Read requests: control first, then the current command, then seeds
  assign pick_ctl_read = ctrl_dma_ctl_valid && !ctl_busy_q && !ctrl_dma_ctl.write;
  assign pick_ctl_write = ctrl_dma_ctl_valid && !ctl_busy_q && ctrl_dma_ctl.write;
  assign pick_cmd_read = !pick_ctl_read && core_dma_cmd_valid && !stop_any && cmd_is_read;
  assign pick_cmd_write = !pick_ctl_write && core_dma_cmd_valid && !stop_any && cmd_is_write;
  assign pick_seed = !pick_ctl_read && !(core_dma_cmd_valid && cmd_is_read) && core_dma_seed_valid
      && !stop_any;

  always_comb begin
    rd_req_valid = 1'b0;
    rd_req = '0;
    if (pick_ctl_read) begin
      rd_req_valid = 1'b1;
      rd_req.kind = READ_CTL;
      rd_req.ctl_tag = ctrl_dma_ctl.tag;
      rd_req.host_beat = ctrl_dma_ctl.host_addr[HOST_ADDR_W-1:5];
      rd_req.beats = BEAT_COUNT_W'(ctrl_dma_ctl.beats);
    end else if (pick_cmd_read) begin
      rd_req_valid = 1'b1;
      rd_req.kind = (core_dma_cmd.op == DMA_PROG) ? READ_PROG : READ_LOAD;
      rd_req.share = second_q;
      rd_req.job_id = core_dma_cmd.job_id;
      rd_req.tag = core_dma_cmd.tag;
      rd_req.host_beat = core_dma_cmd.host_addr[HOST_ADDR_W-1:5];
      rd_req.beats = core_dma_cmd.beats;
      rd_req.local_beat = core_dma_cmd.local_addr[LOCAL_BEAT_W-1:0];
      rd_req.notice = cmd_last_half;
      if (second_q) begin
        rd_req.host_beat = share1_addr[HOST_ADDR_W-1:5];
        if (!cmd_two_shares) rd_req.kind = READ_ZERO;
      end
    end else if (pick_seed) begin
      rd_req_valid = 1'b1;
      rd_req.kind = READ_SEED;
      rd_req.job_id = core_dma_seed.job_id;
      rd_req.tag = core_dma_seed.tag;
      rd_req.host_beat = core_dma_seed.host_addr[HOST_ADDR_W-1:5];
      rd_req.beats = core_dma_seed.beats;
      rd_req.local_beat = core_dma_seed.local_addr[LOCAL_BEAT_W-1:0];
      rd_req.notice = 1'b1;
    end
  end

  // Write requests: control first, then the current command
  always_comb begin
    wr_req_valid = 1'b0;
    wr_req = '0;
    if (pick_ctl_write) begin
      wr_req_valid = 1'b1;
      wr_req.ctl = 1'b1;
      wr_req.host_beat = ctrl_dma_ctl.host_addr[HOST_ADDR_W-1:5];
      wr_req.beats = BEAT_COUNT_W'(1);
    end else if (pick_cmd_write) begin
      wr_req_valid = 1'b1;
      wr_req.share = second_q;
      wr_req.job_id = core_dma_cmd.job_id;
      wr_req.tag = core_dma_cmd.tag;
      wr_req.host_beat = second_q ? share1_addr[HOST_ADDR_W-1:5] :
          core_dma_cmd.host_addr[HOST_ADDR_W-1:5];
      wr_req.beats = core_dma_cmd.beats;
      wr_req.local_beat = core_dma_cmd.local_addr[LOCAL_BEAT_W-1:0];
      wr_req.notice = cmd_last_half;
      if (cmd_dropped) begin
        wr_req.host_beat = '0;
        wr_req.beats = '0;
        wr_req.local_beat = '0;
      end
    end
  end

  assign dma_ctrl_ctl_ready = rst_n && !ctl_busy_q && (ctrl_dma_ctl.write ? wr_req_ready : rd_req_ready);

  // A command leaves its queue with its last half, or unserved once stopped
  assign cmd_take = (pick_cmd_read && rd_req_ready) || (pick_cmd_write && wr_req_ready);
  assign seed_take = pick_seed && rd_req_ready;
  assign dma_core_cmd_ready = cmd_stopped || (cmd_take && cmd_last_half);
  assign dma_core_seed_ready = seed_stopped || seed_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (cmd_stopped || (cmd_take && cmd_last_half)) begin
      second_q <= 1'b0;
    end else if (cmd_take) begin
      second_q <= 1'b1;
    end
  end

  // Control transfer in flight and its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_busy_q <= 1'b0;
      ctl_tag_q  <= '0;
    end else if (ctrl_dma_ctl_valid && dma_ctrl_ctl_ready) begin
      ctl_busy_q <= 1'b1;
      ctl_tag_q  <= ctrl_dma_ctl.tag;
    end else if ((rd_ctl_rsp_valid && rd_ctl_rsp.last) || wr_ctl_done_valid) begin
      ctl_busy_q <= 1'b0;
    end
  end

  always_comb begin
    dma_ctrl_rsp_valid = rd_ctl_rsp_valid || wr_ctl_done_valid;
    dma_ctrl_rsp = rd_ctl_rsp;
    if (wr_ctl_done_valid) begin
      dma_ctrl_rsp = '0;
      dma_ctrl_rsp.tag = ctl_tag_q;
      dma_ctrl_rsp.error = wr_ctl_done_error;
      dma_ctrl_rsp.last = 1'b1;
    end
  end

  apy_msk_dma_rd #(
      .LAND_W (LAND_W),
      .INDEX_W(INDEX_W)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rd_req_valid),
      .req_ready    (rd_req_ready),
      .req          (rd_req),
      .land_free    (land_free),
      .share0_idle  (land_idle[0]),
      .land_reserve (rd_land_reserve),
      .land_release (rd_land_release),
      .job_stop     (stop_q),
      .job_halt     (job_halt),
      .job_busy     (rd_job_busy),
      .job_error    (rd_job_error),
      .job_hold     (error_now),
      .cmd_cut      (cut_read),
      .req_cut      (head_cut),
      .error_valid  (rd_error_valid),
      .error_job    (rd_error_job),
      .error_index  (rd_error_index),
      .error_all    (rd_error_all),
      .error_prog   (rd_error_prog),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(rd_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .ctl_rsp_valid(rd_ctl_rsp_valid),
      .ctl_rsp      (rd_ctl_rsp),
      .flit_valid   (rd_flit_valid),
      .flit         (rd_flit)
  );

  apy_msk_dma_wr #(
      .INDEX_W(INDEX_W)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (wr_req_valid),
      .req_ready     (wr_req_ready),
      .req           (wr_req),
      .req_data      (ctrl_dma_ctl.data),
      .land_room     (land_room_write),
      .land_reserve  (wr_land_reserve),
      .job_stop      (stop_q),
      .job_halt      (job_halt),
      .job_busy      (wr_job_busy),
      .job_error     (wr_job_error),
      .job_hold      (error_now),
      .cmd_cut       (cut_read),
      .req_cut       (head_cut),
      .w_cut_now     (w_cut_now),
      .error_valid   (wr_error_valid),
      .error_job     (wr_error_job),
      .error_index   (wr_error_index),
      .w_head_valid  (w_head_valid),
      .w_head_job    (w_head_job),
      .w_head_index  (w_head_index),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (wr_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (wr_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .ctl_done_valid(wr_ctl_done_valid),
      .ctl_done_error(wr_ctl_done_error),
      .flit_valid    (wr_flit_valid),
      .flit          (wr_flit),
      .flit_ready    (wr_flit_ready),
      .rsp_valid     (core_dma_rsp_valid),
      .rsp_flit      (core_dma_rsp_flit),
      .rsp_credit    (dma_core_rsp_credit)
  );

  // Target port registers, the read half first because R never waits. Each
  // loads zero when no flit goes out, and a cut command's notice loses its
  // error here, as late as it can.
  assign wr_flit_ready = ~rd_flit_valid;

  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      out_flit[s] = '0;
      if (rd_flit_valid[s]) out_flit[s] = rd_flit[s];
      else if (wr_flit_valid[s]) out_flit[s] = wr_flit[s];
      if ((out_flit[s].hdr.ftype == FLIT_NOTICE)
          && cut_read[out_flit[s].hdr.job_id][out_flit[s].hdr.tag[INDEX_W-1:0]]) begin
        out_flit[s].data[0] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_flit_q  <= '0;
    end else begin
      out_valid_q <= rd_flit_valid | wr_flit_valid;
      out_flit_q  <= out_flit;
    end
  end

  assign dma_core_req_valid = out_valid_q;
  assign dma_core_req_flit = out_flit_q;

  // Manager valids are also gated by reset, as the register port's readies
  // are, so that none is offered while reset holds a flop that has not yet
  // seen a clock edge
  assign m_axi_arvalid = rst_n && rd_arvalid;
  assign m_axi_awvalid = rst_n && wr_awvalid;
  assign m_axi_wvalid = rst_n && wr_wvalid;

endmodule
