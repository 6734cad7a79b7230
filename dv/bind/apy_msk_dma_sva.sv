// Checker of the masked DMA, bound into apy_msk_dma. Besides the port rules
// it keeps a shadow tag (share, beat of the slot) for every storage element
// that both shares pass through, the R register, the answer FIFO and the W
// register, and fails when an element goes from share 0 of a beat straight to
// share 1 of the same beat, or holds data while its tag says it is empty. The
// tags also follow every beat and ask to its target port, whose landing FIFO
// must never take share 1 of a beat after share 0 of it. It also keeps its own
// take order of each job's commands and the cuts that the error responses
// make, and checks the DMA's cuts, its offers and its W beats against them.
// Some ports are whole structs of which the checker reads a few fields, and
// rst_n feeds both the checker's flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_msk_dma_sva
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned ANSWERS  = 32,
    parameter int unsigned ANSWER_W = 256,
    parameter int unsigned LAND_W   = 9
) (
    input logic                                             clk,
    input logic                                             rst_n,
    // AXI
    input logic           [                3:0]             m_axi_awid,
    input logic           [               63:0]             m_axi_awaddr,
    input logic           [                7:0]             m_axi_awlen,
    input logic                                             m_axi_awvalid,
    input logic                                             m_axi_awready,
    input logic           [              255:0]             m_axi_wdata,
    input logic           [               31:0]             m_axi_wstrb,
    input logic                                             m_axi_wlast,
    input logic                                             m_axi_wvalid,
    input logic                                             m_axi_wready,
    input logic           [                3:0]             m_axi_arid,
    input logic           [               63:0]             m_axi_araddr,
    input logic           [                7:0]             m_axi_arlen,
    input logic                                             m_axi_arvalid,
    input logic                                             m_axi_arready,
    input logic                                             ctrl_dma_ctl_valid,
    input logic                                             dma_ctrl_ctl_ready,
    input ctl_cmd_t                                         ctrl_dma_ctl,
    // read half
    input logic                                             rd_req_fire,
    input msk_read_req_t                                    rd_req,
    input logic                                             rd_burst_fire,
    input msk_read_req_t                                    rd_current,
    input logic           [                4:0]             rd_burst_len,
    input logic                                             r_valid,
    input logic                                             r_take,
    input logic           [              255:0]             r_data,
    input msk_read_kind_e                                   r_kind,
    input logic                                             r_share,
    input logic           [   LOCAL_BEAT_W-1:0]             r_beat,
    input logic           [         SHARES-1:0]             pending_push,
    input logic           [         SHARES-1:0]             pending_push_ready,
    input logic           [         SHARES-1:0]             pending_pop,
    input logic           [         SHARES-1:0]             pending_valid,
    input logic                                             zero_fire,
    input logic           [   LOCAL_BEAT_W-1:0]             zero_beat,
    input logic           [         SHARES-1:0]             rd_notice_phase,
    input logic           [         SHARES-1:0]             rd_flit_valid,
    // write half
    input logic                                             wr_req_fire,
    input msk_write_req_t                                   wr_req,
    input logic                                             answer_push,
    input logic                                             answer_push_ready,
    input logic                                             answer_pop,
    input logic           [         SHARES-1:0]             rsp_valid,
    input flit_t          [         SHARES-1:0]             rsp_flit,
    input logic           [$clog2(ANSWERS)-1:0]             answer_write_ptr,
    input logic           [$clog2(ANSWERS)-1:0]             answer_read_ptr,
    input logic           [       ANSWER_W-1:0]             answer_entries_0  [ANSWERS/2],
    input logic           [       ANSWER_W-1:0]             answer_entries_1  [ANSWERS/2],
    input logic                                             w_valid,
    input logic                                             w_load,
    input logic                                             w_ctl,
    input logic                                             w_stop,
    input logic           [              255:0]             w_data,
    input logic           [         SHARES-1:0]             wr_flit_valid,
    input flit_t          [         SHARES-1:0]             wr_flit,
    input logic                                             ask_share,
    // target port requests
    input logic           [         SHARES-1:0]             dma_core_req_valid,
    input flit_t          [         SHARES-1:0]             dma_core_req_flit,
    // landing credits
    input logic           [         SHARES-1:0][LAND_W-1:0] land_used,
    // work in flight of each job, and the FIFOs it is counted against
    input logic           [                1:0][       4:0] rd_job_routes,
    input logic           [                1:0][       4:0] rd_job_flits,
    input logic           [                4:0]             route_count,
    input logic           [         SHARES-1:0][       3:0] pending_count,
    input logic           [                1:0][       4:0] wr_job_bursts,
    input logic           [                1:0][       2:0] wr_job_notices,
    input logic           [                1:0]             wr_job_busy,
    input logic           [                2:0]             issue_count,
    input logic           [                4:0]             w_order_count,
    input logic           [                4:0]             b_order_count,
    input logic           [                2:0]             notice_count,
    input logic           [                5:0]             answer_count,
    input logic           [                5:0]             asked,
    // early bus-error report
    input logic           [                1:0]             m_axi_rresp,
    input logic                                             m_axi_rlast,
    input logic                                             m_axi_rvalid,
    input logic           [                1:0]             m_axi_bresp,
    input logic                                             m_axi_bvalid,
    input logic                                             dma_core_abort_done,
    input logic                                             core_dma_abort_job_id,
    input logic           [                1:0]             dma_core_bus_error,
    // commands of each job and their cuts
    input logic                                             cmd_first_take,
    input logic                                             cmd_job,
    input logic           [                2:0]             cmd_index,
    input logic                                             cmd_generation,
    input logic           [                1:0]             seed_take,
    input logic                                             seed_generation,
    input logic                                             core_dma_abort_valid,
    input logic           [                1:0]             job_stop,
    input logic           [                1:0]             job_halt,
    input logic           [                1:0][       5:0] cut,
    input logic           [                1:0]             failed,
    input logic                                             rd_walk_cmd,
    input logic                                             rd_walk_job,
    input logic           [                2:0]             rd_walk_index,
    input logic                                             rd_bare_push,
    input logic                                             route_cmd,
    input logic                                             route_job,
    input logic           [                2:0]             route_index,
    input logic                                             wr_walk_cmd,
    input logic                                             wr_walk_job,
    input logic           [                2:0]             wr_walk_index,
    input logic                                             wr_aw_pop,
    input logic                                             issue_cmd,
    input logic                                             issue_job,
    input logic           [                2:0]             issue_index,
    input logic                                             w_head_cmd,
    input logic                                             w_head_job,
    input logic           [                2:0]             w_head_index,
    input logic                                             b_head_cmd,
    input logic                                             b_head_job,
    input logic           [                2:0]             b_head_index
);

  typedef struct packed {
    logic                    valid;
    logic                    share;
    logic [LOCAL_BEAT_W-1:0] beat;
  } tag_t;

  function automatic logic crosses(input tag_t earlier, input tag_t later);
    return earlier.valid && later.valid && !earlier.share && later.share && (earlier.beat == later.beat);
  endfunction

  // Reset: no transfer offered
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !dma_ctrl_ctl_ready)
  else $error("DMA transfer offered in reset");

  // AXI handshakes hold until taken, bursts of ID 0 inside a 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("AR dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arid == '0) && (m_axi_arlen < 8'd16) && ({1'b0, m_axi_araddr[11:5]} + m_axi_arlen < 8'd128))
  else $error("read burst of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (m_axi_awid == '0) && (m_axi_awlen < 8'd16) && ({1'b0, m_axi_awaddr[11:5]} + m_axi_awlen < 8'd128))
  else $error("write burst of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_dma_ctl_valid && !dma_ctrl_ctl_ready |=> ctrl_dma_ctl_valid && $stable(
      ctrl_dma_ctl
  ))
  else $error("control command dropped or changed");

  // W has no gap inside a burst
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid)
  else $error("W paused inside a burst");

  // FIFOs never overflow and credits stay in range
  assert property (@(posedge clk) disable iff (!rst_n) (pending_push & ~pending_push_ready) == '0)
  else $error("a pending flit FIFO overflowed");

  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_push_ready)
  else $error("the answer FIFO overflowed");

  assert property (@(posedge clk) disable iff (!rst_n) !(&rsp_valid))
  else $error("both target ports answered at once");

  for (genvar s = 0; s < SHARES; s++) begin : g_credit
    assert property (@(posedge clk) disable iff (!rst_n) 32'(land_used[s]) <= MSK_LAND_DEPTH)
    else $error("landing credits of a target port overdrawn");
  end

  // Work in flight of each job adds up to what the FIFOs hold. Control
  // bursts share the route, issue and B FIFOs and are not counted per job.
  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(rd_job_routes[0]) + 6'(rd_job_routes[1])) <= 6'(route_count))
  else $error("read bursts of the jobs exceed the route FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(rd_job_flits[0]) + 6'(rd_job_flits[1])) == (6'(pending_count[0]) + 6'(pending_count[1])))
  else $error("pending flits of the jobs differ from the pending FIFOs");

  assert property (@(posedge clk) disable iff (!rst_n)
      (6'(wr_job_bursts[0]) + 6'(wr_job_bursts[1])) <= (6'(issue_count) + 6'(b_order_count)))
  else $error("write bursts of the jobs exceed the issue and B FIFOs");

  assert property (@(posedge clk) disable iff (!rst_n) w_order_count <= b_order_count)
  else $error("W order holds a burst that B order does not");

  assert property (@(posedge clk) disable iff (!rst_n)
      (4'(wr_job_notices[0]) + 4'(wr_job_notices[1])) == 4'(notice_count))
  else $error("store notices of the jobs differ from the notice FIFO");

  // Asks and answers belong to counted bursts, so none is left once neither
  // job has write work
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_job_busy == '0) |-> (asked == '0) && (answer_count == '0))
  else $error("asks or answers left with no write work of either job");

  // A bus-error report follows an error response, an R beat two cycles
  // before or a B response one cycle before
  logic [1:0] r_error_past_q;
  logic       b_error_past_q;
  logic [1:0] error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_error_past_q <= '0;
      b_error_past_q <= 1'b0;
    end else begin
      r_error_past_q <= {r_error_past_q[0], m_axi_rvalid && m_axi_rresp[1]};
      b_error_past_q <= m_axi_bvalid && m_axi_bresp[1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_core_bus_error != '0) |-> r_error_past_q[1] || b_error_past_q)
  else $error("bus error reported without an error response");

  // No notice of a job reports an error that the job's early report missed.
  // The flag is kept from the report until the job's abort is answered, which
  // makes the check weaker for a reused job_id but never wrong.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (dma_core_bus_error[j]) error_seen_q[j] <= 1'b1;
        else if (dma_core_abort_done && (core_dma_abort_job_id == 1'(j))) error_seen_q[j] <= 1'b0;
      end
    end
  end

  for (genvar p = 0; p < SHARES; p++) begin : g_error_notice
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_core_req_valid[p] && (dma_core_req_flit[p].hdr.ftype == FLIT_NOTICE)
        && dma_core_req_flit[p].data[0] |-> error_seen_q[dma_core_req_flit[p].hdr.job_id])
    else $error("error notice without an early bus-error report");
  end

  // Share order of loads: no share-1 burst while share-0 beats are due
  logic [9:0] share0_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share0_due_q <= '0;
    end else begin
      share0_due_q <= share0_due_q
          + ((rd_burst_fire && (rd_current.kind == READ_LOAD) && !rd_current.share) ? 10'(rd_burst_len) : '0)
          - ((r_take && (r_kind == READ_LOAD) && !r_share) ? 10'd1 : '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rd_burst_fire && (rd_current.kind == READ_LOAD) && rd_current.share |-> share0_due_q == '0)
  else $error("share 1 of a load issued before share 0 had landed");

  // R register
  tag_t r_tag;
  tag_t r_tag_q;

  assign r_tag = '{
          valid: r_take && (r_kind inside {READ_LOAD, READ_ZERO}),
          share: r_share,
          beat: r_beat
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_tag_q <= '0;
    else r_tag_q <= r_tag;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !crosses(r_tag_q, r_tag))
  else $error("R register went from share 0 to share 1 of one beat");

  assert property (@(posedge clk) disable iff (!rst_n) !r_valid |-> (r_data == '0))
  else $error("R register holds data without a beat");

  // Answer FIFO
  tag_t answer_tag[ANSWERS];
  tag_t answer_push_tag;
  logic [4:0] answer_store[ANSWERS];
  logic [4:0] answer_push_store;
  logic [4:0] head_store;

  assign answer_push_tag = '{
          valid: 1'b1,
          share: rsp_valid[1],
          beat:
          rsp_valid[1]
          ?
          rsp_flit[1].hdr.addr[LOCAL_BEAT_W-1:0]
          :
          rsp_flit[0].hdr.addr[LOCAL_BEAT_W-1:0]
      };

  // The store an answer belongs to, as job_id and tag
  assign answer_push_store = rsp_valid[1] ? {rsp_flit[1].hdr.job_id, rsp_flit[1].hdr.tag} :
      {rsp_flit[0].hdr.job_id, rsp_flit[0].hdr.tag};
  assign head_store = answer_store[answer_read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < ANSWERS; e++) begin
        answer_tag[e]   <= '0;
        answer_store[e] <= '0;
      end
    end else begin
      if (answer_pop) answer_tag[answer_read_ptr] <= '0;
      if (answer_push) begin
        answer_tag[answer_write_ptr]   <= answer_push_tag;
        answer_store[answer_write_ptr] <= answer_push_store;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> !crosses(
      answer_tag[answer_write_ptr], answer_push_tag
  ))
  else $error("answer FIFO entry went from share 0 to share 1 of one beat");

  // Entries are checked once they have held an answer, since power-up
  // contents are no share
  logic [ANSWERS-1:0] answer_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_used_q <= '0;
    else if (answer_push) answer_used_q[answer_write_ptr] <= 1'b1;
  end

  // Entry e of the answer FIFO is row e / 2 of FIFO half e % 2
  for (genvar e = 0; e < ANSWERS; e++) begin : g_answer
    assert property (@(posedge clk) disable iff (!rst_n)
        answer_used_q[e] && !answer_tag[e].valid |->
        (((e % 2) ? answer_entries_1[e/2] : answer_entries_0[e/2]) == '0))
    else $error("answer FIFO entry holds data after it was consumed");
  end

  // W register, and the order of a store's shares on W
  tag_t w_tag_q;
  tag_t w_tag_d;
  logic [1:0][15:0] share1_sent_q;

  always_comb begin
    w_tag_d = w_tag_q;
    if (!w_valid || m_axi_wready) begin
      w_tag_d = '0;
      if (w_load && !w_ctl && !w_stop) w_tag_d = answer_tag[answer_read_ptr];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_tag_q <= '0;
    else w_tag_q <= w_tag_d;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !crosses(w_tag_q, w_tag_d))
  else $error("W register went from share 0 to share 1 of one beat");

  assert property (@(posedge clk) disable iff (!rst_n) !w_valid |-> (w_data == '0))
  else $error("W register holds data without a beat");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share1_sent_q <= '0;
    end else begin
      if (w_load && !w_ctl && answer_tag[answer_read_ptr].share) begin
        share1_sent_q[head_store[4]][head_store[3:0]] <= 1'b1;
      end
      if (wr_req_fire && !wr_req.ctl && !wr_req.share)
        share1_sent_q[wr_req.job_id][wr_req.tag] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      w_load && !w_ctl && !answer_tag[answer_read_ptr].share |->
      !share1_sent_q[head_store[4]][head_store[3:0]])
  else $error("a store sent share 0 after share 1");

  // Tags on the way to the target ports. A beat's tag follows it through its
  // port's pending FIFO and the flit register, an ask's straight from the
  // walker, and both meet in the DMA's output register.
  tag_t pending_push_tag[SHARES];
  tag_t pending_tag[SHARES][FLIT_DEPTH];
  logic [$clog2(FLIT_DEPTH)-1:0] pending_write_q[SHARES];
  logic [$clog2(FLIT_DEPTH)-1:0] pending_read_q[SHARES];
  tag_t rd_flit_tag_q[SHARES];
  tag_t out_tag_q[SHARES];
  logic [SHARES-1:0][(1 << LOCAL_BEAT_W)-1:0] port_share0_q;
  logic [SHARES-1:0] port_beat;

  always_comb begin
    for (int unsigned p = 0; p < SHARES; p++) begin
      pending_push_tag[p] = '{valid: 1'b1, share: r_share, beat: r_beat};
      if (zero_fire && (p == 1))
        pending_push_tag[p] = '{valid: 1'b1, share: 1'b1, beat: zero_beat};
      if (rd_bare_push) pending_push_tag[p] = '0;
    end
  end

  for (genvar p = 0; p < SHARES; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_write_q[p] <= '0;
        pending_read_q[p]  <= '0;
        rd_flit_tag_q[p]   <= '0;
        out_tag_q[p]       <= '0;
        port_share0_q[p]   <= '0;
        for (int unsigned e = 0; e < FLIT_DEPTH; e++) pending_tag[p][e] <= '0;
      end else begin
        if (pending_push[p]) begin
          pending_tag[p][pending_write_q[p]] <= pending_push_tag[p];
          pending_write_q[p] <= pending_write_q[p] + 1'b1;
        end
        if (pending_pop[p]) pending_read_q[p] <= pending_read_q[p] + 1'b1;
        rd_flit_tag_q[p] <= '0;
        if (pending_valid[p] && !rd_notice_phase[p])
          rd_flit_tag_q[p] <= pending_tag[p][pending_read_q[p]];
        out_tag_q[p] <= '0;
        if (rd_flit_valid[p]) begin
          out_tag_q[p] <= rd_flit_tag_q[p];
        end else if (wr_flit_valid[p] && (wr_flit[p].hdr.ftype == FLIT_SPAD_RD)) begin
          out_tag_q[p] <= '{
              valid: 1'b1,
              share: ask_share,
              beat: wr_flit[p].hdr.addr[LOCAL_BEAT_W-1:0]
          };
        end
        if (port_beat[p] && !out_tag_q[p].share) begin
          port_share0_q[p][out_tag_q[p].beat] <= 1'b1;
        end
      end
    end

    // Scratchpad beats and asks only, seeds and program beats have no share
    assign port_beat[p] = dma_core_req_valid[p]
        && (dma_core_req_flit[p].hdr.ftype inside {FLIT_SPAD_WR, FLIT_SPAD_RD});

    assert property (@(posedge clk) disable iff (!rst_n) port_beat[p] |-> out_tag_q[p].valid)
    else $error("a beat or ask reached a target port without its tag");

    assert property (@(posedge clk) disable iff (!rst_n)
        port_beat[p] && out_tag_q[p].share |-> !port_share0_q[p][out_tag_q[p].beat])
    else $error("a target port took share 1 of a beat after share 0 of it");
  end

  // Commands of each job and their cuts. A command is known by its job_id and
  // tag index, 0 for the program fetch and 1 to 5 for the DMA entries, and is
  // live from its take until its notice leaves or its job's abort is done.
  // Take stamps order the live commands. An error response on R or B cuts
  // the live commands of its job taken after the failing one (all of them
  // for a seed read, all others for a program fetch), and a command taken in
  // the cycle of an error of its job or while the flag of its job's
  // generation is set is cut as it is taken.
  localparam int unsigned CMDS = 6;
  localparam int unsigned ORDER = 64;

  typedef struct packed {
    logic       ctl;
    logic       cmd;
    logic       prog;
    logic       seed;
    logic       job;
    logic [2:0] index;
  } ident_t;

  logic [1:0][CMDS-1:0] live_q;
  logic [1:0][CMDS-1:0] model_cut_q;
  logic [1:0][CMDS-1:0] model_cut_past_q;
  logic [1:0] job_halt_past_q;
  logic [1:0] model_failed_q;
  logic [1:0] model_generation_q;
  logic [1:0] model_failed_generation_q;
  logic model_cmd_flagged;
  int unsigned stamp_q[2][CMDS];
  int unsigned take_count_q;
  logic abort_job_q;
  logic [1:0] error_now;
  logic [1:0][CMDS-1:0] error_cuts;
  logic [1:0][CMDS-1:0] notice_out;

  // Bursts in the order of their AR and AW offers, popped by R and by W and B
  ident_t ar_ident_q;
  ident_t aw_ident_q;
  ident_t read_order_q[ORDER];
  ident_t write_order_q[ORDER];
  int unsigned read_push_q;
  int unsigned read_pop_q;
  int unsigned write_push_q;
  int unsigned w_pop_q;
  int unsigned b_pop_q;
  ident_t r_ident;
  ident_t w_ident;
  ident_t b_ident;
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic ar_new;
  logic aw_new;
  logic w_new;

  assign ar_new = m_axi_arvalid && !ar_wait_q;
  assign aw_new = m_axi_awvalid && !aw_wait_q;
  assign w_new = m_axi_wvalid && !w_wait_q;
  assign r_ident = read_order_q[read_pop_q%ORDER];
  assign w_ident = write_order_q[w_pop_q%ORDER];
  assign b_ident = write_order_q[b_pop_q%ORDER];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_q    <= 1'b0;
      aw_wait_q    <= 1'b0;
      w_wait_q     <= 1'b0;
      ar_ident_q   <= '0;
      aw_ident_q   <= '0;
      read_push_q  <= 0;
      read_pop_q   <= 0;
      write_push_q <= 0;
      w_pop_q      <= 0;
      b_pop_q      <= 0;
    end else begin
      ar_wait_q <= m_axi_arvalid && !m_axi_arready;
      aw_wait_q <= m_axi_awvalid && !m_axi_awready;
      w_wait_q  <= m_axi_wvalid && !m_axi_wready;
      if (rd_burst_fire) begin
        ar_ident_q <= '{
            ctl: rd_current.kind == READ_CTL,
            cmd: rd_current.kind inside {READ_PROG, READ_LOAD},
            prog: rd_current.kind == READ_PROG,
            seed: rd_current.kind == READ_SEED,
            job: rd_current.job_id,
            index: rd_current.tag[2:0]
        };
      end
      if (wr_aw_pop) aw_ident_q <= '{ctl: !issue_cmd, cmd: issue_cmd, prog: 1'b0, seed: 1'b0, job: issue_job,
                                     index: issue_index};
      if (ar_new) begin
        read_order_q[read_push_q%ORDER] <= ar_ident_q;
        read_push_q <= read_push_q + 1;
      end
      if (m_axi_rvalid && m_axi_rlast && (read_pop_q != read_push_q)) read_pop_q <= read_pop_q + 1;
      if (aw_new) begin
        write_order_q[write_push_q%ORDER] <= aw_ident_q;
        write_push_q <= write_push_q + 1;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_pop_q <= w_pop_q + 1;
      if (m_axi_bvalid) b_pop_q <= b_pop_q + 1;
    end
  end

  // Error responses of this cycle and the commands they cut
  always_comb begin
    error_now  = '0;
    error_cuts = '0;
    if (m_axi_rvalid && m_axi_rresp[1] && (read_pop_q != read_push_q) && (r_ident.cmd || r_ident.seed)
        && !job_stop[r_ident.job]) begin
      error_now[r_ident.job] = 1'b1;
      for (int unsigned k = 0; k < CMDS; k++) begin
        if (live_q[r_ident.job][k] && (r_ident.seed
            || (r_ident.prog && (k != 32'(r_ident.index)))
            || (stamp_q[r_ident.job][k] > stamp_q[r_ident.job][r_ident.index]))) begin
          error_cuts[r_ident.job][k] = 1'b1;
        end
      end
    end
    if (m_axi_bvalid && m_axi_bresp[1] && !b_ident.ctl && !job_stop[b_ident.job]) begin
      error_now[b_ident.job] = 1'b1;
      for (int unsigned k = 0; k < CMDS; k++) begin
        if (live_q[b_ident.job][k] && (stamp_q[b_ident.job][k] > stamp_q[b_ident.job][b_ident.index]))
          error_cuts[b_ident.job][k] = 1'b1;
      end
    end
  end

  // Notices leaving for the target ports, seeds' left out
  always_comb begin
    notice_out = '0;
    for (int unsigned p = 0; p < SHARES; p++) begin
      if (dma_core_req_valid[p] && (dma_core_req_flit[p].hdr.ftype == FLIT_NOTICE)
          && (dma_core_req_flit[p].hdr.tag[2:0] < 3'(CMDS))) begin
        notice_out[dma_core_req_flit[p].hdr.job_id][dma_core_req_flit[p].hdr.tag[2:0]] = 1'b1;
      end
    end
  end

  // The flag holds for the commands of the failed job's generation only
  assign model_cmd_flagged = model_failed_q[cmd_job]
      && (model_failed_generation_q[cmd_job] == cmd_generation);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_generation_q <= '0;
      model_failed_generation_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (error_now[j]) model_failed_generation_q[j] <= model_generation_q[j];
        if (seed_take[j]) model_generation_q[j] <= seed_generation;
      end
      if (cmd_first_take) model_generation_q[cmd_job] <= cmd_generation;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      model_cut_q <= '0;
      model_cut_past_q <= '0;
      job_halt_past_q <= '0;
      model_failed_q <= '0;
      take_count_q <= 0;
      abort_job_q <= 1'b0;
      for (int unsigned j = 0; j < 2; j++) begin
        for (int unsigned k = 0; k < CMDS; k++) stamp_q[j][k] <= 0;
      end
    end else begin
      model_cut_past_q <= model_cut_q;
      job_halt_past_q <= job_halt;
      model_cut_q <= model_cut_q | error_cuts;
      for (int unsigned j = 0; j < 2; j++) begin
        if (error_now[j]) model_failed_q[j] <= 1'b1;
        else if ((seed_take[j] && (seed_generation != model_failed_generation_q[j]))
            || (cmd_first_take && (cmd_job == 1'(j)) && !model_cmd_flagged)) begin
          model_failed_q[j] <= 1'b0;
        end
      end
      live_q <= live_q & ~notice_out;
      if (core_dma_abort_valid) abort_job_q <= core_dma_abort_job_id;
      if (dma_core_abort_done) live_q[abort_job_q] <= '0;
      if (cmd_first_take && (cmd_index < 3'(CMDS))) begin
        live_q[cmd_job][cmd_index] <= 1'b1;
        stamp_q[cmd_job][cmd_index] <= take_count_q + 1;
        take_count_q <= take_count_q + 1;
        model_cut_q[cmd_job][cmd_index] <= model_cmd_flagged || error_now[cmd_job];
      end
    end
  end

  // No two commands of a job in the DMA share an index, and every record in
  // flight names a live command
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_first_take |-> (cmd_index < 3'(CMDS)) && !live_q[cmd_job][cmd_index])
  else $error("command taken with the index of a live command of its job");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_walk_cmd || live_q[rd_walk_job][rd_walk_index])
      && (!route_cmd || live_q[route_job][route_index])
      && (!wr_walk_cmd || live_q[wr_walk_job][wr_walk_index])
      && (!issue_cmd || live_q[issue_job][issue_index])
      && (!w_head_cmd || live_q[w_head_job][w_head_index])
      && (!b_head_cmd || live_q[b_head_job][b_head_index]))
  else $error("a walk, burst or route of a command no longer live");

  // The DMA's flag and cuts are the model's, and a live command's cut only grows
  for (genvar j = 0; j < 2; j++) begin : g_cut
    assert property (@(posedge clk) disable iff (!rst_n) failed[j] == model_failed_q[j])
    else $error("bus-error flag of job %0d differs from the error responses", j);

    for (genvar k = 0; k < CMDS; k++) begin : g_command
      assert property (@(posedge clk) disable iff (!rst_n)
          live_q[j][k] |-> (cut[j][k] == model_cut_q[j][k]))
      else $error("cut of command %0d of job %0d differs from the error responses", k, j);

      assert property (@(posedge clk) disable iff (!rst_n)
          live_q[j][k] && cut[j][k] && !(cmd_first_take && (cmd_job == j) && (cmd_index == k))
          |=> cut[j][k])
      else $error("cut of command %0d of job %0d undone", k, j);
    end
  end

  // No AR or AW of a cut command is offered, which includes every burst not
  // yet offered in the cycle of the error response
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_new && ar_ident_q.cmd |-> !model_cut_q[ar_ident_q.job][ar_ident_q.index])
  else $error("AR of a cut command offered after its job's error response");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new && aw_ident_q.cmd |-> !model_cut_q[aw_ident_q.job][aw_ident_q.index])
  else $error("AW of a cut command offered after its job's error response");

  // A cut command's W beats first offered after the error response are zero,
  // and a beat without strobes belongs to a cut command or a halted job
  assert property (@(posedge clk) disable iff (!rst_n)
      w_new && w_ident.cmd && model_cut_q[w_ident.job][w_ident.index] |->
      (m_axi_wstrb == '0) && (m_axi_wdata == '0))
  else $error("W beat of a cut command with strobes or data");

  assert property (@(posedge clk) disable iff (!rst_n)
      w_new && w_ident.cmd && (m_axi_wstrb == '0) |->
      model_cut_q[w_ident.job][w_ident.index] || job_halt_past_q[w_ident.job])
  else $error("W beat of a live command without strobes");

  assert property (@(posedge clk) disable iff (!rst_n) w_new |-> (m_axi_wstrb == '0) || (m_axi_wstrb == '1))
  else $error("W beat with some strobes");

  // A cut command's notice carries no error, once the cut is a cycle old
  for (genvar p = 0; p < SHARES; p++) begin : g_cut_notice
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_core_req_valid[p] && (dma_core_req_flit[p].hdr.ftype == FLIT_NOTICE)
        && (dma_core_req_flit[p].hdr.tag[2:0] < 3'(CMDS)) && dma_core_req_flit[p].data[0] |->
        !model_cut_past_q[dma_core_req_flit[p].hdr.job_id][dma_core_req_flit[p].hdr.tag[2:0]])
    else $error("notice of a cut command carries the error");
  end

endmodule

bind apy_msk_dma apy_msk_dma_sva #(
    .ANSWERS (2 * apy_dma_pkg::MAX_BURST_BEATS),
    .ANSWER_W(apy_pkg::BEAT_W),
    .LAND_W  (LAND_W)
) u_msk_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .ctrl_dma_ctl_valid(ctrl_dma_ctl_valid),
    .dma_ctrl_ctl_ready(dma_ctrl_ctl_ready),
    .ctrl_dma_ctl(ctrl_dma_ctl),
    .rd_req_fire(u_rd.req_valid && u_rd.req_ready),
    .rd_req(u_rd.req),
    .rd_burst_fire(u_rd.burst_fire),
    .rd_current(u_rd.current_q),
    .rd_burst_len(u_rd.burst_len),
    .r_valid(u_rd.r_valid_q),
    .r_take(u_rd.r_take),
    .r_data(u_rd.r_data_q),
    .r_kind(u_rd.route_head.kind),
    .r_share(u_rd.route_head.share),
    .r_beat(u_rd.r_pending.local_beat),
    .pending_push(u_rd.pending_push),
    .pending_push_ready(u_rd.pending_push_ready),
    .pending_pop(u_rd.pending_pop),
    .pending_valid(u_rd.pending_valid),
    .zero_fire(u_rd.zero_fire),
    .zero_beat(u_rd.current_q.local_beat),
    .rd_notice_phase(u_rd.notice_phase_q),
    .rd_flit_valid(rd_flit_valid),
    .wr_req_fire(u_wr.req_valid && u_wr.req_ready),
    .wr_req(u_wr.req),
    .answer_push(u_wr.answer_push),
    .answer_push_ready(u_wr.answer_push_ready[u_wr.answer_push_side_q]),
    .answer_pop(u_wr.answer_pop),
    .rsp_valid(core_dma_rsp_valid),
    .rsp_flit(core_dma_rsp_flit),
    .answer_write_ptr  (u_wr.answer_push_side_q ? {u_wr.g_answer[1].u_fifo.write_ptr_q, 1'b1} :
                            {u_wr.g_answer[0].u_fifo.write_ptr_q, 1'b0}),
    .answer_read_ptr   (u_wr.answer_pop_side_q ? {u_wr.g_answer[1].u_fifo.read_ptr_q, 1'b1} :
                            {u_wr.g_answer[0].u_fifo.read_ptr_q, 1'b0}),
    .answer_entries_0(u_wr.g_answer[0].u_fifo.entries_q),
    .answer_entries_1(u_wr.g_answer[1].u_fifo.entries_q),
    .w_valid(u_wr.w_valid_q),
    .w_load(u_wr.w_load),
    .w_ctl(u_wr.w_order_head.ctl),
    .w_stop(u_wr.w_stop),
    .w_data(u_wr.w_data_q),
    .wr_flit_valid(wr_flit_valid),
    .wr_flit(wr_flit),
    .ask_share(u_wr.current_q.share),
    .dma_core_req_valid(dma_core_req_valid),
    .dma_core_req_flit(dma_core_req_flit),
    .land_used(land_used_q),
    .rd_job_routes(u_rd.job_routes_q),
    .rd_job_flits(u_rd.job_flits_q),
    .route_count(u_rd.route_count),
    .pending_count(u_rd.pending_count),
    .wr_job_bursts(u_wr.job_bursts_q),
    .wr_job_notices(u_wr.job_notices_q),
    .wr_job_busy(wr_job_busy),
    .issue_count(u_wr.issue_count),
    .w_order_count(u_wr.w_order_count),
    .b_order_count(u_wr.b_order_count),
    .notice_count(u_wr.notice_count),
    .answer_count(u_wr.answer_count),
    .asked(u_wr.asked_q),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .dma_core_abort_done(dma_core_abort_done),
    .core_dma_abort_job_id(core_dma_abort_job_id),
    .dma_core_bus_error(dma_core_bus_error),
    .cmd_first_take(cmd_first_take),
    .cmd_job(core_dma_cmd.job_id),
    .cmd_index(cmd_index),
    .cmd_generation(core_dma_cmd.tag[3]),
    .seed_generation(core_dma_seed.tag[3]),
    .seed_take({core_dma_seed_valid && dma_core_seed_ready && core_dma_seed.job_id,
                core_dma_seed_valid && dma_core_seed_ready && !core_dma_seed.job_id}),
    .core_dma_abort_valid(core_dma_abort_valid),
    .job_stop(stop_q),
    .job_halt(job_halt),
    .cut(cut_q),
    .failed({|flagged_q[1], |flagged_q[0]}),
    .rd_walk_cmd(u_rd.current_valid_q && (u_rd.current_q.kind inside {READ_PROG, READ_LOAD, READ_ZERO})),
    .rd_walk_job(u_rd.current_q.job_id),
    .rd_walk_index(u_rd.current_q.tag[2:0]),
    .rd_bare_push(u_rd.bare_fire),
    .route_cmd(u_rd.route_valid && (u_rd.route_head.kind inside {READ_PROG, READ_LOAD})),
    .route_job(u_rd.route_head.job_id),
    .route_index(u_rd.route_head.tag[2:0]),
    .wr_walk_cmd(u_wr.current_valid_q && !u_wr.current_q.ctl),
    .wr_walk_job(u_wr.current_q.job_id),
    .wr_walk_index(u_wr.current_q.tag[2:0]),
    .wr_aw_pop(u_wr.aw_pop),
    .issue_cmd(u_wr.issue_valid && !u_wr.issue_head.w.ctl),
    .issue_job(u_wr.issue_head.b.job_id),
    .issue_index(u_wr.issue_head.w.index),
    .w_head_cmd(u_wr.w_order_valid && !u_wr.w_order_head.ctl),
    .w_head_job(u_wr.w_order_head.job_id),
    .w_head_index(u_wr.w_order_head.index),
    .b_head_cmd(u_wr.b_order_valid && !u_wr.b_order_head.ctl),
    .b_head_job(u_wr.b_order_head.job_id),
    .b_head_index(u_wr.b_order_head.tag[2:0])
);
