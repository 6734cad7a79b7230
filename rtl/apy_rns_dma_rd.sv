// Read half of the RNS DMA. Descriptor reads, table bursts and data tiles share one AR
// channel by round robin, and every request, issued or drained, enters one route FIFO in
// request order. R data comes back in that order on ID 0, so each beat belongs to the head
// entry, is registered and lands on its port in the next cycle. A drained entry lands as one
// write-low beat when it reaches the head, and no burst is issued behind it until it has,
// so its landing never meets an R beat. The last read of each unit is reported once answered,
// which lets the control unit hold the unit's writes behind it.
module apy_rns_dma_rd
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned BURSTS = READ_BURSTS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic            [  JOBS-1:0] job_stopped,
    // descriptor reads of the control port
    input  logic                         ctl_rd_valid,
    output logic                         ctl_rd_ready,
    input  logic            [      63:5] ctl_rd_addr,
    input  logic            [       1:0] ctl_rd_beats,
    // table and data requests
    input  logic                         ctrl_dma_table_valid,
    output logic                         dma_ctrl_table_ready,
    input  rns_table_req_t               ctrl_dma_table,
    input  logic                         ctrl_dma_read_valid,
    output logic                         dma_ctrl_read_ready,
    input  rns_read_req_t                ctrl_dma_read,
    // AXI4 read channels
    output logic            [       3:0] m_axi_arid,
    output logic            [      63:0] m_axi_araddr,
    output logic            [       7:0] m_axi_arlen,
    output logic            [       2:0] m_axi_arsize,
    output logic            [       1:0] m_axi_arburst,
    output logic            [       3:0] m_axi_arcache,
    output logic            [       2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    input  logic            [BEAT_W-1:0] m_axi_rdata,
    input  logic                         r_error,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic                         mac_dma_rhold,
    // landing
    output logic                         dma_tile_land_valid,
    output rns_tile_land_t               dma_tile_land,
    output logic                         dma_key_land_valid,
    output rns_key_land_t                dma_key_land,
    output logic                         dma_table_land_valid,
    output rns_table_land_t              dma_table_land,
    output logic                         dma_mac_tile_landed,
    output logic                         dma_mac_key_landed,
    output logic                         rd_land_done,
    // events
    output logic                         dma_ctrl_table_done_valid,
    output rns_job_event_t               dma_ctrl_table_done,
    output logic                         rd_error_valid,
    output logic            [ JOB_W-1:0] rd_error_job,
    output logic                         dma_ctrl_unit_answered,
    // descriptor beats, in order of the descriptor reads
    output logic                         rd_desc_valid,
    output logic            [BEAT_W-1:0] rd_desc_data,
    output logic                         rd_desc_error,
    output logic                         rd_desc_last
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_CTL = 0;
  localparam int unsigned SRC_TABLE = 1;
  localparam int unsigned SRC_DATA = 2;
  localparam int unsigned COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned HOST_BEAT_W = apy_dma_pkg::HOST_BEAT_W;
  localparam int unsigned BURST_LEN_W = apy_dma_pkg::BURST_LEN_W;

  typedef enum logic [1:0] {
    KIND_DESC  = 2'd0,
    KIND_TABLE = 2'd1,
    KIND_TILE  = 2'd2,
    KIND_KEY   = 2'd3
  } read_kind_e;

  // One request in the route FIFO
  typedef struct packed {
    read_kind_e             kind;
    logic                   drained;
    logic [JOB_W-1:0]       job;
    logic [BLOCK_W-1:0]     block;
    logic                   unit_last;
    logic                   slot;
    logic [TABLE_ROW_W-1:0] row;
    logic                   table_last;
    logic [2:0]             beats_minus_one;
  } route_t;

  // Issue
  logic       [    SOURCES-1:0] source_valid;
  logic       [    SOURCES-1:0] source_drain;
  logic       [    SOURCES-1:0] source_request;
  logic       [    SOURCES-1:0] source_grant;
  // The grant index is not needed beside the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [            1:0] source_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         issue_fire;
  logic                         issue_bus;
  route_t                       issue_entry;
  logic       [HOST_BEAT_W-1:0] issue_host_beat;
  logic                         ar_free;
  // The AR register always takes the burst, because a burst issues only while it is free
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         ar_load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    COUNT_W-1:0] drained_count_q;
  logic                         drained_push;

  // Route FIFO
  logic                         route_push_ready;
  logic                         route_head_valid;
  route_t                       route_head;
  logic                         route_pop;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    COUNT_W-1:0] route_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head beat
  logic                         rready;
  logic                         r_fire;
  logic                         drain_fire;
  logic       [            2:0] head_beat_q;
  logic                         head_last;

  // Landing stage
  logic                         land_valid_s1;
  logic                         land_done_s1;
  read_kind_e                   land_kind_s1;
  logic                         land_write_s1;
  logic                         land_last_s1;
  logic                         land_error_s1;
  logic       [      JOB_W-1:0] land_job_s1;
  logic       [    BLOCK_W-1:0] land_block_s1;
  logic                         land_unit_last_s1;
  logic       [            2:0] land_beat_s1;
  logic                         land_slot_s1;
  logic       [TABLE_ROW_W-1:0] land_row_s1;
  logic                         land_table_last_s1;
  logic       [     BEAT_W-1:0] land_data_s1;
  logic       [       JOBS-1:0] table_error_q;

  // Sources
  assign source_valid[SRC_CTL] = ctl_rd_valid;
  assign source_valid[SRC_TABLE] = ctrl_dma_table_valid;
  assign source_valid[SRC_DATA] = ctrl_dma_read_valid;
  assign source_drain[SRC_CTL] = 1'b0;
  assign source_drain[SRC_TABLE] = job_stopped[ctrl_dma_table.job];
  assign source_drain[SRC_DATA] = job_stopped[ctrl_dma_read.job];

  // A request issues only into the route FIFO with room. A burst also needs the AR register
  // free and no drained entry queued, because its beats must not arrive before a drained
  // entry ahead of it has landed.
  assign ar_free = !m_axi_arvalid;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      source_request[source] = rst_n && source_valid[source] && route_push_ready &&
          (source_drain[source] || (ar_free && (drained_count_q == '0)));
    end
  end

  apy_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (issue_fire),
      .grant      (source_grant),
      .grant_index(source_grant_index)
  );

  assign ctl_rd_ready = source_grant[SRC_CTL];
  assign dma_ctrl_table_ready = source_grant[SRC_TABLE];
  assign dma_ctrl_read_ready = source_grant[SRC_DATA];
  assign issue_fire = (source_grant != '0);

  // Route entry and burst of the winner
  always_comb begin
    issue_entry = '0;
    issue_host_beat = '0;
    if (source_grant[SRC_CTL]) begin
      issue_entry.kind = KIND_DESC;
      issue_entry.beats_minus_one = 3'(ctl_rd_beats - 2'd1);
      issue_host_beat = ctl_rd_addr;
    end else if (source_grant[SRC_TABLE]) begin
      issue_entry.kind = KIND_TABLE;
      issue_entry.drained = source_drain[SRC_TABLE];
      issue_entry.job = ctrl_dma_table.job;
      issue_entry.slot = ctrl_dma_table.slot;
      issue_entry.row = ctrl_dma_table.row;
      issue_entry.table_last = ctrl_dma_table.last;
      issue_entry.beats_minus_one = ctrl_dma_table.beats_minus_one;
      issue_host_beat = {ctrl_dma_table.host_addr, 3'b000};
    end else begin
      issue_entry.kind = (ctrl_dma_read.dest == READ_KEY) ? KIND_KEY : KIND_TILE;
      issue_entry.drained = source_drain[SRC_DATA];
      issue_entry.job = ctrl_dma_read.job;
      issue_entry.block = ctrl_dma_read.block;
      issue_entry.unit_last = ctrl_dma_read.unit_last;
      issue_entry.beats_minus_one = 3'(TILE_BEATS - 1);
      issue_host_beat = {ctrl_dma_read.host_addr, 3'b000};
    end
  end

  assign issue_bus = issue_fire && !issue_entry.drained;
  assign drained_push = issue_fire && issue_entry.drained;

  apy_dma_axi_addr u_ar (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (issue_bus),
      .head_slot     ('0),
      .head_host_beat(issue_host_beat),
      .head_len      (BURST_LEN_W'(issue_entry.beats_minus_one) + BURST_LEN_W'(1)),
      .head_pop      (ar_load),
      .axi_id        (m_axi_arid),
      .axi_addr      (m_axi_araddr),
      .axi_len       (m_axi_arlen),
      .axi_size      (m_axi_arsize),
      .axi_burst     (m_axi_arburst),
      .axi_cache     (m_axi_arcache),
      .axi_prot      (m_axi_arprot),
      .axi_valid     (m_axi_arvalid),
      .axi_ready     (m_axi_arready)
  );

  apy_fifo #(
      .WIDTH($bits(route_t)),
      .DEPTH(BURSTS)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_fire),
      .push_ready(route_push_ready),
      .push_data (issue_entry),
      .pop_valid (route_head_valid),
      .pop_ready (route_pop),
      .pop_data  (route_head),
      .count     (route_count)
  );

  // Drained entries waiting in the route FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_count_q <= '0;
    end else if (drained_push != drain_fire) begin
      drained_count_q <= drained_push ? drained_count_q + 1'b1 : drained_count_q - 1'b1;
    end
  end

  // R beats of the head burst. RREADY drops only for the tile buffer's write-back.
  assign rready = rst_n && !mac_dma_rhold;
  assign m_axi_rready = rready;
  assign r_fire = m_axi_rvalid && rready;
  assign drain_fire = route_head_valid && route_head.drained;
  assign head_last = (head_beat_q == route_head.beats_minus_one);
  assign route_pop = drain_fire || (r_fire && head_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_beat_q <= '0;
    end else if (r_fire) begin
      head_beat_q <= head_last ? '0 : head_beat_q + 1'b1;
    end
  end

  // Landing stage. A drained table burst lands nothing but still counts for its table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_s1      <= 1'b0;
      land_done_s1       <= 1'b0;
      land_kind_s1       <= KIND_DESC;
      land_write_s1      <= 1'b0;
      land_last_s1       <= 1'b0;
      land_error_s1      <= 1'b0;
      land_job_s1        <= '0;
      land_block_s1      <= '0;
      land_unit_last_s1  <= 1'b0;
      land_beat_s1       <= '0;
      land_slot_s1       <= 1'b0;
      land_row_s1        <= '0;
      land_table_last_s1 <= 1'b0;
    end else begin
      land_valid_s1 <= r_fire || (drain_fire && (route_head.kind != KIND_TABLE));
      land_done_s1  <= route_pop;
      if (r_fire || drain_fire) begin
        land_kind_s1       <= route_head.kind;
        land_write_s1      <= r_fire && !r_error && !job_stopped[route_head.job];
        land_last_s1       <= drain_fire || head_last;
        land_error_s1      <= r_fire && r_error;
        land_job_s1        <= route_head.job;
        land_block_s1      <= route_head.block;
        land_unit_last_s1  <= route_head.unit_last;
        land_beat_s1       <= drain_fire ? '0 : head_beat_q;
        land_slot_s1       <= route_head.slot;
        land_row_s1        <= route_head.row + TABLE_ROW_W'(head_beat_q);
        land_table_last_s1 <= route_head.table_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) land_data_s1 <= m_axi_rdata;
  end

  assign dma_tile_land_valid = land_valid_s1 && (land_kind_s1 == KIND_TILE);
  assign dma_tile_land.write = land_write_s1;
  assign dma_tile_land.last = land_last_s1;
  assign dma_tile_land.block = land_block_s1;
  assign dma_tile_land.beat = land_beat_s1;
  assign dma_tile_land.data = land_data_s1;
  assign dma_mac_tile_landed = dma_tile_land_valid && land_last_s1;

  assign dma_key_land_valid = land_valid_s1 && (land_kind_s1 == KIND_KEY);
  assign dma_key_land.write = land_write_s1;
  assign dma_key_land.last = land_last_s1;
  assign dma_key_land.beat = land_beat_s1;
  assign dma_key_land.data = land_data_s1;
  assign dma_mac_key_landed = dma_key_land_valid && land_last_s1;

  assign dma_table_land_valid = land_valid_s1 && (land_kind_s1 == KIND_TABLE);
  assign dma_table_land.slot = land_slot_s1;
  assign dma_table_land.row = land_row_s1;
  assign dma_table_land.data = land_data_s1;

  assign rd_desc_valid = land_valid_s1 && (land_kind_s1 == KIND_DESC);
  assign rd_desc_data = land_data_s1;
  assign rd_desc_error = land_error_s1;
  assign rd_desc_last = land_last_s1;

  assign rd_land_done = land_done_s1;

  // Data and key read errors stop their job
  assign rd_error_valid = land_valid_s1 && land_error_s1 &&
      ((land_kind_s1 == KIND_TILE) || (land_kind_s1 == KIND_KEY));
  assign rd_error_job = land_job_s1;

  // A unit is answered with the last beat of its last read, or when that read drains
  assign dma_ctrl_unit_answered = land_done_s1 && land_unit_last_s1;

  // Table done once its last burst has landed or drained, with any error of its bursts
  assign dma_ctrl_table_done_valid = land_done_s1 && (land_kind_s1 == KIND_TABLE) &&
      land_table_last_s1;
  assign dma_ctrl_table_done.job = land_job_s1;
  assign dma_ctrl_table_done.error = table_error_q[land_job_s1] || land_error_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_error_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS; job++) begin
        if (dma_ctrl_table_done_valid && (land_job_s1 == JOB_W'(job))) begin
          table_error_q[job] <= 1'b0;
        end else if (dma_table_land_valid && land_error_s1 && (land_job_s1 == JOB_W'(job))) begin
          table_error_q[job] <= 1'b1;
        end
      end
    end
  end

endmodule
