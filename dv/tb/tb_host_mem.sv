// Behavioral AXI4 host memory: sparse, reordering, with backpressure and error ranges
module tb_host_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 63:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [255:0] m_axi_wdata,
    input  logic [ 31:0] m_axi_wstrb,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 63:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    output logic [  3:0] m_axi_rid,
    output logic [255:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready
);
  import tb_pkg::*;

  localparam logic [255:0] ERROR_DATA = {8{32'hdead_beef}};

  typedef struct {
    int unsigned     serial;
    logic [3:0]      id;
    logic [63:0]     address;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
  } read_burst_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] address;
    int unsigned beats;
    int unsigned received;
    logic [1:0]  resp;
  } write_burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strobe;
  } write_beat_t;

  typedef struct {
    int unsigned     serial;
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
  } write_resp_t;

  // Sparse memory, one entry per 32-byte beat
  logic [255:0] memory[logic [63:0]];

  // Error ranges, inclusive
  logic [63:0] error_low[$];
  logic [63:0] error_high[$];
  logic [1:0] error_resp[$];

  // Transactions in flight
  read_burst_t reads[$];
  write_burst_t writes[$];
  write_beat_t write_beats[$];
  write_resp_t responses[$];
  int unsigned next_serial;
  int unsigned read_shown;
  int unsigned response_shown;
  int unsigned read_last_serial;
  longint unsigned local_cycle;

  // Traffic profile
  tb_random random;
  int unsigned profile;
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned ar_ready_pct;
  int unsigned r_gap_pct;
  int unsigned b_gap_pct;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned slow_pct;
  int unsigned stall_pct;
  int unsigned stall_left[3];

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random = new(seed, 2);
    if (!$value$plusargs("mem_profile=%d", profile)) begin
      profile = int'(seed % 4);
    end
    case (profile)
      0: begin
        aw_ready_pct = 100;
        w_ready_pct = 100;
        ar_ready_pct = 100;
        r_gap_pct = 0;
        b_gap_pct = 0;
        latency_min = 1;
        latency_max = 4;
        slow_pct = 0;
        stall_pct = 0;
      end
      1: begin
        aw_ready_pct = 70;
        w_ready_pct = 75;
        ar_ready_pct = 70;
        r_gap_pct = 20;
        b_gap_pct = 20;
        latency_min = 2;
        latency_max = 40;
        slow_pct = 2;
        stall_pct = 0;
      end
      2: begin
        aw_ready_pct = 40;
        w_ready_pct = 50;
        ar_ready_pct = 40;
        r_gap_pct = 50;
        b_gap_pct = 40;
        latency_min = 10;
        latency_max = 120;
        slow_pct = 5;
        stall_pct = 0;
      end
      default: begin
        aw_ready_pct = 90;
        w_ready_pct = 90;
        ar_ready_pct = 90;
        r_gap_pct = 10;
        b_gap_pct = 10;
        latency_min = 1;
        latency_max = 60;
        slow_pct = 5;
        stall_pct = 1;
      end
    endcase
    foreach (stall_left[i]) begin
      stall_left[i] = 0;
    end
    next_serial = 1;
    read_last_serial = 0;
    local_cycle = 0;
  end

  // Loading

  function automatic bit load(input string folder);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] address;
    logic [255:0] high;
    logic [255:0] data;
    longint unsigned resp;

    file = $fopen({folder, "/mem_init.hex"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/mem_init.hex"});
      return 1'b0;
    end
    number = 0;
    while (read_line(
        file, line
    )) begin
      number++;
      split_words(line, words);
      if (words.size() == 0) begin
        continue;
      end
      if (words.size() != 2 || !parse_hex(
              words[0], address
          ) || !parse_hex(
              words[1], data
          ) || address[4:0] != 0 || address[255:64] != 0) begin
        fail($sformatf("mem_init.hex line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      memory[address[63:0]] = data;
    end
    $fclose(file);

    file = $fopen({folder, "/errors.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/errors.txt"});
      return 1'b0;
    end
    number = 0;
    while (read_line(
        file, line
    )) begin
      number++;
      split_words(line, words);
      if (words.size() == 0) begin
        continue;
      end
      if (words.size() != 3 || !parse_hex(
              words[0], address
          ) || !parse_hex(
              words[1], high
          ) || !parse_dec(
              words[2], resp
          ) || !(resp inside {2, 3}) || address[255:64] != 0 || high[255:64] != 0 ||
              high < address) begin
        fail($sformatf("errors.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      error_low.push_back(address[63:0]);
      error_high.push_back(high[63:0]);
      error_resp.push_back(2'(resp));
    end
    $fclose(file);
    note($sformatf(
         "host memory: %0d beats, %0d error ranges, profile %0d",
         memory.num(),
         error_low.size(),
         profile
         ));
    return 1'b1;
  endfunction

  // Memory access

  function automatic logic [1:0] beat_resp(input logic [63:0] address);
    for (int i = 0; i < error_low.size(); i++) begin
      if (address <= error_high[i] && address + 64'(BEAT_BYTES - 1) >= error_low[i]) begin
        return error_resp[i];
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [255:0] peek(input logic [63:0] address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return '0;
  endfunction

  function automatic void poke(input logic [63:0] address, input logic [255:0] data,
                               input logic [31:0] strobe);
    logic [255:0] bits;
    bits = strobe_bits(strobe);
    memory[address] = (peek(address) & ~bits) | (data & bits);
  endfunction

  function automatic int unsigned latency();
    if (random.percent(slow_pct)) begin
      return random.range(latency_max, 4 * latency_max + 100);
    end
    return random.range(latency_min, latency_max);
  endfunction

  function automatic bit ready_now(input int channel, input int unsigned chance);
    if (stall_left[channel] != 0) begin
      stall_left[channel]--;
      return 1'b0;
    end
    if (stall_pct != 0 && random.percent(stall_pct)) begin
      stall_left[channel] = random.range(10, 80);
      return 1'b0;
    end
    return random.percent(chance);
  endfunction

  // Write data lands in order of AW, so only the oldest burst takes beats
  function automatic void take_write_beats();
    write_beat_t beat;
    logic [63:0] address;
    logic [1:0] resp;
    while (writes.size() != 0 && write_beats.size() != 0) begin
      beat = write_beats.pop_front();
      address = writes[0].address + 64'(BEAT_BYTES * writes[0].received);
      resp = beat_resp(address);
      if (resp != RESP_OKAY) begin
        error_beats++;
        if (writes[0].resp == RESP_OKAY) begin
          writes[0].resp = resp;
        end
      end else begin
        poke(address, beat.data, beat.strobe);
      end
      writes[0].received++;
      if (writes[0].received == writes[0].beats) begin
        responses.push_back('{serial: next_serial, id: writes[0].id, resp: writes[0].resp,
                            due: local_cycle + 64'(latency())});
        next_serial++;
        void'(writes.pop_front());
      end
    end
  endfunction

  function automatic void show_read();
    int unsigned ready[$];
    int unsigned pick;
    logic [63:0] address;
    logic [1:0] resp;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].due <= local_cycle) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    pick = ready[random.range(0, ready.size()-1)];
    address = reads[pick].address + 64'(BEAT_BYTES * reads[pick].sent);
    resp = beat_resp(address);
    m_axi_rvalid <= 1'b1;
    m_axi_rid <= reads[pick].id;
    m_axi_rresp <= resp;
    m_axi_rdata <= (resp == RESP_OKAY) ? peek(address) : ERROR_DATA;
    m_axi_rlast <= (reads[pick].sent + 1 == reads[pick].beats);
    read_shown = reads[pick].serial;
    if (resp != RESP_OKAY) begin
      error_beats++;
    end
  endfunction

  function automatic void show_response();
    int unsigned ready[$];
    int unsigned pick;
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].due <= local_cycle) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    pick = ready[random.range(0, ready.size()-1)];
    m_axi_bvalid <= 1'b1;
    m_axi_bid <= responses[pick].id;
    m_axi_bresp <= responses[pick].resp;
    response_shown = responses[pick].serial;
  endfunction

  function automatic void retire_read();
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].serial == read_shown) begin
        read_beats++;
        if (read_last_serial != 0 && read_last_serial != read_shown) begin
          interleaved_beats++;
        end
        reads[i].sent++;
        if (reads[i].sent == reads[i].beats) begin
          reads.delete(i);
          read_last_serial = 0;
        end else begin
          read_last_serial = read_shown;
        end
        return;
      end
    end
  endfunction

  function automatic void retire_response();
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].serial == response_shown) begin
        responses.delete(i);
        return;
      end
    end
  endfunction

  // Channels
  //
  // Outstanding transactions are dropped at reset but memory contents stay,
  // as host memory keeps its data when its interconnect is reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      write_beats.delete();
      responses.delete();
      read_last_serial = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_rlast <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= '0;
    end else begin
      local_cycle++;

      // Handshakes of this edge
      if (m_axi_awvalid && m_axi_awready) begin
        writes.push_back('{id: m_axi_awid, address: m_axi_awaddr, beats: int'(m_axi_awlen) + 1,
                         received: 0, resp: RESP_OKAY});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        write_beats.push_back('{data: m_axi_wdata, strobe: m_axi_wstrb});
      end
      if (m_axi_arvalid && m_axi_arready) begin
        reads.push_back('{serial: next_serial, id: m_axi_arid, address: m_axi_araddr,
                        beats: int'(m_axi_arlen) + 1, sent: 0, due: local_cycle + 64'(latency())
                        });
        next_serial++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        retire_read();
      end
      if (m_axi_bvalid && m_axi_bready) begin
        retire_response();
      end
      take_write_beats();

      // Read data, one beat of any ready burst
      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (!random.percent(r_gap_pct)) begin
          show_read();
        end
      end

      // Write responses in any order
      if (!m_axi_bvalid || m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        if (!random.percent(b_gap_pct)) begin
          show_response();
        end
      end

      m_axi_awready <= ready_now(0, aw_ready_pct);
      m_axi_wready  <= ready_now(1, w_ready_pct);
      m_axi_arready <= ready_now(2, ar_ready_pct);
    end
  end

  // Read-back for the testbench
  function automatic logic [255:0] read_beat(input logic [63:0] address);
    return peek(address);
  endfunction

  function automatic int unsigned in_flight();
    return reads.size() + writes.size() + responses.size();
  endfunction

endmodule
