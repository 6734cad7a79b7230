// Read-landing properties of the formal proof that the DMA's own checker does not state: every
// burst on AR carries the address and length of its request, in request order, and a table's
// done event, or a unit's answer, comes exactly with the landing of its burst marked last
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_rns_formal_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic           [JOBS-1:0] job_stopped,
    input logic                      ctl_rd_valid,
    input logic                      ctl_rd_ready,
    input logic           [    63:5] ctl_rd_addr,
    input logic           [     1:0] ctl_rd_beats,
    input logic                      ctrl_dma_table_valid,
    input logic                      dma_ctrl_table_ready,
    input rns_table_req_t            ctrl_dma_table,
    input logic                      ctrl_dma_read_valid,
    input logic                      dma_ctrl_read_ready,
    input rns_read_req_t             ctrl_dma_read,
    input logic           [    63:0] m_axi_araddr,
    input logic           [     7:0] m_axi_arlen,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic                      rd_land_done,
    input logic                      dma_ctrl_table_done_valid,
    input rns_job_event_t            dma_ctrl_table_done,
    input logic                      dma_ctrl_unit_answered
);

  // Twice the bursts in flight, so that neither queue wraps onto live entries
  localparam int unsigned QUEUE = 2 * READ_BURSTS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  typedef struct packed {
    logic [63:5] host_beat;
    logic [2:0]  beats_minus_one;
  } burst_t;

  typedef struct packed {
    logic             table_kind;
    logic             table_last;
    logic             unit_last;
    logic [JOB_W-1:0] job;
  } landing_t;

  burst_t                 burst_q         [QUEUE];
  landing_t               landing_q       [QUEUE];
  logic     [QUEUE_W-1:0] burst_write_q;
  logic     [QUEUE_W-1:0] burst_read_q;
  logic     [QUEUE_W-1:0] landing_write_q;
  logic     [QUEUE_W-1:0] landing_read_q;
  logic                   accept;
  logic                   accept_drained;
  burst_t                 accept_burst;
  landing_t               accept_landing;
  logic                   ar_fire;
  burst_t                 burst_head;
  landing_t               landing_head;

  // Requests as granted
  always_comb begin
    accept = 1'b1;
    accept_drained = 1'b0;
    accept_burst = '{host_beat: ctl_rd_addr, beats_minus_one: 3'(ctl_rd_beats - 2'd1)};
    accept_landing = '0;
    if (dma_ctrl_table_ready && ctrl_dma_table_valid) begin
      accept_drained = job_stopped[ctrl_dma_table.job];
      accept_burst = '{
          host_beat: {ctrl_dma_table.host_addr, 3'b000},
          beats_minus_one: ctrl_dma_table.beats_minus_one
      };
      accept_landing = '{
          table_kind: 1'b1,
          table_last: ctrl_dma_table.last,
          unit_last: 1'b0,
          job: ctrl_dma_table.job
      };
    end else if (dma_ctrl_read_ready && ctrl_dma_read_valid) begin
      accept_drained = job_stopped[ctrl_dma_read.job];
      accept_burst = '{
          host_beat: {ctrl_dma_read.host_addr, 3'b000},
          beats_minus_one: 3'(TILE_BEATS - 1)
      };
      accept_landing.unit_last = ctrl_dma_read.unit_last;
    end else if (!(ctl_rd_valid && ctl_rd_ready)) begin
      accept = 1'b0;
    end
  end

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign burst_head = burst_q[burst_read_q];
  assign landing_head = landing_q[landing_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_write_q   <= '0;
      burst_read_q    <= '0;
      landing_write_q <= '0;
      landing_read_q  <= '0;
    end else begin
      if (accept && !accept_drained) begin
        burst_q[burst_write_q] <= accept_burst;
        burst_write_q <= burst_write_q + 1'b1;
      end
      if (ar_fire) burst_read_q <= burst_read_q + 1'b1;
      if (accept) begin
        landing_q[landing_write_q] <= accept_landing;
        landing_write_q <= landing_write_q + 1'b1;
      end
      if (rd_land_done) landing_read_q <= landing_read_q + 1'b1;
    end
  end

  // Bursts on AR in request order, as requested
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |->
      (burst_read_q != burst_write_q) && (m_axi_araddr[63:5] == burst_head.host_beat) &&
      (m_axi_arlen == 8'(burst_head.beats_minus_one)))
  else $error("read burst not the next request's address and length");

  // Table done with the last burst of a table, and only then
  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_table_done_valid ==
      (rd_land_done && landing_head.table_kind && landing_head.table_last))
  else $error("table done apart from the landing of its last burst");

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_table_done_valid |->
      (dma_ctrl_table_done.job == landing_head.job))
  else $error("table done for the wrong job");

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_unit_answered ==
      (rd_land_done && landing_head.unit_last))
  else $error("unit answered apart from the landing of its last read");

endmodule

bind apy_rns_dma_rd apy_rns_formal_sva u_formal_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .job_stopped              (job_stopped),
    .ctl_rd_valid             (ctl_rd_valid),
    .ctl_rd_ready             (ctl_rd_ready),
    .ctl_rd_addr              (ctl_rd_addr),
    .ctl_rd_beats             (ctl_rd_beats),
    .ctrl_dma_table_valid     (ctrl_dma_table_valid),
    .dma_ctrl_table_ready     (dma_ctrl_table_ready),
    .ctrl_dma_table           (ctrl_dma_table),
    .ctrl_dma_read_valid      (ctrl_dma_read_valid),
    .dma_ctrl_read_ready      (dma_ctrl_read_ready),
    .ctrl_dma_read            (ctrl_dma_read),
    .m_axi_araddr             (m_axi_araddr),
    .m_axi_arlen              (m_axi_arlen),
    .m_axi_arvalid            (m_axi_arvalid),
    .m_axi_arready            (m_axi_arready),
    .rd_land_done             (rd_land_done),
    .dma_ctrl_table_done_valid(dma_ctrl_table_done_valid),
    .dma_ctrl_table_done      (dma_ctrl_table_done),
    .dma_ctrl_unit_answered   (dma_ctrl_unit_answered)
);
