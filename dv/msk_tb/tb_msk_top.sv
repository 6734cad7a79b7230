// Top-level testbench of apy_msk_top, driven by the Mask model's vectors
`ifndef APY_MSK_LANES
`define APY_MSK_LANES 2
`endif

module tb_msk_top;
  import tb_pkg::*;

  localparam int unsigned LANES = `APY_MSK_LANES;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned STOP_DELAY = 20;
  localparam int unsigned RING_BASE = 'h100;
  localparam int unsigned RING_STRIDE = 'h40;
  localparam logic [11:0] RING_SQ_BASE_LO = 12'h00;
  localparam logic [11:0] RING_SQ_BASE_HI = 12'h04;
  localparam logic [11:0] RING_CQ_BASE_LO = 12'h08;
  localparam logic [11:0] RING_CQ_BASE_HI = 12'h0c;
  localparam logic [11:0] RING_SIZE = 12'h10;
  localparam logic [11:0] RING_CONTROL = 12'h18;
  localparam logic [31:0] CONTROL_ABORT = 32'h2;

  // Testbench registers, above the block's map
  localparam logic [31:0] TB_REGISTER_BASE = 32'h1_0000;
  localparam logic [31:0] TB_REGISTER_END = 32'h1_00ff;
  localparam logic [31:0] TB_PROFILE = 32'h1_0000;
  localparam logic [31:0] TB_HOLD = 32'h1_0004;
  localparam logic [31:0] TB_PORT = 32'h1_0008;
  localparam logic [31:0] TB_RELEASE = 32'h1_0014;
  localparam logic [31:0] TB_WATCH_LOW_LO = 32'h1_0020;
  localparam logic [31:0] TB_WATCH_LOW_HI = 32'h1_0024;
  localparam logic [31:0] TB_WATCH_HIGH_LO = 32'h1_0028;
  localparam logic [31:0] TB_WATCH_HIGH_HI = 32'h1_002c;
  localparam logic [31:0] TB_WATCH_ADD = 32'h1_0030;
  localparam logic [31:0] TB_WATCH_ARM = 32'h1_0034;
  localparam logic [31:0] TB_DELAY = 32'h1_0040;
  localparam logic [31:0] TB_ENTROPY_GAP = 32'h1_0048;
  localparam logic [31:0] TB_ENTROPY_LIMIT = 32'h1_004c;
  localparam logic [31:0] TB_CYCLES_MARK = 32'h1_0050;
  localparam logic [31:0] TB_READ_MARK = 32'h1_0054;
  localparam logic [31:0] TB_ENTROPY_OFFER = 32'h1_0058;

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

  // Entropy port
  logic entropy_valid;
  logic entropy_ready;
  logic [31:0] entropy_data;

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

  // From a random start state a flop clears only on the first clock edge,
  // so the reset and unknown-value checks begin after it
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Block
  apy_msk_top #(
      .LANES(LANES)
  ) u_dut (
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
      .irq           (irq),
      .entropy_valid (entropy_valid),
      .entropy_ready (entropy_ready),
      .entropy_data  (entropy_data)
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

  // Entropy source
  tb_msk_entropy u_entropy (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_reset     (in_reset),
      .started      (started_q),
      .entropy_valid(entropy_valid),
      .entropy_data (entropy_data),
      .entropy_ready(entropy_ready)
  );

  // Checkers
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

  tb_msk_port u_port (
      .clk          (clk),
      .in_reset     (in_reset),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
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
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Trace compared between the simulators
  tb_msk_trace u_trace (
      .clk           (clk),
      .in_reset      (in_reset),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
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
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq),
      .entropy_valid (entropy_valid),
      .entropy_ready (entropy_ready)
  );

  // One ID on both channels, so ID and response order are the port checker's
  tb_axi_sva #(
      .UNIQUE_IDS   (1'b0),
      .RREADY_ALWAYS(1'b1)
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

  // Test state
  string test_name;
  string folder;
  longint unsigned seed;
  longint unsigned max_cycles;
  bit finished;
  logic [63:0] watch_low;
  logic [63:0] watch_high;

  function automatic void report(input bit passed);
    $display(
        "tb: cycles %0d, writes checked %0d (%0d without strobes), completions %0d, register accesses %0d",
        cycle_count, writes_checked, writes_null, completions_seen, u_axil.accesses);
    if (u_check.optional_total != 0) begin
      $display("tb: optional writes seen %0d of %0d", u_check.optional_seen,
               u_check.optional_total);
    end
    if (u_port.sums_total != 0) begin
      $display("tb: beats checked by range and share sum %0d of %0d", u_port.sums_checked,
               u_port.sums_total);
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

  // Stop shortly after the first failure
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
    string line;
    string words[$];
    longint unsigned value;
    longint unsigned lanes;
    longint unsigned latency_min;
    longint unsigned latency_max;
    bit seen_latency_min;
    bit seen_latency_max;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail({"cannot open ", path});
      return 1'b0;
    end
    lanes = 0;
    max_cycles = 0;
    latency_min = 0;
    latency_max = 0;
    seen_latency_min = 1'b0;
    seen_latency_max = 1'b0;
    while (read_line(
        file, line
    )) begin
      split_words(line, words);
      if (words.size() == 0) begin
        continue;
      end
      if (words.size() != 2 || !parse_dec(words[1], value)) begin
        fail({"meta.txt line not understood: ", line});
        $fclose(file);
        return 1'b0;
      end
      case (words[0])
        "lanes": lanes = value;
        "max_cycles": max_cycles = value;
        "seed": ;
        "read_latency_min": begin
          latency_min = value;
          seen_latency_min = 1'b1;
        end
        "read_latency_max": begin
          latency_max = value;
          seen_latency_max = 1'b1;
        end
        default: begin
          fail({"meta.txt has unknown key ", words[0]});
          $fclose(file);
          return 1'b0;
        end
      endcase
    end
    $fclose(file);
    if (lanes != 64'(LANES) || max_cycles == 0) begin
      fail($sformatf("vectors are for lanes %0d, the build has lanes %0d (max_cycles %0d)", lanes,
                     LANES, max_cycles));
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
  endfunction

  // Ring bases and sizes as the script sets them, for the checkers
  function automatic void follow_ring_write(input logic [11:0] address, input logic [31:0] data);
    int unsigned ring;
    logic [11:0] offset;
    if (int'(address) < RING_BASE || int'(address) >= RING_BASE + RINGS * RING_STRIDE) begin
      return;
    end
    ring   = (int'(address) - RING_BASE) / RING_STRIDE;
    offset = 12'((int'(address) - RING_BASE) % RING_STRIDE);
    if (offset == RING_CONTROL) begin
      if (!data[0]) begin
        ring_enabled[ring] = 1'b0;
      end else if (ring_size[ring] inside {[1 : 12]}) begin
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
      default: ;
    endcase
  endfunction

  function automatic void forget_rings();
    foreach (ring_enabled[ring]) begin
      ring_enabled[ring] = 1'b0;
      ring_cq_base[ring] = '0;
      ring_sq_base[ring] = '0;
      ring_size[ring] = '0;
    end
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    forget_rings();
    u_axil.arm_first_access();
  endtask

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
      TB_DELAY: begin
        if (data[30:16] != 0 || (data[31] && watch_high < watch_low)) begin
          return 1'b0;
        end
        u_mem.request_delay(data[31], int'(data[15:0]), watch_low, watch_high);
      end
      TB_ENTROPY_GAP: u_entropy.set_gap(int'(data[15:0]), int'(data[31:16]));
      TB_ENTROPY_LIMIT: u_entropy.set_limit(longint'(data));
      TB_ENTROPY_OFFER: begin
        if (data > 32'd100) begin
          return 1'b0;
        end
        u_entropy.set_offer(int'(data));
      end
      TB_CYCLES_MARK: u_port.mark(int'(data[31:8]), int'(data[7:0]));
      TB_READ_MARK: begin
        if (data != 32'd1 || watch_high < watch_low) begin
          return 1'b0;
        end
        u_port.mark_read(watch_low, watch_high);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // A testbench read takes one cycle, at the falling edge, when host memory
  // has finished the rising edge's work
  task automatic script_read(input logic [255:0] address, input bit quiet,
                             output logic [31:0] value, output bit ok);
    ok = 1'b1;
    value = '0;
    if (!is_tb_register(address)) begin
      u_axil.read(address[11:0], value);
      return;
    end
    @(negedge clk);
    if (address[31:0] == TB_PORT) begin
      value = {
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
    end else if (address[31:0] == TB_READ_MARK) begin
      value = {u_port.read_mark_seen, 31'd0};
    end else begin
      ok = 1'b0;
    end
    @(posedge clk);
  endtask

  task automatic block_write(input logic [11:0] address, input logic [31:0] data);
    bit abort;
    abort = int'(address) >= RING_BASE && int'(address) < RING_BASE + RINGS * RING_STRIDE &&
        12'((int'(address) - RING_BASE) % RING_STRIDE) == RING_CONTROL &&
        (data & CONTROL_ABORT) != 0;
    if (abort) begin
      u_port.note_abort_begun();
    end
    u_axil.write(address, data);
    if (abort) begin
      u_mem.note_abort();
      aborts_written++;
    end
    if (u_mem.frozen || abort) begin
      note($sformatf("register write 0x%03x = 0x%08x done with %s", address, data,
                     u_mem.describe_outstanding()));
    end
    follow_ring_write(address, data);
  endtask

  function automatic logic [31:0] host_word(input logic [63:0] address);
    logic [255:0] beat;
    beat = u_mem.read_beat({address[63:5], 5'd0});
    return beat[32*address[4:2]+:32];
  endfunction

  // Poll until (value & mask) == expect; host selects a host memory word
  task automatic poll(input int number, input logic [255:0] address, input logic [31:0] expect_value,
                      input logic [31:0] mask, input longint unsigned limit, input bit host,
                      output bit ok);
    longint unsigned start;
    logic [31:0] value;
    start = cycle_count;
    ok = 1'b1;
    while (!stopping()) begin
      if (host) begin
        @(negedge clk);
        value = host_word(address[63:0]);
        @(posedge clk);
      end else begin
        script_read(address, 1'b1, value, ok);
        if (!ok) begin
          return;
        end
      end
      if ((value & mask) === expect_value) begin
        return;
      end
      if (cycle_count - start > limit) begin
        fail($sformatf("regs.txt line %0d: poll of 0x%0h timed out after %0d cycles, last 0x%08x",
                       number, address[63:0], limit, value));
        return;
      end
    end
  endtask

  // One command of regs.txt; false when it is not understood
  task automatic run_command(input int number, input string words[$], output bit ok);
    logic [255:0] address;
    logic [255:0] data;
    logic [255:0] mask;
    longint unsigned count;
    logic [31:0] value;
    bit sizes_ok;
    ok = 1'b0;
    case (words[0])
      "W": begin
        if (words.size() == 3 && parse_hex(words[1], address) && parse_hex(words[2], data) &&
            data[255:32] == 0) begin
          if (is_tb_register(address)) begin
            ok = tb_register_write(address[31:0], data[31:0]);
          end else if (address < 256'h1000) begin
            ok = 1'b1;
            block_write(address[11:0], data[31:0]);
          end
        end
      end
      "R": begin
        if (words.size() == 4 && parse_hex(words[1], address) && parse_hex(words[2], data) &&
            parse_hex(words[3], mask) && data[255:32] == 0 && mask[255:32] == 0 &&
            (address < 256'h1000 || is_tb_register(address))) begin
          script_read(address, 1'b0, value, ok);
          if (ok && (value & mask[31:0]) !== data[31:0]) begin
            fail($sformatf("regs.txt line %0d: read 0x%03x = 0x%08x, expected 0x%08x under mask 0x%08x",
                           number, address[11:0], value, data[31:0], mask[31:0]));
          end
        end
      end
      "P", "M": begin
        sizes_ok = words.size() == 5 && parse_hex(words[1], address) && parse_hex(words[2], data) &&
            parse_hex(words[3], mask) && parse_dec(words[4], count) && data[255:32] == 0 &&
            mask[255:32] == 0;
        if (sizes_ok && words[0] == "P" && (address < 256'h1000 || is_tb_register(address))) begin
          poll(number, address, data[31:0], mask[31:0], count, 1'b0, ok);
        end else if (sizes_ok && words[0] == "M" && address[255:64] == 0 && address[1:0] == 0)
        begin
          poll(number, address, data[31:0], mask[31:0], count, 1'b1, ok);
        end
      end
      "I": begin
        if (words.size() == 2 && parse_dec(words[1], count)) begin
          ok = 1'b1;
          repeat (count) begin
            if (irq || stopping()) begin
              break;
            end
            @(posedge clk);
          end
          if (!irq && !stopping()) begin
            fail($sformatf("regs.txt line %0d: irq not raised in %0d cycles", number, count));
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
  endtask

  task automatic run_script(input string path);
    int file;
    int number;
    string line;
    string words[$];
    bit ok;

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
      run_command(number, words, ok);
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
    watch_low = '0;
    watch_high = '0;
    forget_rings();

    // Reset before the first edge so that every flop sees it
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
`ifndef APY_GATE_MSK_LANES
    if ($test$plusargs("tb_random_start")) begin
      force u_dut.u_rst_sync.rst_n_sync = '1;
      fork
        #1 release u_dut.u_rst_sync.rst_n_sync;
      join_none
    end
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
      while (folder.len() > 1 && folder.getc(folder.len() - 1) == "/") begin
        folder = folder.substr(0, folder.len() - 2);
      end
      test_name = folder;
      for (int i = folder.len() - 1; i >= 0; i--) begin
        if (folder.getc(i) == "/") begin
          test_name = folder.substr(i + 1, folder.len() - 1);
          break;
        end
      end
      note($sformatf("test %s, lanes %0d, seed %0d", test_name, LANES, seed));
      if (read_meta({folder, "/meta.txt"}) && u_mem.load(folder) && u_check.load(folder) &&
          u_entropy.load(folder) && u_port.load(folder)) begin
        repeat (u_axil.random.range(2, 8)) @(posedge clk);
        rst_n <= 1'b1;
        u_axil.arm_first_access();
        run_script({folder, "/regs.txt"});

        // Late traffic shows itself before the final count
        if (!stopping()) begin
          repeat (DRAIN_CYCLES) @(posedge clk);
          u_check.finish();
          u_entropy.finish();
          u_port.finish();
        end
      end
    end

    // The trace writes the last edge's handshakes at that edge, so the run
    // ends half a cycle later in every simulator
    if (fail_count == 0) begin
      finished = 1'b1;
      report(1'b1);
      @(negedge clk);
      $finish;
    end
    if (keep_going) begin
      stop_failed();
    end
    wait (finished);
  end

endmodule
