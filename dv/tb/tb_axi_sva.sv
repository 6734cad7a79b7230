// Protocol checks of the AXI4 manager port
module tb_axi_sva #(
    // A manager that gives every burst in flight its own ID, as the NTT
    // engine does; with one shared ID the ID and response checks are left to
    // the block's own checker
    parameter bit UNIQUE_IDS = 1'b1,
    // RREADY high in every cycle outside reset
    parameter bit RREADY_ALWAYS = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_reset,
    input logic         started,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  import tb_pkg::*;

  localparam int unsigned LENGTH_FIFO_DEPTH = 32;
  localparam int unsigned LENGTH_POINTER_W = $clog2(LENGTH_FIFO_DEPTH);
  localparam logic [2:0] SIZE_32_BYTES = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned PAGE_BYTES = 4096;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  function automatic bit burst_ok(input logic [63:0] address, input logic [7:0] length,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input logic [3:0] cache, input logic [2:0] prot);
    int unsigned end_offset;
    end_offset = int'(address[11:0]) + (int'(length) + 1) * BEAT_BYTES;
    return size == SIZE_32_BYTES && burst == BURST_INCR && int'(length) < MAX_BEATS
        && cache == CACHE_MODIFIABLE_BUFFERABLE && prot == 3'b000 && address[4:0] == 5'd0
        && end_offset <= PAGE_BYTES;
  endfunction

  // IDs in flight, reads and writes together
  logic [AXI_IDS-1:0] read_busy_q;
  logic [AXI_IDS-1:0] write_busy_q;
  logic [AXI_IDS-1:0] read_done;
  logic [AXI_IDS-1:0] write_done;
  logic [AXI_IDS-1:0] busy_now;
  logic ar_id_taken;
  logic aw_id_taken;

  always_comb begin
    read_done  = '0;
    write_done = '0;
    if (r_fire && m_axi_rlast) begin
      read_done[m_axi_rid] = 1'b1;
    end
    if (b_fire) begin
      write_done[m_axi_bid] = 1'b1;
    end
    busy_now = (read_busy_q & ~read_done) | (write_busy_q & ~write_done);
    ar_id_taken = busy_now[m_axi_arid];
    aw_id_taken = busy_now[m_axi_awid] || (ar_fire && m_axi_arid == m_axi_awid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else if (in_reset) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
    end else begin
      read_busy_q  <= (read_busy_q & ~read_done) | (ar_fire ? (AXI_IDS'(1) << m_axi_arid) : '0);
      write_busy_q <= (write_busy_q & ~write_done) | (aw_fire ? (AXI_IDS'(1) << m_axi_awid) : '0);
    end
  end

  // Burst lengths, to place WLAST. Write data may run ahead of its AW, which
  // is legal AXI, so a burst of data that ends before its AW arrives keeps
  // its length until the AW comes and is compared then.
  logic [7:0] length_fifo_q[LENGTH_FIFO_DEPTH];
  logic [LENGTH_POINTER_W:0] length_head_q;
  logic [LENGTH_POINTER_W:0] length_tail_q;
  logic [7:0] early_fifo_q[LENGTH_FIFO_DEPTH];
  logic [LENGTH_POINTER_W:0] early_head_q;
  logic [LENGTH_POINTER_W:0] early_tail_q;
  logic [7:0] w_beat_q;
  logic address_waiting;
  logic data_waiting;
  logic length_known;
  logic [7:0] length_now;
  logic length_push;
  logic length_pop;
  logic early_push;
  logic early_pop;
  logic [7:0] early_length;

  always_comb begin
    address_waiting = length_head_q != length_tail_q;
    data_waiting = early_head_q != early_tail_q;
    length_known = address_waiting || (aw_fire && !data_waiting);
    length_now = address_waiting ? length_fifo_q[length_head_q[LENGTH_POINTER_W-1:0]] : m_axi_awlen;
    length_push = aw_fire && !data_waiting;
    length_pop = w_fire && length_known && (w_beat_q == length_now);
    early_push = w_fire && !length_known && m_axi_wlast;
    early_pop = aw_fire && data_waiting;
    early_length = early_fifo_q[early_head_q[LENGTH_POINTER_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_head_q <= '0;
      length_tail_q <= '0;
      early_head_q <= '0;
      early_tail_q <= '0;
      w_beat_q <= '0;
    end else if (in_reset) begin
      length_head_q <= '0;
      length_tail_q <= '0;
      early_head_q <= '0;
      early_tail_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (length_push) begin
        length_fifo_q[length_tail_q[LENGTH_POINTER_W-1:0]] <= m_axi_awlen;
        length_tail_q <= length_tail_q + 1'b1;
      end
      if (length_pop) begin
        length_head_q <= length_head_q + 1'b1;
      end
      if (early_push) begin
        early_fifo_q[early_tail_q[LENGTH_POINTER_W-1:0]] <= w_beat_q;
        early_tail_q <= early_tail_q + 1'b1;
      end
      if (early_pop) begin
        early_head_q <= early_head_q + 1'b1;
      end
      if (length_pop || early_push) begin
        w_beat_q <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // Nothing issued in reset, and RREADY and BREADY held high outside it
  reset_quiet :
  assert property (@(posedge clk) started && in_reset |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
                   && !m_axi_rready && !m_axi_bready)
  else
    fail($sformatf(
         "in reset: AWVALID %b WVALID %b ARVALID %b RREADY %b BREADY %b",
         $sampled(
             m_axi_awvalid
         ),
         $sampled(
             m_axi_wvalid
         ),
         $sampled(
             m_axi_arvalid
         ),
         $sampled(
             m_axi_rready
         ),
         $sampled(
             m_axi_bready
         )
         ));

  // Control outputs always known, and payloads while valid
  control_known :
  assert property (@(posedge clk) started |-> !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready}
  ))
  else
    fail($sformatf(
         "unknown manager control: AWVALID %b WVALID %b ARVALID %b RREADY %b BREADY %b",
         $sampled(
             m_axi_awvalid
         ),
         $sampled(
             m_axi_wvalid
         ),
         $sampled(
             m_axi_arvalid
         ),
         $sampled(
             m_axi_rready
         ),
         $sampled(
             m_axi_bready
         )
         ));

  aw_known :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> !$isunknown(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else fail("unknown AW payload");

  w_known :
  assert property (@(posedge clk) !in_reset && m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ))
  else fail("unknown WSTRB or WLAST");

  ar_known :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> !$isunknown(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else fail("unknown AR payload");

  ready_held :
  assert property (@(posedge clk) !in_reset |-> (m_axi_rready || !RREADY_ALWAYS) && m_axi_bready)
  else
    fail($sformatf(
         "outside reset: RREADY %b BREADY %b", $sampled(m_axi_rready), $sampled(m_axi_bready)));

  // Valid held until ready, payload stable
  aw_stable :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid && !m_axi_awready |=>
                   in_reset || (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                                         m_axi_awburst, m_axi_awcache, m_axi_awprot}
  )))
  else fail("AW dropped or changed before AWREADY");

  w_stable :
  assert property (@(posedge clk) !in_reset && m_axi_wvalid && !m_axi_wready |=>
                   in_reset || (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )))
  else fail("W dropped or changed before WREADY");

  ar_stable :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid && !m_axi_arready |=>
                   in_reset || (m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                                         m_axi_arburst, m_axi_arcache, m_axi_arprot}
  )))
  else fail("AR dropped or changed before ARREADY");

  r_stable :
  assert property (@(posedge clk) !in_reset && m_axi_rvalid && !m_axi_rready |=>
                   in_reset || (m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  )))
  else fail("host memory model dropped or changed R before RREADY");

  b_stable :
  assert property (@(posedge clk) !in_reset && m_axi_bvalid && !m_axi_bready |=>
                   in_reset || (m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  )))
  else fail("host memory model dropped or changed B before BREADY");

  // Burst form: 32-byte INCR, at most 16 beats, aligned, inside one 4 KiB page
  aw_form :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> burst_ok(
      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  ))
  else
    fail($sformatf(
         "bad AW: addr 0x%016x len %0d size %0d burst %0d cache %0d prot %0d",
         $sampled(
             m_axi_awaddr
         ),
         $sampled(
             m_axi_awlen
         ),
         $sampled(
             m_axi_awsize
         ),
         $sampled(
             m_axi_awburst
         ),
         $sampled(
             m_axi_awcache
         ),
         $sampled(
             m_axi_awprot
         )
         ));

  ar_form :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> burst_ok(
      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  ))
  else
    fail($sformatf(
         "bad AR: addr 0x%016x len %0d size %0d burst %0d cache %0d prot %0d",
         $sampled(
             m_axi_araddr
         ),
         $sampled(
             m_axi_arlen
         ),
         $sampled(
             m_axi_arsize
         ),
         $sampled(
             m_axi_arburst
         ),
         $sampled(
             m_axi_arcache
         ),
         $sampled(
             m_axi_arprot
         )
         ));

  // Write data: whole strobes, WLAST on beat AWLEN, no gap inside a burst
  w_strobe :
  assert property (@(posedge clk) !in_reset && m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0)
  else fail($sformatf("WSTRB 0x%08x is neither all ones nor all zeros", $sampled(m_axi_wstrb)));

  w_last :
  assert property (@(posedge clk) !in_reset && w_fire && length_known |-> m_axi_wlast == (w_beat_q == length_now))
  else
    fail($sformatf(
         "WLAST %0d on beat %0d of a burst of AWLEN %0d",
         $sampled(
             m_axi_wlast
         ),
         $sampled(
             w_beat_q
         ),
         $sampled(
             length_now
         )
         ));

  w_last_early :
  assert property (@(posedge clk) !in_reset && early_pop |-> m_axi_awlen == early_length)
  else
    fail($sformatf(
         "AWLEN %0d differs from the %0d beats sent ahead of it",
         $sampled(
             m_axi_awlen
         ),
         int'($sampled(
             early_length
         )) + 1
         ));

  w_no_gap :
  assert property (@(posedge clk) !in_reset && w_fire && !m_axi_wlast |=> in_reset || m_axi_wvalid)
  else fail("gap in write data inside a burst");

  length_fifo_room :
  assert property (@(posedge clk) !in_reset |->
                   (length_tail_q - length_head_q) < (LENGTH_POINTER_W + 1)'(LENGTH_FIFO_DEPTH)
                   && (early_tail_q - early_head_q) < (LENGTH_POINTER_W + 1)'(LENGTH_FIFO_DEPTH))
  else fail("more write bursts in flight than the checker tracks");

  // IDs: one per burst in flight, so at most 16 bursts
  if (UNIQUE_IDS) begin : g_unique_ids
    ar_id_unique :
    assert property (@(posedge clk) !in_reset && ar_fire |-> !ar_id_taken)
    else fail($sformatf("AR reuses ID %0d while it is in flight", $sampled(m_axi_arid)));

    aw_id_unique :
    assert property (@(posedge clk) !in_reset && aw_fire |-> !aw_id_taken)
    else fail($sformatf("AW reuses ID %0d while it is in flight", $sampled(m_axi_awid)));

    // Responses only for bursts in flight (checks the memory model)
    r_known :
    assert property (@(posedge clk) !in_reset && m_axi_rvalid |-> read_busy_q[m_axi_rid])
    else fail($sformatf("read data for ID %0d with no read in flight", $sampled(m_axi_rid)));

    b_known :
    assert property (@(posedge clk) !in_reset && m_axi_bvalid |-> write_busy_q[m_axi_bid])
    else fail($sformatf("write response for ID %0d with no write in flight", $sampled(m_axi_bid)));
  end

endmodule
