// Read half of the masked DMA. One request at a time is cut into bursts that
// stay inside a 4 KiB page, and each burst reserves its beats, and the notice
// that ends its request, in the target port it lands in before its AR issues.
// The target ports hold sixteen bursts of 16 beats, so sixteen bursts can be
// in flight. R data returns in AR order on ID 0, so every beat belongs to the
// head of the route FIFO and is registered once before it is routed. Share 1
// of a load, or its zero fill, starts only once share 0 has left the DMA and
// share 0's target port has popped every flit. Work in flight is counted per
// job, so an abort of one job waits only for that job's bursts and flits. A
// walk of a cut command starts no more bursts and, if it owes the notice,
// sends it bare once every burst in flight has landed.
module apy_msk_dma_rd
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned LAND_W  = 6,
    parameter int unsigned INDEX_W = 3
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // one request at a time
    input  logic                                          req_valid,
    output logic                                          req_ready,
    input  msk_read_req_t                                 req,
    // landing credits of each target port
    input  logic          [ SHARES-1:0][      LAND_W-1:0] land_free,
    input  logic                                          share0_idle,
    output logic          [ SHARES-1:0][      LAND_W-1:0] land_reserve,
    output logic          [ SHARES-1:0][             1:0] land_release,
    // jobs under abort, read work in flight and bus errors of each job
    input  logic          [        1:0]                   job_stop,
    input  logic          [        1:0]                   job_halt,
    output logic          [        1:0]                   job_busy,
    output logic          [        1:0]                   job_error,
    // bursts held in the cycle of a job's error response, and cut commands
    input  logic          [        1:0]                   job_hold,
    input  logic          [        1:0][(1<<INDEX_W)-1:0] cmd_cut,
    input  logic                                          req_cut,
    // command of an error response on R, in its own cycle
    output logic                                          error_valid,
    output logic                                          error_job,
    output logic          [INDEX_W-1:0]                   error_index,
    output logic                                          error_all,
    output logic                                          error_prog,
    // AXI4 read channels
    output logic          [        3:0]                   m_axi_arid,
    output logic          [       63:0]                   m_axi_araddr,
    output logic          [        7:0]                   m_axi_arlen,
    output logic          [        2:0]                   m_axi_arsize,
    output logic          [        1:0]                   m_axi_arburst,
    output logic          [        3:0]                   m_axi_arcache,
    output logic          [        2:0]                   m_axi_arprot,
    output logic                                          m_axi_arvalid,
    input  logic                                          m_axi_arready,
    // R responses carry ID 0 only and are taken in every cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [        3:0]                   m_axi_rid,
    input  logic          [        1:0]                   m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [      255:0]                   m_axi_rdata,
    input  logic                                          m_axi_rlast,
    input  logic                                          m_axi_rvalid,
    // control responses
    output logic                                          ctl_rsp_valid,
    output ctl_rsp_t                                      ctl_rsp,
    // flits of each target port, which never wait
    output logic          [ SHARES-1:0]                   flit_valid,
    output flit_t         [ SHARES-1:0]                   flit
);

  import apy_dma_pkg::BURST_LEN_W;
  import apy_dma_pkg::PAGE_BEATS;
  import apy_dma_pkg::PAGE_BEAT_W;
  import apy_dma_pkg::MAX_BURST_BEATS;

  localparam int unsigned ROUTE_COUNT_W = $clog2(MSK_BURSTS + 1);
  localparam int unsigned FLIT_COUNT_W = $clog2(FLIT_DEPTH + 1);
  localparam int unsigned JOBS = 2;
  localparam int unsigned JOB_FLIT_W = $clog2(SHARES * FLIT_DEPTH + 1);

  // One burst in flight
  typedef struct packed {
    msk_read_kind_e          kind;
    logic                    share;
    logic                    job_id;
    logic [3:0]              tag;
    logic [CTL_TAG_W-1:0]    ctl_tag;
    logic [LOCAL_BEAT_W-1:0] local_beat;
    logic                    notice;
    logic                    first;
  } route_t;

  // Command of a read burst, for the beats on the bus
  typedef struct packed {
    logic               cmd;
    logic               prog;
    logic               seed;
    logic               job_id;
    logic [INDEX_W-1:0] index;
  } bus_route_t;

  // One flit waiting for its target port, with the notice that may follow it.
  // A bare notice has type FLIT_NOTICE and no beat.
  typedef struct packed {
    flit_type_e              ftype;
    logic                    job_id;
    logic [3:0]              tag;
    logic [LOCAL_BEAT_W-1:0] local_beat;
    logic [BEAT_W-1:0]       data;
    logic                    notice;
    logic                    error;
  } pending_t;

  // Walker
  logic                                                current_valid_q;
  msk_read_req_t                                       current_q;
  msk_read_req_t                                       walk_next;
  logic          [ BEAT_COUNT_W-1:0]                   size_beats;
  logic          [  PAGE_BEAT_W-1:0]                   size_page_beat;
  logic                                                size_load_q;
  logic                                                share_gate;
  logic          [    PAGE_BEAT_W:0]                   page_left;
  logic          [ BEAT_COUNT_W-1:0]                   burst_beats_next;
  logic          [ BEAT_COUNT_W-1:0]                   burst_beats_q;
  logic          [  BURST_LEN_W-1:0]                   burst_len;
  logic                                                burst_last;
  logic          [       LAND_W-1:0]                   burst_credits;
  logic                                                burst_ctl;
  logic                                                burst_room;
  logic                                                burst_want;
  logic                                                burst_fire;
  logic                                                zero_fire;
  logic                                                walk_stop;
  logic                                                walk_cut;
  logic                                                walk_cut_q;
  logic                                                bare_fire;
  logic                                                ar_pop;
  logic                                                first_burst_q;
  logic          [    PAGE_BEAT_W:0]                   page_offset_sum;
  logic          [  HOST_BEAT_W-1:0]                   host_beat;
  logic                                                host_beat_settle_q;

  // Route FIFO
  route_t                                              route_push;
  logic                                                route_push_ready;
  logic                                                route_valid;
  logic                                                r_take;
  route_t                                              route_head;
  logic                                                route_pop;
  logic          [ROUTE_COUNT_W-1:0]                   route_count;

  // Commands of the bursts whose beats are still to come on the bus
  bus_route_t                                          bus_route_push;
  // Pushed with the route, which has the same depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                bus_route_ready;
  logic          [ROUTE_COUNT_W-1:0]                   bus_route_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                bus_route_valid;
  bus_route_t                                          bus_route_head;

  // R stage. The data register loads zero in every cycle without a beat, so
  // it never holds one share's beat as its next value after the other's.
  logic                                                r_valid_q;
  logic          [       BEAT_W-1:0]                   r_data_q;
  logic                                                r_last_q;
  logic                                                r_error_q;
  logic          [  BURST_LEN_W-1:0]                   r_beat_q;
  logic                                                r_error_sum_q;
  logic                                                r_error_sum;
  logic                                                r_discard;
  logic                                                r_notice;
  pending_t                                            r_pending;

  // Pending flits
  logic          [       SHARES-1:0]                   pending_push;
  pending_t      [       SHARES-1:0]                   pending_push_data;
  logic          [       SHARES-1:0]                   pending_push_ready;
  logic          [       SHARES-1:0]                   pending_bare;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       SHARES-1:0][FLIT_COUNT_W-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       SHARES-1:0]                   pending_valid;
  pending_t      [       SHARES-1:0]                   pending_head;
  logic          [       SHARES-1:0]                   pending_pop;
  logic          [       SHARES-1:0]                   notice_phase_q;
  logic          [       SHARES-1:0]                   flit_valid_q;
  flit_t         [       SHARES-1:0]                   flit_q;

  // Work in flight of each job
  logic          [         JOBS-1:0][ROUTE_COUNT_W-1:0] job_routes_q;
  logic          [         JOBS-1:0][   JOB_FLIT_W-1:0] job_flits_q;
  logic          [         JOBS-1:0]                   job_flit_out;
  logic          [         JOBS-1:0]                   job_walk;

  // Control responses
  logic                                                ctl_rsp_valid_q;
  ctl_rsp_t                                            ctl_rsp_q;

  // Share 1 of a load waits until share 0 is out of the DMA and its port
  assign share_gate = !(req.share && (req.kind inside {READ_LOAD, READ_ZERO}))
      || ((route_count == '0) && !r_valid_q && share0_idle);
  assign req_ready = !current_valid_q && share_gate;

  // Burst size: the request's rest, at most 16 beats, inside the page. It is
  // worked out for the walker's next state and registered with it, because
  // the landing credits, the zero fill and the write half's asks all wait for
  // the burst's fire. A new request's first size is worked out in the cycle
  // after its load, from the walker's register, to keep the request path from
  // the sequencer's queue out of the size logic. No burst fires in that cycle.
  assign size_beats = size_load_q ? current_q.beats : walk_next.beats;
  assign size_page_beat = size_load_q ? current_q.host_beat[PAGE_BEAT_W-1:0] :
      walk_next.host_beat[PAGE_BEAT_W-1:0];
  assign page_left = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, size_page_beat};

  always_comb begin
    burst_beats_next = size_beats;
    if (burst_beats_next > BEAT_COUNT_W'(MAX_BURST_BEATS))
      burst_beats_next = BEAT_COUNT_W'(MAX_BURST_BEATS);
    if (BEAT_COUNT_W'(page_left) < burst_beats_next) burst_beats_next = BEAT_COUNT_W'(page_left);
    if (current_q.kind == READ_ZERO) burst_beats_next = BEAT_COUNT_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) size_load_q <= 1'b0;
    else size_load_q <= req_valid && req_ready;
  end

  assign burst_len = BURST_LEN_W'(burst_beats_q);
  assign burst_last = (current_q.beats == burst_beats_q);
  assign burst_ctl = (current_q.kind == READ_CTL);
  assign burst_credits = LAND_W'(burst_len) + LAND_W'(burst_last && current_q.notice);
  assign burst_room = burst_ctl || (land_free[current_q.share] >= burst_credits);
  assign walk_stop = current_valid_q && job_stop[current_q.job_id] && !burst_ctl;

  // A cut walk issues nothing more. If it owes its command's notice it sends
  // it bare once every burst in flight has landed, so the notice still
  // follows the command's data. In the cycle of an error response the job's
  // bursts are held, because an AR loaded then would be offered after it. The
  // walk keeps its own cut until it ends, and share 1 of a cut command starts
  // cut.
  assign walk_cut = current_valid_q && (current_q.kind inside {READ_PROG, READ_LOAD, READ_ZERO})
      && (walk_cut_q || cmd_cut[current_q.job_id][current_q.tag[INDEX_W-1:0]]);
  assign bare_fire = walk_cut && !walk_stop && current_q.notice && (route_count == '0) && !r_valid_q
      && (land_free[current_q.share] != '0) && pending_push_ready[current_q.share];

  // A zero fill lands one beat a cycle straight into share 1's pending flits
  assign zero_fire = current_valid_q && !walk_stop && !walk_cut && (current_q.kind == READ_ZERO)
      && burst_room && !size_load_q;
  assign burst_want = current_valid_q && !walk_stop && !walk_cut && (current_q.kind != READ_ZERO)
      && burst_room && route_push_ready && !size_load_q && !host_beat_settle_q
      && (burst_ctl || (!job_halt[current_q.job_id] && !job_hold[current_q.job_id]));
  assign burst_fire = burst_want && ar_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_cut_q <= 1'b0;
    else walk_cut_q <= (req_valid && req_ready) ? req_cut : walk_cut;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      current_valid_q <= 1'b1;
    end else if (walk_stop || bare_fire || (walk_cut && !current_q.notice)
        || ((burst_fire || zero_fire) && burst_last)) begin
      current_valid_q <= 1'b0;
    end
  end

  // Next address. A burst never crosses a page, so only the beat in the page
  // is added to, and the page number steps by one when it wraps. The walker
  // keeps the beat in the page for the next burst's size, and the whole
  // address is kept by the page counter.
  assign page_offset_sum = {1'b0, current_q.host_beat[PAGE_BEAT_W-1:0]}
      + (PAGE_BEAT_W + 1)'(burst_beats_q);

  always_comb begin
    walk_next = current_q;
    walk_next.host_beat[PAGE_BEAT_W-1:0] = page_offset_sum[PAGE_BEAT_W-1:0];
    walk_next.beats = current_q.beats - burst_beats_q;
    walk_next.local_beat = current_q.local_beat + LOCAL_BEAT_W'(burst_beats_q);
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) current_q <= req;
    else if (burst_fire || zero_fire) current_q <= walk_next;
    if (size_load_q || burst_fire || zero_fire) burst_beats_q <= burst_beats_next;
  end

  // The first burst of a transfer restarts its error sum. Share 1 of a load
  // goes on with share 0's, so an error in either reaches the load's notice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_burst_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      first_burst_q <= 1'b1;
    end else if (burst_fire) begin
      first_burst_q <= 1'b0;
    end
  end

  // Landing credits
  always_comb begin
    land_reserve = '0;
    if (burst_fire || zero_fire) land_reserve[current_q.share] = burst_ctl ? '0 : burst_credits;
    if (bare_fire) land_reserve[current_q.share] = LAND_W'(1);
  end

  // The counter loads the request's address from the walker's register a
  // cycle after the request, and prepares its page step a cycle after each
  // change, so a burst waits two cycles after the request's load and one
  // after every burst
  apy_page_addr #(
      .WIDTH   (HOST_BEAT_W),
      .OFFSET_W(PAGE_BEAT_W)
  ) u_host_beat (
      .clk        (clk),
      .load       (size_load_q),
      .load_addr  (current_q.host_beat),
      .step       (burst_fire),
      .step_offset(page_offset_sum),
      .addr       (host_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_beat_settle_q <= 1'b0;
    else host_beat_settle_q <= size_load_q || burst_fire;
  end

  // Address channel
  apy_dma_axi_addr u_ar (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (burst_want),
      .head_slot     ('0),
      .head_host_beat(host_beat),
      .head_len      (burst_len),
      .head_pop      (ar_pop),
      .axi_id        (m_axi_arid),
      .axi_addr      (m_axi_araddr),
      .axi_len       (m_axi_arlen),
      .axi_size      (m_axi_arsize),
      .axi_burst     (m_axi_arburst),
      .axi_cache     (m_axi_arcache),
      .axi_prot      (m_axi_arprot),
      .axi_valid     (m_axi_arvalid),
      .axi_ready     (m_axi_arready)
  );

  // Route of every burst, in AR order
  always_comb begin
    route_push.kind       = current_q.kind;
    route_push.share      = current_q.share;
    route_push.job_id     = current_q.job_id;
    route_push.tag        = current_q.tag;
    route_push.ctl_tag    = current_q.ctl_tag;
    route_push.local_beat = current_q.local_beat;
    route_push.notice     = burst_last && current_q.notice;
    route_push.first      = first_burst_q && !current_q.share;
  end

  apy_fifo #(
      .WIDTH($bits(route_t)),
      .DEPTH(MSK_BURSTS)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire),
      .push_ready(route_push_ready),
      .push_data (route_push),
      .pop_valid (route_valid),
      .pop_ready (route_pop),
      .pop_data  (route_head),
      .count     (route_count)
  );

  // The same bursts' commands, popped as each burst's last beat is on the bus,
  // so the head names the command of the beat on the bus. The route's head is
  // a cycle behind, with the beat in the R register.
  assign bus_route_push = '{
          cmd: current_q.kind inside {READ_PROG, READ_LOAD},
          prog: current_q.kind == READ_PROG,
          seed: current_q.kind == READ_SEED,
          job_id: current_q.job_id,
          index: current_q.tag[INDEX_W-1:0]
      };

  apy_fifo #(
      .WIDTH($bits(bus_route_t)),
      .DEPTH(MSK_BURSTS)
  ) u_bus_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire),
      .push_ready(bus_route_ready),
      .push_data (bus_route_push),
      .pop_valid (bus_route_valid),
      .pop_ready (m_axi_rvalid && m_axi_rlast),
      .pop_data  (bus_route_head),
      .count     (bus_route_count)
  );

  // Error response of a program, seed or load burst on the bus. A seed's
  // error cuts all of its job's commands, and a program fetch's all others.
  assign error_valid = m_axi_rvalid && m_axi_rresp[1] && bus_route_valid
      && (bus_route_head.cmd || bus_route_head.seed) && !job_stop[bus_route_head.job_id];
  assign error_job = bus_route_head.job_id;
  assign error_index = bus_route_head.index;
  assign error_all = bus_route_head.seed;
  assign error_prog = bus_route_head.prog;

  // R stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_last_q  <= 1'b0;
      r_error_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid;
      r_data_q  <= m_axi_rvalid ? m_axi_rdata : '0;
      r_last_q  <= m_axi_rvalid && m_axi_rlast;
      r_error_q <= m_axi_rvalid && m_axi_rresp[1];
    end
  end

  // A beat with no route entry answers a read from before a reset, and is
  // dropped
  assign r_take = r_valid_q && route_valid;
  assign route_pop = r_take && r_last_q;
  assign r_discard = (route_head.kind != READ_CTL) && job_stop[route_head.job_id];
  assign r_notice = r_last_q && route_head.notice;

  // Beat in burst, and the transfer's error so far. Control beats report
  // their own errors and leave the sum alone.
  assign r_error_sum = ((route_head.first && (r_beat_q == '0)) ? 1'b0 : r_error_sum_q) || r_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q      <= '0;
      r_error_sum_q <= 1'b0;
    end else if (r_take) begin
      r_beat_q <= r_last_q ? '0 : r_beat_q + 1'b1;
      if (route_head.kind != READ_CTL) r_error_sum_q <= r_error_sum;
    end
  end

  always_comb begin
    r_pending.ftype = FLIT_SPAD_WR;
    if (route_head.kind == READ_PROG) r_pending.ftype = FLIT_PROG_WR;
    if (route_head.kind == READ_SEED) r_pending.ftype = FLIT_SEED_WR;
    r_pending.job_id     = route_head.job_id;
    r_pending.tag        = route_head.tag;
    r_pending.local_beat = route_head.local_beat + LOCAL_BEAT_W'(r_beat_q);
    r_pending.data       = r_data_q;
    r_pending.notice     = r_notice;
    r_pending.error      = r_error_sum;
  end

  // Pending flits, from R or from a zero fill
  always_comb begin
    pending_push = '0;
    pending_push_data = '0;
    land_release = '0;
    if (r_take && (route_head.kind != READ_CTL)) begin
      if (r_discard) begin
        land_release[route_head.share] = 2'(1) + 2'(r_notice);
      end else begin
        pending_push[route_head.share] = 1'b1;
        pending_push_data[route_head.share] = r_pending;
      end
    end
    if (bare_fire) begin
      pending_push[current_q.share] = 1'b1;
      pending_push_data[current_q.share] = pending_t'{
          ftype: FLIT_NOTICE,
          job_id: current_q.job_id,
          tag: current_q.tag,
          local_beat: '0,
          data: '0,
          notice: 1'b1,
          error: 1'b0
      };
    end
    if (zero_fire) begin
      pending_push[1] = 1'b1;
      pending_push_data[1] = pending_t'{
          ftype: FLIT_SPAD_WR,
          job_id: current_q.job_id,
          tag: current_q.tag,
          local_beat: current_q.local_beat,
          data: '0,
          notice: burst_last && current_q.notice,
          error: r_error_sum_q
      };
    end
  end

  for (genvar s = 0; s < SHARES; s++) begin : g_port
    apy_fifo #(
        .WIDTH($bits(pending_t)),
        .DEPTH(FLIT_DEPTH)
    ) u_pending (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pending_push[s]),
        .push_ready(pending_push_ready[s]),
        .push_data (pending_push_data[s]),
        .pop_valid (pending_valid[s]),
        .pop_ready (pending_pop[s]),
        .pop_data  (pending_head[s]),
        .count     (pending_count[s])
    );

    // A flit with a notice leaves in two cycles, the notice second, and a
    // bare notice in one
    assign pending_bare[s] = (pending_head[s].ftype == FLIT_NOTICE);
    assign pending_pop[s] = pending_valid[s]
        && (!pending_head[s].notice || notice_phase_q[s] || pending_bare[s]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        notice_phase_q[s] <= 1'b0;
        flit_valid_q[s]   <= 1'b0;
      end else begin
        notice_phase_q[s] <= pending_valid[s] && pending_head[s].notice && !pending_bare[s]
            && !notice_phase_q[s];
        flit_valid_q[s]   <= pending_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      flit_q[s] <= '0;
      if (pending_valid[s]) begin
        flit_q[s].hdr.src    <= dma_node();
        flit_q[s].hdr.dst    <= core_node(4'd0);
        flit_q[s].hdr.job_id <= pending_head[s].job_id;
        flit_q[s].hdr.tag    <= pending_head[s].tag;
        flit_q[s].hdr.last   <= 1'b1;
        if (notice_phase_q[s] || pending_bare[s]) begin
          flit_q[s].hdr.ftype <= FLIT_NOTICE;
          flit_q[s].data      <= BEAT_W'(pending_head[s].error);
        end else begin
          flit_q[s].hdr.ftype <= pending_head[s].ftype;
          flit_q[s].hdr.addr  <= 16'(pending_head[s].local_beat);
          flit_q[s].data      <= pending_head[s].data;
        end
      end
    end
  end

  assign flit_valid = flit_valid_q;
  assign flit = flit_q;

  // Control responses, one per beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rsp_valid_q <= 1'b0;
    end else begin
      ctl_rsp_valid_q <= r_take && (route_head.kind == READ_CTL);
    end
  end

  always_ff @(posedge clk) begin
    ctl_rsp_q <= '0;
    if (r_take && (route_head.kind == READ_CTL)) begin
      ctl_rsp_q.tag   <= route_head.ctl_tag;
      ctl_rsp_q.error <= r_error_q;
      ctl_rsp_q.last  <= r_last_q;
      ctl_rsp_q.data  <= r_data_q;
    end
  end

  assign ctl_rsp_valid = ctl_rsp_valid_q;
  assign ctl_rsp = ctl_rsp_q;

  // Work in flight of each job: the walk, its bursts until their last R beat,
  // and its flits until they leave the flit register. A beat in the R register
  // belongs to a burst still counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_routes_q <= '0;
      job_flits_q  <= '0;
    end else begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        job_routes_q[j] <= job_routes_q[j]
            + ROUTE_COUNT_W'(burst_fire && !burst_ctl && (current_q.job_id == 1'(j)))
            - ROUTE_COUNT_W'(route_pop && (route_head.kind != READ_CTL)
            && (route_head.job_id == 1'(j)));
        job_flits_q[j] <= job_flits_q[j]
            + JOB_FLIT_W'(pending_push[0] && (pending_push_data[0].job_id == 1'(j)))
            + JOB_FLIT_W'(pending_push[1] && (pending_push_data[1].job_id == 1'(j)))
            - JOB_FLIT_W'(pending_pop[0] && (pending_head[0].job_id == 1'(j)))
            - JOB_FLIT_W'(pending_pop[1] && (pending_head[1].job_id == 1'(j)));
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      job_walk[j] = current_valid_q && !burst_ctl && (current_q.job_id == 1'(j));
      job_flit_out[j] = (flit_valid_q[0] && (flit_q[0].hdr.job_id == 1'(j)))
          || (flit_valid_q[1] && (flit_q[1].hdr.job_id == 1'(j)));
      job_busy[j] = job_walk[j] || (job_routes_q[j] != '0) || (job_flits_q[j] != '0)
          || job_flit_out[j];
    end
  end

  // Bus errors of each job as their R beats arrive, ahead of the transfer's
  // notice. A stopped job's beats are dropped and report nothing.
  always_comb begin
    job_error = '0;
    if (r_take && (route_head.kind != READ_CTL) && !r_discard && r_error_q) begin
      job_error[route_head.job_id] = 1'b1;
    end
  end

endmodule
