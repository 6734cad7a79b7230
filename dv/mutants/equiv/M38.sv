// Write half of the DMA with the FIFO that takes its completion-write results, wired
// as the DMA wires them, since the result flag is only read with its valid pulse
module apy_rns_dma_wr_done
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic           [        JOBS-1:0] job_stopped,
    input  logic                              ctl_wr_valid,
    output logic                              ctl_wr_ready,
    input  logic           [            63:5] ctl_wr_addr,
    input  logic           [      BEAT_W-1:0] ctl_wr_data,
    input  logic                              ctrl_dma_write_valid,
    output logic                              dma_ctrl_write_ready,
    input  rns_write_req_t                    ctrl_dma_write,
    output logic                              dma_ctrl_writes_done_valid,
    output rns_job_event_t                    dma_ctrl_writes_done,
    output logic                              wr_error_valid,
    output logic           [       JOB_W-1:0] wr_error_job,
    input  logic                              obuf_dma_block_valid,
    output logic                              dma_obuf_read_valid,
    output logic           [BEAT_INDEX_W-1:0] dma_obuf_read_beat,
    input  logic           [      BEAT_W-1:0] obuf_dma_read_data,
    output logic                              dma_obuf_pop,
    output logic           [             3:0] m_axi_awid,
    output logic           [            63:0] m_axi_awaddr,
    output logic           [             7:0] m_axi_awlen,
    output logic           [             2:0] m_axi_awsize,
    output logic           [             1:0] m_axi_awburst,
    output logic           [             3:0] m_axi_awcache,
    output logic           [             2:0] m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic           [      BEAT_W-1:0] m_axi_wdata,
    output logic           [            31:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic                              b_error,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    input  logic                              done_pop_ready,
    output logic                              done_pop_valid,
    output logic                              done_pop_error
);

  logic       wr_ctl_done_valid;
  logic       wr_ctl_done_error;
  // The DMA leaves the FIFO's room and count unused
  logic       done_push_ready;
  logic [2:0] done_count;

  apy_rns_dma_wr u_wr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .job_stopped               (job_stopped),
      .ctl_wr_valid              (ctl_wr_valid),
      .ctl_wr_ready              (ctl_wr_ready),
      .ctl_wr_addr               (ctl_wr_addr),
      .ctl_wr_data               (ctl_wr_data),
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
      .b_error                   (b_error),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready)
  );

  apy_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_ctl_done_valid),
      .push_ready(done_push_ready),
      .push_data (wr_ctl_done_error),
      .pop_valid (done_pop_valid),
      .pop_ready (done_pop_ready),
      .pop_data  (done_pop_error),
      .count     (done_count)
  );

endmodule
