// AXI4 manager of Apiary-NTT. Commands from the dispatcher and from every
// core's current and seed queues are cut into bursts that are served
// round-robin, up to 16 in flight with the tracking slot as AXI ID. Read data
// is staged per slot and leaves as network flits, write data is gathered per
// slot before its AW goes out, and every core command that is not aborted
// ends with one notice to its core.
module apy_dma #(
    parameter int unsigned CORES = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // AXI4 manager
    output logic              [      3:0]      m_axi_awid,
    output logic              [     63:0]      m_axi_awaddr,
    output logic              [      7:0]      m_axi_awlen,
    output logic              [      2:0]      m_axi_awsize,
    output logic              [      1:0]      m_axi_awburst,
    output logic              [      3:0]      m_axi_awcache,
    output logic              [      2:0]      m_axi_awprot,
    output logic                               m_axi_awvalid,
    input  logic                               m_axi_awready,
    output logic              [    255:0]      m_axi_wdata,
    output logic              [     31:0]      m_axi_wstrb,
    output logic                               m_axi_wlast,
    output logic                               m_axi_wvalid,
    input  logic                               m_axi_wready,
    input  logic              [      3:0]      m_axi_bid,
    input  logic              [      1:0]      m_axi_bresp,
    input  logic                               m_axi_bvalid,
    output logic                               m_axi_bready,
    output logic              [      3:0]      m_axi_arid,
    output logic              [     63:0]      m_axi_araddr,
    output logic              [      7:0]      m_axi_arlen,
    output logic              [      2:0]      m_axi_arsize,
    output logic              [      1:0]      m_axi_arburst,
    output logic              [      3:0]      m_axi_arcache,
    output logic              [      2:0]      m_axi_arprot,
    output logic                               m_axi_arvalid,
    input  logic                               m_axi_arready,
    input  logic              [      3:0]      m_axi_rid,
    input  logic              [    255:0]      m_axi_rdata,
    input  logic              [      1:0]      m_axi_rresp,
    input  logic                               m_axi_rlast,
    input  logic                               m_axi_rvalid,
    output logic                               m_axi_rready,
    // dispatcher control port
    input  logic                               disp_dma_ctl_valid,
    output logic                               dma_disp_ctl_ready,
    input  apy_pkg::ctl_cmd_t                  disp_dma_ctl,
    output logic                               dma_disp_rsp_valid,
    output apy_pkg::ctl_rsp_t                  dma_disp_rsp,
    // per-core command queues
    input  logic              [CORES-1:0]      core_dma_cmd_valid,
    output logic              [CORES-1:0]      dma_core_cmd_ready,
    input  apy_pkg::dma_cmd_t [CORES-1:0]      core_dma_cmd,
    input  logic              [CORES-1:0]      core_dma_seed_valid,
    output logic              [CORES-1:0]      dma_core_seed_ready,
    input  apy_pkg::dma_cmd_t [CORES-1:0]      core_dma_seed,
    input  logic              [CORES-1:0]      core_dma_land_credit,
    input  logic              [CORES-1:0]      core_dma_abort_valid,
    input  logic              [CORES-1:0]      core_dma_abort_job_id,
    output logic              [CORES-1:0]      dma_core_abort_done,
    output logic              [CORES-1:0][1:0] dma_core_bus_error,
    // network initiator port
    output apy_pkg::flit_t                     dma_noc_req_flit,
    output logic                               dma_noc_req_valid,
    input  logic                               noc_dma_req_credit,
    input  apy_pkg::flit_t                     noc_dma_rsp_flit,
    input  logic                               noc_dma_rsp_valid,
    output logic                               dma_noc_rsp_credit
);

  import apy_dma_pkg::*;

  // Command table and issue
  logic                                     cmd_issue_load_valid;
  logic               [$clog2(2*CORES)-1:0] cmd_issue_load_requester;
  apy_pkg::dma_cmd_t                        cmd_issue_load_cmd;
  logic               [        ENTRY_W-1:0] cmd_issue_load_entry;
  logic                                     cmd_issue_entry_free;
  logic               [          CORES-1:0] cmd_issue_notice_wait;
  logic               [    CMD_ENTRIES-1:0] cmd_issue_entry_stop;
  logic               [    CMD_ENTRIES-1:0] cmd_entry_stopping;
  logic               [        2*CORES-1:0] issue_cmd_idle;
  logic                                     issue_cmd_burst_valid;
  logic               [        ENTRY_W-1:0] issue_cmd_burst_entry;
  logic                                     issue_cmd_burst_last;
  logic               [    CMD_ENTRIES-1:0] issue_cmd_entry_busy;
  logic               [          CORES-1:0] issue_land_avail;

  // Tracking slots
  slot_info_t         [    BURST_SLOTS-1:0] issue_slot_info;
  logic               [    BURST_SLOTS-1:0] issue_slot_live;
  logic               [    BURST_SLOTS-1:0] issue_slot_aborted;
  logic               [    BURST_SLOTS-1:0] issue_slot_aborting;
  logic                                     issue_alloc_valid;
  logic               [         SLOT_W-1:0] issue_alloc_slot;
  slot_info_t                               issue_alloc_info;
  logic               [apy_pkg::BEAT_W-1:0] issue_alloc_data;
  logic               [    BURST_SLOTS-1:0] rd_issue_free;
  logic               [    BURST_SLOTS-1:0] wr_issue_free;
  logic               [          CORES-1:0] rd_issue_refund;
  logic               [          CORES-1:0] out_issue_land_take;
  logic                                     rd_issue_ctl_room;

  // Outcomes
  logic                                     rd_cmd_error_valid;
  logic               [        ENTRY_W-1:0] rd_cmd_error_entry;
  logic                                     rd_cmd_key_sent_valid;
  logic               [        ENTRY_W-1:0] rd_cmd_key_sent_entry;
  logic                                     wr_cmd_error_valid;
  logic               [        ENTRY_W-1:0] wr_cmd_error_entry;
  key_event_t                               wr_cmd_key;
  logic               [    BURST_SLOTS-1:0] wr_rd_ctl_done;
  logic               [    BURST_SLOTS-1:0] wr_rd_ctl_error;

  // Network output
  logic                                     rd_out_valid;
  apy_pkg::flit_hdr_t                       rd_out_hdr;
  logic                                     rd_out_pair;
  logic                                     out_rd_grant;
  logic               [apy_pkg::BEAT_W-1:0] rd_out_data;
  logic                                     wr_out_valid;
  apy_pkg::flit_hdr_t                       wr_out_hdr;
  logic                                     out_wr_grant;
  logic                                     cmd_out_notice_valid;
  apy_pkg::flit_t                           cmd_out_notice_flit;
  logic                                     out_cmd_notice_grant;
  logic               [          CORES-1:0] out_cmd_core_sent;

  apy_dma_cmd #(
      .CORES(CORES)
  ) u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .core_dma_cmd_valid      (core_dma_cmd_valid),
      .dma_core_cmd_ready      (dma_core_cmd_ready),
      .core_dma_cmd            (core_dma_cmd),
      .core_dma_seed_valid     (core_dma_seed_valid),
      .dma_core_seed_ready     (dma_core_seed_ready),
      .core_dma_seed           (core_dma_seed),
      .core_dma_abort_valid    (core_dma_abort_valid),
      .core_dma_abort_job_id   (core_dma_abort_job_id),
      .dma_core_abort_done     (dma_core_abort_done),
      .dma_core_bus_error      (dma_core_bus_error),
      .core_dma_land_credit    (core_dma_land_credit),
      .cmd_issue_load_valid    (cmd_issue_load_valid),
      .cmd_issue_load_requester(cmd_issue_load_requester),
      .cmd_issue_load_cmd      (cmd_issue_load_cmd),
      .cmd_issue_load_entry    (cmd_issue_load_entry),
      .cmd_issue_entry_free    (cmd_issue_entry_free),
      .cmd_issue_notice_wait   (cmd_issue_notice_wait),
      .cmd_issue_entry_stop    (cmd_issue_entry_stop),
      .cmd_entry_stopping      (cmd_entry_stopping),
      .issue_cmd_idle          (issue_cmd_idle),
      .issue_cmd_burst_valid   (issue_cmd_burst_valid),
      .issue_cmd_burst_entry   (issue_cmd_burst_entry),
      .issue_cmd_burst_last    (issue_cmd_burst_last),
      .issue_cmd_entry_busy    (issue_cmd_entry_busy),
      .issue_land_avail        (issue_land_avail),
      .rd_cmd_error_valid      (rd_cmd_error_valid),
      .rd_cmd_error_entry      (rd_cmd_error_entry),
      .rd_cmd_key_sent_valid   (rd_cmd_key_sent_valid),
      .rd_cmd_key_sent_entry   (rd_cmd_key_sent_entry),
      .wr_cmd_error_valid      (wr_cmd_error_valid),
      .wr_cmd_error_entry      (wr_cmd_error_entry),
      .wr_cmd_key              (wr_cmd_key),
      .cmd_out_notice_valid    (cmd_out_notice_valid),
      .cmd_out_notice_flit     (cmd_out_notice_flit),
      .out_cmd_notice_grant    (out_cmd_notice_grant),
      .out_cmd_core_sent       (out_cmd_core_sent)
  );

  apy_dma_issue #(
      .CORES(CORES)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cmd_issue_load_valid    (cmd_issue_load_valid),
      .cmd_issue_load_requester(cmd_issue_load_requester),
      .cmd_issue_load_cmd      (cmd_issue_load_cmd),
      .cmd_issue_load_entry    (cmd_issue_load_entry),
      .cmd_issue_entry_free    (cmd_issue_entry_free),
      .cmd_issue_notice_wait   (cmd_issue_notice_wait),
      .cmd_issue_entry_stop    (cmd_issue_entry_stop),
      .issue_cmd_idle          (issue_cmd_idle),
      .issue_cmd_burst_valid   (issue_cmd_burst_valid),
      .issue_cmd_burst_entry   (issue_cmd_burst_entry),
      .issue_cmd_burst_last    (issue_cmd_burst_last),
      .issue_cmd_entry_busy    (issue_cmd_entry_busy),
      .core_dma_cmd_valid      (core_dma_cmd_valid),
      .core_dma_abort_valid    (core_dma_abort_valid),
      .core_dma_abort_job_id   (core_dma_abort_job_id),
      .disp_dma_ctl_valid      (disp_dma_ctl_valid),
      .dma_disp_ctl_ready      (dma_disp_ctl_ready),
      .disp_dma_ctl            (disp_dma_ctl),
      .rd_issue_ctl_room       (rd_issue_ctl_room),
      .issue_slot_info         (issue_slot_info),
      .issue_slot_live         (issue_slot_live),
      .issue_slot_aborted      (issue_slot_aborted),
      .issue_slot_aborting     (issue_slot_aborting),
      .issue_alloc_valid       (issue_alloc_valid),
      .issue_alloc_slot        (issue_alloc_slot),
      .issue_alloc_info        (issue_alloc_info),
      .issue_alloc_data        (issue_alloc_data),
      .rd_issue_free           (rd_issue_free),
      .wr_issue_free           (wr_issue_free),
      .core_dma_land_credit    (core_dma_land_credit),
      .rd_issue_refund         (rd_issue_refund),
      .out_issue_land_take     (out_issue_land_take),
      .issue_land_avail        (issue_land_avail)
  );

  apy_dma_rd #(
      .CORES(CORES)
  ) u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .m_axi_rready         (m_axi_rready),
      .issue_alloc_valid    (issue_alloc_valid),
      .issue_alloc_slot     (issue_alloc_slot),
      .issue_alloc_info     (issue_alloc_info),
      .issue_slot_info      (issue_slot_info),
      .issue_slot_live      (issue_slot_live),
      .issue_slot_aborted   (issue_slot_aborted),
      .issue_slot_aborting  (issue_slot_aborting),
      .rd_issue_free        (rd_issue_free),
      .rd_issue_refund      (rd_issue_refund),
      .rd_issue_ctl_room    (rd_issue_ctl_room),
      .cmd_entry_stopping   (cmd_entry_stopping),
      .rd_cmd_error_valid   (rd_cmd_error_valid),
      .rd_cmd_error_entry   (rd_cmd_error_entry),
      .rd_cmd_key_sent_valid(rd_cmd_key_sent_valid),
      .rd_cmd_key_sent_entry(rd_cmd_key_sent_entry),
      .rd_out_valid         (rd_out_valid),
      .rd_out_hdr           (rd_out_hdr),
      .rd_out_pair          (rd_out_pair),
      .out_rd_grant         (out_rd_grant),
      .rd_out_data          (rd_out_data),
      .wr_rd_ctl_done       (wr_rd_ctl_done),
      .wr_rd_ctl_error      (wr_rd_ctl_error),
      .dma_disp_rsp_valid   (dma_disp_rsp_valid),
      .dma_disp_rsp         (dma_disp_rsp)
  );

  apy_dma_wr #(
      .CORES(CORES)
  ) u_wr (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .issue_alloc_valid  (issue_alloc_valid),
      .issue_alloc_slot   (issue_alloc_slot),
      .issue_alloc_info   (issue_alloc_info),
      .issue_alloc_data   (issue_alloc_data),
      .issue_slot_info    (issue_slot_info),
      .issue_slot_live    (issue_slot_live),
      .issue_slot_aborted (issue_slot_aborted),
      .issue_slot_aborting(issue_slot_aborting),
      .issue_land_avail   (issue_land_avail),
      .wr_issue_free      (wr_issue_free),
      .cmd_entry_stopping (cmd_entry_stopping),
      .wr_cmd_error_valid (wr_cmd_error_valid),
      .wr_cmd_error_entry (wr_cmd_error_entry),
      .wr_cmd_key         (wr_cmd_key),
      .wr_rd_ctl_done     (wr_rd_ctl_done),
      .wr_rd_ctl_error    (wr_rd_ctl_error),
      .wr_out_valid       (wr_out_valid),
      .wr_out_hdr         (wr_out_hdr),
      .out_wr_grant       (out_wr_grant),
      .noc_dma_rsp_flit   (noc_dma_rsp_flit),
      .noc_dma_rsp_valid  (noc_dma_rsp_valid),
      .dma_noc_rsp_credit (dma_noc_rsp_credit)
  );

  apy_dma_out #(
      .CORES(CORES)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_out_valid        (rd_out_valid),
      .rd_out_hdr          (rd_out_hdr),
      .rd_out_pair         (rd_out_pair),
      .out_rd_grant        (out_rd_grant),
      .rd_out_data         (rd_out_data),
      .wr_out_valid        (wr_out_valid),
      .wr_out_hdr          (wr_out_hdr),
      .out_wr_grant        (out_wr_grant),
      .cmd_out_notice_valid(cmd_out_notice_valid),
      .cmd_out_notice_flit (cmd_out_notice_flit),
      .out_cmd_notice_grant(out_cmd_notice_grant),
      .out_issue_land_take (out_issue_land_take),
      .out_cmd_core_sent   (out_cmd_core_sent),
      .dma_noc_req_flit    (dma_noc_req_flit),
      .dma_noc_req_valid   (dma_noc_req_valid),
      .noc_dma_req_credit  (noc_dma_req_credit)
  );

endmodule
