// Checks every write beat of the manager port against the model's expected writes
module tb_write_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready
);
  import tb_pkg::*;

  typedef struct {
    logic [255:0] data;
    logic [255:0] mask;
    int unsigned  line;
  } expect_t;

  typedef struct {
    logic [63:0] address;
    int unsigned beats;
    int unsigned received;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } beat_t;

  // One queue per address, in the model's order
  expect_t expected[logic [63:0]][$];
  int unsigned expected_total;

  // Beats of jobs cut short by abort or reset, each written at most once
  expect_t optional[logic [63:0]][$];
  int unsigned optional_total;
  int unsigned optional_seen;

  burst_t bursts[$];
  beat_t beats[$];

  initial begin
    expected_total = 0;
    optional_total = 0;
    optional_seen  = 0;
  end

  function automatic bit load(input string folder);
    return load_file(folder, "expect_writes.txt", 1'b0) &&
        load_file(folder, "optional_writes.txt", 1'b1);
  endfunction

  function automatic bit load_file(input string folder, input string name, input bit is_optional);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] address;
    logic [255:0] data;
    logic [255:0] mask;

    file = $fopen({folder, "/", name}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/", name});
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
              words[1], data
          ) || !parse_hex(
              words[2], mask
          ) || address[4:0] != 0 || address[255:64] != 0) begin
        fail($sformatf("%s line %0d not understood: %s", name, number, line));
        $fclose(file);
        return 1'b0;
      end
      if (is_optional) begin
        optional[address[63:0]].push_back('{data: data, mask: mask, line: number});
        optional_total++;
      end else begin
        expected[address[63:0]].push_back('{data: data, mask: mask, line: number});
        expected_total++;
      end
    end
    $fclose(file);
    if (is_optional) begin
      note($sformatf("optional writes: %0d beats at %0d addresses", optional_total, optional.num()
           ));
    end else begin
      note($sformatf("expected writes: %0d beats at %0d addresses", expected_total, expected.num()
           ));
    end
    return 1'b1;
  endfunction

  // A beat of a job cut short: it must match one optional beat, which is then used up
  function automatic bit take_optional(input logic [63:0] address, input beat_t beat);
    logic [255:0] compare;
    if (!optional.exists(address)) begin
      return 1'b0;
    end
    for (int i = 0; i < optional[address].size(); i++) begin
      compare = optional[address][i].mask & strobe_bits(beat.strobe);
      if ((beat.data & compare) == (optional[address][i].data & compare)) begin
        if (verbose) begin
          note($sformatf(
               "write 0x%016x matches optional_writes.txt line %0d",
               address,
               optional[address][i].line
               ));
        end
        optional[address].delete(i);
        optional_seen++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void show_completion(input logic [63:0] address, input logic [255:0] data);
    logic [63:0] span;
    logic [63:0] entry;
    string line;
    for (int ring = 0; ring < RINGS; ring++) begin
      span = 64'(BEAT_BYTES) << ring_size[ring];
      if (ring_size[ring] != 0 && address >= ring_cq_base[ring] && address < ring_cq_base[ring] + span) begin
        completions_seen++;
        entry = (address - ring_cq_base[ring]) / 64'(BEAT_BYTES);
        line  = data[127] ? $sformatf("%0d", data[107:96]) : "none";
        note($sformatf(
             "completion ring %0d entry %0d: tag 0x%08x %s index %0d core %0d phase %0d",
             ring,
             entry,
             data[31:0],
             status_name(
                 data[39:32]
             ),
             data[47:40],
             data[55:48],
             data[63]
             ));
        note($sformatf("  faults %0d first line %s cycles %0d", data[79:64], line, data[159:128]));
        return;
      end
    end
  endfunction

  function automatic void check_beat(input logic [63:0] address, input beat_t beat,
                                     input bit last_expected);
    expect_t head;
    logic [255:0] compare;

    if (beat.last != last_expected) begin
      fail($sformatf(
           "write burst beat at 0x%016x has WLAST %0d, expected %0d",
           address,
           beat.last,
           last_expected
           ));
    end

    // Bytes with strobe zero are not written, so a beat without strobes has
    // nothing to check. The block sends such beats only for an aborted job.
    if (beat.strobe == '0) begin
      writes_null++;
      return;
    end
    if (!expected.exists(address) || expected[address].size() == 0) begin
      if (take_optional(address, beat)) begin
        return;
      end
      fail($sformatf(
           "unexpected write at 0x%016x data %064x strobe %08x", address, beat.data, beat.strobe));
      return;
    end
    head = expected[address][0];
    compare = head.mask & strobe_bits(beat.strobe);
    if ((beat.data & compare) != (head.data & compare) && take_optional(address, beat)) begin
      return;
    end
    void'(expected[address].pop_front());
    if ((beat.data & compare) != (head.data & compare)) begin
      fail($sformatf(
           "write at 0x%016x differs from expect_writes.txt line %0d: got %064x expected %064x mask %064x",
           address,
           head.line,
           beat.data,
           head.data,
           compare
           ));
      return;
    end
    writes_checked++;
    if (verbose) begin
      note($sformatf("write 0x%016x checked against line %0d", address, head.line));
    end
    show_completion(address, beat.data);
  endfunction

  function automatic void match();
    beat_t beat;
    logic [63:0] address;
    while (bursts.size() != 0 && beats.size() != 0) begin
      beat = beats.pop_front();
      address = bursts[0].address + 64'(BEAT_BYTES * bursts[0].received);
      bursts[0].received++;
      check_beat(address, beat, bursts[0].received == bursts[0].beats);
      if (bursts[0].received == bursts[0].beats) begin
        void'(bursts.pop_front());
      end else if (beat.last) begin
        // Resynchronise on an early WLAST, already reported
        void'(bursts.pop_front());
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts.delete();
      beats.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        bursts.push_back('{address: m_axi_awaddr, beats: int'(m_axi_awlen) + 1, received: 0});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beats.push_back('{data: m_axi_wdata, strobe: m_axi_wstrb, last: m_axi_wlast});
      end
      match();
    end
  end

  // Every expected write must have been seen
  function automatic void finish();
    int unsigned left;
    logic [63:0] first_address;
    int unsigned first_line;
    left = 0;
    first_line = 0;
    foreach (expected[address]) begin
      if (expected[address].size() != 0) begin
        if (left == 0 || expected[address][0].line < first_line) begin
          first_address = address;
          first_line = expected[address][0].line;
        end
        left += expected[address].size();
      end
    end
    if (left != 0) begin
      fail($sformatf(
           "%0d expected writes never seen, first at 0x%016x (expect_writes.txt line %0d)",
           left,
           first_address,
           first_line
           ));
    end
    if (beats.size() != 0 || bursts.size() != 0) begin
      fail($sformatf(
           "write bursts unfinished at the end: %0d bursts, %0d beats without an address",
           bursts.size(),
           beats.size()
           ));
    end
  endfunction

endmodule
