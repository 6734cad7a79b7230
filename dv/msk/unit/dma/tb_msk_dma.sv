// Mask DMA alone: a job's later commands behind a failing transfer
module tb_msk_dma;
  import apy_pkg::*;
  import apy_msk_pkg::*;

  localparam int unsigned TIMEOUT = 20000;
  localparam logic [31:0] SHARE_OFFSET = 32'h0010_0000;
  localparam int unsigned COMMANDS = 2;

  logic clk;
  logic rst_n;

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

  logic ctl_ready;
  logic ctl_rsp_valid;
  ctl_rsp_t ctl_rsp;
  logic cmd_valid;
  logic cmd_ready;
  dma_cmd_t cmd;
  logic seed_ready;
  logic abort_done;
  logic [1:0] bus_error;
  flit_t [SHARES-1:0] req_flit;
  logic [SHARES-1:0] req_valid;
  logic [SHARES-1:0] land_credit;
  flit_t [SHARES-1:0] rsp_flit;
  logic [SHARES-1:0] rsp_valid;
  logic [SHARES-1:0] rsp_credit;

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
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .ctrl_dma_ctl_valid   (1'b0),
      .dma_ctrl_ctl_ready   (ctl_ready),
      .ctrl_dma_ctl         ('0),
      .dma_ctrl_rsp_valid   (ctl_rsp_valid),
      .dma_ctrl_rsp         (ctl_rsp),
      .ctrl_dma_share_offset({SHARE_OFFSET, SHARE_OFFSET}),
      .ctrl_dma_job_halt    (2'b00),
      .core_dma_cmd_valid   (cmd_valid),
      .dma_core_cmd_ready   (cmd_ready),
      .core_dma_cmd         (cmd),
      .core_dma_seed_valid  (1'b0),
      .dma_core_seed_ready  (seed_ready),
      .core_dma_seed        ('0),
      .core_dma_abort_valid (1'b0),
      .core_dma_abort_job_id(1'b0),
      .dma_core_abort_done  (abort_done),
      .dma_core_bus_error   (bus_error),
      .dma_core_req_flit    (req_flit),
      .dma_core_req_valid   (req_valid),
      .core_dma_land_credit (land_credit),
      .core_dma_rsp_flit    (rsp_flit),
      .core_dma_rsp_valid   (rsp_valid),
      .dma_core_rsp_credit  (rsp_credit)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Scenario settings
  int unsigned read_latency;
  int unsigned write_latency;
  logic [63:0] error_addr;
  dma_cmd_t commands[COMMANDS];
  logic [63:0] range_base[COMMANDS];
  logic [63:0] range_size[COMMANDS];
  int unsigned cmd_next;
  int unsigned failing;
  int unsigned cycle;
  int unsigned error_cycle;
  bit error_seen;
  int unsigned late_offers;
  int unsigned bursts[COMMANDS];
  int unsigned notices[COMMANDS];
  bit notice_error[COMMANDS];
  int unsigned early_notices;
  int unsigned errors;

  // Host memory. Bursts are answered in order, each after its latency, and a
  // burst at error_addr is answered SLVERR.
  typedef struct {
    int unsigned due;
    logic [63:0] addr;
    int unsigned beats;
  } burst_t;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t b_queue[$];

  assign cmd_valid = rst_n && (cmd_next < COMMANDS);
  assign cmd = (cmd_next < COMMANDS) ? commands[cmd_next] : '0;

  function automatic int command_of(input logic [63:0] addr);
    for (int c = 0; c < COMMANDS; c++) begin
      if ((addr >= range_base[c]) && (addr < range_base[c] + range_size[c])) return c;
      if (commands[c].local_addr[apy_seq_pkg::LOCAL_TWO_SHARES]
          && (addr >= range_base[c] + 64'(SHARE_OFFSET))
          && (addr < range_base[c] + 64'(SHARE_OFFSET) + range_size[c])) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Bursts of a command offered or on the bus and not yet answered
  function automatic bit outstanding(input int c);
    if (m_axi_arvalid && (command_of(m_axi_araddr) == c)) return 1'b1;
    if (m_axi_awvalid && (command_of(m_axi_awaddr) == c)) return 1'b1;
    foreach (read_queue[i]) if (command_of(read_queue[i].addr) == c) return 1'b1;
    foreach (write_queue[i]) if (command_of(write_queue[i].addr) == c) return 1'b1;
    foreach (b_queue[i]) if (command_of(b_queue[i].addr) == c) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned read_beat;
  logic arvalid_q;
  logic arready_q;
  logic awvalid_q;
  logic awready_q;

  assign m_axi_arready = 1'b1;
  assign m_axi_awready = 1'b1;
  assign m_axi_wready = 1'b1;
  assign m_axi_rid = '0;
  assign m_axi_bid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      b_queue.delete();
      read_beat <= 0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= '0;
      m_axi_rdata <= '0;
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= '0;
      arvalid_q <= 1'b0;
      awvalid_q <= 1'b0;
    end else begin
      arvalid_q <= m_axi_arvalid && !m_axi_arready;
      awvalid_q <= m_axi_awvalid && !m_axi_awready;
      if (m_axi_arvalid && m_axi_arready) begin
        read_queue.push_back('{cycle + read_latency, m_axi_araddr, m_axi_arlen + 1});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_queue.push_back('{0, m_axi_awaddr, m_axi_awlen + 1});
      end

      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= '0;
      if ((read_queue.size() != 0) && (read_queue[0].due <= cycle)) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rdata <= {8{read_queue[0].addr[31:0] + 32'(read_beat)}};
        m_axi_rresp <= (read_queue[0].addr == error_addr) ? 2'b10 : 2'b00;
        if (read_beat + 1 == read_queue[0].beats) begin
          m_axi_rlast <= 1'b1;
          read_beat <= 0;
          void'(read_queue.pop_front());
        end else begin
          read_beat <= read_beat + 1;
        end
      end

      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        b_queue.push_back('{cycle + write_latency, write_queue[0].addr, write_queue[0].beats});
        void'(write_queue.pop_front());
      end
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= '0;
      if ((b_queue.size() != 0) && (b_queue[0].due <= cycle)) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp <= (b_queue[0].addr == error_addr) ? 2'b10 : 2'b00;
        void'(b_queue.pop_front());
      end
    end
  end

  // Target ports: every flit gives its credit back two cycles later, and every
  // ask is answered three cycles later
  logic [SHARES-1:0][3:0] credit_pipe;
  logic [SHARES-1:0][2:0] answer_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_pipe <= '0;
      answer_pipe <= '0;
    end else begin
      for (int s = 0; s < SHARES; s++) begin
        credit_pipe[s] <= {credit_pipe[s][2:0], req_valid[s]};
        answer_pipe[s] <= {answer_pipe[s][1:0], req_valid[s] && (req_flit[s].hdr.ftype == FLIT_SPAD_RD)};
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SHARES; s++) begin
      land_credit[s] = credit_pipe[s][1];
      rsp_valid[s] = answer_pipe[s][2];
      rsp_flit[s] = '0;
      rsp_flit[s].data = {8{32'(s + 1)}};
    end
  end

  // Command queue and the checks
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      cmd_next <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cmd_valid && cmd_ready) cmd_next <= cmd_next + 1;

      // An address offered in a cycle after an error response
      if (m_axi_arvalid && !arvalid_q) begin
        automatic int c = command_of(m_axi_araddr);
        if (c >= 0) bursts[c]++;
        if (error_seen && (c > int'(failing))) late_offers++;
      end
      if (m_axi_awvalid && !awvalid_q) begin
        automatic int c = command_of(m_axi_awaddr);
        if (c >= 0) bursts[c]++;
        if (error_seen && (c > int'(failing))) late_offers++;
      end
      if ((m_axi_rvalid && m_axi_rresp[1]) || (m_axi_bvalid && m_axi_bresp[1])) begin
        if (!error_seen) error_cycle <= cycle;
        error_seen <= 1'b1;
      end

      for (int s = 0; s < SHARES; s++) begin
        if (req_valid[s] && (req_flit[s].hdr.ftype == FLIT_NOTICE)) begin
          automatic int c = req_flit[s].hdr.tag - 1;
          notices[c]++;
          notice_error[c] = notice_error[c] || req_flit[s].data[0];
          if (outstanding(c)) early_notices++;
        end
      end
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $display("FAIL: %s", what);
      errors++;
    end
  endtask

  function automatic dma_cmd_t command(input dma_op_e op, input int unsigned tag,
                                       input logic [63:0] addr, input int unsigned beats,
                                       input bit two_shares);
    dma_cmd_t c;
    c = '0;
    c.op = op;
    c.job_id = 1'b0;
    c.tag = 4'(tag);
    c.host_addr = addr;
    c.beats = BEAT_COUNT_W'(beats);
    c.local_addr[apy_seq_pkg::LOCAL_TWO_SHARES] = two_shares;
    return c;
  endfunction

  // One scenario: two commands of job 0, the first failing in the burst at
  // error_at. Returns once both notices are in.
  task automatic run(input string name, input dma_cmd_t first, input dma_cmd_t second,
                     input logic [63:0] error_at, input int unsigned first_bursts,
                     input int unsigned rlat, input int unsigned wlat);
    int unsigned waited;
    rst_n = 1'b0;
    commands[0] = first;
    commands[1] = second;
    for (int c = 0; c < COMMANDS; c++) begin
      range_base[c] = commands[c].host_addr;
      range_size[c] = 64'(commands[c].beats) * 32;
      bursts[c] = 0;
      notices[c] = 0;
      notice_error[c] = 1'b0;
    end
    error_addr = error_at;
    read_latency = rlat;
    write_latency = wlat;
    failing = 0;
    error_seen = 1'b0;
    late_offers = 0;
    early_notices = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    waited = 0;
    while (((notices[0] == 0) || (notices[1] == 0)) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    check(waited < TIMEOUT, {name, ": a notice never came"});
    check(error_seen, {name, ": no error response"});
    check(bus_error[0] == 1'b0, {name, ": error report left high"});
    check(late_offers == 0, $sformatf("%s: %0d bursts of the later command offered after the error",
                                      name, late_offers));
    check(bursts[0] == first_bursts, $sformatf("%s: failing command issued %0d of %0d bursts", name,
                                               bursts[0], first_bursts));
    check((notices[0] == 1) && notice_error[0], {name, ": failing command's notice"});
    check((notices[1] == 1) && !notice_error[1], {name, ": later command's notice"});
    check(early_notices == 0, {name, ": a notice came ahead of its command's responses"});
    check(!u_dma.rd_job_busy[0] && !u_dma.wr_job_busy[0], {name, ": work left in the DMA"});
    check((read_queue.size() == 0) && (b_queue.size() == 0), {name, ": bursts left on the bus"});
    $display("%s: error at cycle %0d, later command issued %0d bursts", name, error_cycle,
             bursts[1]);
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;

    // A store fails on its first burst while a long load walks
    run("store", command(DMA_HSTORE, 1, 64'h0001_0000, 64, 1'b0),
        command(DMA_HLOAD, 2, 64'h0002_0000, 512, 1'b0), 64'h0001_0000, 4, 200, 10);

    // A load fails in share 1 while a store behind it walks
    run("load share 1, store", command(DMA_HLOAD, 1, 64'h0003_0000, 32, 1'b1),
        command(DMA_HSTORE, 2, 64'h0004_0000, 512, 1'b0), 64'h0003_0000 + 64'(SHARE_OFFSET) + 64'h200,
        4, 150, 10);

    // A load fails in share 1 while a second load walks
    run("load share 1, load", command(DMA_HLOAD, 1, 64'h0005_0000, 32, 1'b1),
        command(DMA_HLOAD, 2, 64'h0006_0000, 512, 1'b1), 64'h0005_0000 + 64'(SHARE_OFFSET) + 64'h200,
        4, 300, 10);

    // A program fetch fails while a store walks
    run("program fetch, store", command(DMA_PROG, 1, 64'h0007_0000, 64, 1'b0),
        command(DMA_HSTORE, 2, 64'h0008_0000, 512, 1'b0), 64'h0007_0000 + 64'h400, 4, 150, 10);

    if (errors == 0) $display("tb_msk_dma PASS");
    else $display("tb_msk_dma FAIL: %0d errors", errors);
    $finish;
  end

endmodule
