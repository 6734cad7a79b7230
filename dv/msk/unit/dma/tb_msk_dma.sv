// Mask DMA alone: the commands of a job behind a failing transfer
module tb_msk_dma;
  import apy_pkg::*;
  import apy_msk_pkg::*;

  localparam int unsigned TIMEOUT = 40000;
  localparam logic [63:0] SHARE_OFFSET = 64'h0010_0000;
  localparam int unsigned MAX_ERRORS = 8;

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
  logic [1:0] job_halt;
  logic cmd_valid;
  logic cmd_ready;
  dma_cmd_t cmd;
  logic seed_valid;
  logic seed_ready;
  dma_cmd_t seed;
  logic abort_valid;
  logic abort_job;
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
      .ctrl_dma_share_offset({SHARE_OFFSET[31:0], SHARE_OFFSET[31:0]}),
      .ctrl_dma_job_halt    (job_halt),
      .core_dma_cmd_valid   (cmd_valid),
      .dma_core_cmd_ready   (cmd_ready),
      .core_dma_cmd         (cmd),
      .core_dma_seed_valid  (seed_valid),
      .dma_core_seed_ready  (seed_ready),
      .core_dma_seed        (seed),
      .core_dma_abort_valid (abort_valid),
      .core_dma_abort_job_id(abort_job),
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

  // Commands in queue order. A command waits for the notice of the one at
  // wait_for, as the sequencer's scoreboard makes it, and for the notice of
  // the last command of its job with its tag index.
  typedef struct {
    dma_op_e     op;
    bit          job;
    int unsigned index;
    logic [63:0] addr;
    int unsigned beats;
    bit          two;
    int          wait_for;
  } command_t;

  // A seed read, offered from the cycle given
  typedef struct {
    bit          job;
    logic [63:0] addr;
    int unsigned at;
  } seed_t;

  // An error response seen on the bus: its cycle, job and command (-1 for a
  // seed read, which every command of the job follows)
  typedef struct {
    int unsigned cycle;
    bit          job;
    int          position;
  } error_t;

  typedef struct {
    int          position;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned due;
  } burst_t;

  command_t commands[$];
  seed_t seeds[$];
  logic [63:0] error_beats[$];
  logic [63:0] delay_low[$];
  logic [63:0] delay_high[$];
  int unsigned delay_cycles[$];
  error_t errors[$];

  int unsigned read_latency;
  int unsigned write_latency;
  bit wready_random;
  int abort_after;
  bit abort_which;
  bit aborted[2];

  int unsigned cycle;
  int unsigned cmd_next;
  int unsigned seed_next;
  int unsigned failures;
  int unsigned scenario_failures;
  string scenario;

  // Per command: notices, their error bits, beats offered, own errors
  int unsigned notices[$];
  bit notice_error[$];
  int unsigned beats_offered[$];
  bit own_error[$];
  int unsigned seed_notices[2];
  bit seed_error_seen[2];

  // Cut paths seen over all scenarios
  int unsigned seen_bare;
  int unsigned seen_cancel;
  int unsigned seen_owed;
  int unsigned seen_write_walk_cut;
  int unsigned seen_share_boundary;
  int unsigned seen_hold;
  int unsigned seen_zero_now;
  int unsigned seen_zero_cut;
  int unsigned seen_drop;
  int unsigned seen_read_walk_cut;
  int unsigned seen_abort_owed;
  int unsigned seen_notice_cut;

  function automatic bit rd_flit_or_wr(input int p);
    return u_dma.rd_flit_valid[p] || u_dma.wr_flit_valid[p];
  endfunction

  task automatic fail(input string what);
    $display("FAIL: %s: cycle %0d: %s", scenario, cycle, what);
    failures++;
    scenario_failures++;
  endtask

  // Command of a host address, -1 if none
  function automatic int command_of(input logic [63:0] addr);
    foreach (commands[c]) begin
      logic [63:0] size;
      size = 64'(commands[c].beats) * 32;
      if ((addr >= commands[c].addr) && (addr < commands[c].addr + size)) return c;
      if (commands[c].two && (addr >= commands[c].addr + SHARE_OFFSET)
          && (addr < commands[c].addr + SHARE_OFFSET + size)) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int seed_of(input logic [63:0] addr);
    foreach (seeds[s]) if ((addr >= seeds[s].addr) && (addr < seeds[s].addr + 16 * 32)) return s;
    return -1;
  endfunction

  // Command p comes after the failing transfer of error e. Every other
  // command of the job comes after a failing seed read or program fetch.
  function automatic bit later(input int p, input error_t e);
    if (commands[p].job != e.job) return 1'b0;
    if (e.position < 0) return 1'b1;
    if (commands[e.position].op == DMA_PROG) return p != e.position;
    return p > e.position;
  endfunction

  // Command p comes after an error response taken before the cycle given
  function automatic bit cut_before(input int p, input int unsigned at);
    foreach (errors[i]) if ((errors[i].cycle < at) && later(p, errors[i])) return 1'b1;
    return 1'b0;
  endfunction

  function automatic dma_cmd_t command_word(input int p);
    dma_cmd_t c;
    c = '0;
    c.op = commands[p].op;
    c.job_id = commands[p].job;
    c.tag = 4'(commands[p].index);
    c.host_addr = commands[p].addr;
    c.beats = BEAT_COUNT_W'(commands[p].beats);
    c.local_addr = 16'(commands[p].index * 256);
    c.local_addr[apy_seq_pkg::LOCAL_TWO_SHARES] = commands[p].two;
    return c;
  endfunction

  // Data of the answer to an ask
  function automatic logic [255:0] answer_word(input logic job, input logic [3:0] tag,
                                               input logic share, input logic [15:0] beat);
    return {8{{8'h5a, 3'd0, job, tag, share, beat[14:0]}}};
  endfunction

  function automatic bit error_at(input logic [63:0] addr, input int unsigned beats);
    foreach (error_beats[i]) begin
      if ((error_beats[i] >= addr) && (error_beats[i] < addr + 64'(beats) * 32)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned extra_delay(input logic [63:0] addr, input int unsigned beats);
    foreach (delay_low[i]) begin
      if ((delay_low[i] < addr + 64'(beats) * 32) && (delay_high[i] >= addr)) return delay_cycles[i];
    end
    return 0;
  endfunction

  // Host memory: bursts answered in order, each after its latency, with
  // SLVERR on an error beat (R) or a burst holding one (B)
  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t b_queue[$];
  int unsigned read_beat;
  logic arvalid_q;
  logic awvalid_q;
  logic wvalid_q;
  logic [15:0] lfsr_q;

  assign m_axi_arready = 1'b1;
  assign m_axi_awready = 1'b1;
  assign m_axi_wready = !wready_random || lfsr_q[0] || lfsr_q[3];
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
      wvalid_q <= 1'b0;
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      arvalid_q <= m_axi_arvalid && !m_axi_arready;
      awvalid_q <= m_axi_awvalid && !m_axi_awready;
      wvalid_q <= m_axi_wvalid && !m_axi_wready;

      // Address offers
      if (m_axi_arvalid && !arvalid_q) check_offer("AR", m_axi_araddr, m_axi_arlen);
      if (m_axi_awvalid && !awvalid_q) check_offer("AW", m_axi_awaddr, m_axi_awlen);
      if (m_axi_arvalid && m_axi_arready) begin
        read_queue.push_back('{command_of(m_axi_araddr), m_axi_araddr, m_axi_arlen + 1,
                               cycle + read_latency + extra_delay(m_axi_araddr, m_axi_arlen + 1)});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_queue.push_back('{command_of(m_axi_awaddr), m_axi_awaddr, m_axi_awlen + 1, 0});
      end

      // W beats, each checked where it is first offered
      if (m_axi_wvalid && !wvalid_q) check_beat();
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        if (write_queue.size() == 0) begin
          fail("W burst without an AW");
        end else begin
          write_queue[0].due = cycle + write_latency
              + extra_delay(write_queue[0].addr, write_queue[0].beats);
          b_queue.push_back(write_queue[0]);
          void'(write_queue.pop_front());
        end
      end

      // R
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
      m_axi_rresp  <= '0;
      if ((read_queue.size() != 0) && (read_queue[0].due <= cycle)) begin
        automatic logic [63:0] addr = read_queue[0].addr + 64'(read_beat) * 32;
        automatic bit bad = error_at(addr, 1);
        m_axi_rvalid <= 1'b1;
        m_axi_rdata  <= {8{addr[31:0]}};
        m_axi_rresp  <= bad ? 2'b10 : 2'b00;
        if (bad) note_error(addr);
        if (read_beat + 1 == read_queue[0].beats) begin
          m_axi_rlast <= 1'b1;
          read_beat   <= 0;
          void'(read_queue.pop_front());
        end else begin
          read_beat <= read_beat + 1;
        end
      end

      // B, in order
      m_axi_bvalid <= 1'b0;
      m_axi_bresp  <= '0;
      if ((b_queue.size() != 0) && (b_queue[0].due <= cycle)) begin
        automatic bit bad = error_at(b_queue[0].addr, b_queue[0].beats);
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= bad ? 2'b10 : 2'b00;
        if (bad) note_error(b_queue[0].addr);
        void'(b_queue.pop_front());
      end
    end
  end

  // An error response goes on the bus in the next cycle, so it is taken then
  task automatic note_error(input logic [63:0] addr);
    int p;
    int s;
    p = command_of(addr);
    s = seed_of(addr);
    if (p >= 0) begin
      errors.push_back('{cycle + 1, commands[p].job, p});
      own_error[p] = 1'b1;
    end else if (s >= 0) begin
      errors.push_back('{cycle + 1, seeds[s].job, -1});
      seed_error_seen[seeds[s].job] = 1'b1;
    end
  endtask

  // No AR or AW of a later command offered after an error response
  task automatic check_offer(input string channel, input logic [63:0] addr, input logic [7:0] len);
    int p;
    p = command_of(addr);
    if (p < 0) return;
    beats_offered[p] += len + 1;
    foreach (errors[i]) begin
      if ((errors[i].cycle < cycle) && later(p, errors[i])) begin
        fail($sformatf("%s of command %0d at 0x%0h offered %0d cycles after the error response of command %0d",
                       channel, p, addr, cycle - errors[i].cycle, errors[i].position));
        break;
      end
    end
  endtask

  // A W beat of a later command first offered after an error response is
  // zero, and any other beat of a live job carries its answer
  int unsigned w_beat;

  task automatic check_beat();
    int p;
    logic [63:0] addr;
    logic share;
    logic [15:0] local_beat;
    if (write_queue.size() == 0) begin
      fail("W beat without an AW");
      return;
    end
    p = write_queue[0].position;
    addr = write_queue[0].addr + 64'(w_beat) * 32;
    if (p < 0) return;
    if (aborted[commands[p].job]) return;
    share = (addr >= commands[p].addr + SHARE_OFFSET);
    local_beat = 16'(commands[p].index * 256) + 16'((addr - (share ? commands[p].addr + SHARE_OFFSET :
        commands[p].addr)) / 32);
    if (cut_before(p, cycle)) begin
      if ((m_axi_wstrb != '0) || (m_axi_wdata != '0))
        fail($sformatf("W beat of command %0d at 0x%0h offered after an earlier error with data", p, addr));
    end else if ((m_axi_wstrb != '1) ||
        (m_axi_wdata != answer_word(commands[p].job, 4'(commands[p].index), share, local_beat))) begin
      fail($sformatf("W beat of command %0d at 0x%0h lost its strobes or data", p, addr));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) w_beat <= 0;
    else if (m_axi_wvalid && m_axi_wready) w_beat <= m_axi_wlast ? 0 : w_beat + 1;
  end

  // Target ports: every flit gives its credit back two cycles later, and every
  // ask is answered three cycles later
  logic [SHARES-1:0][1:0] credit_pipe;
  logic [SHARES-1:0][2:0] answer_pipe;
  flit_hdr_t answer_hdr[SHARES][3];

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_pipe <= '0;
      answer_pipe <= '0;
    end else begin
      for (int s = 0; s < SHARES; s++) begin
        credit_pipe[s] <= {credit_pipe[s][0], req_valid[s]};
        answer_pipe[s] <= {answer_pipe[s][1:0],
                           req_valid[s] && (req_flit[s].hdr.ftype == FLIT_SPAD_RD)};
        answer_hdr[s][2] <= answer_hdr[s][1];
        answer_hdr[s][1] <= answer_hdr[s][0];
        answer_hdr[s][0] <= req_flit[s].hdr;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SHARES; s++) begin
      land_credit[s] = credit_pipe[s][1];
      rsp_valid[s] = answer_pipe[s][2];
      rsp_flit[s] = '0;
      rsp_flit[s].hdr = answer_hdr[s][2];
      rsp_flit[s].data = answer_word(answer_hdr[s][2].job_id, answer_hdr[s][2].tag, 1'(s),
                                     answer_hdr[s][2].addr);
    end
  end

  // Command and seed queues
  function automatic bit command_ready(input int p);
    if (p >= commands.size()) return 1'b0;
    if (aborted[commands[p].job]) return 1'b0;
    if ((commands[p].wait_for >= 0) && (notices[commands[p].wait_for] == 0)) return 1'b0;
    // A job's commands follow its seed read
    for (int s = int'(seed_next); s < seeds.size(); s++) if (seeds[s].job == commands[p].job) return 1'b0;
    for (int q = 0; q < p; q++) begin
      if ((commands[q].job == commands[p].job) && (commands[q].index == commands[p].index)
          && (notices[q] == 0))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  logic cmd_offer_q;

  always @(posedge clk) begin
    if (!rst_n) cmd_offer_q <= 1'b0;
    else cmd_offer_q <= cmd_valid && !cmd_ready;
  end

  // A command once offered stays offered until taken
  assign cmd_valid = rst_n && (cmd_offer_q || command_ready(cmd_next));
  assign cmd = (cmd_next < commands.size()) ? command_word(cmd_next) : '0;
  always_comb begin
    seed = '0;
    seed_valid = 1'b0;
    if (seed_next < seeds.size()) begin
      seed_valid = rst_n && (cycle >= seeds[seed_next].at);
      seed.op = DMA_SEED;
      seed.job_id = seeds[seed_next].job;
      seed.tag = apy_seq_pkg::seed_tag(1'b0, seeds[seed_next].job);
      seed.host_addr = seeds[seed_next].addr;
      seed.beats = BEAT_COUNT_W'(16);
      seed.local_addr = 16'(seeds[seed_next].job) << 4;
    end
  end

  // Notices, each checked against its command's bursts and the errors before it
  function automatic bit outstanding(input int p);
    if (m_axi_arvalid && (command_of(m_axi_araddr) == p)) return 1'b1;
    if (m_axi_awvalid && (command_of(m_axi_awaddr) == p)) return 1'b1;
    foreach (read_queue[i]) if (read_queue[i].position == p) return 1'b1;
    foreach (write_queue[i]) if (write_queue[i].position == p) return 1'b1;
    foreach (b_queue[i]) if (b_queue[i].position == p) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int live_command(input logic job, input logic [3:0] tag);
    for (int p = 0; p < int'(cmd_next) && p < commands.size(); p++) begin
      if ((commands[p].job == job) && (4'(commands[p].index) == tag) && (notices[p] == 0)) return p;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      cmd_next <= 0;
      seed_next <= 0;
    end else begin
      cycle <= cycle + 1;
      // The commands of an aborted job that were never offered are flushed
      if ((cmd_valid && cmd_ready) || (!cmd_valid && (cmd_next < commands.size())
          && aborted[commands[cmd_next].job]))
        cmd_next <= cmd_next + 1;
      if (seed_valid && seed_ready) seed_next <= seed_next + 1;
      for (int s = 0; s < SHARES; s++) begin
        if (req_valid[s] && (req_flit[s].hdr.ftype == FLIT_NOTICE)) begin
          if (req_flit[s].hdr.tag[2:1] == 2'b11) begin
            seed_notices[req_flit[s].hdr.job_id]++;
            if (req_flit[s].data[0] != seed_error_seen[req_flit[s].hdr.job_id])
              fail("seed notice's error bit");
          end else begin
            automatic int p = live_command(req_flit[s].hdr.job_id, req_flit[s].hdr.tag);
            if (p < 0) begin
              fail("notice of no command in flight");
            end else begin
              notices[p]++;
              notice_error[p] = req_flit[s].data[0];
              if (outstanding(p)) fail($sformatf("notice of command %0d ahead of its bursts", p));
              // A cut takes effect in the cycle after the response, and a
              // notice takes three cycles to the port, so only cuts from well
              // before the notice are checked
              if (req_flit[s].data[0] && cut_before(p, cycle - 8))
                fail($sformatf("notice of cut command %0d carries the error", p));
              if (!req_flit[s].data[0] && own_error[p] && !cut_before(p, cycle + 1))
                fail($sformatf("notice of failing command %0d lost its error", p));
            end
          end
        end
      end
    end
  end

  // Abort of one job some cycles after the first error response
  always @(posedge clk) begin
    abort_valid <= 1'b0;
    if (rst_n && (abort_after >= 0) && (errors.size() != 0) && !aborted[abort_which]
        && (cycle == errors[0].cycle + abort_after)) begin
      aborted[abort_which] = 1'b1;
      job_halt[abort_which] <= 1'b1;
      abort_valid <= 1'b1;
      abort_job <= abort_which;
    end
    if (abort_done) job_halt <= '0;
  end

  // Cut paths seen inside the DMA
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dma.u_rd.bare_fire) seen_bare++;
      if (u_dma.u_rd.walk_cut && (u_dma.u_rd.current_q.beats != '0) && !u_dma.u_rd.current_q.share)
        seen_read_walk_cut++;
      if (u_dma.u_wr.cancel_fire) seen_cancel++;
      if (u_dma.u_wr.cancel_fire && u_dma.u_wr.issue_head.b.last && u_dma.u_wr.issue_head.b.notice)
        seen_owed++;
      if (u_dma.u_wr.walk_empty && (u_dma.u_wr.current_q.beats != '0)) seen_write_walk_cut++;
      if (u_dma.second_q && u_dma.cut_q[cmd.job_id][cmd.tag[2:0]] && cmd_ready) seen_share_boundary++;
      if ((u_dma.error_now != '0) && ((u_dma.u_wr.issue_valid && !u_dma.u_wr.issue_head.w.ctl
          && u_dma.error_now[u_dma.u_wr.issue_head.b.job_id]) || (u_dma.u_rd.current_valid_q
          && u_dma.error_now[u_dma.u_rd.current_q.job_id])))
        seen_hold++;
      if (u_dma.u_wr.w_load && u_dma.w_cut_now) seen_zero_now++;
      if (u_dma.u_wr.w_load && u_dma.u_wr.w_stop && !u_dma.w_cut_now && (job_halt == '0))
        seen_zero_cut++;
      if (u_dma.cmd_take && u_dma.cmd_dropped) seen_drop++;
      for (int p = 0; p < SHARES; p++) begin
        if (u_dma.out_flit[p].hdr.ftype == FLIT_NOTICE && (rd_flit_or_wr(p)) && !u_dma.out_flit[p].data[0]
            && (u_dma.rd_flit_valid[p] ? u_dma.rd_flit[p].data[0] : u_dma.wr_flit[p].data[0]))
          seen_notice_cut++;
      end
      if (abort_valid && u_dma.u_wr.owed_valid_q) seen_abort_owed++;
    end
  end

  // Scenario settings
  task automatic clear();
    commands.delete();
    seeds.delete();
    error_beats.delete();
    delay_low.delete();
    delay_high.delete();
    delay_cycles.delete();
    errors.delete();
    notices.delete();
    notice_error.delete();
    beats_offered.delete();
    own_error.delete();
    read_latency = 30;
    write_latency = 10;
    wready_random = 1'b0;
    abort_after = -1;
    abort_which = 1'b0;
    aborted[0] = 1'b0;
    aborted[1] = 1'b0;
    seed_notices[0] = 0;
    seed_notices[1] = 0;
    seed_error_seen[0] = 1'b0;
    seed_error_seen[1] = 1'b0;
  endtask

  function automatic int add(input dma_op_e op, input bit job, input int unsigned index,
                             input logic [63:0] addr, input int unsigned beats, input bit two,
                             input int wait_for = -1);
    commands.push_back('{op, job, index, addr, beats, two, wait_for});
    notices.push_back(0);
    notice_error.push_back(1'b0);
    beats_offered.push_back(0);
    own_error.push_back(1'b0);
    return commands.size() - 1;
  endfunction

  task automatic delay(input logic [63:0] addr, input int unsigned cycles);
    delay_low.push_back(addr);
    delay_high.push_back(addr + 31);
    delay_cycles.push_back(cycles);
  endtask

  function automatic int unsigned full_beats(input int p);
    if (commands[p].op == DMA_PROG) return commands[p].beats;
    if (commands[p].op == DMA_HLOAD) return commands[p].two ? 2 * commands[p].beats : commands[p].beats;
    return commands[p].two ? 2 * commands[p].beats : commands[p].beats;
  endfunction

  // Run the scenario until every command of a live job has its notice, then
  // check what each command did
  task automatic run(input string name);
    int unsigned waited;
    bit done;
    scenario = name;
    scenario_failures = 0;
    rst_n = 1'b0;
    job_halt = '0;
    abort_valid = 1'b0;
    abort_job = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    waited = 0;
    done = 1'b0;
    while (!done && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
      done = (seed_next == seeds.size()) && (read_queue.size() == 0) && (write_queue.size() == 0)
          && (b_queue.size() == 0) && !u_dma.stop_any;
      foreach (commands[p]) if (!aborted[commands[p].job] && (notices[p] == 0)) done = 1'b0;
      foreach (seeds[s]) if (!aborted[seeds[s].job] && (seed_notices[seeds[s].job] == 0)) done = 1'b0;
    end
    repeat (100) @(posedge clk);
    if (waited >= TIMEOUT) fail("a notice never came");
    foreach (commands[p]) begin
      if (aborted[commands[p].job]) continue;
      if (notices[p] != 1) fail($sformatf("command %0d got %0d notices", p, notices[p]));
      if (!cut_before(p, cycle) && (beats_offered[p] != full_beats(p)))
        fail($sformatf("command %0d offered %0d of its %0d beats", p, beats_offered[p], full_beats(p)));
    end
    if ((u_dma.rd_job_busy != '0) || (u_dma.wr_job_busy != '0)) fail("work left in the DMA");
    if ((read_queue.size() != 0) || (b_queue.size() != 0)) fail("bursts left on the bus");
    if (bus_error != '0) fail("bus-error report left high");
    $write("%s: %0d errors on the bus", name, errors.size());
    foreach (commands[p]) $write(", command %0d %0d beats", p, beats_offered[p]);
    if (scenario_failures == 0) $display(" ok");
    else $display(" FAILED");
    clear();
  endtask

  // Scenarios. Each command has an address range of its own.
  function automatic logic [63:0] region(input int unsigned n);
    return 64'h0100_0000 + 64'(n) * 64'h0002_0000;
  endfunction

  initial begin
    int a;
    int b;
    int c;
    failures = 0;
    seen_bare = 0;
    seen_cancel = 0;
    seen_owed = 0;
    seen_write_walk_cut = 0;
    seen_share_boundary = 0;
    seen_hold = 0;
    seen_zero_now = 0;
    seen_zero_cut = 0;
    seen_drop = 0;
    seen_read_walk_cut = 0;
    seen_abort_owed = 0;
    seen_notice_cut = 0;
    rst_n = 1'b0;
    job_halt = '0;
    abort_valid = 1'b0;
    abort_job = 1'b0;
    clear();

    // A store fails on its first burst while a long load walks behind it
    a = add(DMA_HSTORE, 0, 1, region(0), 64, 0);
    b = add(DMA_HLOAD, 0, 2, region(1), 512, 0);
    error_beats.push_back(region(0));
    read_latency = 200;
    run("store, then load");

    // A two-share load fails in share 1 while a store and a load behind it
    // are taken, at several burst positions and delays
    for (int burst = 0; burst < 8; burst += (burst == 0) ? 3 : 4) begin
      for (int unsigned late = 20; late <= 180; late += 40) begin
        a = add(DMA_HLOAD, 0, 2, region(0), 64, 1);
        b = add(DMA_HLOAD, 0, 1, region(1), 128, 1);
        c = add(DMA_HSTORE, 0, 3, region(2), 512, 1, a);
        void'(add(DMA_HLOAD, 0, 4, region(3), 128, 1));
        error_beats.push_back(region(1) + SHARE_OFFSET + 64'(burst) * 512 + 64);
        delay(region(1) + SHARE_OFFSET + 64'(burst) * 512, late);
        read_latency = 12;
        run($sformatf("load share 1 burst %0d late %0d, store and load behind", burst, late));
      end
    end

    // The same with a load in place of the store
    for (int unsigned late = 30; late <= 160; late += 65) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 32, 1);
      b = add(DMA_HLOAD, 0, 2, region(1), 512, 1);
      error_beats.push_back(region(0) + SHARE_OFFSET + 512);
      delay(region(0) + SHARE_OFFSET + 512, late);
      run($sformatf("load share 1 late %0d, load behind", late));
    end

    // A program fetch fails while a store and a load queued after it run
    for (int unsigned late = 20; late <= 420; late += 100) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 256, 1);
      b = add(DMA_PROG, 0, 0, region(1), 64, 0);
      c = add(DMA_HSTORE, 0, 2, region(2), 256, 1);
      void'(add(DMA_HLOAD, 0, 3, region(3), 256, 0));
      error_beats.push_back(region(1) + 32 * 17);
      delay(region(1) + 32 * 16, late);
      run($sformatf("program fetch late %0d, store and load behind", late));
    end

    // Share boundary: a two-share load, or a two-share store, whose share 0
    // has gone when the error of the program fetch ahead of it comes back
    for (int unsigned late = 20; late <= 320; late += 30) begin
      a = add(DMA_PROG, 0, 0, region(0), 128, 0);
      b = add(DMA_HLOAD, 0, 1, region(1), 64, 1);
      error_beats.push_back(region(0) + 32 * 112);
      delay(region(0) + 32 * 112, late);
      read_latency = 8;
      run($sformatf("load at the share boundary, late %0d", late));
      a = add(DMA_PROG, 0, 0, region(0), 128, 0);
      b = add(DMA_HSTORE, 0, 1, region(1), 256, 1);
      error_beats.push_back(region(0) + 32 * 112);
      delay(region(0) + 32 * 112, late);
      read_latency = 8;
      run($sformatf("store at the share boundary, late %0d", late));
    end

    // Two errors, the newer command's first: a store behind a slow load fails
    // at once, then the load fails. The store is cut by the load's error.
    for (int unsigned late = 100; late <= 300; late += 100) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 64, 1);
      b = add(DMA_HSTORE, 0, 2, region(1), 512, 1);
      c = add(DMA_HLOAD, 0, 3, region(2), 64, 1);
      error_beats.push_back(region(1));
      error_beats.push_back(region(0) + SHARE_OFFSET + 32 * 40);
      delay(region(0) + SHARE_OFFSET + 32 * 32, late);
      write_latency = 4;
      run($sformatf("newer error first, older late %0d", late));
    end

    // Two errors, the newer command's first, where the newer one has issued
    // every burst and its notice comes after the older one's error: a
    // program fetch behind a store, and a store behind a program fetch
    a = add(DMA_HSTORE, 0, 1, region(0), 64, 0);
    b = add(DMA_PROG, 0, 0, region(1), 64, 0);
    error_beats.push_back(region(0) + 32 * 48);
    error_beats.push_back(region(1));
    delay(region(1) + 32 * 48, 300);
    write_latency = 200;
    read_latency = 10;
    run("newer error first, newer program fetch issued whole");
    a = add(DMA_PROG, 0, 0, region(0), 64, 0);
    b = add(DMA_HSTORE, 0, 2, region(1), 32, 0);
    error_beats.push_back(region(0) + 32 * 48);
    error_beats.push_back(region(1));
    delay(region(0) + 32 * 48, 300);
    delay(region(1) + 32 * 16, 500);
    write_latency = 10;
    read_latency = 10;
    run("newer error first, newer store issued whole");

    // Two errors, the older command's first: a load fails, then a burst of
    // the store behind it that had already issued fails too
    for (int unsigned late = 40; late <= 120; late += 40) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 64, 1);
      b = add(DMA_HSTORE, 0, 2, region(1), 512, 1);
      c = add(DMA_HLOAD, 0, 3, region(2), 64, 1);
      error_beats.push_back(region(0) + SHARE_OFFSET + 32 * 40);
      error_beats.push_back(region(1) + 32 * 16);
      delay(region(0) + SHARE_OFFSET + 32 * 32, late);
      write_latency = 60;
      run($sformatf("older error first, late %0d", late));
    end

    // The other job runs beside the failing one and is untouched
    for (int unsigned late = 30; late <= 150; late += 60) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 64, 1);
      b = add(DMA_HSTORE, 1, 1, region(1), 256, 1);
      c = add(DMA_HSTORE, 0, 2, region(2), 256, 1);
      void'(add(DMA_HLOAD, 1, 2, region(3), 256, 1));
      void'(add(DMA_PROG, 1, 0, region(4), 32, 0));
      void'(add(DMA_HLOAD, 0, 3, region(5), 64, 1));
      error_beats.push_back(region(0) + SHARE_OFFSET + 32 * 40);
      delay(region(0) + SHARE_OFFSET + 32 * 32, late);
      run($sformatf("other job beside, late %0d", late));
    end

    // Commands queued after the error are dropped at the head of the queue
    a = add(DMA_HSTORE, 0, 1, region(0), 16, 0);
    b = add(DMA_HLOAD, 0, 2, region(1), 64, 1, a);
    c = add(DMA_HSTORE, 0, 3, region(2), 64, 1, a);
    error_beats.push_back(region(0));
    run("queued after the error");

    // A seed read fails while its job's program fetch is in flight
    seeds.push_back('{1'b1, region(7), 0});
    a = add(DMA_PROG, 1, 0, region(0), 400, 0);
    b = add(DMA_HSTORE, 0, 1, region(1), 128, 1);
    error_beats.push_back(region(7) + 32 * 3);
    delay(region(7), 40);
    run("seed error, program fetch behind");

    // Abort of the failing job during the cut, at several points
    for (int after = 1; after <= 61; after += 15) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 64, 1);
      b = add(DMA_HSTORE, 0, 2, region(1), 512, 1);
      c = add(DMA_HLOAD, 0, 3, region(2), 256, 1);
      void'(add(DMA_HSTORE, 1, 1, region(3), 256, 1));
      error_beats.push_back(region(0) + SHARE_OFFSET + 32 * 40);
      delay(region(0) + SHARE_OFFSET + 32 * 32, 60);
      abort_after = after;
      abort_which = 1'b0;
      write_latency = 40;
      run($sformatf("abort %0d cycles into the cut", after));
    end

    // A store's last bursts wait in the issue queue behind a long store whose
    // B responses are slow, when the error of the program fetch between them
    // comes back
    for (int unsigned late = 900; late <= 1100; late += 15) begin
      a = add(DMA_HSTORE, 0, 1, region(0), 640, 0);
      b = add(DMA_PROG, 0, 0, region(1), 16, 0);
      c = add(DMA_HSTORE, 0, 3, region(2), 16 + 16 * (late % 2), 0);
      error_beats.push_back(region(1));
      delay(region(1), late);
      write_latency = 400;
      run($sformatf("asked bursts waiting, late %0d", late));
    end

    // The same with an abort while the cut store's notice is owed
    a = add(DMA_HSTORE, 0, 1, region(0), 640, 0);
    b = add(DMA_PROG, 0, 0, region(1), 16, 0);
    c = add(DMA_HSTORE, 0, 3, region(2), 16, 0);
    error_beats.push_back(region(1));
    delay(region(1), 945);
    write_latency = 400;
    abort_after = 60;
    run("abort with a notice owed");

    // Strobes of a store cut while W waits for WREADY
    for (int unsigned late = 20; late <= 100; late += 40) begin
      a = add(DMA_HLOAD, 0, 1, region(0), 64, 1);
      b = add(DMA_HSTORE, 0, 2, region(1), 512, 1);
      error_beats.push_back(region(0) + SHARE_OFFSET + 32 * 48);
      delay(region(0) + SHARE_OFFSET + 32 * 48, late);
      wready_random = 1'b1;
      run($sformatf("store cut under W backpressure, late %0d", late));
    end

    $display("cut paths seen: bare notices %0d, read walks %0d, write walks %0d, cancels %0d, owed notices %0d (%0d under abort), share boundaries %0d, holds %0d, zero beats %0d in the response's cycle and %0d after, drops %0d, notice errors dropped %0d",
             seen_bare, seen_read_walk_cut, seen_write_walk_cut, seen_cancel, seen_owed,
             seen_abort_owed, seen_share_boundary, seen_hold, seen_zero_now, seen_zero_cut, seen_drop, seen_notice_cut);
    if ((seen_bare == 0) || (seen_read_walk_cut == 0) || (seen_write_walk_cut == 0)
        || (seen_cancel == 0) || (seen_owed == 0) || (seen_share_boundary == 0) || (seen_hold == 0)
        || (seen_zero_now == 0) || (seen_zero_cut == 0) || (seen_drop == 0)
        || (seen_abort_owed == 0) || (seen_notice_cut == 0)) begin
      $display("FAIL: a cut path was never taken");
      failures++;
    end
    if (failures == 0) $display("tb_msk_dma PASS");
    else $display("tb_msk_dma FAIL: %0d failures", failures);
    $finish;
  end

endmodule
