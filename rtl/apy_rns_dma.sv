// AXI4 manager of Apiary-RNS: reads and landing, writes, and the control port on top of both
module apy_rns_dma
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // AXI4 manager
    output logic            [             3:0] m_axi_awid,
    output logic            [            63:0] m_axi_awaddr,
    output logic            [             7:0] m_axi_awlen,
    output logic            [             2:0] m_axi_awsize,
    output logic            [             1:0] m_axi_awburst,
    output logic            [             3:0] m_axi_awcache,
    output logic            [             2:0] m_axi_awprot,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic            [           255:0] m_axi_wdata,
    output logic            [            31:0] m_axi_wstrb,
    output logic                               m_axi_wlast,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    // One ID on each channel
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [             3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    // OKAY and EXOKAY are alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [             1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready,
    output logic            [             3:0] m_axi_arid,
    output logic            [            63:0] m_axi_araddr,
    output logic            [             7:0] m_axi_arlen,
    output logic            [             2:0] m_axi_arsize,
    output logic            [             1:0] m_axi_arburst,
    output logic            [             3:0] m_axi_arcache,
    output logic            [             2:0] m_axi_arprot,
    output logic                               m_axi_arvalid,
    input  logic                               m_axi_arready,
    // One ID, beats counted against the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [             3:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [           255:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [             1:0] m_axi_rresp,
    input  logic                               m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               m_axi_rvalid,
    output logic                               m_axi_rready,
    // control port: descriptor reads and completion writes
    input  logic                               ctrl_dma_ctl_valid,
    output logic                               dma_ctrl_ctl_ready,
    input  ctl_cmd_t                           ctrl_dma_ctl,
    output logic                               dma_ctrl_rsp_valid,
    output ctl_rsp_t                           dma_ctrl_rsp,
    // request streams
    input  logic                               ctrl_dma_table_valid,
    output logic                               dma_ctrl_table_ready,
    input  rns_table_req_t                     ctrl_dma_table,
    input  logic                               ctrl_dma_read_valid,
    output logic                               dma_ctrl_read_ready,
    input  rns_read_req_t                      ctrl_dma_read,
    input  logic                               ctrl_dma_write_valid,
    output logic                               dma_ctrl_write_ready,
    input  rns_write_req_t                     ctrl_dma_write,
    // job stops and events
    input  logic            [        JOBS-1:0] ctrl_dma_stop,
    output logic                               dma_ctrl_table_done_valid,
    output rns_job_event_t                     dma_ctrl_table_done,
    output logic                               dma_ctrl_data_error_valid,
    output rns_job_event_t                     dma_ctrl_data_error,
    output logic                               dma_ctrl_writes_done_valid,
    output rns_job_event_t                     dma_ctrl_writes_done,
    output logic                               dma_ctrl_unit_answered,
    // landing
    output logic                               dma_tile_land_valid,
    output rns_tile_land_t                     dma_tile_land,
    output logic                               dma_key_land_valid,
    output rns_key_land_t                      dma_key_land,
    output logic                               dma_table_land_valid,
    output rns_table_land_t                    dma_table_land,
    output logic                               dma_mac_tile_landed,
    output logic                               dma_mac_key_landed,
    input  logic                               mac_dma_rhold,
    // output buffer
    input  logic                               obuf_dma_block_valid,
    output logic                               dma_obuf_read_valid,
    output logic            [BEAT_INDEX_W-1:0] dma_obuf_read_beat,
    input  logic            [      BEAT_W-1:0] obuf_dma_read_data,
    output logic                               dma_obuf_pop
);

  localparam int unsigned CTL_OPEN = 4;
  localparam int unsigned CTL_OPEN_W = $clog2(CTL_OPEN + 1);
  localparam int unsigned ORDER_DEPTH = 2 * CTL_OPEN;
  localparam int unsigned DESC_BEATS = 2 * CTL_OPEN;

  // Control port entry awaiting its response
  typedef struct packed {
    logic                 write;
    logic [CTL_TAG_W-1:0] tag;
  } ctl_order_t;

  typedef struct packed {
    logic              error;
    logic              last;
    logic [BEAT_W-1:0] data;
  } desc_beat_t;

  // Job stops
  logic       [                 JOBS-1:0] job_stopped;
  logic       [                 JOBS-1:0] own_stop_q;
  logic       [                 JOBS-1:0] error_hit;
  logic       [                 JOBS-1:0] error_pending_q;
  logic       [                 JOBS-1:0] error_open;
  logic       [                 JOBS-1:0] error_report;
  logic       [                JOB_W-1:0] error_report_job;
  logic                                   rd_error_valid;
  logic       [                JOB_W-1:0] rd_error_job;
  logic                                   wr_error_valid;
  logic       [                JOB_W-1:0] wr_error_job;

  // Control port
  logic                                   ctl_fire;
  logic                                   ctl_room;
  logic                                   ctl_rd_valid;
  logic                                   ctl_rd_ready;
  logic                                   ctl_wr_valid;
  logic                                   ctl_wr_ready;
  logic       [           CTL_OPEN_W-1:0] reads_open_q;
  logic       [           CTL_OPEN_W-1:0] writes_open_q;
  logic                                   order_push_ready;
  logic                                   order_head_valid;
  ctl_order_t                             order_head;
  logic                                   order_pop;
  logic                                   rd_desc_valid;
  logic       [               BEAT_W-1:0] rd_desc_data;
  logic                                   rd_desc_error;
  logic                                   rd_desc_last;
  desc_beat_t                             desc_head;
  logic                                   desc_head_valid;
  logic                                   desc_pop;
  logic                                   wr_ctl_done_valid;
  logic                                   wr_ctl_done_error;
  logic                                   done_head_valid;
  logic                                   done_head_error;
  logic                                   done_pop;
  logic                                   read_rsp;
  logic                                   write_rsp;
  // FIFO status that only the bound checker reads, and pushes whose room is held by the
  // open-request counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   rd_land_done;
  logic                                   desc_push_ready;
  logic                                   done_push_ready;
  logic       [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic       [ $clog2(DESC_BEATS+1)-1:0] desc_count;
  logic       [   $clog2(CTL_OPEN+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stops. An error stops its job in the cycle it is reported, and the stop is held here
  // until the control unit raises its own. The control unit must see the error before the
  // job can end, so the job's writes done waits while its error is open here.
  always_comb begin
    for (int unsigned job = 0; job < JOBS; job++) begin
      error_hit[job] = (rd_error_valid && (rd_error_job == JOB_W'(job))) ||
          (wr_error_valid && (wr_error_job == JOB_W'(job)));
    end
  end

  assign job_stopped = ctrl_dma_stop | own_stop_q | error_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_stop_q <= '0;
    end else begin
      own_stop_q <= error_hit | (own_stop_q & ~ctrl_dma_stop);
    end
  end

  // Error reports, one a cycle, lowest job first
  always_comb begin
    error_report = '0;
    error_report_job = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (error_pending_q[job]) begin
        error_report = JOBS'(1) << job;
        error_report_job = JOB_W'(job);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending_q <= '0;
    end else begin
      error_pending_q <= (error_pending_q & ~error_report) | error_hit;
    end
  end

  assign error_open = error_pending_q | error_hit;

  assign dma_ctrl_data_error_valid = (error_pending_q != '0);
  assign dma_ctrl_data_error.job = error_report_job;
  assign dma_ctrl_data_error.error = 1'b1;

  // Control port commands: at most four reads and four writes open
  assign ctl_room = order_push_ready && (ctrl_dma_ctl.write ?
      (writes_open_q != CTL_OPEN_W'(CTL_OPEN)) : (reads_open_q != CTL_OPEN_W'(CTL_OPEN)));
  assign ctl_rd_valid = ctrl_dma_ctl_valid && !ctrl_dma_ctl.write && ctl_room;
  assign ctl_wr_valid = ctrl_dma_ctl_valid && ctrl_dma_ctl.write && ctl_room;
  assign dma_ctrl_ctl_ready = ctrl_dma_ctl.write ? ctl_wr_ready : ctl_rd_ready;
  assign ctl_fire = ctrl_dma_ctl_valid && dma_ctrl_ctl_ready;

  apy_fifo #(
      .WIDTH($bits(ctl_order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctl_fire),
      .push_ready(order_push_ready),
      .push_data ({ctrl_dma_ctl.write, ctrl_dma_ctl.tag}),
      .pop_valid (order_head_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      if ((ctl_fire && !ctrl_dma_ctl.write) != (order_pop && !order_head.write)) begin
        reads_open_q <= (ctl_fire && !ctrl_dma_ctl.write) ? reads_open_q + 1'b1 :
            reads_open_q - 1'b1;
      end
      if ((ctl_fire && ctrl_dma_ctl.write) != (order_pop && order_head.write)) begin
        writes_open_q <= (ctl_fire && ctrl_dma_ctl.write) ? writes_open_q + 1'b1 :
            writes_open_q - 1'b1;
      end
    end
  end

  // Responses in command order. Descriptor beats and completion-write results each wait in
  // their own FIFO until their command is at the head.
  apy_fifo #(
      .WIDTH($bits(desc_beat_t)),
      .DEPTH(DESC_BEATS)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_desc_valid),
      .push_ready(desc_push_ready),
      .push_data ({rd_desc_error, rd_desc_last, rd_desc_data}),
      .pop_valid (desc_head_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc_head),
      .count     (desc_count)
  );

  apy_fifo #(
      .WIDTH(1),
      .DEPTH(CTL_OPEN)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_ctl_done_valid),
      .push_ready(done_push_ready),
      .push_data (wr_ctl_done_error),
      .pop_valid (done_head_valid),
      .pop_ready (done_pop),
      .pop_data  (done_head_error),
      .count     (done_count)
  );

  assign read_rsp = order_head_valid && !order_head.write && desc_head_valid;
  assign write_rsp = order_head_valid && order_head.write && done_head_valid;
  assign desc_pop = read_rsp;
  assign done_pop = write_rsp;
  assign order_pop = write_rsp || (read_rsp && desc_head.last);

  assign dma_ctrl_rsp_valid = read_rsp || write_rsp;
  assign dma_ctrl_rsp.tag = order_head.tag;
  assign dma_ctrl_rsp.error = order_head.write ? done_head_error : desc_head.error;
  assign dma_ctrl_rsp.last = order_head.write || desc_head.last;
  assign dma_ctrl_rsp.data = order_head.write ? '0 : desc_head.data;

  // Reads and landing
  apy_rns_dma_rd u_rd (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .job_stopped              (job_stopped),
      .ctl_rd_valid             (ctl_rd_valid),
      .ctl_rd_ready             (ctl_rd_ready),
      .ctl_rd_addr              (ctrl_dma_ctl.host_addr[63:5]),
      .ctl_rd_beats             (ctrl_dma_ctl.beats),
      .ctrl_dma_table_valid     (ctrl_dma_table_valid),
      .dma_ctrl_table_ready     (dma_ctrl_table_ready),
      .ctrl_dma_table           (ctrl_dma_table),
      .ctrl_dma_read_valid      (ctrl_dma_read_valid),
      .dma_ctrl_read_ready      (dma_ctrl_read_ready),
      .ctrl_dma_read            (ctrl_dma_read),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rdata              (m_axi_rdata),
      .r_error                  (m_axi_rresp[1]),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .mac_dma_rhold            (mac_dma_rhold),
      .dma_tile_land_valid      (dma_tile_land_valid),
      .dma_tile_land            (dma_tile_land),
      .dma_key_land_valid       (dma_key_land_valid),
      .dma_key_land             (dma_key_land),
      .dma_table_land_valid     (dma_table_land_valid),
      .dma_table_land           (dma_table_land),
      .dma_mac_tile_landed      (dma_mac_tile_landed),
      .dma_mac_key_landed       (dma_mac_key_landed),
      .rd_land_done             (rd_land_done),
      .dma_ctrl_table_done_valid(dma_ctrl_table_done_valid),
      .dma_ctrl_table_done      (dma_ctrl_table_done),
      .rd_error_valid           (rd_error_valid),
      .rd_error_job             (rd_error_job),
      .dma_ctrl_unit_answered   (dma_ctrl_unit_answered),
      .rd_desc_valid            (rd_desc_valid),
      .rd_desc_data             (rd_desc_data),
      .rd_desc_error            (rd_desc_error),
      .rd_desc_last             (rd_desc_last)
  );

  // Writes
  apy_rns_dma_wr u_wr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .job_stopped               (job_stopped),
      .job_error_open            (error_open),
      .ctl_wr_valid              (ctl_wr_valid),
      .ctl_wr_ready              (ctl_wr_ready),
      .ctl_wr_addr               (ctrl_dma_ctl.host_addr[63:5]),
      .ctl_wr_data               (ctrl_dma_ctl.data),
      .wr_ctl_done_valid         (wr_ctl_done_valid),
      .wr_ctl_done_error         (wr_ctl_done_error),
      .ctrl_dma_write_valid      (ctrl_dma_write_valid),
      .dma_ctrl_write_ready      (dma_ctrl_write_ready),
      .ctrl_dma_write            (ctrl_dma_write),
      .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
      .dma_ctrl_writes_done      (dma_ctrl_writes_done),
      .wr_error_valid            (wr_error_valid),
      .wr_error_job              (wr_error_job),
      .obuf_dma_block_valid      (obuf_dma_block_valid),
      .dma_obuf_read_valid       (dma_obuf_read_valid),
      .dma_obuf_read_beat        (dma_obuf_read_beat),
      .obuf_dma_read_data        (obuf_dma_read_data),
      .dma_obuf_pop              (dma_obuf_pop),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_awcache             (m_axi_awcache),
      .m_axi_awprot              (m_axi_awprot),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .b_error                   (m_axi_bresp[1]),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready)
  );

endmodule
