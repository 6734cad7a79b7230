// Proof harness of the DMA's read landing: one request, picked freely, lands exactly once,
// in request order, at the place its request named, with the data of its own R beats
module apy_rns_dma_landing_fv
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned BURSTS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic           [  JOBS-1:0] job_stopped,
    input logic                        ctl_rd_valid,
    input logic           [      63:5] ctl_rd_addr,
    input logic           [       1:0] ctl_rd_beats,
    input logic                        ctrl_dma_table_valid,
    input rns_table_req_t              ctrl_dma_table,
    input logic                        ctrl_dma_read_valid,
    input rns_read_req_t               ctrl_dma_read,
    input logic                        m_axi_arready,
    input logic                        m_axi_rvalid,
    input logic           [BEAT_W-1:0] m_axi_rdata,
    input logic                        r_error,
    input logic                        mac_dma_rhold,
    input logic                        pick
);

  // Counters wrap far beyond the requests that can be in flight
  localparam int unsigned SEQ_W = $clog2(BURSTS) + 3;
  localparam int unsigned BEAT_COUNT_W = 8;

  typedef enum logic [1:0] {
    KIND_DESC  = 2'd0,
    KIND_TABLE = 2'd1,
    KIND_TILE  = 2'd2,
    KIND_KEY   = 2'd3
  } kind_e;

  logic                         ctl_rd_ready;
  logic                         dma_ctrl_table_ready;
  logic                         dma_ctrl_read_ready;
  logic            [       3:0] m_axi_arid;
  logic            [      63:0] m_axi_araddr;
  logic            [       7:0] m_axi_arlen;
  logic            [       2:0] m_axi_arsize;
  logic            [       1:0] m_axi_arburst;
  logic            [       3:0] m_axi_arcache;
  logic            [       2:0] m_axi_arprot;
  logic                         m_axi_arvalid;
  logic                         m_axi_rready;
  logic                         dma_tile_land_valid;
  rns_tile_land_t               dma_tile_land;
  logic                         dma_key_land_valid;
  rns_key_land_t                dma_key_land;
  logic                         dma_table_land_valid;
  rns_table_land_t              dma_table_land;
  logic                         dma_mac_tile_landed;
  logic                         dma_mac_key_landed;
  logic                         rd_land_done;
  logic                         dma_ctrl_table_done_valid;
  rns_job_event_t               dma_ctrl_table_done;
  logic                         rd_error_valid;
  logic            [ JOB_W-1:0] rd_error_job;
  logic                         dma_ctrl_unit_answered;
  logic                         rd_desc_valid;
  logic            [BEAT_W-1:0] rd_desc_data;
  logic                         rd_desc_error;
  logic                         rd_desc_last;

  apy_rns_dma_rd #(
      .BURSTS(BURSTS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .job_stopped              (job_stopped),
      .ctl_rd_valid             (ctl_rd_valid),
      .ctl_rd_ready             (ctl_rd_ready),
      .ctl_rd_addr              (ctl_rd_addr),
      .ctl_rd_beats             (ctl_rd_beats),
      .ctrl_dma_table_valid     (ctrl_dma_table_valid),
      .dma_ctrl_table_ready     (dma_ctrl_table_ready),
      .ctrl_dma_table           (ctrl_dma_table),
      .ctrl_dma_read_valid      (ctrl_dma_read_valid),
      .dma_ctrl_read_ready      (dma_ctrl_read_ready),
      .ctrl_dma_read            (ctrl_dma_read),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rdata              (m_axi_rdata),
      .r_error                  (r_error),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .mac_dma_rhold            (mac_dma_rhold),
      .dma_tile_land_valid      (dma_tile_land_valid),
      .dma_tile_land            (dma_tile_land),
      .dma_key_land_valid       (dma_key_land_valid),
      .dma_key_land             (dma_key_land),
      .dma_table_land_valid     (dma_table_land_valid),
      .dma_table_land           (dma_table_land),
      .dma_mac_tile_landed      (dma_mac_tile_landed),
      .dma_mac_key_landed       (dma_mac_key_landed),
      .rd_land_done             (rd_land_done),
      .dma_ctrl_table_done_valid(dma_ctrl_table_done_valid),
      .dma_ctrl_table_done      (dma_ctrl_table_done),
      .rd_error_valid           (rd_error_valid),
      .rd_error_job             (rd_error_job),
      .dma_ctrl_unit_answered   (dma_ctrl_unit_answered),
      .rd_desc_valid            (rd_desc_valid),
      .rd_desc_data             (rd_desc_data),
      .rd_desc_error            (rd_desc_error),
      .rd_desc_last             (rd_desc_last)
  );

  // Requests as accepted
  logic         accept;
  kind_e        accept_kind;
  logic         accept_drained;
  logic  [ 2:0] accept_beats_minus_one;
  logic  [63:5] accept_host_beat;

  always_comb begin
    accept = 1'b1;
    accept_kind = KIND_DESC;
    accept_drained = 1'b0;
    accept_beats_minus_one = 3'(ctl_rd_beats - 2'd1);
    accept_host_beat = ctl_rd_addr;
    if (dma_ctrl_table_ready) begin
      accept_kind = KIND_TABLE;
      accept_drained = job_stopped[ctrl_dma_table.job];
      accept_beats_minus_one = ctrl_dma_table.beats_minus_one;
      accept_host_beat = {ctrl_dma_table.host_addr, 3'b000};
    end else if (dma_ctrl_read_ready) begin
      accept_kind = (ctrl_dma_read.dest == READ_KEY) ? KIND_KEY : KIND_TILE;
      accept_drained = job_stopped[ctrl_dma_read.job];
      accept_beats_minus_one = 3'd7;
      accept_host_beat = {ctrl_dma_read.host_addr, 3'b000};
    end else if (!ctl_rd_ready) begin
      accept = 1'b0;
    end
  end

  // Responder: beats in order, only for bursts whose AR has gone, data tagged by beat count
  logic [       SEQ_W-1:0] accepted_q;
  logic [       SEQ_W-1:0] bus_accepted_q;
  logic [       SEQ_W-1:0] ar_sent_q;
  logic [       SEQ_W-1:0] landed_q;
  logic [BEAT_COUNT_W-1:0] beats_asked_q;
  logic [BEAT_COUNT_W-1:0] beats_sent_q;
  logic                    ar_fire;
  logic                    r_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
    if (!first_cycle_q) assume (rst_n);
    assume (ctl_rd_beats != 2'd0);
    if (m_axi_rvalid) assume (beats_asked_q != beats_sent_q);
    assume (m_axi_rdata == BEAT_W'(beats_sent_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q     <= '0;
      bus_accepted_q <= '0;
      ar_sent_q      <= '0;
      landed_q       <= '0;
      beats_asked_q  <= '0;
      beats_sent_q   <= '0;
    end else begin
      if (accept) accepted_q <= accepted_q + 1'b1;
      if (accept && !accept_drained) bus_accepted_q <= bus_accepted_q + 1'b1;
      if (ar_fire) begin
        ar_sent_q     <= ar_sent_q + 1'b1;
        beats_asked_q <= beats_asked_q + BEAT_COUNT_W'(m_axi_arlen) + 1'b1;
      end
      if (r_fire) beats_sent_q <= beats_sent_q + 1'b1;
      if (rd_land_done) landed_q <= landed_q + 1'b1;
    end
  end

  // The watched request
  logic                     watch_q;
  logic                     watch_ar_q;
  logic                     watch_over_q;
  logic  [       SEQ_W-1:0] watch_seq_q;
  logic  [       SEQ_W-1:0] watch_bus_seq_q;
  kind_e                    watch_kind_q;
  logic                     watch_drained_q;
  logic  [             2:0] watch_beats_minus_one_q;
  logic  [            11:5] watch_host_beat_q;
  logic  [       JOB_W-1:0] watch_job_q;
  logic  [     BLOCK_W-1:0] watch_block_q;
  logic                     watch_unit_last_q;
  logic                     watch_slot_q;
  logic  [ TABLE_ROW_W-1:0] watch_row_q;
  logic                     watch_table_last_q;
  logic  [BEAT_COUNT_W-1:0] watch_first_beat_q;
  logic  [             3:0] watch_landed_q;
  logic                     watch_turn;
  logic                     watch_ar;
  logic                     land_any;
  kind_e                    land_kind;
  logic  [             2:0] land_beat;
  logic                     land_last;
  logic                     land_write;
  logic  [BEAT_COUNT_W-1:0] land_data;
  logic  [             3:0] watch_landed_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q                 <= 1'b0;
      watch_ar_q              <= 1'b0;
      watch_over_q            <= 1'b0;
      watch_seq_q             <= '0;
      watch_bus_seq_q         <= '0;
      watch_kind_q            <= KIND_DESC;
      watch_drained_q         <= 1'b0;
      watch_beats_minus_one_q <= '0;
      watch_host_beat_q       <= '0;
      watch_job_q             <= '0;
      watch_block_q           <= '0;
      watch_unit_last_q       <= 1'b0;
      watch_slot_q            <= 1'b0;
      watch_row_q             <= '0;
      watch_table_last_q      <= 1'b0;
      watch_first_beat_q      <= '0;
      watch_landed_q          <= '0;
    end else begin
      if (accept && pick && !watch_q) begin
        watch_q                 <= 1'b1;
        watch_seq_q             <= accepted_q;
        watch_bus_seq_q         <= bus_accepted_q;
        watch_kind_q            <= accept_kind;
        watch_drained_q         <= accept_drained;
        watch_beats_minus_one_q <= accept_beats_minus_one;
        watch_host_beat_q       <= accept_host_beat[11:5];
        watch_job_q             <= dma_ctrl_table_ready ? ctrl_dma_table.job : ctrl_dma_read.job;
        watch_block_q           <= ctrl_dma_read.block;
        watch_unit_last_q       <= !dma_ctrl_table_ready && dma_ctrl_read_ready &&
            ctrl_dma_read.unit_last;
        watch_slot_q            <= ctrl_dma_table.slot;
        watch_row_q             <= ctrl_dma_table.row;
        watch_table_last_q      <= ctrl_dma_table.last;
      end
      if (watch_ar) begin
        watch_ar_q         <= 1'b1;
        watch_first_beat_q <= beats_asked_q;
      end
      if (watch_turn && land_any) watch_landed_q <= watch_landed_q + 1'b1;
      if (watch_turn && rd_land_done) watch_over_q <= 1'b1;
    end
  end

  assign watch_ar = watch_q && !watch_drained_q && !watch_ar_q && ar_fire &&
      (ar_sent_q == watch_bus_seq_q);
  assign watch_turn = watch_q && !watch_over_q && (landed_q == watch_seq_q);

  // Landing port of this cycle
  always_comb begin
    land_any   = dma_tile_land_valid || dma_key_land_valid || dma_table_land_valid || rd_desc_valid;
    land_kind  = KIND_DESC;
    land_beat  = '0;
    land_last  = rd_desc_last;
    land_write = 1'b1;
    land_data  = rd_desc_data[BEAT_COUNT_W-1:0];
    if (dma_tile_land_valid) begin
      land_kind  = KIND_TILE;
      land_beat  = dma_tile_land.beat;
      land_last  = dma_tile_land.last;
      land_write = dma_tile_land.write;
      land_data  = dma_tile_land.data[BEAT_COUNT_W-1:0];
    end else if (dma_key_land_valid) begin
      land_kind  = KIND_KEY;
      land_beat  = dma_key_land.beat;
      land_last  = dma_key_land.last;
      land_write = dma_key_land.write;
      land_data  = dma_key_land.data[BEAT_COUNT_W-1:0];
    end else if (dma_table_land_valid) begin
      land_kind = KIND_TABLE;
      land_last = (watch_landed_q == {1'b0, watch_beats_minus_one_q});
      land_data = dma_table_land.data[BEAT_COUNT_W-1:0];
    end
  end

  assign watch_landed_now = watch_landed_q + 4'(land_any);

  always_comb begin
    if (rst_n && !first_cycle_q) begin
      // RREADY is low only while the write-back holds it
      assert (m_axi_rready == !mac_dma_rhold);

      // One landing port at a time
      assert ($countones(
          {dma_tile_land_valid, dma_key_land_valid, dma_table_land_valid, rd_desc_valid}
      ) <= 1);

      // No landing and no burst beyond what was asked for
      assert ((SEQ_W'(accepted_q - landed_q)) <= SEQ_W'(BURSTS));
      assert ((SEQ_W'(bus_accepted_q - ar_sent_q)) <= SEQ_W'(BURSTS));

      // The watched burst on the bus as requested
      // Address bits above the page offset only ride along, so the proof compares the
      // offset and leaves the rest out of its state
      if (watch_ar) begin
        assert (m_axi_araddr[11:5] == watch_host_beat_q[11:5]);
        assert (m_axi_arlen == 8'(watch_beats_minus_one_q));
      end

      // The watched request lands in its turn, beat by beat, where it said
      if (watch_turn && land_any) begin
        assert (land_kind == watch_kind_q);
        if (watch_drained_q) begin
          assert (watch_landed_q == '0);
          assert ((land_kind == KIND_TILE) || (land_kind == KIND_KEY));
          assert (!land_write && land_last && (land_beat == '0));
        end else begin
          assert (watch_ar_q);
          assert (watch_landed_q <= {1'b0, watch_beats_minus_one_q});
          assert (land_data == watch_first_beat_q + BEAT_COUNT_W'(watch_landed_q));
          assert (land_last == (watch_landed_q == {1'b0, watch_beats_minus_one_q}));
          if ((land_kind == KIND_TILE) || (land_kind == KIND_KEY)) begin
            assert (land_beat == watch_landed_q[2:0]);
          end
        end
        if (land_kind == KIND_TILE) assert (dma_tile_land.block == watch_block_q);
        if (land_kind == KIND_TABLE) begin
          assert (dma_table_land.slot == watch_slot_q);
          assert (dma_table_land.row == watch_row_q + TABLE_ROW_W'(watch_landed_q));
        end
      end

      // Its landing closes after exactly its beats, one for a drained tile or key
      if (watch_turn && rd_land_done) begin
        if (!watch_drained_q) begin
          assert (watch_landed_now == {1'b0, watch_beats_minus_one_q} + 4'd1);
        end else if (watch_kind_q == KIND_TABLE) begin
          assert (watch_landed_now == 4'd0);
        end else begin
          assert (watch_landed_now == 4'd1);
        end
      end

      // Table done with the last burst of a table, and only then
      if (watch_turn && (watch_kind_q == KIND_TABLE)) begin
        assert (dma_ctrl_table_done_valid == (rd_land_done && watch_table_last_q));
        if (dma_ctrl_table_done_valid) assert (dma_ctrl_table_done.job == watch_job_q);
      end
      if (watch_turn && (watch_kind_q != KIND_TABLE)) assert (!dma_ctrl_table_done_valid);

      // The unit answered as the last read of a unit lands done, and only then
      if (watch_turn && rd_land_done) assert (dma_ctrl_unit_answered == watch_unit_last_q);
    end
  end

  // The watched request reaches its end on every path
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      cover (watch_turn && rd_land_done && !watch_drained_q && (watch_kind_q == KIND_TILE));
      cover (watch_turn && rd_land_done && !watch_drained_q && (watch_kind_q == KIND_TABLE) &&
             watch_table_last_q);
      cover (watch_turn && rd_land_done && watch_drained_q && (watch_kind_q == KIND_KEY));
      cover (watch_turn && rd_land_done && watch_drained_q && (watch_kind_q == KIND_TABLE));
      cover (watch_turn && rd_land_done && (watch_kind_q == KIND_DESC));
      cover (watch_turn && dma_ctrl_unit_answered && !watch_drained_q);
      cover (watch_turn && land_any && mac_dma_rhold && (watch_landed_q != '0));
    end
  end

  // Invariants of the read half, each an assertion of its own, so that the properties above
  // are inductive. The route FIFO is read position by position from its head, with its entries
  // laid out as in the read half.
  typedef struct packed {
    kind_e                  kind;
    logic                   drained;
    logic [JOB_W-1:0]       job;
    logic [BLOCK_W-1:0]     block;
    logic                   unit_last;
    logic                   slot;
    logic [TABLE_ROW_W-1:0] row;
    logic                   table_last;
    logic [2:0]             beats_minus_one;
  } route_t;

  localparam int unsigned PTR_W = (BURSTS > 1) ? $clog2(BURSTS) : 1;
  localparam int unsigned COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned BURST_LEN_W = apy_dma_pkg::BURST_LEN_W;

  route_t                    route_slot         [BURSTS];
  route_t                    route_entry        [BURSTS];
  logic                      route_held         [BURSTS];
  logic   [BEAT_COUNT_W-1:0] route_tag          [BURSTS];
  logic   [BEAT_COUNT_W-1:0] route_tag_end;
  logic   [     COUNT_W-1:0] route_count_q;
  logic   [       PTR_W-1:0] route_read_ptr_q;
  logic   [       PTR_W-1:0] route_write_ptr_q;
  logic   [     COUNT_W-1:0] route_drained;
  logic                      route_drained_seen;
  logic                      route_drained_tail;
  logic                      route_bus_any;
  logic   [       PTR_W-1:0] route_bus_last;
  logic                      ar_valid_q;
  logic   [ BURST_LEN_W-1:0] ar_len_q;
  logic   [             6:0] ar_beat_q;
  logic   [       SEQ_W-1:0] popped;
  logic   [       SEQ_W-1:0] watch_place;
  logic                      watch_held;
  logic                      watch_leaving;
  route_t                    watch_entry;
  logic   [BEAT_COUNT_W-1:0] watch_tag;
  logic   [BEAT_COUNT_W-1:0] beats_open;
  logic   [             3:0] head_landed;

  // Slot of the entry a number of places behind a pointer
  function automatic logic [PTR_W-1:0] wrap(input logic [PTR_W-1:0] pointer,
                                            input logic [COUNT_W-1:0] places);
    logic [COUNT_W:0] slot;
    slot = (COUNT_W + 1)'(pointer) + (COUNT_W + 1)'(places);
    if (slot >= (COUNT_W + 1)'(BURSTS)) slot = slot - (COUNT_W + 1)'(BURSTS);
    return PTR_W'(slot);
  endfunction

  for (genvar slot = 0; slot < BURSTS; slot++) begin : g_route_slot
    assign route_slot[slot] = dut.u_route.entries_q[slot];
  end

  assign route_count_q = dut.u_route.count_q;
  assign route_read_ptr_q = dut.u_route.read_ptr_q;
  assign route_write_ptr_q = dut.u_route.write_ptr_q;
  assign ar_valid_q = dut.u_ar.valid_q;
  assign ar_len_q = dut.u_ar.len_q;
  assign ar_beat_q = dut.u_ar.beat_q[6:0];

  always_comb begin
    logic [BEAT_COUNT_W-1:0] tag;
    tag = beats_sent_q - BEAT_COUNT_W'(dut.head_beat_q);
    route_drained = '0;
    route_drained_seen = 1'b0;
    route_drained_tail = 1'b1;
    route_bus_any = 1'b0;
    route_bus_last = '0;
    for (int unsigned place = 0; place < BURSTS; place++) begin
      route_entry[place] = route_slot[wrap(route_read_ptr_q, COUNT_W'(place))];
      route_held[place]  = (place < route_count_q);
      route_tag[place]   = tag;
      if (route_held[place]) begin
        if (route_entry[place].drained) begin
          route_drained = route_drained + 1'b1;
          route_drained_seen = 1'b1;
        end else begin
          if (route_drained_seen) route_drained_tail = 1'b0;
          route_bus_any = 1'b1;
          route_bus_last = PTR_W'(place);
          tag = tag + BEAT_COUNT_W'(route_entry[place].beats_minus_one) + 1'b1;
        end
      end
    end
    route_tag_end = tag;
  end

  assign popped = landed_q + SEQ_W'(rd_land_done);
  assign watch_place = watch_seq_q - popped;
  assign watch_held = watch_q && !watch_over_q && (watch_place < SEQ_W'(route_count_q));
  assign watch_leaving = watch_q && !watch_over_q && rd_land_done && (watch_seq_q == landed_q);
  assign watch_entry = route_entry[PTR_W'(watch_place)];
  assign watch_tag = route_tag[PTR_W'(watch_place)];
  assign beats_open = beats_asked_q - beats_sent_q;
  assign head_landed = 4'(dut.head_beat_q) - 4'(dut.land_valid_s1 && !rd_land_done);

  always_comb begin
    if (rst_n && !first_cycle_q) begin
      // Route FIFO against the harness's counters
      assert (route_count_q <= COUNT_W'(BURSTS));
      assert (route_read_ptr_q <= PTR_W'(BURSTS - 1));
      assert (route_write_ptr_q <= PTR_W'(BURSTS - 1));
      assert (route_write_ptr_q == wrap(route_read_ptr_q, route_count_q));
      assert (SEQ_W'(route_count_q) == SEQ_W'(accepted_q - popped));
      if (rd_land_done) assert (route_count_q < COUNT_W'(BURSTS));
      assert (route_drained == dut.drained_count_q);
      for (int unsigned place = 0; place < BURSTS; place++) begin
        if (route_held[place] && (route_entry[place].kind == KIND_DESC)) begin
          assert (!route_entry[place].drained);
        end
        if (route_held[place] && (route_entry[place].kind inside {KIND_DESC, KIND_TABLE})) begin
          assert (!route_entry[place].unit_last);
        end
        if (route_held[place] && (route_entry[place].kind inside {KIND_TILE, KIND_KEY})) begin
          assert (route_entry[place].beats_minus_one == 3'(TILE_BEATS - 1));
        end
      end
      assert (route_drained_tail);

      // AR register holds the last burst of the FIFO
      assert (SEQ_W'(bus_accepted_q - ar_sent_q) == SEQ_W'(ar_valid_q));
      if (ar_valid_q) begin
        assert (route_bus_any);
        assert (ar_len_q == BURST_LEN_W'(route_entry[route_bus_last].beats_minus_one) + 1'b1);
        assert (beats_asked_q == route_tag_end - BEAT_COUNT_W'(ar_len_q));
        if (route_bus_last == '0) assert (dut.head_beat_q == '0);
      end else begin
        assert (beats_asked_q == route_tag_end);
      end
      assert (beats_open <= BEAT_COUNT_W'(BURSTS * TILE_BEATS));

      // Head beat counter and landing stage
      if (!route_held[0] || route_entry[0].drained) assert (dut.head_beat_q == '0);
      if (route_held[0]) assert (dut.head_beat_q <= route_entry[0].beats_minus_one);
      if (dut.land_valid_s1 && !rd_land_done) begin
        assert (route_held[0] && !route_entry[0].drained && (dut.head_beat_q != '0));
        assert (dut.land_kind_s1 == route_entry[0].kind);
        assert (dut.land_job_s1 == route_entry[0].job);
        assert (dut.land_block_s1 == route_entry[0].block);
        assert (dut.land_unit_last_s1 == route_entry[0].unit_last);
        assert (dut.land_slot_s1 == route_entry[0].slot);
        assert (dut.land_table_last_s1 == route_entry[0].table_last);
        assert (dut.land_beat_s1 == dut.head_beat_q - 3'd1);
        assert (dut.land_row_s1 ==
                route_entry[0].row + TABLE_ROW_W'(dut.head_beat_q) - TABLE_ROW_W'(1));
        assert (!dut.land_last_s1);
        assert (dut.land_data_s1[BEAT_COUNT_W-1:0] == beats_sent_q - 1'b1);
      end

      // The watched request in the FIFO or on its way out
      if (!watch_q) assert (!watch_ar_q && !watch_over_q && (watch_landed_q == '0));
      if (watch_over_q) assert (watch_drained_q || watch_ar_q);
      if (watch_kind_q == KIND_DESC) assert (!watch_drained_q);
      if (watch_drained_q) assert (!watch_ar_q);
      if (watch_q && !watch_over_q) begin
        assert (watch_held || watch_leaving);
        assert (SEQ_W'(watch_seq_q - landed_q) <= SEQ_W'(BURSTS));
      end
      if (watch_held) begin
        assert (watch_entry.kind == watch_kind_q);
        assert (watch_entry.drained == watch_drained_q);
        assert (watch_entry.beats_minus_one == watch_beats_minus_one_q);
        if (watch_kind_q == KIND_TABLE) begin
          assert (watch_entry.job == watch_job_q);
          assert (watch_entry.slot == watch_slot_q);
          assert (watch_entry.row == watch_row_q);
          assert (watch_entry.table_last == watch_table_last_q);
        end
        if (watch_kind_q == KIND_TILE) assert (watch_entry.block == watch_block_q);
        assert (watch_entry.unit_last == watch_unit_last_q);
        if (watch_place == '0) begin
          assert (watch_landed_q == head_landed);
        end else begin
          assert (watch_landed_q == '0);
        end
        if (!watch_drained_q) begin
          if (ar_valid_q && (PTR_W'(watch_place) == route_bus_last)) begin
            assert (!watch_ar_q);
            assert (ar_sent_q == watch_bus_seq_q);
            assert (ar_beat_q == watch_host_beat_q);
          end else begin
            assert (watch_ar_q);
            assert (watch_first_beat_q == watch_tag);
          end
        end
      end

      // Its last landing beat in the landing stage
      if (watch_leaving) begin
        assert (dut.land_kind_s1 == watch_kind_q);
        if (watch_kind_q == KIND_TABLE) begin
          assert (dut.land_job_s1 == watch_job_q);
          assert (dut.land_table_last_s1 == watch_table_last_q);
          assert (dut.land_slot_s1 == watch_slot_q);
        end
        if (watch_kind_q == KIND_TILE) assert (dut.land_block_s1 == watch_block_q);
        assert (dut.land_unit_last_s1 == watch_unit_last_q);
        if (watch_drained_q) begin
          assert (watch_landed_q == '0);
          assert (dut.land_valid_s1 == (watch_kind_q != KIND_TABLE));
          assert (!dut.land_write_s1 && dut.land_last_s1 && (dut.land_beat_s1 == '0));
        end else begin
          assert (watch_ar_q);
          assert (dut.land_valid_s1 && dut.land_last_s1);
          assert (watch_landed_q == {1'b0, watch_beats_minus_one_q});
          assert (dut.land_beat_s1 == watch_beats_minus_one_q);
          if (watch_kind_q == KIND_TABLE) begin
            assert (dut.land_row_s1 == watch_row_q + TABLE_ROW_W'(watch_beats_minus_one_q));
          end
          assert (dut.land_data_s1[BEAT_COUNT_W-1:0] ==
                  watch_first_beat_q + BEAT_COUNT_W'(watch_beats_minus_one_q));
        end
      end
    end
  end

endmodule
