// Top-level testbench of apy_top, or of apy_rns_top when APY_RNS_MACS is defined,
// driven by the reference model's vectors
`ifndef APY_CORES
`define APY_CORES 1
`endif
`ifndef APY_LANES
`define APY_LANES 2
`endif

module tb_top;
  import tb_pkg::*;

  localparam int unsigned CORES = `APY_CORES;
  localparam int unsigned LANES = `APY_LANES;

  // The RNS block uses one ID on each channel and holds RREADY low while it
  // writes back into its tile buffer; its own checker covers both
`ifdef APY_RNS_MACS
  localparam int unsigned MACS = `APY_RNS_MACS;
  localparam bit MANAGER_UNIQUE_IDS = 1'b0;
  localparam bit MANAGER_RREADY_ALWAYS = 1'b0;
`else
  localparam bit MANAGER_UNIQUE_IDS = 1'b1;
  localparam bit MANAGER_RREADY_ALWAYS = 1'b1;
`endif
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned STOP_DELAY = 20;
  localparam logic [11:0] RING_BASE = 12'h100;
  localparam logic [11:0] RING_STRIDE = 12'h040;
  localparam logic [11:0] RING_SQ_BASE_LO = 12'h00;
  localparam logic [11:0] RING_SQ_BASE_HI = 12'h04;
  localparam logic [11:0] RING_CQ_BASE_LO = 12'h08;
  localparam logic [11:0] RING_CQ_BASE_HI = 12'h0c;
  localparam logic [11:0] RING_SIZE = 12'h10;
  localparam logic [11:0] RING_CONTEXT = 12'h14;
  localparam logic [11:0] RING_CONTROL = 12'h18;
  localparam logic [31:0] CONTROL_ABORT = 32'h2;

  // Testbench registers, above the block's map
  localparam logic [31:0] TB_REGISTER_BASE = 32'h1_0000;
  localparam logic [31:0] TB_REGISTER_END = 32'h1_00ff;
  localparam logic [31:0] TB_PROFILE = 32'h1_0000;
  localparam logic [31:0] TB_HOLD = 32'h1_0004;
  localparam logic [31:0] TB_PORT = 32'h1_0008;
  localparam logic [31:0] TB_RELEASE = 32'h1_0014;
  localparam logic [31:0] TB_PAIR_ADDRESS = 32'h1_000c;
  localparam logic [31:0] TB_PAIR_DATA = 32'h1_0010;
  localparam logic [31:0] TB_WATCH_LOW_LO = 32'h1_0020;
  localparam logic [31:0] TB_WATCH_LOW_HI = 32'h1_0024;
  localparam logic [31:0] TB_WATCH_HIGH_LO = 32'h1_0028;
  localparam logic [31:0] TB_WATCH_HIGH_HI = 32'h1_002c;
  localparam logic [31:0] TB_WATCH_ADD = 32'h1_0030;
  localparam logic [31:0] TB_WATCH_ARM = 32'h1_0034;
  localparam logic [31:0] TB_PARK = 32'h1_0038;
  localparam logic [31:0] TB_UNPARK = 32'h1_003c;
  localparam logic [31:0] TB_DELAY = 32'h1_0040;
  localparam logic [31:0] TB_MEET = 32'h1_0044;

  logic clk;
  logic rst_n;

  // Register port
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // Host memory port
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic irq;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
  end

  // Reset as the block sees it: asserted at once, released through two flops
  logic reset_sync1_q;
  logic reset_sync2_q;
  logic in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync1_q <= 1'b0;
      reset_sync2_q <= 1'b0;
    end else begin
      reset_sync1_q <= 1'b1;
      reset_sync2_q <= reset_sync1_q;
    end
  end

  assign in_reset = !reset_sync2_q;

  // A flop whose reset is already low when simulation starts sees no negedge,
  // so from a random start state it clears only on the first clock edge. The
  // reset and unknown-value checks begin after that edge.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Block
`ifdef APY_RNS_MACS
  apy_rns_top #(
      .MACS(MACS)
  ) u_dut (
`else
  apy_top #(
      .CORES(CORES),
      .LANES(LANES)
  ) u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  // Register driver
  tb_axil_driver u_axil (
      .clk           (clk),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

  // Host memory
  tb_host_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Write checker
  tb_write_checker u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready)
  );

  // Later instructions after an error response
