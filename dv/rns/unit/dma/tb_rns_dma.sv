// Smoke test of the RNS DMA: random requests, stops and response timing against a simple
// in-order AXI memory; the bound checker does the checking, the test counts completions
module tb_rns_dma;
  import apy_pkg::*;
  import apy_rns_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic [3:0] m_axi_awid, m_axi_arid, m_axi_awcache, m_axi_arcache, m_axi_bid, m_axi_rid;
  logic [63:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  logic m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic [255:0] m_axi_wdata, m_axi_rdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_bvalid, m_axi_bready, m_axi_arvalid, m_axi_arready;
  logic m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic ctrl_dma_ctl_valid, dma_ctrl_ctl_ready, dma_ctrl_rsp_valid;
  ctl_cmd_t ctrl_dma_ctl;
  ctl_rsp_t dma_ctrl_rsp;
  logic ctrl_dma_table_valid, dma_ctrl_table_ready;
  rns_table_req_t ctrl_dma_table;
  logic ctrl_dma_read_valid, dma_ctrl_read_ready;
  rns_read_req_t ctrl_dma_read;
  logic ctrl_dma_write_valid, dma_ctrl_write_ready;
  rns_write_req_t ctrl_dma_write;
  logic [JOBS-1:0] ctrl_dma_stop;
  logic dma_ctrl_table_done_valid, dma_ctrl_data_error_valid, dma_ctrl_writes_done_valid;
  rns_job_event_t dma_ctrl_table_done, dma_ctrl_data_error, dma_ctrl_writes_done;
  logic dma_ctrl_unit_answered;
  logic dma_tile_land_valid, dma_key_land_valid, dma_table_land_valid;
  rns_tile_land_t  dma_tile_land;
  rns_key_land_t   dma_key_land;
  rns_table_land_t dma_table_land;
  logic dma_mac_tile_landed, dma_mac_key_landed, mac_dma_rhold;
  logic obuf_dma_block_valid, dma_obuf_read_valid, dma_obuf_pop;
  logic [BEAT_INDEX_W-1:0] dma_obuf_read_beat;
  logic [BEAT_W-1:0] obuf_dma_read_data;

  apy_rns_dma dut (.*);

  // Host memory: bursts answered in order after a random delay
  int unsigned ar_len_q[$];
  int unsigned aw_len_q[$];
  int unsigned b_owed;
  int unsigned r_beat;
  int unsigned w_beat;


  always_ff @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready) ar_len_q.push_back(m_axi_arlen + 1);
    if (m_axi_awvalid && m_axi_awready) aw_len_q.push_back(m_axi_awlen + 1);
    if (m_axi_rvalid && m_axi_rready) begin
      if (r_beat + 1 == ar_len_q[0]) begin
        void'(ar_len_q.pop_front());
        r_beat <= 0;
      end else begin
        r_beat <= r_beat + 1;
      end
    end
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) b_owed <= b_owed + 1 - (m_axi_bvalid ? 1 : 0);
    else if (m_axi_bvalid) b_owed <= b_owed - 1;
  end

  always_ff @(negedge clk) begin
    m_axi_rvalid  <= rst_n && (ar_len_q.size() != 0) && ($urandom_range(0, 2) != 0);
    m_axi_rdata   <= {8{$urandom()}};
    m_axi_rresp   <= ($urandom_range(0, 400) == 0) ? 2'b10 : 2'b00;
    m_axi_wready  <= ($urandom_range(0, 4) != 0);
    m_axi_bvalid  <= rst_n && (b_owed != 0) && ($urandom_range(0, 3) == 0);
    m_axi_bresp   <= ($urandom_range(0, 200) == 0) ? 2'b10 : 2'b00;
    mac_dma_rhold <= ($urandom_range(0, 9) == 0);
    m_axi_arready <= ($urandom_range(0, 3) != 0);
    m_axi_awready <= ($urandom_range(0, 3) != 0);
  end

  always_comb m_axi_rlast = (ar_len_q.size() != 0) && (r_beat + 1 == ar_len_q[0]);
  assign m_axi_rid   = '0;
  assign m_axi_bid   = '0;

  // Output buffer: blocks complete at random, beat data one cycle after its read
  int unsigned blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) blocks <= 0;
    else
      blocks <= blocks + ((blocks < 8) && ($urandom_range(
          0, 7
      ) == 0) ? 1 : 0) - (dma_obuf_pop ? 1 : 0);
    if (dma_obuf_read_valid) obuf_dma_read_data <= {8{$urandom()}};
  end

  assign obuf_dma_block_valid = (blocks != 0);

  // Requests
  int unsigned tables_sent, reads_sent, units_sent, markers_sent, ctl_sent;
  int unsigned tables_done, tiles_landed, keys_landed, units_answered, markers_done, ctl_done;
  logic [CTL_TAG_W-1:0] tag_q;

  always_ff @(negedge clk) begin
    if (!rst_n || (ctrl_dma_table_valid && dma_ctrl_table_ready) || !ctrl_dma_table_valid) begin
      ctrl_dma_table_valid <= rst_n && ($urandom_range(0, 15) == 0);
      ctrl_dma_table <= '{
          job: JOB_W'($urandom()),
          slot: 1'($urandom()),
          row: 9'($urandom_range(0, 37) * 8),
          beats_minus_one: 3'($urandom()),
          last: 1'($urandom()),
          host_addr: 56'($urandom())
      };
    end
    if (!rst_n || (ctrl_dma_read_valid && dma_ctrl_read_ready) || !ctrl_dma_read_valid) begin
      ctrl_dma_read_valid <= rst_n && ($urandom_range(0, 3) == 0);
      ctrl_dma_read <= '{
          job: JOB_W'($urandom()),
          dest: rns_read_dest_e'($urandom()),
          block: BLOCK_W'($urandom()),
          unit_last: 1'($urandom()),
          host_addr: 56'($urandom())
      };
    end
    if (!rst_n || (ctrl_dma_write_valid && dma_ctrl_write_ready) || !ctrl_dma_write_valid) begin
      ctrl_dma_write_valid <= rst_n && ($urandom_range(0, 5) == 0);
      ctrl_dma_write <= '{
          job: JOB_W'($urandom()),
          end_marker: ($urandom_range(0, 6) == 0),
          host_addr: 56'($urandom())
      };
    end
    if (!rst_n || (ctrl_dma_ctl_valid && dma_ctrl_ctl_ready) || !ctrl_dma_ctl_valid) begin
      ctrl_dma_ctl_valid <= rst_n && ($urandom_range(0, 20) == 0);
      ctrl_dma_ctl.write <= 1'($urandom());
      ctrl_dma_ctl.tag <= 3'($urandom());
      ctrl_dma_ctl.host_addr <= {$urandom(), $urandom()} & ~64'h3f;
      ctrl_dma_ctl.beats <= 2'd2;
      ctrl_dma_ctl.data <= {8{$urandom()}};
    end
    if ($urandom_range(0, 300) == 0) ctrl_dma_stop <= JOBS'($urandom());
    if (!rst_n) ctrl_dma_stop <= '0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_dma_table_valid && dma_ctrl_table_ready && ctrl_dma_table.last) tables_sent++;
      if (ctrl_dma_read_valid && dma_ctrl_read_ready) reads_sent++;
      if (ctrl_dma_read_valid && dma_ctrl_read_ready && ctrl_dma_read.unit_last) units_sent++;
      if (ctrl_dma_write_valid && dma_ctrl_write_ready && ctrl_dma_write.end_marker) markers_sent++;
      if (ctrl_dma_ctl_valid && dma_ctrl_ctl_ready) ctl_sent++;
      if (dma_ctrl_table_done_valid) tables_done++;
      if (dma_mac_tile_landed) tiles_landed++;
      if (dma_mac_key_landed) keys_landed++;
      if (dma_ctrl_unit_answered) units_answered++;
      if (dma_ctrl_writes_done_valid) markers_done++;
      if (dma_ctrl_rsp_valid && dma_ctrl_rsp.last) ctl_done++;
    end
  end

  // Reset falls before the first edge, so that every flop sees it
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    ctrl_dma_stop = '0;
    mac_dma_rhold = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    ctrl_dma_table_valid = 1'b0;
    ctrl_dma_read_valid = 1'b0;
    ctrl_dma_write_valid = 1'b0;
    ctrl_dma_ctl_valid = 1'b0;
    b_owed = 0;
    r_beat = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    // Quiesce: no new requests, every stop lifted
    force ctrl_dma_table_valid = 1'b0;
    force ctrl_dma_read_valid = 1'b0;
    force ctrl_dma_write_valid = 1'b0;
    force ctrl_dma_ctl_valid = 1'b0;
    repeat (3000) @(posedge clk);
    $display("tables %0d/%0d reads %0d/%0d units %0d/%0d markers %0d/%0d control %0d/%0d",
             tables_done, tables_sent, tiles_landed + keys_landed, reads_sent, units_answered,
             units_sent, markers_done, markers_sent, ctl_done, ctl_sent);
    if ((tables_done != tables_sent) || (tiles_landed + keys_landed != reads_sent) ||
        (units_answered != units_sent) || (markers_done != markers_sent) ||
        (ctl_done != ctl_sent)) begin
      $error("requests left without their completion");
    end else begin
      $display("tb_rns_dma PASS");
    end
    $finish;
  end

endmodule
