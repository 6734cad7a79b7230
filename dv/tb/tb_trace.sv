// Handshake trace of the AXI4 manager port, written with +trace=FILE

// Only the status and cycle fields of a completion record are read
// verilator lint_off UNUSEDSIGNAL
module tb_trace (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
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
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  import tb_pkg::*;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] address;
    int unsigned beats;
    int unsigned sent;
  } burst_t;

  typedef struct {
    logic [7:0]  status;
    logic [31:0] cycles;
  } record_t;

  int      file;
  burst_t  bursts [$];
  record_t records[$];

  initial begin
    string path;
    file = 0;
    if ($value$plusargs("trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) fail({"cannot open trace file ", path});
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

  // Ring whose completion queue holds an address, or -1
  function automatic int completion_ring(input logic [63:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      logic [63:0] span;
      span = 64'(BEAT_BYTES) << ring_size[ring];
      if (ring_size[ring] != 0 && address >= ring_cq_base[ring] &&
          address < ring_cq_base[ring] + span) begin
        return ring;
      end
    end
    return -1;
  endfunction

  // Data stays out of the trace, so runs that differ only in secret data must
  // give the same file
  always @(posedge clk) begin
    // Reset forgets the bursts in flight, as the block and host memory do
    if (!rst_n) begin
      bursts.delete();
      records.delete();
    end else if (file != 0) begin
      if (m_axi_awvalid && m_axi_awready) begin
        $fwrite(file, "%0d AW id=%0d addr=%016x len=%0d\n", cycle_count, m_axi_awid, m_axi_awaddr,
                m_axi_awlen);
        bursts.push_back('{id: m_axi_awid, address: m_axi_awaddr, beats: int'(m_axi_awlen) + 1,
                         sent: 0});
      end

      if (m_axi_wvalid && m_axi_wready) begin
        if (bursts.size() != 0 && bursts[0].sent < bursts[0].beats) begin
          $fwrite(file, "%0d W id=%0d strb=%08x last=%0d\n", cycle_count, bursts[0].id,
                  m_axi_wstrb, m_axi_wlast);
        end else begin
          $fwrite(file, "%0d W id=- strb=%08x last=%0d\n", cycle_count, m_axi_wstrb, m_axi_wlast);
        end
        records.push_back('{status: m_axi_wdata[39:32], cycles: m_axi_wdata[159:128]});
      end

      if (m_axi_arvalid && m_axi_arready) begin
        $fwrite(file, "%0d AR id=%0d addr=%016x len=%0d\n", cycle_count, m_axi_arid, m_axi_araddr,
                m_axi_arlen);
      end

      if (m_axi_rvalid && m_axi_rready) begin
        $fwrite(file, "%0d R id=%0d resp=%0d last=%0d\n", cycle_count, m_axi_rid, m_axi_rresp,
                m_axi_rlast);
      end

      if (m_axi_bvalid && m_axi_bready) begin
        $fwrite(file, "%0d B id=%0d resp=%0d\n", cycle_count, m_axi_bid, m_axi_bresp);
      end

      // Write beats meet their bursts in order, which finds the completions
      while (records.size() != 0 && bursts.size() != 0) begin
        record_t        record;
        logic    [63:0] address;
        int             ring;
        record  = records.pop_front();
        address = bursts[0].address + 64'(BEAT_BYTES) * 64'(bursts[0].sent);
        ring    = completion_ring(address);
        if (ring >= 0) begin
          $fwrite(file, "%0d C ring=%0d entry=%0d status=%0d cycles=%0d\n", cycle_count, ring,
                  (address - ring_cq_base[ring]) / 64'(BEAT_BYTES), record.status, record.cycles);
        end
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind tb_top tb_trace u_trace (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
