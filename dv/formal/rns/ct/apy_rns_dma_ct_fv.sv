// Two-copy miter of the RNS DMA: the same requests, stops, handshakes and responses, each copy
// its own R data on tile and key beats and its own output-buffer words. Every valid, ready and
// landing control field, every address and every event must match.
module apy_rns_dma_ct_fv
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    // Outputs compared, so that the miter can be split: the read side (AR and R, the control
    // port's handshakes, table and error events, landing valids and fields), the data that the
    // read side passes on (descriptor beats in the landing register and control port responses,
    // table landings) or the write side (AW, W, B, writes done and the output buffer)
    parameter bit READ_SIDE = 1'b1,
    parameter bit READ_DATA = 1'b1,
    parameter bit WRITE_SIDE = 1'b1,
    // Bits of the data compared by the READ_DATA part
    parameter int unsigned DATA_LSB = 0,
    parameter int unsigned DATA_BITS = BEAT_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wready,
    input logic           [       3:0]             m_axi_bid,
    input logic           [       1:0]             m_axi_bresp,
    input logic                                    m_axi_bvalid,
    input logic                                    m_axi_arready,
    input logic           [       3:0]             m_axi_rid,
    input logic           [       1:0]             m_axi_rresp,
    input logic                                    m_axi_rlast,
    input logic                                    m_axi_rvalid,
    input logic           [BEAT_W-1:0]             m_axi_rdata,
    input logic           [       1:0][BEAT_W-1:0] m_axi_rdata_secret,
    input logic                                    ctrl_dma_ctl_valid,
    input ctl_cmd_t                                ctrl_dma_ctl,
    input logic                                    ctrl_dma_table_valid,
    input rns_table_req_t                          ctrl_dma_table,
    input logic                                    ctrl_dma_read_valid,
    input rns_read_req_t                           ctrl_dma_read,
    input logic                                    ctrl_dma_write_valid,
    input rns_write_req_t                          ctrl_dma_write,
    input logic           [  JOBS-1:0]             ctrl_dma_stop,
    input logic                                    mac_dma_rhold,
    input logic                                    obuf_dma_block_valid,
    input logic           [       1:0][BEAT_W-1:0] obuf_dma_read_data
);

  localparam int unsigned COPIES = 2;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  // Public outputs of one copy
  typedef struct packed {
    logic        awvalid;
    logic        wvalid;
    logic        wlast;
    logic [31:0] wstrb;
    logic        bready;
    logic        arvalid;
    logic        rready;
    logic        ctl_ready;
    logic        rsp_valid;
    logic        table_ready;
    logic        read_ready;
    logic        write_ready;
    logic        table_done_valid;
    logic        data_error_valid;
    logic        writes_done_valid;
    logic        unit_answered;
    logic        tile_land_valid;
    logic        key_land_valid;
    logic        table_land_valid;
    logic        tile_landed;
    logic        key_landed;
    logic        obuf_read_valid;
    logic        obuf_pop;
  } strobes_t;

  address_t        [COPIES-1:0]                   aw;
  address_t        [COPIES-1:0]                   ar;
  strobes_t        [COPIES-1:0]                   strobes;
  ctl_rsp_t        [COPIES-1:0]                   rsp;
  rns_job_event_t  [COPIES-1:0]                   table_done;
  rns_job_event_t  [COPIES-1:0]                   data_error;
  rns_job_event_t  [COPIES-1:0]                   writes_done;
  rns_tile_land_t  [COPIES-1:0]                   tile_land;
  rns_key_land_t   [COPIES-1:0]                   key_land;
  rns_table_land_t [COPIES-1:0]                   table_land;
  logic            [COPIES-1:0][BEAT_INDEX_W-1:0] obuf_read_beat;
  logic            [COPIES-1:0][      BEAT_W-1:0] wdata;

  // Reset in the first cycle
  logic                                           first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // Descriptor and table beats are public, so each copy takes its own R data only on the beats
  // of a tile or key burst, which its route FIFO names at its head. The choice is made by
  // wiring, not by an assumption, because signal correspondence draws its candidate pairs from
  // simulation, which would not keep such an assumption.
  logic [COPIES-1:0]             secret_beat;
  logic [COPIES-1:0][BEAT_W-1:0] rdata;

  for (genvar c = 0; c < COPIES; c++) begin : g_rdata
    assign secret_beat[c] = g_copy[c].u_dma.u_rd.route_head_valid &&
        g_copy[c].u_dma.u_rd.route_head.kind[1];
    assign rdata[c] = secret_beat[c] ? m_axi_rdata_secret[c] : m_axi_rdata;
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    apy_rns_dma u_dma (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .m_axi_awid                (aw[c].id),
        .m_axi_awaddr              (aw[c].addr),
        .m_axi_awlen               (aw[c].len),
        .m_axi_awsize              (aw[c].size),
        .m_axi_awburst             (aw[c].burst),
        .m_axi_awcache             (aw[c].cache),
        .m_axi_awprot              (aw[c].prot),
        .m_axi_awvalid             (strobes[c].awvalid),
        .m_axi_awready             (m_axi_awready),
        .m_axi_wdata               (wdata[c]),
        .m_axi_wstrb               (strobes[c].wstrb),
        .m_axi_wlast               (strobes[c].wlast),
        .m_axi_wvalid              (strobes[c].wvalid),
        .m_axi_wready              (m_axi_wready),
        .m_axi_bid                 (m_axi_bid),
        .m_axi_bresp               (m_axi_bresp),
        .m_axi_bvalid              (m_axi_bvalid),
        .m_axi_bready              (strobes[c].bready),
        .m_axi_arid                (ar[c].id),
        .m_axi_araddr              (ar[c].addr),
        .m_axi_arlen               (ar[c].len),
        .m_axi_arsize              (ar[c].size),
        .m_axi_arburst             (ar[c].burst),
        .m_axi_arcache             (ar[c].cache),
        .m_axi_arprot              (ar[c].prot),
        .m_axi_arvalid             (strobes[c].arvalid),
        .m_axi_arready             (m_axi_arready),
        .m_axi_rid                 (m_axi_rid),
        .m_axi_rdata               (rdata[c]),
        .m_axi_rresp               (m_axi_rresp),
        .m_axi_rlast               (m_axi_rlast),
        .m_axi_rvalid              (m_axi_rvalid),
        .m_axi_rready              (strobes[c].rready),
        .ctrl_dma_ctl_valid        (ctrl_dma_ctl_valid),
        .dma_ctrl_ctl_ready        (strobes[c].ctl_ready),
        .ctrl_dma_ctl              (ctrl_dma_ctl),
        .dma_ctrl_rsp_valid        (strobes[c].rsp_valid),
        .dma_ctrl_rsp              (rsp[c]),
        .ctrl_dma_table_valid      (ctrl_dma_table_valid),
        .dma_ctrl_table_ready      (strobes[c].table_ready),
        .ctrl_dma_table            (ctrl_dma_table),
        .ctrl_dma_read_valid       (ctrl_dma_read_valid),
        .dma_ctrl_read_ready       (strobes[c].read_ready),
        .ctrl_dma_read             (ctrl_dma_read),
        .ctrl_dma_write_valid      (ctrl_dma_write_valid),
        .dma_ctrl_write_ready      (strobes[c].write_ready),
        .ctrl_dma_write            (ctrl_dma_write),
        .ctrl_dma_stop             (ctrl_dma_stop),
        .dma_ctrl_table_done_valid (strobes[c].table_done_valid),
        .dma_ctrl_table_done       (table_done[c]),
        .dma_ctrl_data_error_valid (strobes[c].data_error_valid),
        .dma_ctrl_data_error       (data_error[c]),
        .dma_ctrl_writes_done_valid(strobes[c].writes_done_valid),
        .dma_ctrl_writes_done      (writes_done[c]),
        .dma_ctrl_unit_answered    (strobes[c].unit_answered),
        .dma_tile_land_valid       (strobes[c].tile_land_valid),
        .dma_tile_land             (tile_land[c]),
        .dma_key_land_valid        (strobes[c].key_land_valid),
        .dma_key_land              (key_land[c]),
        .dma_table_land_valid      (strobes[c].table_land_valid),
        .dma_table_land            (table_land[c]),
        .dma_mac_tile_landed       (strobes[c].tile_landed),
        .dma_mac_key_landed        (strobes[c].key_landed),
        .mac_dma_rhold             (mac_dma_rhold),
        .obuf_dma_block_valid      (obuf_dma_block_valid),
        .dma_obuf_read_valid       (strobes[c].obuf_read_valid),
        .dma_obuf_read_beat        (obuf_read_beat[c]),
        .obuf_dma_read_data        (obuf_dma_read_data[c]),
        .dma_obuf_pop              (strobes[c].obuf_pop)
    );
  end

  // The landing register holds public and secret beats in the same bits, so the copies agree on
  // it only while it holds a descriptor or table beat. Signal correspondence pairs whole signals
  // only, so the harness states this for it.
  logic [COPIES-1:0]             land_public;
  logic [COPIES-1:0][BEAT_W-1:0] land_data;

  for (genvar c = 0; c < COPIES; c++) begin : g_land
    assign land_public[c] = g_copy[c].u_dma.u_rd.land_valid_s1 &&
        !g_copy[c].u_dma.u_rd.land_kind_s1[1];
    assign land_data[c] = g_copy[c].u_dma.u_rd.land_data_s1;
  end

  // Public outputs match. W data and the data of tile and key landings are secret.
  always_comb begin
    if (READ_DATA) begin
      assert (land_public[0] == land_public[1]);
      if (land_public[0]) begin
        assert (land_data[0][DATA_LSB+:DATA_BITS] == land_data[1][DATA_LSB+:DATA_BITS]);
      end
      if (strobes[0].rsp_valid) begin
        assert (rsp[0].tag == rsp[1].tag);
        assert (rsp[0].error == rsp[1].error);
        assert (rsp[0].last == rsp[1].last);
        assert (rsp[0].data[DATA_LSB+:DATA_BITS] == rsp[1].data[DATA_LSB+:DATA_BITS]);
      end
      if (strobes[0].table_land_valid) begin
        assert (table_land[0].slot == table_land[1].slot);
        assert (table_land[0].row == table_land[1].row);
        assert (table_land[0].data[DATA_LSB+:DATA_BITS] == table_land[1].data[DATA_LSB+:DATA_BITS]);
      end
    end
    if (READ_SIDE) begin
      assert (strobes[0].arvalid == strobes[1].arvalid);
      assert (strobes[0].rready == strobes[1].rready);
      assert (strobes[0].ctl_ready == strobes[1].ctl_ready);
      assert (strobes[0].rsp_valid == strobes[1].rsp_valid);
      assert (strobes[0].table_ready == strobes[1].table_ready);
      assert (strobes[0].read_ready == strobes[1].read_ready);
      assert (strobes[0].table_done_valid == strobes[1].table_done_valid);
      assert (strobes[0].data_error_valid == strobes[1].data_error_valid);
      assert (strobes[0].unit_answered == strobes[1].unit_answered);
      assert (strobes[0].tile_land_valid == strobes[1].tile_land_valid);
      assert (strobes[0].key_land_valid == strobes[1].key_land_valid);
      assert (strobes[0].table_land_valid == strobes[1].table_land_valid);
      assert (strobes[0].tile_landed == strobes[1].tile_landed);
      assert (strobes[0].key_landed == strobes[1].key_landed);
      if (strobes[0].arvalid) assert (ar[0] == ar[1]);
      if (strobes[0].table_done_valid) assert (table_done[0] == table_done[1]);
      if (strobes[0].data_error_valid) assert (data_error[0] == data_error[1]);
      if (strobes[0].tile_land_valid) begin
        assert (tile_land[0].write == tile_land[1].write);
        assert (tile_land[0].last == tile_land[1].last);
        assert (tile_land[0].block == tile_land[1].block);
        assert (tile_land[0].beat == tile_land[1].beat);
      end
      if (strobes[0].key_land_valid) begin
        assert (key_land[0].write == key_land[1].write);
        assert (key_land[0].last == key_land[1].last);
        assert (key_land[0].beat == key_land[1].beat);
      end
      if (strobes[0].table_land_valid) begin
        assert (table_land[0].slot == table_land[1].slot);
        assert (table_land[0].row == table_land[1].row);
      end
    end
    if (WRITE_SIDE) begin
      assert (strobes[0].awvalid == strobes[1].awvalid);
      assert (strobes[0].wvalid == strobes[1].wvalid);
      assert (strobes[0].wlast == strobes[1].wlast);
      assert (strobes[0].wstrb == strobes[1].wstrb);
      assert (strobes[0].bready == strobes[1].bready);
      assert (strobes[0].write_ready == strobes[1].write_ready);
      assert (strobes[0].writes_done_valid == strobes[1].writes_done_valid);
      assert (strobes[0].obuf_read_valid == strobes[1].obuf_read_valid);
      assert (strobes[0].obuf_pop == strobes[1].obuf_pop);
      if (strobes[0].awvalid) assert (aw[0] == aw[1]);
      if (strobes[0].writes_done_valid) assert (writes_done[0] == writes_done[1]);
      if (strobes[0].obuf_read_valid) assert (obuf_read_beat[0] == obuf_read_beat[1]);
    end
  end

endmodule
