// Rules of the RNS block's manager port, and its figures as PERF lines

// Only the handshakes, lengths and the descriptor's size word are read
// verilator lint_off UNUSEDSIGNAL
module tb_rns_port (
    input logic         clk,
    input logic         rst_n,
    input logic         in_reset,
    input logic         started,
    input logic         lanes_busy,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  import tb_pkg::*;

  localparam int unsigned MAX_READS = 16;
  localparam int unsigned MAX_WRITES = 16;
  localparam int unsigned MAX_DESCRIPTOR_READS = 4;
  localparam int unsigned MAX_COMPLETION_WRITES = 4;
  localparam int unsigned DESCRIPTOR_BYTES = 64;
  localparam int unsigned RECORD_BYTES = 32;
  localparam logic [7:0] DATA_BURST_LENGTH = 8'd7;
  localparam logic [7:0] DESCRIPTOR_BURST_LENGTH = 8'd1;
  localparam logic [3:0] OP_BCONV = 4'd1;
  localparam int unsigned MAX_TILES = 1024;
  localparam int unsigned MAX_SOURCE_LIMBS = 32;

  // RREADY may be low for at most this many cycles per source limb of a unit
  localparam int unsigned HOLD_PER_LIMB = 4;

  typedef enum int {
    TRAFFIC_RING,
    TRAFFIC_OTHER
  } traffic_e;

  typedef struct {
    traffic_e    kind;
    int unsigned beats;
    int unsigned seen;
  } burst_t;

  // Address classes from the rings as the register script set them up
  function automatic bit in_submission_queue(input logic [63:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] != 0 && address >= ring_sq_base[ring] &&
          address < ring_sq_base[ring] + (64'(DESCRIPTOR_BYTES) << ring_size[ring])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_completion_queue(input logic [63:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] != 0 && address >= ring_cq_base[ring] &&
          address < ring_cq_base[ring] + (64'(RECORD_BYTES) << ring_size[ring])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One ID on both channels
  ar_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> m_axi_arid == '0)
  else fail($sformatf("AR with ID %0d, the block uses ID 0", $sampled(m_axi_arid)));

  aw_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> m_axi_awid == '0)
  else fail($sformatf("AW with ID %0d, the block uses ID 0", $sampled(m_axi_awid)));

  // Burst lengths: two-beat descriptors, one-beat completions, eight-beat
  // data, tables of up to eight beats
  ar_length :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> (in_submission_queue(
      m_axi_araddr
  ) ? m_axi_arlen == DESCRIPTOR_BURST_LENGTH : m_axi_arlen <= DATA_BURST_LENGTH))
  else
    fail($sformatf("AR at 0x%016x with ARLEN %0d", $sampled(m_axi_araddr), $sampled(m_axi_arlen)));

  aw_length :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> (in_completion_queue(
      m_axi_awaddr
  ) ? m_axi_awlen == '0 : m_axi_awlen == DATA_BURST_LENGTH))
  else
    fail($sformatf("AW at 0x%016x with AWLEN %0d", $sampled(m_axi_awaddr), $sampled(m_axi_awlen)));

  // Bursts in flight, AR to last R and AW to B
  logic [7:0] reads_open_q;
  logic [7:0] writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else if (in_reset) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 8'(m_axi_arvalid && m_axi_arready)
          - 8'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open_q <= writes_open_q + 8'(m_axi_awvalid && m_axi_awready)
          - 8'(m_axi_bvalid && m_axi_bready);
    end
  end

  reads_bound :
  assert property (@(posedge clk) !in_reset |-> reads_open_q <= 8'(MAX_READS))
  else fail($sformatf("%0d read bursts outstanding", $sampled(reads_open_q)));

  writes_bound :
  assert property (@(posedge clk) !in_reset |-> writes_open_q <= 8'(MAX_WRITES))
  else fail($sformatf("%0d write bursts outstanding", $sampled(writes_open_q)));

  r_in_flight :
  assert property (@(posedge clk) !in_reset && m_axi_rvalid |-> reads_open_q != '0)
  else fail("read data with no read burst outstanding");

  b_in_flight :
  assert property (@(posedge clk) !in_reset && m_axi_bvalid |-> writes_open_q != '0)
  else fail("write response with no write burst outstanding");

  // Bursts in request order, which is also the order of their responses
  burst_t reads[$];
  burst_t writes[$];
  int unsigned write_beats_ahead;
  int unsigned descriptor_reads;
  int unsigned completion_writes;
  bit stop_seen;
  bit zero_strobes;

  // Hold budget of RREADY from the BCONV descriptors fetched since reset
  longint unsigned hold_budget;
  longint unsigned hold_cycles;

  // Figures since reset
  longint unsigned cycle;
  longint unsigned busy_total;
  longint unsigned read_total;
  bit window_open;
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned busy_first;
  longint unsigned busy_last;
  longint unsigned read_first;
  longint unsigned read_last;
  int unsigned jobs;
  int unsigned bconv_units;

  initial begin
    clear();
  end

  function automatic void clear();
    reads.delete();
    writes.delete();
    write_beats_ahead = 0;
    descriptor_reads = 0;
    completion_writes = 0;
    stop_seen = 1'b0;
    zero_strobes = 1'b0;
    hold_budget = 0;
    hold_cycles = 0;
    cycle = 0;
    busy_total = 0;
    read_total = 0;
    window_open = 1'b0;
    jobs = 0;
    bconv_units = 0;
  endfunction

  // A window runs from the first R beat that is not a descriptor to the last
  // B of a data write
  function automatic void show_window();
    longint unsigned span;
    if (!window_open || window_last < window_first) begin
      return;
    end
    span = window_last - window_first + 1;
    $display(
        "PERF rns_window jobs=%0d bconv_units=%0d first=%0d last=%0d span=%0d lanes_busy=%0d read_beats=%0d rready_low=%0d lanes=%0.1f reads=%0.1f",
        jobs, bconv_units, window_first, window_last, span, busy_last - busy_first,
        read_last - read_first, hold_cycles, 100.0 * real'(busy_last - busy_first) / real'(span),
        100.0 * real'(read_last - read_first) / real'(span));
  endfunction

  function automatic void take_descriptor(input logic [255:0] beat);
    logic [31:0] sizes;
    logic [3:0] op;
    int unsigned tiles;
    int unsigned terms;
    sizes = beat[63:32];
    op = sizes[3:0];
    tiles = int'(sizes[15:5]);
    terms = int'(sizes[21:16]);
    jobs++;
    $display("PERF rns_job op=%0d tiles=%0d terms=%0d limbs=%0d fence=%0d", op, tiles, terms,
             sizes[28:22], sizes[4]);
    if (op == OP_BCONV && tiles inside {[1 : MAX_TILES]} && terms inside {[1 : MAX_SOURCE_LIMBS]})
    begin
      hold_budget += 64'(HOLD_PER_LIMB * terms * tiles);
      bconv_units += tiles;
    end
  endfunction

  // A write beat of a stopped job may carry no strobes, and then neither may
  // the rest of its burst
  function automatic void take_write_beat(input logic [31:0] strobe, input bit last);
    burst_t burst;
    if (writes.size() <= write_beats_ahead) begin
      fail("write beat before its AW");
      return;
    end
    burst = writes[write_beats_ahead];
    if (strobe == '0) begin
      if (!stop_seen && aborts_written == 0) begin
        fail("write beat without strobes, but no job was stopped by an error or abort");
      end
      if (burst.kind == TRAFFIC_RING) begin
        fail("completion record written without strobes");
      end
      zero_strobes = 1'b1;
    end else if (zero_strobes) begin
      fail("write beat with strobes after one without in the same burst");
    end
    burst.seen++;
    writes[write_beats_ahead] = burst;
    if (last) begin
      zero_strobes = 1'b0;
      write_beats_ahead++;
    end
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      if (cycle != 0) begin
        show_window();
      end
      clear();
    end else begin
      cycle++;
      if (lanes_busy === 1'b1) begin
        busy_total++;
      end

      if (m_axi_arvalid && m_axi_arready) begin
        reads.push_back('{kind: in_submission_queue(m_axi_araddr) ? TRAFFIC_RING : TRAFFIC_OTHER,
                        beats: int'(m_axi_arlen) + 1, seen: 0});
        if (reads[$].kind == TRAFFIC_RING) begin
          descriptor_reads++;
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        writes.push_back('{kind: in_completion_queue(m_axi_awaddr) ? TRAFFIC_RING : TRAFFIC_OTHER,
                         beats: int'(m_axi_awlen) + 1, seen: 0});
        if (writes[$].kind == TRAFFIC_RING) begin
          completion_writes++;
        end
      end

      if (descriptor_reads > MAX_DESCRIPTOR_READS) begin
        fail($sformatf("%0d descriptor reads outstanding", descriptor_reads));
      end
      if (completion_writes > MAX_COMPLETION_WRITES) begin
        fail($sformatf("%0d completion writes outstanding", completion_writes));
      end

      if (m_axi_wvalid && m_axi_wready) begin
        take_write_beat(m_axi_wstrb, m_axi_wlast);
      end

      if (m_axi_rvalid && m_axi_rready) begin
        read_total++;
        if (m_axi_rresp != RESP_OKAY) begin
          stop_seen = 1'b1;
        end
        if (reads.size() != 0) begin
          if (reads[0].kind == TRAFFIC_RING) begin
            if (reads[0].seen == 0 && m_axi_rresp == RESP_OKAY) begin
              take_descriptor(m_axi_rdata);
            end
          end else begin
            if (!window_open) begin
              window_open  = 1'b1;
              window_first = cycle;
              window_last  = 0;
              busy_first   = busy_total - 64'(lanes_busy === 1'b1);
              read_first   = read_total - 1;
            end
          end
          reads[0].seen++;
          if (reads[0].seen == reads[0].beats) begin
            if (reads[0].kind == TRAFFIC_RING) begin
              descriptor_reads--;
            end
            void'(reads.pop_front());
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != RESP_OKAY) begin
          stop_seen = 1'b1;
        end
        if (writes.size() != 0) begin
          if (writes[0].kind == TRAFFIC_RING) begin
            completion_writes--;
          end else if (window_open) begin
            window_last = cycle;
            busy_last   = busy_total;
            read_last   = read_total;
          end
          void'(writes.pop_front());
          if (write_beats_ahead != 0) begin
            write_beats_ahead--;
          end else begin
            fail("write response before the last beat of its burst");
          end
        end
      end

      // RREADY low only for BCONV write-back, 4S cycles per unit at most
      if (started && m_axi_rready !== 1'b1) begin
        hold_cycles++;
        if (hold_cycles > hold_budget) begin
          fail($sformatf(
               "RREADY low for %0d cycles since reset, BCONV descriptors fetched allow %0d",
               hold_cycles,
               hold_budget
               ));
        end
      end
    end
  end

  final begin
    show_window();
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind tb_top tb_rns_port u_rns_port (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_reset     (in_reset),
    .started      (started_q),
    .lanes_busy   (u_dut.mac_lanes_busy),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
