// Share order and clearing of the masked DMA's shared path: the R register, the answer FIFO, the
// W register and the control data registers. One copy, with tags kept beside the data.
module apy_msk_dma_share_fv #(
    // Properties checked: the R register (0), the answer FIFO and W register's clearing (1), the
    // order of the asks (2) and of the W register (3)
    parameter int unsigned PART = 0
) (
    input logic                            clk,
    input logic                            rst_n,
    // AXI4 manager, data words reduced to their low bit
    input logic                            m_axi_awready,
    input logic                            m_axi_wready,
    input logic               [ 3:0]       m_axi_bid,
    input logic               [ 1:0]       m_axi_bresp,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_arready,
    input logic               [ 3:0]       m_axi_rid,
    input logic                            m_axi_rdata_bit,
    input logic               [ 1:0]       m_axi_rresp,
    input logic                            m_axi_rlast,
    input logic                            m_axi_rvalid,
    // control port and commands
    input logic                            ctrl_dma_ctl_valid,
    input apy_pkg::ctl_cmd_t               ctrl_dma_ctl,
    input logic               [ 1:0][31:0] ctrl_dma_share_offset,
    input logic               [ 1:0]       ctrl_dma_job_halt,
    input logic                            core_dma_cmd_valid,
    input apy_pkg::dma_cmd_t               core_dma_cmd,
    input logic                            core_dma_seed_valid,
    input apy_pkg::dma_cmd_t               core_dma_seed,
    input logic                            core_dma_abort_valid,
    input logic                            core_dma_abort_job_id,
    // target ports
    input logic               [ 1:0]       core_dma_land_credit,
    input apy_pkg::flit_hdr_t [ 1:0]       core_dma_rsp_hdr,
    input logic               [ 1:0]       core_dma_rsp_data_bit,
    input logic               [ 1:0]       core_dma_rsp_valid,
    // beat whose two shares are watched on W, held
    input logic               [10:0]       watch_beat
);

  import apy_pkg::*;
  import apy_msk_pkg::*;

  localparam int unsigned HALF_DEPTH = apy_dma_pkg::MAX_BURST_BEATS;
  localparam int unsigned HALF_PTR_W = $clog2(HALF_DEPTH);
  localparam int unsigned HALF_COUNT_W = $clog2(HALF_DEPTH + 1);
  localparam int unsigned OUT_W = 10;

  // DMA outputs
  logic     [  3:0] m_axi_awid;
  logic     [ 63:0] m_axi_awaddr;
  logic     [  7:0] m_axi_awlen;
  logic     [  2:0] m_axi_awsize;
  logic     [  1:0] m_axi_awburst;
  logic     [  3:0] m_axi_awcache;
  logic     [  2:0] m_axi_awprot;
  logic             m_axi_awvalid;
  logic     [255:0] m_axi_wdata;
  logic     [ 31:0] m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_wvalid;
  logic     [  3:0] m_axi_arid;
  logic     [ 63:0] m_axi_araddr;
  logic     [  7:0] m_axi_arlen;
  logic     [  2:0] m_axi_arsize;
  logic     [  1:0] m_axi_arburst;
  logic     [  3:0] m_axi_arcache;
  logic     [  2:0] m_axi_arprot;
  logic             m_axi_arvalid;
  logic             dma_ctrl_ctl_ready;
  logic             dma_ctrl_rsp_valid;
  ctl_rsp_t         dma_ctrl_rsp;
  logic             dma_core_cmd_ready;
  logic             dma_core_seed_ready;
  logic             dma_core_abort_done;
  flit_t    [  1:0] dma_core_req_flit;
  logic     [  1:0] dma_core_req_valid;
  flit_t    [  1:0] core_dma_rsp_flit;
  logic     [  1:0] dma_core_rsp_credit;
  ctl_cmd_t         ctl_cmd;

  // Every data word carries one free bit. The DMA moves and clears words whole and never looks
  // at their bits, so a proof of the low bit holds for every bit.
  always_comb begin
    ctl_cmd = ctrl_dma_ctl;
    ctl_cmd.data = 256'(ctrl_dma_ctl.data[0]);
    for (int unsigned s = 0; s < SHARES; s++) begin
      core_dma_rsp_flit[s] = '{hdr: core_dma_rsp_hdr[s], data: 256'(core_dma_rsp_data_bit[s])};
    end
  end

  apy_msk_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (256'(m_axi_rdata_bit)),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .ctrl_dma_ctl_valid   (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready   (dma_ctrl_ctl_ready),
      .ctrl_dma_ctl         (ctl_cmd),
      .dma_ctrl_rsp_valid   (dma_ctrl_rsp_valid),
      .dma_ctrl_rsp         (dma_ctrl_rsp),
      .ctrl_dma_share_offset(ctrl_dma_share_offset),
      .ctrl_dma_job_halt    (ctrl_dma_job_halt),
      .core_dma_cmd_valid   (core_dma_cmd_valid),
      .dma_core_cmd_ready   (dma_core_cmd_ready),
      .core_dma_cmd         (core_dma_cmd),
      .core_dma_seed_valid  (core_dma_seed_valid),
      .dma_core_seed_ready  (dma_core_seed_ready),
      .core_dma_seed        (core_dma_seed),
      .core_dma_abort_valid (core_dma_abort_valid),
      .core_dma_abort_job_id(core_dma_abort_job_id),
      .dma_core_abort_done  (dma_core_abort_done),
      .dma_core_bus_error   (),
      .dma_core_req_flit    (dma_core_req_flit),
      .dma_core_req_valid   (dma_core_req_valid),
      .core_dma_land_credit (core_dma_land_credit),
      .core_dma_rsp_flit    (core_dma_rsp_flit),
      .core_dma_rsp_valid   (core_dma_rsp_valid),
      .dma_core_rsp_credit  (dma_core_rsp_credit)
  );

  // Reset in the first cycle only
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_cycle_q);
  end

  // Requesters hold a request until it is taken, as the control unit and the core's queues do
  logic            ctl_wait_q;
  ctl_cmd_t        ctl_held_q;
  logic            cmd_wait_q;
  dma_cmd_t        cmd_held_q;
  logic            seed_wait_q;
  dma_cmd_t        seed_held_q;
  logic     [10:0] watch_held_q;

  always_ff @(posedge clk) begin
    ctl_wait_q   <= rst_n && ctrl_dma_ctl_valid && !dma_ctrl_ctl_ready;
    ctl_held_q   <= ctrl_dma_ctl;
    cmd_wait_q   <= rst_n && core_dma_cmd_valid && !dma_core_cmd_ready;
    cmd_held_q   <= core_dma_cmd;
    seed_wait_q  <= rst_n && core_dma_seed_valid && !dma_core_seed_ready;
    seed_held_q  <= core_dma_seed;
    watch_held_q <= watch_beat;
  end

  always_comb begin
    if (ctl_wait_q) assume (ctrl_dma_ctl_valid && (ctrl_dma_ctl == ctl_held_q));
    if (cmd_wait_q) assume (core_dma_cmd_valid && (core_dma_cmd == cmd_held_q));
    if (seed_wait_q) assume (core_dma_seed_valid && (core_dma_seed == seed_held_q));
    if (!first_cycle_q) assume (watch_beat == watch_held_q);
  end

  // Commands as the sequencer issues them: programs, and loads and stores of N = 64 or 128
  // (8 or 16 beats), seeds of 16 beats. A command's tag index is that of the program fetch (0)
  // or of one of the five DMA entries.
  always_comb begin
    if (core_dma_cmd_valid) begin
      assume (core_dma_cmd.op inside {DMA_PROG, DMA_HLOAD, DMA_HSTORE});
      assume (core_dma_cmd.tag[2:0] <= 3'd5);
      if (core_dma_cmd.op == DMA_PROG) begin
        assume ((core_dma_cmd.beats != '0) && (core_dma_cmd.beats <= BEAT_COUNT_W'(16)));
      end else begin
        assume (core_dma_cmd.beats inside {BEAT_COUNT_W'(8), BEAT_COUNT_W'(16)});
      end
    end
    if (core_dma_seed_valid) assume (core_dma_seed.beats == BEAT_COUNT_W'(16));
    if (ctrl_dma_ctl_valid) assume (ctrl_dma_ctl.beats != '0);
  end

  // Target ports: a landing credit for each flit taken, and an answer for each ask, in order.
  // Asks are counted as the write half makes them, a cycle before they reach the port, which
  // lets a port answer a cycle early and keeps the count in step with the write half's own.
  logic [1:0][OUT_W-1:0] port_flits_q;
  logic [1:0][OUT_W-1:0] port_asks_q;
  logic [1:0]            port_ask;
  logic [1:0]            ask_made;

  for (genvar s = 0; s < SHARES; s++) begin : g_port
    assign port_ask[s] = dma_core_req_valid[s] && (dma_core_req_flit[s].hdr.ftype == FLIT_SPAD_RD);
    assign ask_made[s] = u_dma.u_wr.ask_fire && (u_dma.u_wr.current_q.share == 1'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_flits_q[s] <= '0;
        port_asks_q[s]  <= '0;
      end else begin
        port_flits_q[s] <= port_flits_q[s] + OUT_W'(dma_core_req_valid[s])
            - OUT_W'(core_dma_land_credit[s]);
        port_asks_q[s] <= port_asks_q[s] + OUT_W'(ask_made[s]) - OUT_W'(core_dma_rsp_valid[s]);
      end
    end

    always_comb begin
      if (core_dma_land_credit[s]) assume (port_flits_q[s] != '0);
      if (core_dma_rsp_valid[s]) assume (port_asks_q[s] != '0);
    end
  end

  // B only for a burst whose W has ended
  logic [OUT_W-1:0] b_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_due_q <= '0;
    end else begin
      b_due_q <= b_due_q + OUT_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
          - OUT_W'(m_axi_bvalid);
    end
  end

  always_comb begin
    if (m_axi_bvalid) assume (b_due_q != '0);
  end

  if (PART == 0) begin : g_read
    // The R register and a control response hold data only with a beat
    always_comb begin
      if (!first_cycle_q) begin
        if (!u_dma.u_rd.r_valid_q) assert (u_dma.u_rd.r_data_q == '0);
        if (!u_dma.u_rd.ctl_rsp_valid_q) assert (u_dma.u_rd.ctl_rsp_q.data == '0);
      end
    end

    // The R register never takes a share-1 load beat straight after a share-0 load beat. A beat
    // belongs to the burst at the route's head, which is its AR's because R returns in AR order.
    logic r_share0;
    logic r_share1;
    logic r_share0_q;

    assign r_share0 = u_dma.u_rd.r_take && (u_dma.u_rd.route_head.kind == READ_LOAD)
        && !u_dma.u_rd.route_head.share;
    assign r_share1 = u_dma.u_rd.r_take && (u_dma.u_rd.route_head.kind == READ_LOAD)
        && u_dma.u_rd.route_head.share;

    always_ff @(posedge clk) r_share0_q <= rst_n && r_share0;

    always_comb begin
      if (!first_cycle_q) assert (!(r_share0_q && r_share1));
    end

    // Invariants of the induction. The route never holds a share-1 load burst right behind a
    // share-0 one, holds no share-0 load burst while share 1 of a load is walked, and after a
    // share-0 beat its head is no share-1 burst.
    localparam int unsigned ROUTES = MSK_BURSTS;
    localparam int unsigned ROUTE_PTR_W = $clog2(ROUTES);
    localparam int unsigned ROUTE_COUNT_W = $clog2(ROUTES + 1);

    logic [ROUTE_PTR_W-1:0] route_read_ptr;
    logic [ROUTE_PTR_W-1:0] route_write_ptr;
    logic [ROUTE_COUNT_W-1:0] route_count;
    logic walk_share1;

    assign route_read_ptr = u_dma.u_rd.u_route.read_ptr_q;
    assign route_write_ptr = u_dma.u_rd.u_route.write_ptr_q;
    assign route_count = u_dma.u_rd.u_route.count_q;
    assign walk_share1 = u_dma.u_rd.current_valid_q && (u_dma.u_rd.current_q.kind == READ_LOAD)
        && u_dma.u_rd.current_q.share;

    // Width of a route entry, as route_t of the read half lays it out, kind and share first.
    // The assertion on the head below fails if the layout moves.
    localparam int unsigned ROUTE_W = 3 + 1 + 1 + 4 + CTL_TAG_W + LOCAL_BEAT_W + 1 + 1;

    function automatic logic load_share(input logic [ROUTE_W-1:0] route, input logic share);
      return (route[ROUTE_W-1-:3] == READ_LOAD) && (route[ROUTE_W-4] == share);
    endfunction

    always_comb begin
      if (!first_cycle_q && u_dma.u_rd.route_valid) begin
        assert (load_share(
            u_dma.u_rd.route_head, 1'b0
        ) == ((u_dma.u_rd.route_head.kind == READ_LOAD) && !u_dma.u_rd.route_head.share));
        assert (load_share(
            u_dma.u_rd.route_head, 1'b1
        ) == ((u_dma.u_rd.route_head.kind == READ_LOAD) && u_dma.u_rd.route_head.share));
      end
    end

    always_comb begin
      if (!first_cycle_q) begin
        assert ((route_count <= ROUTE_COUNT_W'(ROUTES))
            && (ROUTE_PTR_W'(route_read_ptr + route_count) == route_write_ptr));
        if (r_share0_q && u_dma.u_rd.route_valid) assert (!load_share(u_dma.u_rd.route_head, 1'b1));
      end
    end

    for (genvar e = 0; e < ROUTES; e++) begin : g_route
      logic [ROUTE_PTR_W-1:0] offset;

      assign offset = ROUTE_PTR_W'(e) - route_read_ptr;

      always_comb begin
        if (!first_cycle_q) begin
          if (walk_share1 && (ROUTE_COUNT_W'(offset) < route_count))
            assert (!load_share(u_dma.u_rd.u_route.entries_q[e], 1'b0));
          if (ROUTE_COUNT_W'(offset) + 1'b1 < route_count)
            assert (!(load_share(
                u_dma.u_rd.u_route.entries_q[e], 1'b0
            ) && load_share(
                u_dma.u_rd.u_route.entries_q[(e+1)%ROUTES], 1'b1
            )));
        end
      end
    end
  end

  // Answer FIFO, and asks in flight to each port
  logic [1:0][  HALF_PTR_W-1:0] half_read_ptr;
  logic [1:0][  HALF_PTR_W-1:0] half_write_ptr;
  logic [1:0][HALF_COUNT_W-1:0] half_count;
  logic                         push_side;
  logic                         pop_side;
  logic [1:0][       OUT_W-1:0] port_asked;

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign half_read_ptr[h] = u_dma.u_wr.g_answer[h].u_fifo.read_ptr_q;
    assign half_write_ptr[h] = u_dma.u_wr.g_answer[h].u_fifo.write_ptr_q;
    assign half_count[h] = u_dma.u_wr.g_answer[h].u_fifo.count_q;
    assign port_asked[h] = port_asks_q[h];
  end

  assign push_side = u_dma.u_wr.answer_push_side_q;
  assign pop_side  = u_dma.u_wr.answer_pop_side_q;

  if (PART == 1 || PART == 3) begin : g_write
    // An entry outside the occupied part of its half is zero
    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar e = 0; e < HALF_DEPTH; e++) begin : g_entry
        logic [HALF_PTR_W-1:0] offset;

        assign offset = HALF_PTR_W'(e) - half_read_ptr[h];

        always_comb begin
          if ((PART == 1) && !first_cycle_q && (HALF_COUNT_W'(offset) >= half_count[h]))
            assert (u_dma.u_wr.g_answer[h].u_fifo.entries_q[e] == '0);
        end
      end
    end

    // No answer meets a full half, and the W and control data registers hold data only with a
    // beat
    always_comb begin
      if ((PART == 1) && !first_cycle_q) begin
        if (u_dma.u_wr.answer_push) assert (u_dma.u_wr.answer_push_ready[push_side]);
        if (!u_dma.u_wr.w_valid_q || !u_dma.u_wr.w_strobe_q) assert (u_dma.u_wr.w_data_q == '0);
        if (!u_dma.u_wr.ctl_data_valid_q) assert (u_dma.u_wr.ctl_data_q == '0);
      end
    end

    // Invariants of the induction: the halves' pointers and counts agree, the halves take turns,
    // every entry is free, asked or answered, and only one port has asks in flight, the one of
    // the store being walked
    always_comb begin
      if (!first_cycle_q) begin
        for (int unsigned h = 0; h < 2; h++) begin
          assert ((half_count[h] <= HALF_COUNT_W'(HALF_DEPTH))
              && (HALF_PTR_W'(half_read_ptr[h] + half_count[h]) == half_write_ptr[h]));
        end
        assert (6'(half_count[0]) + 6'(pop_side) == 6'(half_count[1]) + 6'(push_side));
        assert (OUT_W'(u_dma.u_wr.answer_room_q) + OUT_W'(u_dma.u_wr.asked_q)
            + OUT_W'(half_count[0]) + OUT_W'(half_count[1]) == OUT_W'(2 * HALF_DEPTH));
        assert (OUT_W'(u_dma.u_wr.asked_q) == port_asked[0] + port_asked[1]);
        assert ((port_asked[0] == '0) || (port_asked[1] == '0));
        for (int unsigned p = 0; p < SHARES; p++) begin
          if ((port_asked[p] != '0) && u_dma.u_wr.current_valid_q && !u_dma.u_wr.current_q.ctl)
            assert (u_dma.u_wr.current_q.share == 1'(p));
        end
        if (u_dma.u_wr.ask_left_q != '0)
          assert (u_dma.u_wr.current_valid_q && !u_dma.u_wr.current_q.ctl);
      end
    end
  end

  // Beat of an ask or answer, and the last one seen
  typedef struct packed {
    logic        valid;
    logic        share;
    logic [10:0] beat;
  } beat_tag_t;

  function automatic logic crosses(input beat_tag_t earlier, input beat_tag_t later);
    return earlier.valid && later.valid && !earlier.share && later.share
        && (earlier.beat == later.beat);
  endfunction

  if (PART == 2) begin : g_asks
    // Asks leave for the ports in the order the ports answer them. No ask for share 1 of a beat
    // follows the ask for share 0 of it.
    beat_tag_t ask;
    beat_tag_t ask_last_q;

    always_comb begin
      ask = '0;
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (port_ask[s])
          ask = '{valid: 1'b1, share: 1'(s), beat: dma_core_req_flit[s].hdr.addr[10:0]};
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) ask_last_q <= '0;
      else if (ask.valid) ask_last_q <= ask;
    end

    always_comb begin
      if (!first_cycle_q) begin
        assert (!(port_ask[0] && port_ask[1]));
        assert (!crosses(ask_last_q, ask));
      end
    end

    // Invariants of the induction. While a two-share store's share 0 is walked, its next ask,
    // asks left and beats left add up to the command's end and its last ask was the beat before
    // the next. Once it is walked, its last ask was the command's last beat unless a bus error
    // cut it, and until share 1 asks, the last ask is the beat before share 1's end, or share 1
    // is cut and asks nothing. The command is held while its share 1 is due.
    logic             walk_store;
    logic             cmd_two_shares;
    logic      [10:0] cmd_end;
    logic      [10:0] walk_end;
    beat_tag_t        ask_latest;

    assign walk_store = u_dma.u_wr.current_valid_q && !u_dma.u_wr.current_q.ctl;
    assign cmd_two_shares = (cmd_held_q.op == DMA_HSTORE)
        && cmd_held_q.local_addr[apy_seq_pkg::LOCAL_TWO_SHARES];
    assign cmd_end = cmd_held_q.local_addr[10:0] + 11'(cmd_held_q.beats);
    assign walk_end = u_dma.u_wr.current_q.local_beat + 11'(u_dma.u_wr.ask_left_q)
        + 11'(u_dma.u_wr.current_q.beats);
    assign ask_latest = ask.valid ? ask : ask_last_q;

    // Cuts of the held command and of the write walk's
    logic cmd_cut;
    logic walk_cut;

    assign cmd_cut = u_dma.head_cut;
    assign walk_cut = u_dma.u_wr.walk_cut;

    always_comb begin
      if (!first_cycle_q && u_dma.second_q) assert (cmd_wait_q);
      if (!first_cycle_q && u_dma.second_q && cmd_two_shares && !u_dma.stop_q[cmd_held_q.job_id])
      begin
        if (walk_store) begin
          assert (!u_dma.u_wr.current_q.share && (walk_end == cmd_end));
          if (u_dma.u_wr.current_q.local_beat != cmd_held_q.local_addr[10:0])
            assert (ask_latest.valid && !ask_latest.share
                && (ask_latest.beat == u_dma.u_wr.current_q.local_beat - 1'b1));
        end else if (!cmd_cut) begin
          assert (ask_latest.valid && !ask_latest.share && (ask_latest.beat == cmd_end - 1'b1));
        end
      end
      if (!first_cycle_q && walk_store && u_dma.u_wr.current_q.share && ask_latest.valid
          && !ask_latest.share) begin
        assert ((ask_latest.beat == walk_end - 1'b1)
            || (walk_cut && (u_dma.u_wr.ask_left_q == '0)));
        assert (12'(u_dma.u_wr.ask_left_q) + 12'(u_dma.u_wr.current_q.beats) >= 12'd2);
      end
    end
  end

  if (PART == 3) begin : g_order
    // Answers, each with its port and the beat in its header. The ports answer in ask order, so
    // the answers keep the order of the asks, which part 2 proves.
    beat_tag_t answer;
    beat_tag_t answer_last_q;

    always_comb begin
      answer = '0;
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (core_dma_rsp_valid[s])
          answer = '{valid: 1'b1, share: 1'(s), beat: core_dma_rsp_hdr[s].addr[10:0]};
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) answer_last_q <= '0;
      else if (answer.valid) answer_last_q <= answer;
    end

    always_comb begin
      if (!first_cycle_q) assume (!crosses(answer_last_q, answer));
    end

    // Shares of the watched beat in the answer FIFO and the W register
    typedef enum logic [1:0] {
      WATCH_NONE   = 2'd0,
      WATCH_SHARE0 = 2'd1,
      WATCH_SHARE1 = 2'd2
    } watch_e;

    function automatic watch_e watch(input beat_tag_t tag);
      if (!tag.valid || (tag.beat != watch_beat)) return WATCH_NONE;
      return tag.share ? WATCH_SHARE1 : WATCH_SHARE0;
    endfunction

    watch_e [1:0][HALF_DEPTH-1:0] entry_watch_q;
    watch_e                       head_watch;
    watch_e                       w_watch_q;
    watch_e                       w_watch_d;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_watch_q <= '0;
      end else begin
        if (u_dma.u_wr.answer_pop) entry_watch_q[pop_side][half_read_ptr[pop_side]] <= WATCH_NONE;
        if (u_dma.u_wr.answer_push)
          entry_watch_q[push_side][half_write_ptr[push_side]] <= watch(answer);
      end
    end

    assign head_watch = entry_watch_q[pop_side][half_read_ptr[pop_side]];

    always_comb begin
      w_watch_d = w_watch_q;
      if (!u_dma.u_wr.w_valid_q || m_axi_wready) begin
        w_watch_d = WATCH_NONE;
        if (u_dma.u_wr.w_beat_ready && !u_dma.u_wr.w_stop && !u_dma.u_wr.w_order_head.ctl)
          w_watch_d = head_watch;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) w_watch_q <= WATCH_NONE;
      else w_watch_q <= w_watch_d;
    end

    // The W register never takes share 1 of the watched beat straight after share 0 of it
    always_comb begin
      if (!first_cycle_q) assert (!((w_watch_q == WATCH_SHARE0) && (w_watch_d == WATCH_SHARE1)));
    end

    // Invariants of the induction, over the answers in FIFO order (the halves take turns, from
    // the pop side): no share 1 of the watched beat right behind share 0 of it, the newest is the
    // last answer, and after share 0 of it in W the head is not share 1 of it.
    localparam int unsigned ANSWERS = 2 * HALF_DEPTH;
    localparam int unsigned ANSWER_COUNT_W = $clog2(ANSWERS + 1);

    logic   [ANSWER_COUNT_W-1:0] answer_count;
    watch_e [       ANSWERS-1:0] order_watch;

    assign answer_count = ANSWER_COUNT_W'(half_count[0]) + ANSWER_COUNT_W'(half_count[1]);

    for (genvar k = 0; k < ANSWERS; k++) begin : g_order_entry
      logic side;

      assign side = pop_side ^ 1'(k % 2);
      assign order_watch[k] = entry_watch_q[side][HALF_PTR_W'(half_read_ptr[side]+(k/2))];
    end

    always_comb begin
      if (!first_cycle_q) begin
        for (int unsigned k = 0; k + 1 < ANSWERS; k++) begin
          if (ANSWER_COUNT_W'(k + 1) < answer_count)
            assert (!((order_watch[k] == WATCH_SHARE0) && (order_watch[k+1] == WATCH_SHARE1)));
        end
        for (int unsigned k = 0; k < ANSWERS; k++) begin
          if (ANSWER_COUNT_W'(k + 1) == answer_count)
            assert (order_watch[k] == watch(answer_last_q));
        end
        // A cancelled burst's answers are popped unsent while W order and W are empty
        if (u_dma.u_wr.discard_left_q != '0)
          assert (!u_dma.u_wr.w_order_valid && !u_dma.u_wr.w_valid_q);
        if (w_watch_q == WATCH_SHARE0) begin
          if (answer_count != '0) begin
            assert (head_watch != WATCH_SHARE1);
          end else begin
            assert (watch(answer_last_q) == WATCH_SHARE0);
          end
        end
      end
    end
  end

endmodule
