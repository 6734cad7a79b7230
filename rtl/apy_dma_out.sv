// Request-plane output of the DMA. Read data, gather requests and notices
// share one flit a cycle round-robin. Granted flits pass a short pipeline, in
// which read data is fetched from the staging buffer, and wait in a small
// output queue. Network credits are spent as flits leave the queue, so the
// credit loop does not include the pipeline.
module apy_dma_out
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // read data
    input  logic                   rd_out_valid,
    input  flit_hdr_t              rd_out_hdr,
    input  logic                   rd_out_pair,
    output logic                   out_rd_grant,
    input  logic      [BEAT_W-1:0] rd_out_data,
    // gather requests
    input  logic                   wr_out_valid,
    input  flit_hdr_t              wr_out_hdr,
    output logic                   out_wr_grant,
    // notices
    input  logic                   cmd_out_notice_valid,
    input  flit_t                  cmd_out_notice_flit,
    output logic                   out_cmd_notice_grant,
    // landing credits taken by requests and notices
    output logic      [ CORES-1:0] out_issue_land_take,
    output logic      [ CORES-1:0] out_cmd_core_sent,
    // network
    output flit_t                  dma_noc_req_flit,
    output logic                   dma_noc_req_valid,
    input  logic                   noc_dma_req_credit
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_RD = 0;
  localparam int unsigned SOURCE_WR = 1;
  localparam int unsigned SOURCE_NOTICE = 2;
  localparam int unsigned CREDIT_W = $clog2(NOC_IN_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ROOM_W = QUEUE_COUNT_W + 1;

  // Grant
  logic      [      SOURCES-1:0] source_request;
  logic      [      SOURCES-1:0] source_grant;
  logic      [      SOURCES-1:0] grant;
  // The one-hot grant is used, not the index, and pushes are held back by the room count
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [              1:0] grant_index;
  logic                          queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          fire;
  logic                          lock_q;
  logic      [       ROOM_W-1:0] queue_taken;
  logic                          room_one;
  logic                          room_two;
  flit_hdr_t                     grant_hdr;
  logic      [        CORES-1:0] rd_core;
  logic      [        CORES-1:0] wr_core;
  logic      [        CORES-1:0] notice_core;
  logic                          wr_spad_read;

  // Pipeline
  logic                          valid_s1;
  logic      [      SOURCES-1:0] source_s1;
  flit_hdr_t                     hdr_s1;
  logic      [       BEAT_W-1:0] notice_data_s1;
  logic                          valid_s2;
  logic      [      SOURCES-1:0] source_s2;
  flit_hdr_t                     hdr_s2;
  logic      [       BEAT_W-1:0] notice_data_s2;
  flit_t                         flit_s2;

  // Output queue and network side
  logic                          queue_valid;
  flit_t                         queue_head;
  logic      [QUEUE_COUNT_W-1:0] queue_count;
  logic                          send;
  logic                          head_first;
  logic                          send_lock_q;
  logic                          credit_available;
  logic      [     CREDIT_W-1:0] credits;
  logic                          out_valid_q;
  flit_t                         out_flit_q;

  // Room in the queue for everything granted and not yet pushed
  assign queue_taken = ROOM_W'(queue_count) + ROOM_W'(valid_s1) + ROOM_W'(valid_s2);
  assign room_one = (queue_taken < ROOM_W'(QUEUE_DEPTH));
  assign room_two = (queue_taken < ROOM_W'(QUEUE_DEPTH - 1));

  assign source_request[SOURCE_RD] = rd_out_valid && (rd_out_pair ? room_two : room_one);
  assign source_request[SOURCE_WR] = wr_out_valid && room_one;
  assign source_request[SOURCE_NOTICE] = cmd_out_notice_valid && room_one;

  apy_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (!lock_q),
      .grant      (source_grant),
      .grant_index(grant_index)
  );

  // The second flit of a line follows its first, with room kept for it
  assign grant = lock_q ? SOURCES'(1 << SOURCE_RD) : source_grant;
  assign fire = lock_q || (source_request != '0);

  assign out_rd_grant = grant[SOURCE_RD] && fire;
  assign out_wr_grant = grant[SOURCE_WR] && fire;
  assign out_cmd_notice_grant = grant[SOURCE_NOTICE] && fire;

  always_comb begin
    grant_hdr = rd_out_hdr;
    if (out_wr_grant) grant_hdr = wr_out_hdr;
    else if (out_cmd_notice_grant) grant_hdr = cmd_out_notice_flit.hdr;
  end

  // Scratchpad reads and notices take a landing credit when granted. Each
  // source's core is decoded beside the arbitration rather than from the
  // granted header, to keep the decode off the credit counters.
  function automatic logic [CORES-1:0] core_of(input node_t node);
    core_of = '0;
    for (int c = 0; c < CORES; c++) begin
      if ((node.kind == NODE_CORE) && (node.index == 4'(c))) core_of[c] = 1'b1;
    end
  endfunction

  assign rd_core = core_of(rd_out_hdr.dst);
  assign wr_core = core_of(wr_out_hdr.dst);
  assign notice_core = core_of(cmd_out_notice_flit.hdr.dst);
  assign wr_spad_read = (wr_out_hdr.ftype == FLIT_SPAD_RD);

  assign out_issue_land_take = ({CORES{out_wr_grant && wr_spad_read}} & wr_core) |
      ({CORES{out_cmd_notice_grant}} & notice_core);
  assign out_cmd_core_sent = ({CORES{out_rd_grant}} & rd_core) | ({CORES{out_wr_grant}} & wr_core) |
      ({CORES{out_cmd_notice_grant}} & notice_core);

  // Pipeline, read data comes from the staging buffer two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q    <= 1'b0;
      valid_s1  <= 1'b0;
      source_s1 <= '0;
      valid_s2  <= 1'b0;
      source_s2 <= '0;
    end else begin
      lock_q    <= out_rd_grant && !lock_q && rd_out_pair;
      valid_s1  <= fire;
      source_s1 <= grant;
      valid_s2  <= valid_s1;
      source_s2 <= source_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      hdr_s1         <= grant_hdr;
      notice_data_s1 <= cmd_out_notice_flit.data;
    end
    if (valid_s1) begin
      hdr_s2         <= hdr_s1;
      notice_data_s2 <= notice_data_s1;
    end
  end

  always_comb begin
    flit_s2.hdr = hdr_s2;
    unique case (1'b1)
      source_s2[SOURCE_RD]:     flit_s2.data = rd_out_data;
      source_s2[SOURCE_NOTICE]: flit_s2.data = notice_data_s2;
      default:                  flit_s2.data = '0;
    endcase
  end

  apy_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s2),
      .push_ready(queue_push_ready),
      .push_data (flit_s2),
      .pop_valid (queue_valid),
      .pop_ready (send),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // A line's first flit leaves only with two credits, and its second was
  // pushed the cycle after it, so the second can always follow at once.
  assign head_first = (queue_head.hdr.ftype == FLIT_KEY_WR) && !queue_head.hdr.last;
  assign send = send_lock_q ||
      (queue_valid && (head_first ? (credits >= CREDIT_W'(2)) : credit_available));

  apy_credit_tx #(
      .DEPTH(NOC_IN_DEPTH)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (send),
      .credit_return(noc_dma_req_credit),
      .available    (credit_available),
      .credits      (credits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_lock_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      send_lock_q <= send && !send_lock_q && head_first;
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) out_flit_q <= queue_head;
  end

  assign dma_noc_req_flit  = out_flit_q;
  assign dma_noc_req_valid = out_valid_q;

endmodule