`ifndef APY_RNS_MACS
  tb_quiet_checker u_quiet (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );
`endif

  // Protocol checkers
  tb_axi_sva #(
      .UNIQUE_IDS   (MANAGER_UNIQUE_IDS),
      .RREADY_ALWAYS(MANAGER_RREADY_ALWAYS)
  ) u_axi_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_reset     (in_reset),
      .started      (started_q),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  tb_axil_sva u_axil_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_reset      (in_reset),
      .started       (started_q),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // A key fault and a DMA fault or bus error of one job reaching its
  // sequencer in the same cycle, which some tests must show
  logic [CORES-1:0] fault_meet;

`ifdef APY_RNS_MACS
  assign fault_meet = '0;
`else
  for (genvar core = 0; core < CORES; core++) begin : g_meet
    assign fault_meet[core] = u_dut.g_core[core].u_core.u_seq.key_seq_done_valid &&
        u_dut.g_core[core].u_core.u_seq.key_seq_done.fault_line_valid &&
        u_dut.g_core[core].u_core.u_seq.mover_seq_notice_valid &&
        (u_dut.g_core[core].u_core.u_seq.mover_seq_notice.error ||
         u_dut.g_core[core].u_core.u_seq.mover_seq_notice.fault_line_valid) &&
        (u_dut.g_core[core].u_core.u_seq.key_seq_done.job_id ==
         u_dut.g_core[core].u_core.u_seq.mover_seq_notice.job_id);
  end
`endif

  int unsigned meet_count = 0;
  int unsigned meet_base = 0;

  always @(posedge clk) begin
    if (rst_n && started_q && fault_meet != '0) begin
      meet_count <= meet_count + 1;
      note($sformatf("key fault and DMA notice met at sequencers 0x%0h", fault_meet));
    end
  end

  // Test state
  string test_name;
  string folder;
  longint unsigned seed;
  longint unsigned max_cycles;
  bit finished;

  // Summary and exit
  function automatic void report(input bit passed);
    $display(
        "tb: cycles %0d, writes checked %0d (%0d without strobes), completions %0d, read beats %0d (%0d interleaved), error beats %0d, register accesses %0d",
        cycle_count, writes_checked, writes_null, completions_seen, read_beats, interleaved_beats,
        error_beats, u_axil.accesses);
    if (u_check.optional_total != 0) begin
      $display("tb: optional writes seen %0d of %0d", u_check.optional_seen,
               u_check.optional_total);
    end
    if (u_mem.gather_rounds != 0) begin
      $display("tb: host memory gather rounds %0d", u_mem.gather_rounds);
    end
    if (passed) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL %s", test_name, fail_reason);
    end
  endfunction

  task automatic stop_failed();
    finished = 1'b1;
    report(1'b0);
    $fatal(1, "test %s failed", test_name);
  endtask

  // Stop shortly after the first failure, wherever it was found
  initial begin
    wait (fail_count != 0 && !keep_going);
    repeat (STOP_DELAY) @(posedge clk);
    if (!finished) begin
      stop_failed();
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (max_cycles != 0 && cycle_count == max_cycles + 1 && !finished) begin
      fail($sformatf("watchdog: more than max_cycles %0d", max_cycles));
      stop_failed();
    end
  end

  // Vectors

  function automatic bit read_meta(input string path);
    int file;
    int number;
    string line;
    string words[$];
    longint unsigned value;
    longint unsigned meta_cores;
    longint unsigned meta_lanes;
    bit seen_cores;
    bit seen_lanes;
    longint unsigned meta_macs;
    bit seen_macs;
    longint unsigned latency_min;
    longint unsigned latency_max;
    bit seen_latency_min;
    bit seen_latency_max;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail({"cannot open ", path});
      return 1'b0;
    end
    number = 0;
    seen_cores = 1'b0;
    seen_lanes = 1'b0;
    seen_macs = 1'b0;
    seen_latency_min = 1'b0;
    seen_latency_max = 1'b0;
    max_cycles = 0;
    while (read_line(
        file, line
    )) begin
      number++;
      split_words(line, words);
      if (words.size() == 0) begin
        continue;
      end
      if (words.size() != 2 || !parse_dec(words[1], value)) begin
        fail($sformatf("meta.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      case (words[0])
        "cores": begin
          meta_cores = value;
          seen_cores = 1'b1;
        end
        "lanes": begin
          meta_lanes = value;
          seen_lanes = 1'b1;
        end
        "max_cycles": max_cycles = value;
        "seed": ;
`ifdef APY_RNS_MACS
        "macs": begin
          meta_macs = value;
          seen_macs = 1'b1;
        end
        "read_latency_min": begin
          latency_min = value;
          seen_latency_min = 1'b1;
        end
        "read_latency_max": begin
          latency_max = value;
          seen_latency_max = 1'b1;
        end
