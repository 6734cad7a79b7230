// DMA after a bus error: a command of the job behind the failing one offers no AR or AW after the
// error response, whatever the response delay
module tb_dma;
  import apy_pkg::*;
  import apy_dma_pkg::*;

  localparam int unsigned CORES = 1;
  localparam int unsigned DELAYS = 160;
  localparam int unsigned RUN_LIMIT = 4000;
  localparam logic [63:0] FAILING_BASE = 64'h0001_0000;
  localparam logic [63:0] LATER_BASE = 64'h0002_0000;
  localparam int unsigned LATER_BEATS = 128;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // AXI4 manager port
  logic [3:0] m_axi_awid, m_axi_arid, m_axi_awcache, m_axi_arcache, m_axi_bid, m_axi_rid;
  logic [63:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  logic m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic [255:0] m_axi_wdata, m_axi_rdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_bvalid, m_axi_bready, m_axi_arvalid, m_axi_arready;
  logic m_axi_rlast, m_axi_rvalid, m_axi_rready;

  // Dispatcher, cores and network
  logic disp_dma_ctl_valid, dma_disp_ctl_ready, dma_disp_rsp_valid;
  ctl_cmd_t disp_dma_ctl;
  ctl_rsp_t dma_disp_rsp;
  logic [CORES-1:0] core_dma_cmd_valid, dma_core_cmd_ready;
  dma_cmd_t [CORES-1:0] core_dma_cmd;
  logic [CORES-1:0] core_dma_seed_valid, dma_core_seed_ready;
  dma_cmd_t [CORES-1:0] core_dma_seed;
  logic [CORES-1:0] core_dma_land_credit;
  logic [CORES-1:0] core_dma_abort_valid, core_dma_abort_job_id, dma_core_abort_done;
  logic [CORES-1:0][1:0] dma_core_bus_error;
  flit_t dma_noc_req_flit, noc_dma_rsp_flit;
  logic dma_noc_req_valid, noc_dma_req_credit, noc_dma_rsp_valid, dma_noc_rsp_credit;

  apy_dma #(
      .CORES(CORES)
  ) dut (
      .*
  );

  assign disp_dma_ctl_valid    = 1'b0;
  assign disp_dma_ctl          = '0;
  assign core_dma_abort_valid  = '0;
  assign core_dma_abort_job_id = '0;

  // One case: a failing command and a later one of the same job
  typedef struct {
    string   name;
    dma_op_e failing_op;
    int      failing_beats;
    dma_op_e later_op;
    bit      later_seed;
  } case_t;

  case_t cases[$];

  typedef struct {
    logic [3:0]  id;
    int unsigned beats;
    bit          error;
    longint      due;
  } burst_t;

  longint cycle;
  int errors;
  int delay;
  int offered_later;
  int offered_late;
  int failing_bursts;
  int failing_offers;
  longint error_cycle;
  bit error_seen;
  bit failing_error_sent;
  bit notice_failing;
  bit notice_failing_error;
  bit notice_later;
  bit notice_later_error;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t b_queue[$];
  int r_beat;
  int w_beat;
  longint land_due[$];
  flit_t rsp_queue[$];
  int rsp_credits;
  dma_cmd_t cmd_queue[$];
  dma_cmd_t seed_queue[$];
  bit ar_wait_q;
  bit aw_wait_q;

  function automatic bit in_range(input logic [63:0] addr, input logic [63:0] base,
                                  input int beats);
    return (addr >= base) && (addr < base + 64'(beats) * 64'd32);
  endfunction

  function automatic dma_cmd_t command(input dma_op_e op, input logic [3:0] tag,
                                       input logic [63:0] addr, input int beats);
    dma_cmd_t value;
    value            = '0;
    value.op         = op;
    value.job_id     = 1'b0;
    value.tag        = tag;
    value.host_addr  = addr;
    value.beats      = BEAT_COUNT_W'(beats);
    value.local_addr = 16'h0100;
    return value;
  endfunction

  // Host memory, cores and network, sampled on the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
    end else begin
      cycle++;

      // Address offers, checked on the cycle they are first raised
      if (m_axi_arvalid && !ar_wait_q) begin
        if (in_range(m_axi_araddr, LATER_BASE, LATER_BEATS)) begin
          offered_later++;
          if (error_seen && (cycle > error_cycle)) offered_late++;
        end
        if (in_range(m_axi_araddr, FAILING_BASE, 64)) failing_offers++;
      end
      if (m_axi_awvalid && !aw_wait_q) begin
        if (in_range(m_axi_awaddr, LATER_BASE, LATER_BEATS)) begin
          offered_later++;
          if (error_seen && (cycle > error_cycle)) offered_late++;
        end
        if (in_range(m_axi_awaddr, FAILING_BASE, 64)) failing_offers++;
      end
      ar_wait_q = m_axi_arvalid && !m_axi_arready;
      aw_wait_q = m_axi_awvalid && !m_axi_awready;

      // Only the failing command's first burst is answered in error
      if (m_axi_arvalid && m_axi_arready) begin
        bit failing;
        failing = (m_axi_araddr == FAILING_BASE);
        read_queue.push_back('{id: m_axi_arid, beats: m_axi_arlen + 1, error: failing,
                               due: cycle + (failing ? delay : 2)});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_queue.push_back('{id: m_axi_awid, beats: m_axi_awlen + 1,
                                error: (m_axi_awaddr == FAILING_BASE), due: 0});
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rresp[1] && !error_seen) begin
          error_seen  = 1'b1;
          error_cycle = cycle;
        end
        if (r_beat + 1 == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast != (w_beat + 1 == write_queue[0].beats)) begin
          $error("WLAST on beat %0d of %0d", w_beat, write_queue[0].beats);
          errors++;
        end
        if (m_axi_wlast) begin
          burst_t done;
          done     = write_queue.pop_front();
          done.due = cycle + (done.error ? delay : 2);
          b_queue.push_back(done);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp[1] && !error_seen) begin
          error_seen  = 1'b1;
          error_cycle = cycle;
        end
        void'(b_queue.pop_front());
      end

      // Network: flits to the core return their landing credit, reads are answered
      if (dma_noc_req_valid) begin
        flit_t flit;
        flit = dma_noc_req_flit;
        if (flit.hdr.dst.kind == NODE_CORE) land_due.push_back(cycle + 3);
        unique case (flit.hdr.ftype)
          FLIT_NOTICE: begin
            if (flit.hdr.tag == 4'd1) begin
              notice_failing = 1'b1;
              notice_failing_error = flit.data[0];
            end else begin
              notice_later = 1'b1;
              notice_later_error = flit.data[0];
            end
          end
          FLIT_SPAD_RD: begin
            flit_t answer;
            answer = flit;
            answer.hdr.ftype = FLIT_SPAD_RD_DATA;
            answer.hdr.dst = dma_node();
            answer.data = {8{$urandom()}};
            rsp_queue.push_back(answer);
          end
          FLIT_KEY_RD: begin
            flit_t answer;
            answer = flit;
            answer.hdr.ftype = FLIT_KEY_RD_DATA;
            answer.hdr.dst = dma_node();
            answer.hdr.last = 1'b0;
            answer.data = {8{$urandom()}};
            rsp_queue.push_back(answer);
            answer.hdr.last = 1'b1;
            rsp_queue.push_back(answer);
          end
          FLIT_KEY_WR: begin
            if (flit.hdr.last) begin
              flit_t answer;
              answer = flit;
              answer.hdr.ftype = FLIT_KEY_WR_ACK;
              answer.hdr.dst = dma_node();
              answer.data = '0;
              rsp_queue.push_back(answer);
            end
          end
          default: ;
        endcase
      end
      if (noc_dma_rsp_valid) rsp_credits--;
      if (dma_noc_rsp_credit) rsp_credits++;
      if (core_dma_land_credit[0]) void'(land_due.pop_front());
      if (core_dma_cmd_valid[0] && dma_core_cmd_ready[0]) void'(cmd_queue.pop_front());
      if (core_dma_seed_valid[0] && dma_core_seed_ready[0]) void'(seed_queue.pop_front());
    end
  end

  // Inputs change between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      m_axi_arready        <= 1'b0;
      m_axi_awready        <= 1'b0;
      m_axi_wready         <= 1'b0;
      m_axi_rvalid         <= 1'b0;
      m_axi_bvalid         <= 1'b0;
      core_dma_cmd_valid   <= '0;
      core_dma_seed_valid  <= '0;
      core_dma_land_credit <= '0;
      noc_dma_req_credit   <= 1'b0;
      noc_dma_rsp_valid    <= 1'b0;
    end else begin
      m_axi_arready <= 1'b1;
      m_axi_awready <= 1'b1;
      m_axi_wready  <= 1'b1;

      m_axi_rvalid  <= (read_queue.size() != 0) && (read_queue[0].due <= cycle);
      if (read_queue.size() != 0) begin
        m_axi_rid   <= read_queue[0].id;
        m_axi_rdata <= {8{$urandom()}};
        m_axi_rresp <= (read_queue[0].error && (r_beat == 0)) ? 2'b10 : 2'b00;
        m_axi_rlast <= (r_beat + 1 == read_queue[0].beats);
      end

      m_axi_bvalid <= (b_queue.size() != 0) && (b_queue[0].due <= cycle);
      if (b_queue.size() != 0) begin
        m_axi_bid   <= b_queue[0].id;
        m_axi_bresp <= b_queue[0].error ? 2'b10 : 2'b00;
      end

      core_dma_cmd_valid[0]   <= (cmd_queue.size() != 0);
      core_dma_cmd[0]         <= (cmd_queue.size() != 0) ? cmd_queue[0] : '0;
      core_dma_seed_valid[0]  <= (seed_queue.size() != 0);
      core_dma_seed[0]        <= (seed_queue.size() != 0) ? seed_queue[0] : '0;
      core_dma_land_credit[0] <= (land_due.size() != 0) && (land_due[0] <= cycle);
      noc_dma_req_credit      <= dma_noc_req_valid;

      noc_dma_rsp_valid <= (rsp_queue.size() != 0) && (rsp_credits > 0);
      if ((rsp_queue.size() != 0) && (rsp_credits > 0)) begin
        noc_dma_rsp_flit <= rsp_queue.pop_front();
      end
    end
  end

  task automatic run_case(input case_t test, input int response_delay);
    dma_cmd_t later;

    rst_n = 1'b0;
    delay = response_delay;
    offered_later = 0;
    offered_late = 0;
    failing_offers = 0;
    error_seen = 1'b0;
    error_cycle = 0;
    notice_failing = 1'b0;
    notice_failing_error = 1'b0;
    notice_later = 1'b0;
    notice_later_error = 1'b0;
    read_queue.delete();
    write_queue.delete();
    b_queue.delete();
    land_due.delete();
    rsp_queue.delete();
    cmd_queue.delete();
    seed_queue.delete();
    r_beat = 0;
    w_beat = 0;
    rsp_credits = DMA_INIT_RX_DEPTH;
    ar_wait_q = 1'b0;
    aw_wait_q = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    failing_bursts = (test.failing_beats + 15) / 16;
    cmd_queue.push_back(command(test.failing_op, 4'd1, FAILING_BASE, test.failing_beats));
    later = command(test.later_op, 4'd2, LATER_BASE, LATER_BEATS);
    // The later command is offered once the failing one is taken, as a core would
    while (cmd_queue.size() != 0) @(posedge clk);
    if (test.later_seed) seed_queue.push_back(later);
    else cmd_queue.push_back(later);

    for (int i = 0; i < RUN_LIMIT && !(notice_failing && notice_later); i++) @(posedge clk);
    repeat (20) @(posedge clk);

    if (!(notice_failing && notice_later)) begin
      $error("%s, delay %0d: notices missing (failing %0b, later %0b)", test.name, delay,
             notice_failing, notice_later);
      errors++;
    end
    if (!error_seen) begin
      $error("%s, delay %0d: no error response seen", test.name, delay);
      errors++;
    end
    if (!notice_failing_error || notice_later_error) begin
      $error("%s, delay %0d: notice errors %0b and %0b, expected 1 and 0", test.name, delay,
             notice_failing_error, notice_later_error);
      errors++;
    end
    if (failing_offers != failing_bursts) begin
      $error("%s, delay %0d: %0d of the failing command's %0d bursts offered", test.name, delay,
             failing_offers, failing_bursts);
      errors++;
    end
    if (offered_late != 0) begin
      $error("%s, delay %0d: %0d bursts of the later command offered after the error response",
             test.name, delay, offered_late);
      errors++;
    end
  endtask

  initial begin
    rst_n                = 1'b0;
    errors               = 0;
    m_axi_arready        = 1'b0;
    m_axi_awready        = 1'b0;
    m_axi_wready         = 1'b0;
    m_axi_rvalid         = 1'b0;
    m_axi_bvalid         = 1'b0;
    core_dma_cmd_valid   = '0;
    core_dma_seed_valid  = '0;
    core_dma_land_credit = '0;
    noc_dma_req_credit   = 1'b0;
    noc_dma_rsp_valid    = 1'b0;
    cases.push_back('{"HLOAD then HLOAD", DMA_HLOAD, 8, DMA_HLOAD, 1'b0});
    cases.push_back('{"HLOAD then HSTORE", DMA_HLOAD, 8, DMA_HSTORE, 1'b0});
    cases.push_back('{"HSTORE then HLOAD", DMA_HSTORE, 32, DMA_HLOAD, 1'b0});
    cases.push_back('{"HSTORE then HSTORE", DMA_HSTORE, 32, DMA_HSTORE, 1'b0});
    cases.push_back('{"HLOAD then KEYLOAD", DMA_HLOAD, 8, DMA_KEYLOAD, 1'b0});
    cases.push_back('{"HSTORE then KEYSTORE", DMA_HSTORE, 32, DMA_KEYSTORE, 1'b0});
    cases.push_back('{"KEYLOAD then program", DMA_KEYLOAD, 32, DMA_PROG, 1'b0});
    cases.push_back('{"KEYSTORE then seeds", DMA_KEYSTORE, 32, DMA_SEED, 1'b1});
    cases.push_back('{"program then HLOAD", DMA_PROG, 8, DMA_HLOAD, 1'b0});
    cases.push_back('{"seeds then KEYSTORE", DMA_SEED, 16, DMA_KEYSTORE, 1'b0});

    foreach (cases[c]) begin
      int later_total;
      later_total = 0;
      for (int d = 0; d < DELAYS; d++) begin
        run_case(cases[c], d);
        later_total += offered_later;
      end
      // The sweep only shows something if the later command did reach the bus
      if (later_total == 0) begin
        $error("%s: the later command never offered a burst", cases[c].name);
        errors++;
      end
      $display("%s: %0d bursts of the later command offered before the error response",
               cases[c].name, later_total);
    end

    if (errors != 0) $fatal(1, "tb_dma FAIL with %0d errors", errors);
    $display("tb_dma PASS: %0d cases, %0d response delays each", cases.size(), DELAYS);
    $finish;
  end

endmodule
