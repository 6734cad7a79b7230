// Write half of the masked DMA. One request at a time is cut into bursts of
// up to 16 beats inside a 4 KiB page. A burst first asks its share's target
// port for its beats, one flit a cycle, and the answers wait in a FIFO of two
// bursts whose entries are cleared as they leave. The burst's AW issues once
// all its answers are in, so W follows AW at once and never waits inside a
// burst. Share 1 of a store is asked for only after every answer of share 0
// has arrived, so W carries all of share 0 first. B returns in AW order on ID
// 0, and a store's notice goes to share 0's port once its last burst is
// answered. Work in flight is counted per job, so an abort of one job waits
// only for that job's bursts and notices. A cut command's walk stops between
// bursts, its asked bursts are dropped at the head of the issue queue with
// their answers, and its beats already issued go out with WSTRB zero.
module apy_msk_dma_wr
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned INDEX_W = 3
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // one request at a time, with the data of a control write
    input  logic                                           req_valid,
    output logic                                           req_ready,
    input  msk_write_req_t                                 req,
    input  logic           [ BEAT_W-1:0]                   req_data,
    // room for one flit in each target port
    input  logic           [ SHARES-1:0]                   land_room,
    output logic           [ SHARES-1:0]                   land_reserve,
    // jobs under abort, write work in flight and bus errors of each job
    input  logic           [        1:0]                   job_stop,
    input  logic           [        1:0]                   job_halt,
    output logic           [        1:0]                   job_busy,
    output logic           [        1:0]                   job_error,
    // bursts held in the cycle of a job's error response, cut commands, and
    // the W head's command cut by an error response of this cycle
    input  logic           [        1:0]                   job_hold,
    input  logic           [        1:0][(1<<INDEX_W)-1:0] cmd_cut,
    input  logic                                           req_cut,
    input  logic                                           w_cut_now,
    // command of an error response on B, and of the W head
    output logic                                           error_valid,
    output logic                                           error_job,
    output logic           [INDEX_W-1:0]                   error_index,
    output logic                                           w_head_valid,
    output logic                                           w_head_job,
    output logic           [INDEX_W-1:0]                   w_head_index,
    // AXI4 write channels
    output logic           [        3:0]                   m_axi_awid,
    output logic           [       63:0]                   m_axi_awaddr,
    output logic           [        7:0]                   m_axi_awlen,
    output logic           [        2:0]                   m_axi_awsize,
    output logic           [        1:0]                   m_axi_awburst,
    output logic           [        3:0]                   m_axi_awcache,
    output logic           [        2:0]                   m_axi_awprot,
    output logic                                           m_axi_awvalid,
    input  logic                                           m_axi_awready,
    output logic           [      255:0]                   m_axi_wdata,
    output logic           [       31:0]                   m_axi_wstrb,
    output logic                                           m_axi_wlast,
    output logic                                           m_axi_wvalid,
    input  logic                                           m_axi_wready,
    // B responses carry ID 0 only and are taken in every cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [        3:0]                   m_axi_bid,
    input  logic           [        1:0]                   m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           m_axi_bvalid,
    // control write answered
    output logic                                           ctl_done_valid,
    output logic                                           ctl_done_error,
    // flits to each target port, behind the read half's
    output logic           [ SHARES-1:0]                   flit_valid,
    output flit_t          [ SHARES-1:0]                   flit,
    input  logic           [ SHARES-1:0]                   flit_ready,
    // answers of each target port
    input  logic           [ SHARES-1:0]                   rsp_valid,
    input  flit_t          [ SHARES-1:0]                   rsp_flit,
    output logic           [ SHARES-1:0]                   rsp_credit
);

  import apy_dma_pkg::BURST_LEN_W;
  import apy_dma_pkg::PAGE_BEATS;
  import apy_dma_pkg::PAGE_BEAT_W;
  import apy_dma_pkg::MAX_BURST_BEATS;

  localparam int unsigned W_DEPTH = 2 * MAX_BURST_BEATS;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned HALF_DEPTH = W_DEPTH / 2;
  localparam int unsigned HALF_COUNT_W = $clog2(HALF_DEPTH + 1);
  localparam int unsigned NOTICE_DEPTH = 4;
  localparam int unsigned ISSUE_DEPTH = 4;
  localparam int unsigned JOBS = 2;
  localparam int unsigned JOB_BURST_W = $clog2(ISSUE_DEPTH + MSK_BURSTS + 1);
  localparam int unsigned JOB_NOTICE_W = $clog2(NOTICE_DEPTH + 1);

  // One burst on W, and one waiting for B
  typedef struct packed {
    logic                   ctl;
    logic                   job_id;
    logic [INDEX_W-1:0]     index;
    logic [BURST_LEN_W-1:0] len;
  } w_burst_t;

  typedef struct packed {
    logic       ctl;
    logic       job_id;
    logic [3:0] tag;
    logic       notice;
    logic       last;
    logic       first;
  } b_burst_t;

  typedef struct packed {
    logic       job_id;
    logic [3:0] tag;
    logic       error;
  } notice_t;

  // One burst asked for and waiting for its AW
  typedef struct packed {
    logic [HOST_BEAT_W-1:0] host_beat;
    w_burst_t               w;
    b_burst_t               b;
  } issue_t;

  // Walker
  logic                                        current_valid_q;
  msk_write_req_t                              current_q;
  logic           [           BURST_LEN_W-1:0] ask_left_q;
  logic           [             W_COUNT_W-1:0] asked_q;
  logic           [             W_COUNT_W-1:0] answer_room_q;
  logic           [             PAGE_BEAT_W:0] page_left;
  logic           [          BEAT_COUNT_W-1:0] burst_beats;
  logic           [           BURST_LEN_W-1:0] burst_len;
  logic                                        burst_last;
  logic                                        burst_want;
  logic                                        request_done;
  logic                                        burst_fire;
  logic                                        walk_stop;
  logic                                        walk_cut;
  logic                                        walk_cut_q;
  logic                                        walk_quiet;
  logic                                        walk_empty;
  logic                                        empty_notice;
  logic                                        first_burst_q;
  logic           [             PAGE_BEAT_W:0] page_offset_sum;
  logic           [           HOST_BEAT_W-1:0] host_beat;
  logic                                        host_beat_settle_q;
  logic                                        ask_fire;
  logic           [                BEAT_W-1:0] ctl_data_q;
  logic                                        ctl_data_valid_q;

  // Bursts waiting for their answers, then for AW
  issue_t                                      issue_push;
  logic                                        issue_ready;
  logic                                        issue_valid;
  issue_t                                      issue_head;
  logic                                        issue_go;
  logic                                        aw_pop;
  logic                                        issue_pop;
  logic           [             W_COUNT_W-1:0] unclaimed_q;

  // Asked bursts of cut commands, dropped unissued, and a notice one of them
  // carried
  logic                                        issue_cut;
  logic                                        cancel_fire;
  logic           [           BURST_LEN_W-1:0] discard_left_q;
  logic                                        discard_job_q;
  logic                                        discard_pop;
  logic                                        owed_valid_q;
  logic                                        owed_job_q;
  logic           [                       3:0] owed_tag_q;
  logic                                        owed_send;

  // Burst orders
  w_burst_t                                    w_order_push;
  b_burst_t                                    b_order_push;
  logic                                        w_order_ready;
  logic                                        w_order_valid;
  w_burst_t                                    w_order_head;
  logic                                        w_order_pop;
  logic                                        b_order_ready;
  // B always has its record, so only the bound checker reads this
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        b_order_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  b_burst_t                                    b_order_head;

  // Answers and W
  logic                                        answer_push;
  logic           [                BEAT_W-1:0] answer_push_data;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                       1:0] answer_push_ready;
  logic                                        notice_push_ready;
  logic           [ $clog2(ISSUE_DEPTH+1)-1:0] issue_count;
  logic           [  $clog2(MSK_BURSTS+1)-1:0] w_order_count;
  logic           [  $clog2(MSK_BURSTS+1)-1:0] b_order_count;
  logic           [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;
  logic           [             W_COUNT_W-1:0] answer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        answer_valid;
  logic           [                BEAT_W-1:0] answer_head;
  logic                                        answer_pop;
  logic                                        answer_push_side_q;
  logic                                        answer_pop_side_q;
  logic                                        w_beat_ready;
  logic                                        w_load;
  logic                                        w_stop;
  logic           [           BURST_LEN_W-1:0] w_beat_q;
  logic                                        w_valid_q;
  logic           [                BEAT_W-1:0] w_data_q;
  logic                                        w_strobe_q;
  logic                                        w_last_q;

  // B and notices
  logic                                        b_error_q;
  logic                                        b_error;
  logic                                        notice_push;
  logic                                        notice_enqueue;
  notice_t                                     notice_push_data;
  logic                                        notice_valid;
  notice_t                                     notice_head;
  logic                                        notice_send;
  logic                                        ctl_done_valid_q;
  logic                                        ctl_done_error_q;

  // Work in flight of each job
  logic           [                  JOBS-1:0] job_walk;
  logic           [  JOBS-1:0][JOB_BURST_W-1:0] job_bursts_q;
  logic           [  JOBS-1:0][JOB_BURST_W-1:0] job_issued_q;
  logic           [ JOBS-1:0][JOB_NOTICE_W-1:0] job_notices_q;

  // A store's half waits until every earlier ask is answered. So share 1 of a
  // store follows all of share 0, and the two target ports never answer in
  // the same cycle, which the answer FIFO could not take.
  assign req_ready = !current_valid_q && !(!req.ctl && (asked_q != '0));

  // Burst size: the request's rest, at most 16 beats, inside the page
  assign page_left = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, current_q.host_beat[PAGE_BEAT_W-1:0]};

  always_comb begin
    burst_beats = current_q.beats;
    if (burst_beats > BEAT_COUNT_W'(MAX_BURST_BEATS)) burst_beats = BEAT_COUNT_W'(MAX_BURST_BEATS);
    if (BEAT_COUNT_W'(page_left) < burst_beats) burst_beats = BEAT_COUNT_W'(page_left);
  end

  assign burst_len = BURST_LEN_W'(burst_beats);
  assign burst_last = (current_q.beats == burst_beats);

  // A burst starts once the last one has asked for all its beats. Abort only
  // stops the walk between bursts, so every burst that started is asked for
  // in full and issues.
  assign walk_stop = current_valid_q && !current_q.ctl && job_stop[current_q.job_id]
      && (ask_left_q == '0);
  assign burst_want = current_valid_q && !walk_stop && !walk_empty && (ask_left_q == '0)
      && issue_ready && !host_beat_settle_q && (current_q.ctl || !job_halt[current_q.job_id]);
  assign burst_fire = burst_want;

  // A request with no beats is a dropped command, and a cut command's walk
  // starts no more bursts. Either sends only the notice it owes, once none of
  // its job's bursts is left, so that the notice follows every B of the
  // command. It also waits for an empty notice FIFO so that no B of a store
  // finds it full. The walk keeps its own cut until it ends, and share 1 of a
  // cut command starts cut.
  assign walk_cut = current_valid_q && !current_q.ctl
      && (walk_cut_q || cmd_cut[current_q.job_id][current_q.tag[INDEX_W-1:0]]);
  assign walk_quiet = !current_q.ctl && ((current_q.beats == '0) || walk_cut);
  assign walk_empty = current_valid_q && walk_quiet && (ask_left_q == '0);
  assign empty_notice = walk_empty && !walk_stop && current_q.notice
      && (job_bursts_q[current_q.job_id] == '0) && (discard_left_q == '0) && !owed_valid_q
      && !notice_push && !notice_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_cut_q <= 1'b0;
    else walk_cut_q <= (req_valid && req_ready) ? req_cut : walk_cut;
  end

  // A request ends with its last ask, with its burst for a control write, or
  // with its notice when it has no beats left
  assign request_done = (burst_fire && burst_last && current_q.ctl)
      || (ask_fire && (ask_left_q == BURST_LEN_W'(1)) && (current_q.beats == '0))
      || empty_notice || (walk_empty && !walk_stop && !current_q.notice);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      current_valid_q <= 1'b1;
    end else if (walk_stop || request_done) begin
      current_valid_q <= 1'b0;
    end
  end

  // Next address. A burst never crosses a page, so only the beat in the page
  // is added to, and the page number steps by one when it wraps. The walker
  // keeps the beat in the page for the next burst's size, and the whole
  // address is kept by the page counter.
  assign page_offset_sum = {1'b0, current_q.host_beat[PAGE_BEAT_W-1:0]}
      + (PAGE_BEAT_W + 1)'(burst_beats);

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      current_q <= req;
    end else if (burst_fire) begin
      current_q.host_beat[PAGE_BEAT_W-1:0] <= page_offset_sum[PAGE_BEAT_W-1:0];
      current_q.beats <= current_q.beats - burst_beats;
    end else if (ask_fire) begin
      current_q.local_beat <= current_q.local_beat + 1'b1;
    end
  end

  // The control write's beat waits in a register, cleared once it is on W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_data_valid_q <= 1'b0;
      ctl_data_q       <= '0;
    end else if (req_valid && req_ready && req.ctl) begin
      ctl_data_valid_q <= 1'b1;
      ctl_data_q       <= req_data;
    end else if (w_load && w_order_head.ctl) begin
      ctl_data_valid_q <= 1'b0;
      ctl_data_q       <= '0;
    end
  end

  // Beats still to ask for. Every ask holds its answer's FIFO entry until W
  // takes the answer.
  assign ask_fire = (ask_left_q != '0) && (answer_room_q != '0) && flit_ready[current_q.share]
      && land_room[current_q.share] && !(notice_valid && !current_q.share);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_left_q    <= '0;
      asked_q       <= '0;
      answer_room_q <= W_COUNT_W'(W_DEPTH);
    end else begin
      if (ask_fire != answer_pop) begin
        answer_room_q <= ask_fire ? answer_room_q - 1'b1 : answer_room_q + 1'b1;
      end
      if (burst_fire && !current_q.ctl) ask_left_q <= burst_len;
      else if (ask_fire) ask_left_q <= ask_left_q - 1'b1;
      if (ask_fire != answer_push) asked_q <= ask_fire ? asked_q + 1'b1 : asked_q - 1'b1;
    end
  end

  // Burst records for W and B
  assign w_order_push.ctl = current_q.ctl;
  assign w_order_push.job_id = current_q.job_id;
  assign w_order_push.index = current_q.tag[INDEX_W-1:0];
  assign w_order_push.len = burst_len;
  assign b_order_push.ctl = current_q.ctl;
  assign b_order_push.job_id = current_q.job_id;
  assign b_order_push.tag = current_q.tag;
  assign b_order_push.notice = current_q.notice;
  assign b_order_push.last = burst_last;
  assign b_order_push.first = first_burst_q && !current_q.share;

  // The first burst of a store restarts its error sum, and share 1 goes on
  // with share 0's, so an error in either reaches the store's notice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_burst_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      first_burst_q <= 1'b1;
    end else if (burst_fire) begin
      first_burst_q <= 1'b0;
    end
  end

  // The counter prepares its page step a cycle after each change, so a burst
  // waits a cycle after the request's load and after every burst
  apy_page_addr #(
      .WIDTH   (HOST_BEAT_W),
      .OFFSET_W(PAGE_BEAT_W)
  ) u_host_beat (
      .clk        (clk),
      .load       (req_valid && req_ready),
      .load_addr  (req.host_beat),
      .step       (burst_fire),
      .step_offset(page_offset_sum),
      .addr       (host_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_beat_settle_q <= 1'b0;
    else host_beat_settle_q <= (req_valid && req_ready) || burst_fire;
  end

  // Bursts in order, each with its address and records
  assign issue_push.host_beat = host_beat;
  assign issue_push.w = w_order_push;
  assign issue_push.b = b_order_push;

  apy_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire),
      .push_ready(issue_ready),
      .push_data (issue_push),
      .pop_valid (issue_valid),
      .pop_ready (issue_pop),
      .pop_data  (issue_head),
      .count     (issue_count)
  );

  assign issue_pop = aw_pop || cancel_fire;
  assign issue_cut = !issue_head.w.ctl && cmd_cut[issue_head.b.job_id][issue_head.w.index];

  // Answers not yet claimed by an issued burst. Answers come in ask order, so
  // the head burst's answers are all in once enough are unclaimed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
    end else begin
      unclaimed_q <= unclaimed_q + W_COUNT_W'(answer_push)
          - ((issue_pop && !issue_head.w.ctl) ? W_COUNT_W'(issue_head.w.len) : '0);
    end
  end

  // A job burst is held in the cycle of its job's error response, because an
  // AW loaded then would be offered after it
  assign issue_go = issue_valid && w_order_ready && b_order_ready && (discard_left_q == '0)
      && (issue_head.w.ctl || ((unclaimed_q >= W_COUNT_W'(issue_head.w.len)) && !issue_cut
      && !job_hold[issue_head.b.job_id]));

  // A cut command's burst leaves unissued once W has sent every earlier beat,
  // so its own answers are next in the FIFO and are popped unsent while W
  // stays empty. A notice that it carries is owed until every issued burst of
  // its job is answered.
  assign cancel_fire = issue_valid && issue_cut && !w_order_valid && !w_valid_q
      && (discard_left_q == '0) && (unclaimed_q >= W_COUNT_W'(issue_head.w.len))
      && !(owed_valid_q && issue_head.b.last && issue_head.b.notice);
  assign discard_pop = (discard_left_q != '0) && answer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_left_q <= '0;
      discard_job_q  <= 1'b0;
      owed_valid_q   <= 1'b0;
      owed_job_q     <= 1'b0;
      owed_tag_q     <= '0;
    end else begin
      if (cancel_fire) begin
        discard_left_q <= issue_head.w.len;
        discard_job_q  <= issue_head.b.job_id;
      end else if (discard_pop) begin
        discard_left_q <= discard_left_q - 1'b1;
      end
      if (cancel_fire && issue_head.b.last && issue_head.b.notice) begin
        owed_valid_q <= 1'b1;
        owed_job_q   <= issue_head.b.job_id;
        owed_tag_q   <= issue_head.b.tag;
      end else if (owed_send || (owed_valid_q && job_stop[owed_job_q])) begin
        owed_valid_q <= 1'b0;
      end
    end
  end

  assign owed_send = owed_valid_q && !job_stop[owed_job_q] && (job_issued_q[owed_job_q] == '0)
      && (discard_left_q == '0) && !notice_push && !notice_valid;

  // Address channel
  apy_dma_axi_addr u_aw (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (issue_go),
      .head_slot     ('0),
      .head_host_beat(issue_head.host_beat),
      .head_len      (issue_head.w.len),
      .head_pop      (aw_pop),
      .axi_id        (m_axi_awid),
      .axi_addr      (m_axi_awaddr),
      .axi_len       (m_axi_awlen),
      .axi_size      (m_axi_awsize),
      .axi_burst     (m_axi_awburst),
      .axi_cache     (m_axi_awcache),
      .axi_prot      (m_axi_awprot),
      .axi_valid     (m_axi_awvalid),
      .axi_ready     (m_axi_awready)
  );

  apy_fifo #(
      .WIDTH($bits(w_burst_t)),
      .DEPTH(MSK_BURSTS)
  ) u_w_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_pop),
      .push_ready(w_order_ready),
      .push_data (issue_head.w),
      .pop_valid (w_order_valid),
      .pop_ready (w_order_pop),
      .pop_data  (w_order_head),
      .count     (w_order_count)
  );

  apy_fifo #(
      .WIDTH($bits(b_burst_t)),
      .DEPTH(MSK_BURSTS)
  ) u_b_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(aw_pop),
      .push_ready(b_order_ready),
      .push_data(issue_head.b),
      .pop_valid(b_order_valid),
      .pop_ready(m_axi_bvalid),
      .pop_data(b_order_head),
      .count(b_order_count)
  );

  // Asks and the store's notice, the notice first
  always_comb begin
    flit_valid = '0;
    flit = '0;
    land_reserve = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      flit[s].hdr.src  = dma_node();
      flit[s].hdr.dst  = core_node(4'd0);
      flit[s].hdr.last = 1'b1;
    end
    if (notice_send) begin
      flit_valid[0] = 1'b1;
      land_reserve[0] = 1'b1;
      flit[0].hdr.ftype = FLIT_NOTICE;
      flit[0].hdr.job_id = notice_head.job_id;
      flit[0].hdr.tag = notice_head.tag;
      flit[0].data = BEAT_W'(notice_head.error);
    end
    if (ask_fire) begin
      flit_valid[current_q.share] = 1'b1;
      land_reserve[current_q.share] = 1'b1;
      flit[current_q.share].hdr.ftype = FLIT_SPAD_RD;
      flit[current_q.share].hdr.job_id = current_q.job_id;
      flit[current_q.share].hdr.tag = current_q.tag;
      flit[current_q.share].hdr.addr = 16'(current_q.local_beat);
    end
  end

  // Answers. Only one share is asked at a time, so one port answers at once.
  assign answer_push = |rsp_valid;
  assign answer_push_data = rsp_valid[1] ? rsp_flit[1].data : rsp_flit[0].data;

  // The answers alternate between two FIFOs of 16 beats. A single FIFO of 32
  // beats is over the synthesis flow's size for a flop array, and a RAM macro
  // cannot clear an entry in the cycle it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_push_side_q <= 1'b0;
      answer_pop_side_q  <= 1'b0;
    end else begin
      if (answer_push) answer_push_side_q <= !answer_push_side_q;
      if (answer_pop) answer_pop_side_q <= !answer_pop_side_q;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_answer
    logic                    valid;
    logic [      BEAT_W-1:0] head;
    logic [HALF_COUNT_W-1:0] count;

    apy_fifo #(
        .WIDTH       (BEAT_W),
        .DEPTH       (HALF_DEPTH),
        .CLEAR_ON_POP(1'b1)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(answer_push && (answer_push_side_q == 1'(h))),
        .push_ready(answer_push_ready[h]),
        .push_data (answer_push_data),
        .pop_valid (valid),
        .pop_ready (answer_pop && (answer_pop_side_q == 1'(h))),
        .pop_data  (head),
        .count     (count)
    );
  end

  assign answer_valid = answer_pop_side_q ? g_answer[1].valid : g_answer[0].valid;
  assign answer_head = answer_pop_side_q ? g_answer[1].head : g_answer[0].head;
  assign answer_count = W_COUNT_W'(g_answer[0].count) + W_COUNT_W'(g_answer[1].count);

  // Every answer has its FIFO entry from its ask, so its port's credit goes
  // back as it arrives rather than when W takes it. The FIFO holds more
  // answers than a port has credits.
  assign rsp_credit = rsp_valid;

  // W register. A burst's answers are all in before its AW, so W takes one
  // beat a cycle. It loads zero whenever no beat follows, and a stopped job's
  // beats go out with WSTRB and WDATA zero.
  assign w_beat_ready = w_order_valid && (w_order_head.ctl ? ctl_data_valid_q : answer_valid);
  assign w_load = w_beat_ready && (!w_valid_q || m_axi_wready);
  assign w_stop = !w_order_head.ctl && (job_halt[w_order_head.job_id]
      || cmd_cut[w_order_head.job_id][w_order_head.index] || w_cut_now);
  assign answer_pop = (w_load && !w_order_head.ctl) || discard_pop;
  assign w_order_pop = w_load && (w_beat_q == w_order_head.len - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q   <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strobe_q <= 1'b0;
      w_last_q   <= 1'b0;
    end else if (!w_valid_q || m_axi_wready) begin
      w_valid_q  <= w_beat_ready;
      w_data_q   <= '0;
      w_strobe_q <= 1'b0;
      w_last_q   <= w_order_pop;
      if (w_beat_ready && !w_stop) begin
        w_data_q   <= w_order_head.ctl ? ctl_data_q : answer_head;
        w_strobe_q <= 1'b1;
      end
      if (w_load) w_beat_q <= w_order_pop ? '0 : w_beat_q + 1'b1;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = {32{w_strobe_q}};
  assign m_axi_wlast = w_last_q;

  // B, in AW order
  assign b_error = (!b_order_head.first && b_error_q) || m_axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_error_q        <= 1'b0;
      ctl_done_valid_q <= 1'b0;
      ctl_done_error_q <= 1'b0;
    end else begin
      ctl_done_valid_q <= m_axi_bvalid && b_order_head.ctl;
      if (m_axi_bvalid) begin
        if (b_order_head.ctl) ctl_done_error_q <= m_axi_bresp[1];
        else b_error_q <= b_error;
      end
    end
  end

  assign ctl_done_valid = ctl_done_valid_q;
  assign ctl_done_error = ctl_done_error_q;

  // A store's notice, unless its job has stopped, or a dropped command's
  assign notice_push = m_axi_bvalid && b_order_head.last && b_order_head.notice && !b_order_head.ctl
      && !job_stop[b_order_head.job_id];
  assign notice_enqueue = notice_push || owed_send || empty_notice;

  always_comb begin
    notice_push_data.job_id = current_q.job_id;
    notice_push_data.tag = current_q.tag;
    notice_push_data.error = 1'b0;
    if (notice_push) begin
      notice_push_data.job_id = b_order_head.job_id;
      notice_push_data.tag = b_order_head.tag;
      notice_push_data.error = b_error;
    end else if (owed_send) begin
      notice_push_data.job_id = owed_job_q;
      notice_push_data.tag = owed_tag_q;
    end
  end
  assign notice_send = notice_valid && flit_ready[0] && land_room[0];

  apy_fifo #(
      .WIDTH($bits(notice_t)),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(notice_enqueue),
      .push_ready(notice_push_ready),
      .push_data (notice_push_data),
      .pop_valid (notice_valid),
      .pop_ready (notice_send),
      .pop_data  (notice_head),
      .count     (notice_count)
  );

  // Work in flight of each job: the walk, its bursts until their B or their
  // cancel, its notices until they are sent, an owed notice and a cancelled
  // burst's answers. A burst's asks are answered before its AW and its W
  // beats leave before its B, so the burst count covers them. The issued
  // count is the part of it past AW.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_bursts_q  <= '0;
      job_issued_q  <= '0;
      job_notices_q <= '0;
    end else begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        job_bursts_q[j] <= job_bursts_q[j]
            + JOB_BURST_W'(burst_fire && !current_q.ctl && (current_q.job_id == 1'(j)))
            - JOB_BURST_W'(m_axi_bvalid && !b_order_head.ctl && (b_order_head.job_id == 1'(j)))
            - JOB_BURST_W'(cancel_fire && (issue_head.b.job_id == 1'(j)));
        job_issued_q[j] <= job_issued_q[j]
            + JOB_BURST_W'(aw_pop && !issue_head.w.ctl && (issue_head.b.job_id == 1'(j)))
            - JOB_BURST_W'(m_axi_bvalid && !b_order_head.ctl && (b_order_head.job_id == 1'(j)));
        job_notices_q[j] <= job_notices_q[j]
            + JOB_NOTICE_W'(notice_enqueue && (notice_push_data.job_id == 1'(j)))
            - JOB_NOTICE_W'(notice_send && (notice_head.job_id == 1'(j)));
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      job_walk[j] = current_valid_q && !current_q.ctl && (current_q.job_id == 1'(j));
      job_busy[j] = job_walk[j] || (job_bursts_q[j] != '0) || (job_notices_q[j] != '0)
          || (owed_valid_q && (owed_job_q == 1'(j)))
          || ((discard_left_q != '0) && (discard_job_q == 1'(j)));
    end
  end

  // Bus errors of each job as their B responses arrive, ahead of the store's
  // notice. A stopped job reports nothing.
  always_comb begin
    job_error = '0;
    if (m_axi_bvalid && !b_order_head.ctl && m_axi_bresp[1] && !job_stop[b_order_head.job_id]) begin
      job_error[b_order_head.job_id] = 1'b1;
    end
  end

  assign error_valid = |job_error;
  assign error_job = b_order_head.job_id;
  assign error_index = b_order_head.tag[INDEX_W-1:0];
  assign w_head_valid = w_order_valid && !w_order_head.ctl;
  assign w_head_job = w_order_head.job_id;
  assign w_head_index = w_order_head.index;

endmodule