`endif
        default: begin
          fail($sformatf("meta.txt line %0d has unknown key %s", number, words[0]));
          $fclose(file);
          return 1'b0;
        end
      endcase
    end
    $fclose(file);
`ifdef APY_RNS_MACS
    if (!seen_macs || seen_cores || seen_lanes || max_cycles == 0) begin
      fail("meta.txt of the RNS block needs macs and max_cycles, and no cores or lanes");
      return 1'b0;
    end
    if (meta_macs != 64'(MACS)) begin
      fail($sformatf("vectors are for macs %0d, the build has macs %0d", meta_macs, MACS));
      return 1'b0;
    end
    if (seen_latency_min != seen_latency_max || latency_max < latency_min) begin
      fail("meta.txt needs both read_latency_min and read_latency_max, in order");
      return 1'b0;
    end
    if (seen_latency_min) begin
      u_mem.set_read_latency(int'(latency_min), int'(latency_max));
      note($sformatf("host memory: read latency %0d to %0d cycles", latency_min, latency_max));
    end
    return 1'b1;
`endif
    if (!seen_cores || !seen_lanes || max_cycles == 0) begin
      fail("meta.txt lacks cores, lanes or max_cycles");
      return 1'b0;
    end
    if (meta_cores != 64'(CORES) || meta_lanes != 64'(LANES)) begin
      fail($sformatf(
           "vectors are for cores %0d lanes %0d, the build has cores %0d lanes %0d",
           meta_cores,
           meta_lanes,
           CORES,
           LANES
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit load_quiet(input string path);
`ifdef APY_RNS_MACS
    return 1'b1;
`else
    return u_quiet.load(path);
`endif
  endfunction

  // Completion queues, followed only to name completions in the log. The
  // copy follows the enable rules but cannot see IDLE, which is enough here.
  logic [7:0] ring_context[RINGS];

  // The RNS block has no contexts, so its rings enable without one
`ifdef APY_RNS_MACS
  localparam bit RING_NEEDS_CONTEXT = 1'b0;
`else
  localparam bit RING_NEEDS_CONTEXT = 1'b1;
`endif

  // Testbench register state
  bit pair_armed;
  logic [11:0] pair_address;
  logic [31:0] pair_data;
  logic [63:0] watch_low;
  logic [63:0] watch_high;

  function automatic void follow_ring_write(input logic [11:0] address, input logic [31:0] data);
    int unsigned ring;
    logic [11:0] offset;
    if (int'(address) < int'(RING_BASE) || int'(address) >= int'(RING_BASE) + RINGS * int'(RING_STRIDE)) begin
      return;
    end
    ring   = (int'(address) - int'(RING_BASE)) / int'(RING_STRIDE);
    offset = 12'((int'(address) - int'(RING_BASE)) % int'(RING_STRIDE));
    if (offset == RING_CONTROL) begin
      if (!data[0]) begin
        ring_enabled[ring] = 1'b0;
      end else if (ring_size[ring] inside {[1 : 12]} && (ring_context[ring] != 0 || RING_NEEDS_CONTEXT == 0)) begin
        ring_enabled[ring] = 1'b1;
      end
      return;
    end
    if (ring_enabled[ring]) begin
      return;
    end
    case (offset)
      RING_SQ_BASE_LO: ring_sq_base[ring][31:0] = {data[31:6], 6'd0};
      RING_SQ_BASE_HI: ring_sq_base[ring][63:32] = data;
      RING_CQ_BASE_LO: ring_cq_base[ring][31:0] = {data[31:5], 5'd0};
      RING_CQ_BASE_HI: ring_cq_base[ring][63:32] = data;
      RING_SIZE: ring_size[ring] = data[3:0];
      RING_CONTEXT: ring_context[ring] = data[7:0];
      default: ;
    endcase
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    pair_armed = 1'b0;
    foreach (ring_enabled[ring]) begin
      ring_enabled[ring] = 1'b0;
      ring_cq_base[ring] = '0;
      ring_sq_base[ring] = '0;
      ring_size[ring] = '0;
      ring_context[ring] = '0;
    end
    u_axil.arm_first_access();
  endtask

  // Testbench registers
  function automatic bit is_tb_register(input logic [255:0] address);
    return address >= 256'(TB_REGISTER_BASE) && address <= 256'(TB_REGISTER_END);
  endfunction

  function automatic bit tb_register_write(input logic [31:0] address, input logic [31:0] data);
    case (address)
      TB_PROFILE: begin
        if (data > 32'd4) begin
          return 1'b0;
        end
        u_mem.request_profile(int'(data));
        note($sformatf("host memory: profile %0d", data));
      end
      TB_HOLD: begin
        if (data[7:0] == 0 || data[7:0] > AXI_IDS || data[31:26] != 0) begin
          return 1'b0;
        end
        u_mem.request_hold(int'(data[7:0]), int'(data[15:8]), int'(data[23:16]), data[24],
                           data[25]);
      end
      TB_RELEASE: u_mem.request_release(int'(data[15:0]));
      TB_PAIR_ADDRESS: begin
        pair_armed   = data[31];
        pair_address = data[11:0];
      end
      TB_WATCH_LOW_LO: watch_low[31:0] = data;
      TB_WATCH_LOW_HI: watch_low[63:32] = data;
      TB_WATCH_HIGH_LO: watch_high[31:0] = data;
      TB_WATCH_HIGH_HI: watch_high[63:32] = data;
      TB_WATCH_ADD: begin
        if (data >= RINGS || watch_high < watch_low) begin
          return 1'b0;
        end
        u_mem.request_watch_add(int'(data), watch_low, watch_high);
      end
      TB_WATCH_ARM: begin
        if (data[7:0] >= RINGS || !data[8]) begin
          return 1'b0;
        end
        u_mem.request_watch_arm(int'(data[7:0]));
      end
      TB_PARK: begin
        if (data[7:0] >= RINGS || data[31:9] != 0) begin
          return 1'b0;
        end
        u_mem.request_park(int'(data[7:0]), data[8]);
      end
      TB_UNPARK: begin
        if (data[7:0] >= RINGS || data[15:8] != 0 || data[31:28] != 0) begin
          return 1'b0;
        end
        u_mem.request_unpark(int'(data[7:0]), int'(data[27:16]));
      end
      TB_DELAY: begin
        if (data[30:16] != 0 || (data[31] && watch_high < watch_low)) begin
          return 1'b0;
        end
        u_mem.request_delay(data[31], int'(data[15:0]), watch_low, watch_high);
      end
      TB_MEET: meet_base = meet_count;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit tb_register_read(input logic [31:0] address, input bit quiet,
                                          output logic [31:0] data);
    data = '0;
    case (address)
      TB_PORT: begin
        data = {
          8'd0,
          8'(u_mem.outstanding_writes()),
          8'(u_mem.outstanding_reads()),
          6'd0,
          u_mem.holding,
          u_mem.frozen
        };
        if (!quiet) begin
          note({"host memory: ", u_mem.describe_outstanding()});
        end
      end
      TB_PAIR_DATA: data = pair_data;
      TB_MEET: data = {meet_count != meet_base, 15'd0, 16'(meet_count - meet_base)};
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // A register write, with the paired read when one is armed
  task automatic block_write(input logic [11:0] address, input logic [31:0] data);
    if (pair_armed) begin
      pair_armed = 1'b0;
      u_axil.write_and_read(address, data, pair_address, pair_data);
      note($sformatf(
           "register write 0x%03x = 0x%08x with a read of 0x%03x = 0x%08x",
           address,
           data,
           pair_address,
           pair_data
           ));
    end else begin
      u_axil.write(address, data);
    end
    if (is_ring_control(address) && (data & CONTROL_ABORT) != 0) begin
      u_mem.note_abort();
      aborts_written++;
    end
    if (u_mem.frozen || (is_ring_control(address) && (data & CONTROL_ABORT) != 0)) begin
      note(
          $sformatf(
          "register write 0x%03x = 0x%08x done with %s", address, data, u_mem.describe_outstanding()
          ));
    end
  endtask

  function automatic bit is_ring_control(input logic [11:0] address);
    return int'(address) >= int'(RING_BASE) && int'(address) < int'(RING_BASE) + RINGS * int'(RING_STRIDE)
        && 12'((int'(address) - int'(RING_BASE)) % int'(RING_STRIDE)) == RING_CONTROL;
  endfunction

  // A read of a block or testbench register. A testbench read takes one cycle
  // and is made at the falling edge, when host memory has finished the rising
  // edge's work in every simulator.
  task automatic script_read(input logic [255:0] address, input bit quiet,
                             output logic [31:0] value, output bit ok);
    ok = 1'b1;
    if (is_tb_register(address)) begin
      @(negedge clk);
      ok = tb_register_read(address[31:0], quiet, value);
      @(posedge clk);
    end else begin
      u_axil.read(address[11:0], value);
    end
  endtask

  // Host software reading its own memory, as the memory model holds it
  function automatic logic [31:0] host_word(input logic [63:0] address);
    logic [255:0] beat;
    beat = u_mem.read_beat({address[63:5], 5'd0});
    return beat[32*address[4:2]+:32];
  endfunction

  task automatic run_script(input string path);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] address;
    logic [255:0] data;
    logic [255:0] expect_value;
    logic [255:0] mask;
    longint unsigned count;
    longint unsigned start;
    logic [31:0] value;
    bit ok;
    bit known;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail({"cannot open ", path});
      return;
    end
    number = 0;
    while (!stopping() && read_line(
        file, line
    )) begin
      number++;
      split_words(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") begin
        continue;
      end
      ok = 1'b0;
      case (words[0])
        "W": begin
          if (words.size() == 3 && parse_hex(
                  words[1], address
              ) && parse_hex(
                  words[2], data
              ) && data[255:32] == 0) begin
            if (is_tb_register(address)) begin
              ok = tb_register_write(address[31:0], data[31:0]);
            end else if (address < 256'h1000) begin
              ok = 1'b1;
              block_write(address[11:0], data[31:0]);
              follow_ring_write(address[11:0], data[31:0]);
            end
          end
        end
        "R": begin
          if (words.size() == 4 && parse_hex(
                  words[1], address
              ) && parse_hex(
                  words[2], expect_value
              ) && parse_hex(
                  words[3], mask
              ) && (address < 256'h1000 || is_tb_register(
                  address
              )) && expect_value[255:32] == 0 && mask[255:32] == 0) begin
            script_read(address, 1'b0, value, ok);
            if (ok && (value & mask[31:0]) !== expect_value[31:0]) begin
              fail($sformatf(
                   "regs.txt line %0d: read 0x%03x = 0x%08x, expected 0x%08x under mask 0x%08x",
                   number,
                   address[11:0],
                   value,
                   expect_value[31:0],
                   mask[31:0]
                   ));
            end
          end
        end
        "P": begin
          if (words.size() == 5 && parse_hex(
                  words[1], address
              ) && parse_hex(
                  words[2], expect_value
              ) && parse_hex(
                  words[3], mask
              ) && parse_dec(
                  words[4], count
              ) && (address < 256'h1000 || is_tb_register(
                  address
              )) && expect_value[255:32] == 0 && mask[255:32] == 0) begin
            ok = 1'b1;
            start = cycle_count;
            while (ok) begin
              script_read(address, 1'b1, value, known);
              ok = known;
              if (!ok || (value & mask[31:0]) === expect_value[31:0] || stopping()) begin
                break;
              end
              if (cycle_count - start > count) begin
                fail($sformatf(
                     "regs.txt line %0d: poll of 0x%03x timed out after %0d cycles, last 0x%08x",
                     number,
                     address[11:0],
                     count,
                     value
                     ));
                break;
              end
            end
          end
        end
        "M": begin
          if (words.size() == 5 && parse_hex(
                  words[1], address
              ) && parse_hex(
                  words[2], expect_value
              ) && parse_hex(
                  words[3], mask
              ) && parse_dec(
                  words[4], count
              ) && address[255:64] == 0 && address[1:0] == 0 && expect_value[255:32] == 0 &&
              mask[255:32] == 0) begin
            ok = 1'b1;
            start = cycle_count;
            while (!stopping()) begin
              @(negedge clk);
              value = host_word(address[63:0]);
              @(posedge clk);
              if ((value & mask[31:0]) === expect_value[31:0]) begin
                break;
              end
              if (cycle_count - start > count) begin
                fail($sformatf(
                     "regs.txt line %0d: poll of host word 0x%016x timed out after %0d cycles, last 0x%08x",
                     number,
                     address[63:0],
                     count,
                     value
                     ));
                break;
              end
            end
          end
        end
        "I": begin
          if (words.size() == 2 && parse_dec(words[1], count)) begin
            ok = 1'b1;
            start = cycle_count;
            while (!irq && !stopping()) begin
              @(posedge clk);
              if (cycle_count - start > count) begin
                fail($sformatf("regs.txt line %0d: irq not raised in %0d cycles", number, count));
                break;
              end
            end
          end
        end
        "D": begin
          if (words.size() == 2 && parse_dec(words[1], count)) begin
            ok = 1'b1;
            repeat (count) @(posedge clk);
          end
        end
        "X": begin
          if (words.size() == 1) begin
            ok = 1'b1;
            note($sformatf("regs.txt line %0d: reset", number));
            apply_reset(u_axil.random.range(1, 6));
          end
        end
        default: ;
      endcase
      if (!ok) begin
        fail($sformatf("regs.txt line %0d not understood: %s", number, line));
      end
    end
    $fclose(file);
  endtask

  // Test sequence
  initial begin
    rst_n = 1'b1;
    finished = 1'b0;
    max_cycles = 0;
    pair_armed = 1'b0;
    pair_address = '0;
    pair_data = '0;
    watch_low = '0;
    watch_high = '0;
    foreach (ring_enabled[ring]) begin
      ring_enabled[ring] = 1'b0;
      ring_cq_base[ring] = '0;
      ring_sq_base[ring] = '0;
      ring_size[ring] = '0;
      ring_context[ring] = '0;
    end

    // Assert reset before the first edge so that every flop sees it
    #1 rst_n = 1'b0;

    // Reset copies in random-start runs
    // A copy that starts at 0 makes no falling edge when rst_n asserts, so its
    // unit would keep its random state until the first clock edge. We pulse
    // every copy high and let it fall, which clears each unit as the
    // level-sensitive clear does in silicon. Unlike leaving the synchronizer
    // out of the random part or skipping the checkers' first edge, this keeps
    // the whole start state random and every check from the first edge. The
    // release is forked so that the sequence goes on in this time step, as the
    // entropy model takes its limits on this edge of rst_n.
    // A gate-level run has no synchronizer instance to reach, and it starts
    // from unknown state rather than a random one.
`ifndef APY_GATE_CORES
`ifndef APY_GATE_MACS
    if ($test$plusargs("tb_random_start")) begin
      force u_dut.u_rst_sync.rst_n_sync = '1;
      fork
        #1 release u_dut.u_rst_sync.rst_n_sync;
      join_none
    end
`endif
`endif

    verbose = $test$plusargs("tb_verbose");
    keep_going = $test$plusargs("tb_keep_going");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("vectors=%s", folder)) begin
      test_name = "unnamed";
      fail("no +vectors=DIR given");
    end else begin
      while (folder.len() > 1 && folder.getc(
          folder.len() - 1
      ) == "/") begin
        folder = folder.substr(0, folder.len() - 2);
      end
      test_name = folder;
      for (int i = folder.len() - 1; i >= 0; i--) begin
        if (folder.getc(i) == "/") begin
          test_name = folder.substr(i + 1, folder.len() - 1);
          break;
        end
      end
`ifdef APY_RNS_MACS
      note($sformatf("test %s, macs %0d, seed %0d", test_name, MACS, seed));
`else
      note($sformatf("test %s, cores %0d, lanes %0d, seed %0d", test_name, CORES, LANES, seed));
`endif
      if (read_meta({folder, "/meta.txt"}) && u_mem.load(folder) && u_check.load(folder) &&
          load_quiet(folder)) begin
        repeat (u_axil.random.range(2, 8)) @(posedge clk);
        rst_n <= 1'b1;
        u_axil.arm_first_access();
        run_script({folder, "/regs.txt"});

        // Let late traffic show itself before the final count
        if (!stopping()) begin
          repeat (DRAIN_CYCLES) @(posedge clk);
          u_check.finish();
`ifndef APY_RNS_MACS
          u_quiet.finish();
`endif
        end
      end
    end

    if (fail_count == 0) begin
      finished = 1'b1;
      report(1'b1);
      $finish;
    end
    if (keep_going) begin
      stop_failed();
    end
    wait (finished);
  end

endmodule
