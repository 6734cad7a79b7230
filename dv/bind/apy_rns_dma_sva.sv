// Checker of the RNS DMA, bound into apy_rns_dma
// Some ports are whole structs or buses of which the checker reads a few bits,
// and rst_n feeds both the checker's asynchronous flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_rns_dma_sva
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic            [       3:0] m_axi_awid,
    input logic            [      63:0] m_axi_awaddr,
    input logic            [       7:0] m_axi_awlen,
    input logic            [       2:0] m_axi_awsize,
    input logic            [       1:0] m_axi_awburst,
    input logic            [       3:0] m_axi_awcache,
    input logic            [       2:0] m_axi_awprot,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic            [     255:0] m_axi_wdata,
    input logic            [      31:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic            [       3:0] m_axi_arid,
    input logic            [      63:0] m_axi_araddr,
    input logic            [       7:0] m_axi_arlen,
    input logic            [       2:0] m_axi_arsize,
    input logic            [       1:0] m_axi_arburst,
    input logic            [       3:0] m_axi_arcache,
    input logic            [       2:0] m_axi_arprot,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic            [     255:0] m_axi_rdata,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic                         ctrl_dma_ctl_valid,
    input logic                         dma_ctrl_ctl_ready,
    input ctl_cmd_t                     ctrl_dma_ctl,
    input logic                         dma_ctrl_rsp_valid,
    input logic                         ctrl_dma_table_valid,
    input logic                         dma_ctrl_table_ready,
    input rns_table_req_t               ctrl_dma_table,
    input logic                         ctrl_dma_read_valid,
    input logic                         dma_ctrl_read_ready,
    input rns_read_req_t                ctrl_dma_read,
    input logic                         ctrl_dma_write_valid,
    input logic                         dma_ctrl_write_ready,
    input rns_write_req_t               ctrl_dma_write,
    input logic            [  JOBS-1:0] ctrl_dma_stop,
    input logic                         dma_ctrl_table_done_valid,
    input logic                         dma_ctrl_data_error_valid,
    input logic                         dma_ctrl_writes_done_valid,
    input logic                         dma_tile_land_valid,
    input rns_tile_land_t               dma_tile_land,
    input logic                         dma_key_land_valid,
    input rns_key_land_t                dma_key_land,
    input logic                         dma_table_land_valid,
    input rns_table_land_t              dma_table_land,
    input logic                         dma_mac_tile_landed,
    input logic                         dma_mac_key_landed,
    input logic                         mac_dma_rhold,
    input logic                         obuf_dma_block_valid,
    input logic                         dma_obuf_read_valid,
    input logic                         dma_obuf_pop,
    // internal state
    input logic            [  JOBS-1:0] job_stopped,
    input logic                         rd_land_done,
    input logic                         rd_desc_valid,
    input logic            [BEAT_W-1:0] rd_desc_data,
    input logic                         rd_desc_last,
    input logic                         route_head_valid,
    input logic                         route_head_drained,
    input logic                         route_push_ready,
    input logic                         drained_waiting,
    input logic                         head_last,
    input logic                         order_push_ready,
    input logic                         order_head_valid,
    input logic                         desc_push_ready,
    input logic                         rd_desc_push,
    input logic                         done_push_ready,
    input logic                         done_push,
    input logic            [       2:0] reads_open,
    input logic            [       2:0] writes_open,
    input logic                         w_push,
    input logic                         w_push_ready,
    input logic                         w_head_ctl,
    input logic            [ JOB_W-1:0] w_head_job,
    input logic            [       4:0] aw_ahead,
    input logic                         b_push,
    input logic                         b_push_ready,
    input logic                         b_head_valid,
    input logic                         marker_push,
    input logic                         marker_push_ready
);

  localparam int unsigned SHADOW = 32;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  typedef enum logic [1:0] {
    KIND_DESC  = 2'd0,
    KIND_TABLE = 2'd1,
    KIND_TILE  = 2'd2,
    KIND_KEY   = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e                  kind;
    logic                   drained;
    logic [BLOCK_W-1:0]     block;
    logic                   slot;
    logic [TABLE_ROW_W-1:0] row;
    logic [2:0]             beats_minus_one;
  } shadow_t;

  // Reset: no port takes or offers a transfer
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_rready && !m_axi_bready && !dma_ctrl_ctl_ready && !dma_ctrl_table_ready &&
      !dma_ctrl_read_ready && !dma_ctrl_write_ready && !dma_ctrl_rsp_valid &&
      !dma_tile_land_valid && !dma_key_land_valid && !dma_table_land_valid &&
      !dma_ctrl_table_done_valid && !dma_ctrl_data_error_valid && !dma_ctrl_writes_done_valid &&
      !dma_obuf_read_valid && !dma_obuf_pop)
  else $error("transfer offered or taken in reset");

  // The readies follow the reset itself, and a disable condition is taken at
  // once while its property samples the cycle before, so these two start one
  // cycle after reset
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // RREADY low exactly while the write-back holds it
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> m_axi_rready == !mac_dma_rhold)
  else $error("RREADY low without a hold, or high during one");

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> m_axi_bready)
  else $error("BREADY low out of reset");

  // AXI handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("AR dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W dropped or changed before its handshake");

  // Burst shape: ID 0, 32-byte INCR beats, 1, 2, 8 beats or a table burst, within 4 KiB
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arid == '0) && (m_axi_arlen < 8'd8) && (m_axi_arsize == 3'd5) &&
      (m_axi_arburst == 2'b01) && (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000) &&
      ({1'b0, m_axi_araddr[11:5]} + m_axi_arlen < 8'd128))
  else $error("read burst of the wrong shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid == '0) && ((m_axi_awlen == 8'd0) || (m_axi_awlen == 8'd7)) &&
      (m_axi_awsize == 3'd5) && (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) &&
      (m_axi_awprot == 3'b000) && ({1'b0, m_axi_awaddr[11:5]} + m_axi_awlen < 8'd128))
  else $error("write burst of the wrong shape");

  // Bursts in flight
  logic [5:0] reads_out_q;
  logic [5:0] writes_out_q;
  logic       ar_fire;
  logic       r_last_fire;
  logic       aw_fire;
  logic       b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && head_last;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out_q  <= '0;
      writes_out_q <= '0;
    end else begin
      reads_out_q  <= reads_out_q + 6'(ar_fire) - 6'(r_last_fire);
      writes_out_q <= writes_out_q + 6'(aw_fire) - 6'(b_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads_out_q <= 6'(READ_BURSTS))
  else $error("more than 16 read bursts outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) writes_out_q <= 6'(WRITE_BURSTS))
  else $error("more than 16 write bursts outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) (reads_open <= 3'd4) && (writes_open <= 3'd4))
  else $error("more than four descriptor reads or completion writes open");

  // R beats belong to an issued burst at the route head, and RLAST agrees with its length
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |->
      route_head_valid && !route_head_drained && (m_axi_rlast == head_last))
  else $error("R beat without its burst, or RLAST out of place");

  // No burst is issued while a drained request waits to land
  assert property (@(posedge clk) disable iff (!rst_n) drained_waiting && !m_axi_arvalid |=>
      !m_axi_arvalid)
  else $error("burst issued behind a drained request");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_head_valid)
  else $error("B response without a burst");

  // FIFOs are pushed only with room
  assert property (@(posedge clk) disable iff (!rst_n) (dma_ctrl_table_ready ||
      dma_ctrl_read_ready) |-> route_push_ready)
  else $error("route FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dma_ctl_valid && dma_ctrl_ctl_ready
      |-> order_push_ready)
  else $error("control order FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) rd_desc_push |-> desc_push_ready)
  else $error("descriptor beat FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_push_ready)
  else $error("completion result FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_push_ready)
  else $error("W FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> b_push_ready)
  else $error("B order FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) marker_push |-> marker_push_ready)
  else $error("end marker FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) dma_ctrl_rsp_valid |-> order_head_valid)
  else $error("control response without its command");

  // W beats follow their AW, without gaps inside a burst
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (aw_ahead != '0))
  else $error("W beat ahead of its AW");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && m_axi_wready &&
      !m_axi_wlast |=> m_axi_wvalid)
  else $error("gap inside a write burst");

  // WSTRB is all ones, or zero on a block beat of a job stopped when the beat was first shown,
  // and a beat keeps its strobes until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !$past(
      m_axi_wvalid && !m_axi_wready
  ) |-> (m_axi_wstrb == '1) || ((m_axi_wstrb == '0) && !w_head_ctl && job_stopped[w_head_job]))
  else $error("partial strobe, or zero strobe outside a stopped job");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      m_axi_wstrb
  ))
  else $error("WSTRB changed before its beat was taken");

  // Output buffer: reads and pops only of a complete block
  assert property (@(posedge clk) disable iff (!rst_n) dma_obuf_read_valid |-> obuf_dma_block_valid)
  else $error("output buffer read without a complete block");

  assert property (@(posedge clk) disable iff (!rst_n) dma_obuf_pop |-> obuf_dma_block_valid)
  else $error("output buffer popped without a complete block");

  // Landing: every request lands once, in request order, where it said
  shadow_t                shadow_q          [SHADOW];
  logic    [SHADOW_W-1:0] shadow_write_q;
  logic    [SHADOW_W-1:0] shadow_read_q;
  logic    [         3:0] shadow_beats_q;
  shadow_t                shadow_push;
  shadow_t                head;
  logic                   shadow_push_valid;
  logic                   land_any;
  kind_e                  land_kind;
  logic    [         2:0] land_beat;
  logic                   land_last;
  logic                   land_write;

  always_comb begin
    shadow_push = '0;
    shadow_push_valid = 1'b1;
    if (dma_ctrl_table_ready && ctrl_dma_table_valid) begin
      shadow_push.kind = KIND_TABLE;
      shadow_push.drained = job_stopped[ctrl_dma_table.job];
      shadow_push.slot = ctrl_dma_table.slot;
      shadow_push.row = ctrl_dma_table.row;
      shadow_push.beats_minus_one = ctrl_dma_table.beats_minus_one;
    end else if (dma_ctrl_read_ready && ctrl_dma_read_valid) begin
      shadow_push.kind = (ctrl_dma_read.dest == READ_KEY) ? KIND_KEY : KIND_TILE;
      shadow_push.drained = job_stopped[ctrl_dma_read.job];
      shadow_push.block = ctrl_dma_read.block;
      shadow_push.beats_minus_one = 3'd7;
    end else if (ctrl_dma_ctl_valid && dma_ctrl_ctl_ready && !ctrl_dma_ctl.write) begin
      shadow_push.kind = KIND_DESC;
      shadow_push.beats_minus_one = 3'(ctrl_dma_ctl.beats - 2'd1);
    end else begin
      shadow_push_valid = 1'b0;
    end
  end

  assign head = shadow_q[shadow_read_q];

  always_comb begin
    land_any   = dma_tile_land_valid || dma_key_land_valid || dma_table_land_valid || rd_desc_valid;
    land_kind  = KIND_DESC;
    land_beat  = shadow_beats_q[2:0];
    land_last  = rd_desc_last;
    land_write = 1'b1;
    if (dma_tile_land_valid) begin
      land_kind  = KIND_TILE;
      land_beat  = dma_tile_land.beat;
      land_last  = dma_tile_land.last;
      land_write = dma_tile_land.write;
    end else if (dma_key_land_valid) begin
      land_kind  = KIND_KEY;
      land_beat  = dma_key_land.beat;
      land_last  = dma_key_land.last;
      land_write = dma_key_land.write;
    end else if (dma_table_land_valid) begin
      land_kind = KIND_TABLE;
      land_last = (shadow_beats_q == {1'b0, head.beats_minus_one});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      shadow_beats_q <= '0;
    end else begin
      if (shadow_push_valid) begin
        shadow_q[shadow_write_q] <= shadow_push;
        shadow_write_q <= shadow_write_q + 1'b1;
      end
      if (rd_land_done) begin
        shadow_read_q  <= shadow_read_q + 1'b1;
        shadow_beats_q <= '0;
      end else if (land_any) begin
        shadow_beats_q <= shadow_beats_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {dma_tile_land_valid, dma_key_land_valid, dma_table_land_valid, rd_desc_valid}
  ) <= 1)
  else $error("two landing beats in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) (land_any || rd_land_done) |->
      (shadow_read_q != shadow_write_q))
  else $error("landing without a request");

  assert property (@(posedge clk) disable iff (!rst_n) land_any |-> (land_kind == head.kind) &&
      (head.drained ? (!land_write && land_last && (land_beat == '0) && (shadow_beats_q == '0) &&
      (land_kind != KIND_TABLE)) : ((land_beat == shadow_beats_q[2:0]) &&
      (shadow_beats_q <= {1'b0, head.beats_minus_one}) &&
      (land_last == (shadow_beats_q == {1'b0, head.beats_minus_one})))))
  else $error("landing beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n) dma_tile_land_valid |->
      (dma_tile_land.block == head.block))
  else $error("tile beat in the wrong block");

  assert property (@(posedge clk) disable iff (!rst_n) dma_table_land_valid |->
      (dma_table_land.slot == head.slot) &&
      (dma_table_land.row == head.row + TABLE_ROW_W'(shadow_beats_q)))
  else $error("table beat in the wrong slot or row");

  assert property (@(posedge clk) disable iff (!rst_n) rd_land_done |->
      ((shadow_beats_q + 4'(land_any)) == (head.drained ? ((head.kind == KIND_TABLE) ? 4'd0 : 4'd1) :
      ({1'b0, head.beats_minus_one} + 4'd1))))
  else $error("request landed with the wrong number of beats");

  // Landed data is the R beat of the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |=>
      (dma_tile_land_valid && (dma_tile_land.data == $past(
      m_axi_rdata
  ))) || (dma_key_land_valid && (dma_key_land.data == $past(
      m_axi_rdata
  ))) || (dma_table_land_valid && (dma_table_land.data == $past(
      m_axi_rdata
  ))) || (rd_desc_valid && (rd_desc_data == $past(
      m_axi_rdata
  ))))
  else $error("R beat not landed in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n) dma_mac_tile_landed ==
      (dma_tile_land_valid && dma_tile_land.last))
  else $error("tile landed pulse apart from its last beat");

  assert property (@(posedge clk) disable iff (!rst_n) dma_mac_key_landed ==
      (dma_key_land_valid && dma_key_land.last))
  else $error("key landed pulse apart from its last beat");

  // A stopped job has no new burst: a granted request of a stopped job lands drained
  assert property (@(posedge clk) disable iff (!rst_n) shadow_push_valid && shadow_push.drained
      |-> (shadow_push.kind != KIND_DESC))
  else $error("descriptor read drained");

endmodule

bind apy_rns_dma apy_rns_dma_sva u_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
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
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .m_axi_arid                (m_axi_arid),
    .m_axi_araddr              (m_axi_araddr),
    .m_axi_arlen               (m_axi_arlen),
    .m_axi_arsize              (m_axi_arsize),
    .m_axi_arburst             (m_axi_arburst),
    .m_axi_arcache             (m_axi_arcache),
    .m_axi_arprot              (m_axi_arprot),
    .m_axi_arvalid             (m_axi_arvalid),
    .m_axi_arready             (m_axi_arready),
    .m_axi_rdata               (m_axi_rdata),
    .m_axi_rlast               (m_axi_rlast),
    .m_axi_rvalid              (m_axi_rvalid),
    .m_axi_rready              (m_axi_rready),
    .ctrl_dma_ctl_valid        (ctrl_dma_ctl_valid),
    .dma_ctrl_ctl_ready        (dma_ctrl_ctl_ready),
    .ctrl_dma_ctl              (ctrl_dma_ctl),
    .dma_ctrl_rsp_valid        (dma_ctrl_rsp_valid),
    .ctrl_dma_table_valid      (ctrl_dma_table_valid),
    .dma_ctrl_table_ready      (dma_ctrl_table_ready),
    .ctrl_dma_table            (ctrl_dma_table),
    .ctrl_dma_read_valid       (ctrl_dma_read_valid),
    .dma_ctrl_read_ready       (dma_ctrl_read_ready),
    .ctrl_dma_read             (ctrl_dma_read),
    .ctrl_dma_write_valid      (ctrl_dma_write_valid),
    .dma_ctrl_write_ready      (dma_ctrl_write_ready),
    .ctrl_dma_write            (ctrl_dma_write),
    .ctrl_dma_stop             (ctrl_dma_stop),
    .dma_ctrl_table_done_valid (dma_ctrl_table_done_valid),
    .dma_ctrl_data_error_valid (dma_ctrl_data_error_valid),
    .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
    .dma_tile_land_valid       (dma_tile_land_valid),
    .dma_tile_land             (dma_tile_land),
    .dma_key_land_valid        (dma_key_land_valid),
    .dma_key_land              (dma_key_land),
    .dma_table_land_valid      (dma_table_land_valid),
    .dma_table_land            (dma_table_land),
    .dma_mac_tile_landed       (dma_mac_tile_landed),
    .dma_mac_key_landed        (dma_mac_key_landed),
    .mac_dma_rhold             (mac_dma_rhold),
    .obuf_dma_block_valid      (obuf_dma_block_valid),
    .dma_obuf_read_valid       (dma_obuf_read_valid),
    .dma_obuf_pop              (dma_obuf_pop),
    .job_stopped               (job_stopped),
    .rd_land_done              (rd_land_done),
    .rd_desc_valid             (rd_desc_valid),
    .rd_desc_data              (rd_desc_data),
    .rd_desc_last              (rd_desc_last),
    .route_head_valid          (u_rd.route_head_valid),
    .route_head_drained        (u_rd.route_head.drained),
    .route_push_ready          (u_rd.route_push_ready),
    .drained_waiting           (u_rd.drained_count_q != '0),
    .head_last                 (u_rd.head_last),
    .order_push_ready          (order_push_ready),
    .order_head_valid          (order_head_valid),
    .desc_push_ready           (desc_push_ready),
    .rd_desc_push              (rd_desc_valid),
    .done_push_ready           (done_push_ready),
    .done_push                 (wr_ctl_done_valid),
    .reads_open                (reads_open_q),
    .writes_open               (writes_open_q),
    .w_push                    (u_wr.w_push),
    .w_push_ready              (u_wr.w_push_ready),
    .w_head_ctl                (u_wr.w_head.ctl),
    .w_head_job                (u_wr.w_head.job),
    .aw_ahead                  (u_wr.aw_ahead_q),
    .b_push                    (u_wr.aw_push),
    .b_push_ready              (u_wr.b_push_ready),
    .b_head_valid              (u_wr.b_head_valid),
    .marker_push               (u_wr.marker_fire),
    .marker_push_ready         (u_wr.marker_push_ready)
);
