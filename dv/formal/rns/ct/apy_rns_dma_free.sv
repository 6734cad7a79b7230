// DMA of the top's constant-time proof. The dma tasks prove every valid, ready and strobe equal in
// every cycle and every address, response, event and landing field while its valid is asserted,
// so both copies take those from one free source in the harness. W data, the data of tile and key
// landings and every field while its valid is low are free per copy.
module apy_rns_dma
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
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
    input  logic            [             3:0] m_axi_bid,
    input  logic            [             1:0] m_axi_bresp,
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
    input  logic            [             3:0] m_axi_rid,
    input  logic            [           255:0] m_axi_rdata,
    input  logic            [             1:0] m_axi_rresp,
    input  logic                               m_axi_rlast,
    input  logic                               m_axi_rvalid,
    output logic                               m_axi_rready,
    input  logic                               ctrl_dma_ctl_valid,
    output logic                               dma_ctrl_ctl_ready,
    input  ctl_cmd_t                           ctrl_dma_ctl,
    output logic                               dma_ctrl_rsp_valid,
    output ctl_rsp_t                           dma_ctrl_rsp,
    input  logic                               ctrl_dma_table_valid,
    output logic                               dma_ctrl_table_ready,
    input  rns_table_req_t                     ctrl_dma_table,
    input  logic                               ctrl_dma_read_valid,
    output logic                               dma_ctrl_read_ready,
    input  rns_read_req_t                      ctrl_dma_read,
    input  logic                               ctrl_dma_write_valid,
    output logic                               dma_ctrl_write_ready,
    input  rns_write_req_t                     ctrl_dma_write,
    input  logic            [        JOBS-1:0] ctrl_dma_stop,
    output logic                               dma_ctrl_table_done_valid,
    output rns_job_event_t                     dma_ctrl_table_done,
    output logic                               dma_ctrl_data_error_valid,
    output rns_job_event_t                     dma_ctrl_data_error,
    output logic                               dma_ctrl_writes_done_valid,
    output rns_job_event_t                     dma_ctrl_writes_done,
    output logic                               dma_ctrl_unit_answered,
    output logic                               dma_tile_land_valid,
    output rns_tile_land_t                     dma_tile_land,
    output logic                               dma_key_land_valid,
    output rns_key_land_t                      dma_key_land,
    output logic                               dma_table_land_valid,
    output rns_table_land_t                    dma_table_land,
    output logic                               dma_mac_tile_landed,
    output logic                               dma_mac_key_landed,
    input  logic                               mac_dma_rhold,
    input  logic                               obuf_dma_block_valid,
    output logic                               dma_obuf_read_valid,
    output logic            [BEAT_INDEX_W-1:0] dma_obuf_read_beat,
    input  logic            [      BEAT_W-1:0] obuf_dma_read_data,
    output logic                               dma_obuf_pop
);

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  // Free per copy
  address_t                           own_aw;
  address_t                           own_ar;
  logic            [           255:0] own_wdata;
  ctl_rsp_t                           own_rsp;
  rns_job_event_t                     own_table_done;
  rns_job_event_t                     own_data_error;
  rns_job_event_t                     own_writes_done;
  rns_tile_land_t                     own_tile_land;
  rns_key_land_t                      own_key_land;
  rns_table_land_t                    own_table_land;
  logic            [BEAT_INDEX_W-1:0] own_obuf_read_beat;

  address_t                           aw;
  address_t                           ar;

  // AXI
  assign m_axi_awvalid = apy_rns_top_ct_fv.dma_shared.awvalid;
  assign aw = m_axi_awvalid ? apy_rns_top_ct_fv.dma_shared.aw : own_aw;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
          m_axi_awprot} = aw;
  assign m_axi_wdata = own_wdata;
  assign m_axi_wstrb = apy_rns_top_ct_fv.dma_shared.wstrb;
  assign m_axi_wlast = apy_rns_top_ct_fv.dma_shared.wlast;
  assign m_axi_wvalid = apy_rns_top_ct_fv.dma_shared.wvalid;
  assign m_axi_bready = apy_rns_top_ct_fv.dma_shared.bready;
  assign m_axi_arvalid = apy_rns_top_ct_fv.dma_shared.arvalid;
  assign ar = m_axi_arvalid ? apy_rns_top_ct_fv.dma_shared.ar : own_ar;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
          m_axi_arprot} = ar;
  assign m_axi_rready = apy_rns_top_ct_fv.dma_shared.rready;

  // Control unit
  assign dma_ctrl_ctl_ready = apy_rns_top_ct_fv.dma_shared.ctl_ready;
  assign dma_ctrl_rsp_valid = apy_rns_top_ct_fv.dma_shared.rsp_valid;
  assign dma_ctrl_rsp = dma_ctrl_rsp_valid ? apy_rns_top_ct_fv.dma_shared.rsp : own_rsp;
  assign dma_ctrl_table_ready = apy_rns_top_ct_fv.dma_shared.table_ready;
  assign dma_ctrl_read_ready = apy_rns_top_ct_fv.dma_shared.read_ready;
  assign dma_ctrl_write_ready = apy_rns_top_ct_fv.dma_shared.write_ready;
  assign dma_ctrl_table_done_valid = apy_rns_top_ct_fv.dma_shared.table_done_valid;
  assign dma_ctrl_table_done = dma_ctrl_table_done_valid ?
      apy_rns_top_ct_fv.dma_shared.table_done : own_table_done;
  assign dma_ctrl_data_error_valid = apy_rns_top_ct_fv.dma_shared.data_error_valid;
  assign dma_ctrl_data_error = dma_ctrl_data_error_valid ?
      apy_rns_top_ct_fv.dma_shared.data_error : own_data_error;
  assign dma_ctrl_writes_done_valid = apy_rns_top_ct_fv.dma_shared.writes_done_valid;
  assign dma_ctrl_writes_done = dma_ctrl_writes_done_valid ?
      apy_rns_top_ct_fv.dma_shared.writes_done : own_writes_done;
  assign dma_ctrl_unit_answered = apy_rns_top_ct_fv.dma_shared.unit_answered;

  // Landing
  assign dma_tile_land_valid = apy_rns_top_ct_fv.dma_shared.tile_land_valid;
  assign dma_tile_land = '{
          write:
          dma_tile_land_valid
          ?
          apy_rns_top_ct_fv.dma_shared.tile_write
          :
          own_tile_land.write,
          last: dma_tile_land_valid ? apy_rns_top_ct_fv.dma_shared.tile_last : own_tile_land.last,
          block:
          dma_tile_land_valid
          ?
          apy_rns_top_ct_fv.dma_shared.tile_block
          :
          own_tile_land.block,
          beat: dma_tile_land_valid ? apy_rns_top_ct_fv.dma_shared.tile_beat : own_tile_land.beat,
          data: own_tile_land.data
      };
  assign dma_key_land_valid = apy_rns_top_ct_fv.dma_shared.key_land_valid;
  assign dma_key_land = '{
          write: dma_key_land_valid ? apy_rns_top_ct_fv.dma_shared.key_write : own_key_land.write,
          last: dma_key_land_valid ? apy_rns_top_ct_fv.dma_shared.key_last : own_key_land.last,
          beat: dma_key_land_valid ? apy_rns_top_ct_fv.dma_shared.key_beat : own_key_land.beat,
          data: own_key_land.data
      };
  assign dma_table_land_valid = apy_rns_top_ct_fv.dma_shared.table_land_valid;
  assign dma_table_land = dma_table_land_valid ?
      apy_rns_top_ct_fv.dma_shared.table_land : own_table_land;
  assign dma_mac_tile_landed = apy_rns_top_ct_fv.dma_shared.tile_landed;
  assign dma_mac_key_landed = apy_rns_top_ct_fv.dma_shared.key_landed;

  // Output buffer
  assign dma_obuf_read_valid = apy_rns_top_ct_fv.dma_shared.obuf_read_valid;
  assign dma_obuf_read_beat = dma_obuf_read_valid ?
      apy_rns_top_ct_fv.dma_shared.obuf_read_beat : own_obuf_read_beat;
  assign dma_obuf_pop = apy_rns_top_ct_fv.dma_shared.obuf_pop;

endmodule
