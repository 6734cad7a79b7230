// Manager-port rules of the Mask block: IDs, queue reads and writes in flight, share order on the
// bus, quiet ranges and write strobes after an error response, the cycle counts of completion
// records, and stored shares that timing decides

// verilator lint_off UNUSEDSIGNAL
module tb_msk_port (
    input logic         clk,
    input logic         in_reset,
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
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  import tb_pkg::*;

  localparam int unsigned MAX_QUEUE_READS = 4;
  localparam int unsigned MAX_QUEUE_WRITES = 4;
  localparam int unsigned DESCRIPTOR_BYTES = 64;
  localparam int unsigned MARK_GROUPS = 256;

  typedef struct {
    logic [63:0] address;
    int unsigned beats;
    int unsigned seen;
    bit          queue;
  } burst_t;

  // A masked transfer's two share regions. A transfer of share 0 starts at
  // its base; from there until share 1 starts at its own base the pair is
  // armed and counts what share 0 has asked for, landed and written.
  typedef struct {
    logic [63:0] share0;
    logic [63:0] share1;
    int unsigned beats;
    bit          read_armed;
    int unsigned read_asked;
    int unsigned read_landed;
    bit          write_armed;
    int unsigned written;
  } pair_t;

  // Host range of a job's later instruction, which no burst may touch once
  // a burst of the failing transfer has been answered in error. An address
  // offered before that cycle must stay until taken, so it may still go.
  // With zero_strobes, a W beat of a burst to the range first offered after
  // that cycle carries WSTRB zero and WDATA zero. With maybe_unanswered the
  // failing transfer may never issue, so its answer is not required.
  typedef struct {
    logic [63:0]     failing_low;
    logic [63:0]     failing_high;
    logic [63:0]     low;
    logic [63:0]     high;
    bit              zero_strobes;
    bit              maybe_unanswered;
    int unsigned     line;
    bit              armed;
    bit              answered;
    longint unsigned armed_at;
  } quiet_t;

  typedef struct {
    logic [255:0]    data;
    logic [31:0]     strobe;
    logic            last;
    longint unsigned offered_at;
  } early_beat_t;

  // A stored beat whose masks timing decides. Each word of either share
  // must lie in [0, q), and with share 1 the two words must sum to the
  // model's value mod q.
  typedef struct {
    logic [63:0]     share1;
    bit              paired;
    longint unsigned q;
    logic [255:0]    sums;
    bit              seen0;
    bit              seen1;
    logic [255:0]    data0;
    logic [255:0]    data1;
    int unsigned     line;
  } sum_beat_t;

  sum_beat_t sum_beats[logic [63:0]][$];
  logic [63:0] sum_share0[logic [63:0]];
  int unsigned sums_total;
  int unsigned sums_checked;

  quiet_t quiet[$];
  int unsigned stopped_beats;
  pair_t pairs[$];
  early_beat_t early[$];
  burst_t reads[$];
  burst_t writes[$];
  int unsigned write_beats_ahead;
  int unsigned queue_reads;
  int unsigned queue_writes;

  // Cycle in which the address or beat now offered on each channel was first offered
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  longint unsigned ar_offered_at;
  longint unsigned aw_offered_at;
  longint unsigned w_offered_at;

  // A write burst whose first beat has gone must send the rest without a
  // gap, except after an abort
  bit w_burst_open;
  int unsigned aborts_seen;

  // An abort has been started in this reset period, so beats of a stopped
  // job may carry no strobes. The block may act on the abort before the
  // register write's response, so this is set as the write begins.
  bit abort_begun;

  // Address of the last beat on each data channel
  bit last_read_valid;
  logic [63:0] last_read_address;
  bit last_write_valid;
  logic [63:0] last_write_address;

  // Events of the last cycle, for the test plan's cover points
  logic [7:0] record_status;
  bit record_seen;
  bit share1_read_seen;
  bit share1_write_seen;
  bit zero_strobe_seen;

  // Cycle-count groups: every job marked with a group reports one count
  int unsigned mark_group[int unsigned];
  longint unsigned group_cycles[int unsigned];
  int unsigned group_seen[int unsigned];

  // First AR handshake inside a range given by the script, for timing a
  // register access from a job's first data read
  bit read_mark_armed;
  bit read_mark_seen;
  logic [63:0] read_mark_low;
  logic [63:0] read_mark_high;

  initial begin
    read_mark_armed = 1'b0;
    read_mark_seen  = 1'b0;
    stopped_beats   = 0;
    clear();
  end

  function automatic bit load(input string folder);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] share0;
    logic [255:0] share1;
    longint unsigned bytes;

    file = $fopen({folder, "/shares.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/shares.txt"});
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
      if (words.size() != 3 || !parse_hex(words[0], share0) || !parse_hex(words[1], share1) ||
          !parse_dec(words[2], bytes) || bytes % BEAT_BYTES != 0) begin
        fail($sformatf("shares.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      pairs.push_back('{share0: share0[63:0], share1: share1[63:0],
                        beats: int'(bytes / BEAT_BYTES), default: 0});
    end
    $fclose(file);
    return load_quiet(folder) && load_sums(folder);
  endfunction

  function automatic bit load_quiet(input string folder);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] value[5];
    bit ok;

    file = $fopen({folder, "/quiet.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/quiet.txt"});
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
      ok = words.size() == 5;
      for (int i = 0; i < 5 && ok; i++) begin
        ok = parse_hex(words[i], value[i]) && value[i][255:64] == 0;
      end
      if (!ok || value[0] > value[1] || value[2] > value[3] || value[4] > 3) begin
        fail($sformatf("quiet.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      quiet.push_back('{failing_low: value[0][63:0], failing_high: value[1][63:0],
                        low: value[2][63:0], high: value[3][63:0], zero_strobes: value[4][0],
                        maybe_unanswered: value[4][1], line: number, default: 0});
    end
    $fclose(file);
    if (quiet.size() != 0) begin
      note($sformatf("quiet.txt: %0d ranges kept quiet after an error response", quiet.size()));
    end
    return 1'b1;
  endfunction

  function automatic bit load_sums(input string folder);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] share0;
    logic [255:0] share1;
    logic [255:0] sum;
    longint unsigned q;
    bit ok;

    file = $fopen({folder, "/sums.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/sums.txt"});
      return 1'b0;
    end
    number = 0;
    sums_total = 0;
    sums_checked = 0;
    while (read_line(
        file, line
    )) begin
      number++;
      split_words(line, words);
      if (words.size() == 0) begin
        continue;
      end
      share1 = '0;
      sum = '0;
      if (words[0] == "S") begin
        ok = words.size() == 5 && parse_hex(words[1], share0) && parse_hex(words[2], share1) &&
            parse_dec(words[3], q) && parse_hex(words[4], sum);
      end else begin
        ok = words[0] == "R" && words.size() == 3 && parse_hex(words[1], share0) &&
            parse_dec(words[2], q);
      end
      ok &= share0[255:64] == 0 && share1[255:64] == 0 && q >= 3 && q < 64'h8000_0000;
      if (ok && words[0] == "S" && sum_share0.exists(share1[63:0])) begin
        ok = sum_share0[share1[63:0]] == share0[63:0];
      end
      if (!ok) begin
        fail($sformatf("sums.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      if (words[0] == "S") begin
        sum_share0[share1[63:0]] = share0[63:0];
      end
      sum_beats[share0[63:0]].push_back('{share1: share1[63:0], paired: words[0] == "S", q: q,
                                          sums: sum, line: number, default: 0});
      sums_total++;
    end
    $fclose(file);
    if (sums_total != 0) begin
      note($sformatf("sums.txt: %0d beats checked by range and share sum", sums_total));
    end
    return 1'b1;
  endfunction

  function automatic void clear();
    reads.delete();
    writes.delete();
    early.delete();
    write_beats_ahead = 0;
    queue_reads = 0;
    queue_writes = 0;
    w_burst_open = 1'b0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    abort_begun = 1'b0;
    foreach (quiet[i]) begin
      quiet[i].armed = 1'b0;
    end
    aborts_seen = aborts_written;
    last_read_valid = 1'b0;
    last_write_valid = 1'b0;
    foreach (pairs[p]) begin
      pairs[p].read_armed = 1'b0;
      pairs[p].read_asked = 0;
      pairs[p].read_landed = 0;
      pairs[p].write_armed = 1'b0;
      pairs[p].written = 0;
    end
  endfunction

  function automatic void note_abort_begun();
    abort_begun = 1'b1;
  endfunction

  function automatic void mark(input int unsigned tag, input int unsigned group);
    mark_group[tag] = group;
  endfunction

  function automatic void mark_read(input logic [63:0] low, input logic [63:0] high);
    read_mark_low   = low;
    read_mark_high  = high;
    read_mark_armed = 1'b1;
    read_mark_seen  = 1'b0;
  endfunction

  // Address classes
  function automatic bit in_queue(input logic [63:0] address, input bit completion);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] == 0) begin
        continue;
      end
      if (completion && address >= ring_cq_base[ring] &&
          address < ring_cq_base[ring] + (64'(BEAT_BYTES) << ring_size[ring])) begin
        return 1'b1;
      end
      if (!completion && address >= ring_sq_base[ring] &&
          address < ring_sq_base[ring] + (64'(DESCRIPTOR_BYTES) << ring_size[ring])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_share(input int p, input int share, input logic [63:0] address,
                                  output logic [63:0] offset);
    logic [63:0] base;
    base   = share == 0 ? pairs[p].share0 : pairs[p].share1;
    offset = address - base;
    return offset < 64'(BEAT_BYTES * pairs[p].beats);
  endfunction

  // Share order of reads: an AR of share 1 only once share 0 has landed whole
  function automatic void take_ar(input logic [63:0] address, input int unsigned beats);
    logic [63:0] offset;
    foreach (pairs[p]) begin
      if (address == pairs[p].share0) begin
        pairs[p].read_armed  = 1'b1;
        pairs[p].read_asked  = 0;
        pairs[p].read_landed = 0;
      end
      if (pairs[p].read_armed && in_share(p, 0, address, offset)) begin
        pairs[p].read_asked += beats;
      end
      if (in_share(p, 1, address, offset)) begin
        share1_read_seen = 1'b1;
      end
      if (pairs[p].read_armed && address == pairs[p].share1) begin
        if (pairs[p].read_landed < pairs[p].beats || pairs[p].read_landed != pairs[p].read_asked)
        begin
          fail($sformatf(
               "AR of share 1 at 0x%016x before share 0 at 0x%016x has landed (%0d of %0d beats)",
               address, pairs[p].share0, pairs[p].read_landed, pairs[p].beats));
        end
        pairs[p].read_armed = 1'b0;
      end
    end
  endfunction

  // Share order of writes, and on both data channels no beat of share 1
  // right after the beat of share 0 of the same coefficients
  function automatic void take_data_beat(input logic [63:0] address, input bit write);
    logic [63:0] offset;
    bit previous_valid;
    logic [63:0] previous;
    previous_valid = write ? last_write_valid : last_read_valid;
    previous = write ? last_write_address : last_read_address;
    foreach (pairs[p]) begin
      if (previous_valid && in_share(p, 1, address, offset) && previous == pairs[p].share0 + offset)
      begin
        fail($sformatf("%s beat of share 1 at 0x%016x right after share 0 of the same coefficients",
                       write ? "W" : "R", address));
      end
      if (write) begin
        share1_write_seen |= in_share(p, 1, address, offset);
        if (address == pairs[p].share0) begin
          pairs[p].write_armed = 1'b1;
          pairs[p].written = 0;
        end
        if (pairs[p].write_armed && in_share(p, 0, address, offset)) begin
          pairs[p].written++;
        end
        if (pairs[p].write_armed && address == pairs[p].share1) begin
          if (pairs[p].written < pairs[p].beats) begin
            fail($sformatf(
                 "W beat of share 1 at 0x%016x before every beat of share 0 at 0x%016x (%0d of %0d)",
                 address, pairs[p].share0, pairs[p].written, pairs[p].beats));
          end
          pairs[p].write_armed = 1'b0;
        end
      end else if (pairs[p].read_armed && in_share(p, 0, address, offset)) begin
        pairs[p].read_landed++;
      end
    end
    if (write) begin
      last_write_valid   = 1'b1;
      last_write_address = address;
    end else begin
      last_read_valid   = 1'b1;
      last_read_address = address;
    end
  endfunction

  function automatic void take_record(input logic [255:0] beat);
    int unsigned tag;
    int unsigned group;
    longint unsigned cycles;
    tag = int'(beat[31:0]);
    cycles = longint'(beat[159:128]);
    record_seen = 1'b1;
    record_status = beat[39:32];
    $display("PERF msk_job tag=%08x status=%0d index=%0d cycles=%0d", tag, beat[39:32],
             beat[47:40], cycles);
    if (!mark_group.exists(tag[23:0])) begin
      return;
    end
    group = mark_group[tag[23:0]];
    if (!group_seen.exists(group)) begin
      group_seen[group] = 0;
      group_cycles[group] = cycles;
    end else if (group_cycles[group] != cycles) begin
      fail($sformatf("job %08x took %0d cycles, the jobs before it in group %0d took %0d", tag,
                     cycles, group, group_cycles[group]));
    end
    group_seen[group]++;
  endfunction

  function automatic bit words_in_range(input logic [255:0] data, input longint unsigned q);
    logic [31:0] value;
    for (int word = 0; word < BEAT_BYTES / 4; word++) begin
      value = data[32*word+:32];
      if (64'(value) >= q) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void check_sum_beat(input logic [63:0] share0, input int index);
    sum_beat_t entry;
    logic [31:0] share0_word;
    logic [31:0] share1_word;
    logic [31:0] expected;
    longint unsigned total;
    entry = sum_beats[share0][index];
    if (!entry.seen0 || (entry.paired && !entry.seen1)) begin
      return;
    end
    if (entry.paired) begin
      for (int word = 0; word < BEAT_BYTES / 4; word++) begin
        share0_word = entry.data0[32*word+:32];
        share1_word = entry.data1[32*word+:32];
        expected = entry.sums[32*word+:32];
        total = (64'(share0_word) + 64'(share1_word)) % entry.q;
        if (total != 64'(expected)) begin
          fail($sformatf(
               "shares at 0x%016x and 0x%016x word %0d sum to %0d mod %0d, sums.txt line %0d gives %0d",
               share0, entry.share1, word, total, entry.q, entry.line, expected));
        end
      end
    end
    sum_beats[share0].delete(index);
    sums_checked++;
  endfunction

  // The first beat listed at share0 that still lacks this share takes it
  function automatic bit take_share(input logic [63:0] share0, input logic [63:0] address,
                                    input bit share, input logic [255:0] data);
    bit wanted;
    if (!sum_beats.exists(share0)) begin
      return 1'b0;
    end
    for (int index = 0; index < sum_beats[share0].size(); index++) begin
      wanted = share ? sum_beats[share0][index].paired && !sum_beats[share0][index].seen1 :
          !sum_beats[share0][index].seen0;
      if (!wanted) begin
        continue;
      end
      if (!words_in_range(data, sum_beats[share0][index].q)) begin
        fail($sformatf("share %0d at 0x%016x holds a word outside [0, %0d): 0x%064x", share,
                       address, sum_beats[share0][index].q, data));
      end
      if (share) begin
        sum_beats[share0][index].seen1 = 1'b1;
        sum_beats[share0][index].data1 = data;
      end else begin
        sum_beats[share0][index].seen0 = 1'b1;
        sum_beats[share0][index].data0 = data;
      end
      check_sum_beat(share0, index);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void take_sum_beat(input logic [63:0] address, input logic [255:0] data);
    if (!take_share(address, address, 1'b0, data) && sum_share0.exists(address)) begin
      void'(take_share(sum_share0[address], address, 1'b1, data));
    end
  endfunction

  function automatic void place_write_beat(input early_beat_t beat);
    check_strobes(writes[write_beats_ahead], beat);
    take_data_beat(writes[write_beats_ahead].address +
                   64'(BEAT_BYTES * writes[write_beats_ahead].seen), 1'b1);
    if (writes[write_beats_ahead].queue && beat.strobe != '0) begin
      take_record(beat.data);
    end
    if (!writes[write_beats_ahead].queue && beat.strobe != '0) begin
      take_sum_beat(writes[write_beats_ahead].address +
                    64'(BEAT_BYTES * writes[write_beats_ahead].seen), beat.data);
    end
    zero_strobe_seen |= beat.strobe == '0;
    writes[write_beats_ahead].seen++;
    if (beat.last) begin
      write_beats_ahead++;
    end
  endfunction

  // Quiet ranges
  function automatic bit meets(input logic [63:0] address, input int unsigned beats,
                               input logic [63:0] low, input logic [63:0] high);
    return address <= high && address + 64'(beats * BEAT_BYTES - 1) >= low;
  endfunction

  function automatic void check_quiet(input string channel, input logic [63:0] address,
                                      input int unsigned beats, input longint unsigned offered_at);
    foreach (quiet[i]) begin
      if (quiet[i].armed && offered_at > quiet[i].armed_at &&
          meets(address, beats, quiet[i].low, quiet[i].high)) begin
        fail($sformatf(
             "%s at 0x%016x offered %0d cycles after the error response of the transfer at 0x%016x (quiet.txt line %0d)",
             channel, address, offered_at - quiet[i].armed_at, quiet[i].failing_low,
             quiet[i].line));
      end
    end
  endfunction

  // Strobes: all ones, except zero (with zero data) on the beats of a later
  // instruction's burst first offered after the error response, and on any
  // beat once an abort has begun
  function automatic void check_strobes(input burst_t burst, input early_beat_t beat);
    logic [63:0] address;
    int late;
    address = burst.address + 64'(BEAT_BYTES * burst.seen);
    late = -1;
    foreach (quiet[i]) begin
      if (late < 0 && quiet[i].zero_strobes && quiet[i].armed &&
          beat.offered_at > quiet[i].armed_at &&
          meets(burst.address, burst.beats, quiet[i].low, quiet[i].high)) begin
        late = i;
      end
    end
    if (beat.strobe == '0 && beat.data != '0) begin
      fail($sformatf("W beat at 0x%016x has WSTRB zero and WDATA 0x%064x", address, beat.data));
    end
    if (late >= 0) begin
      stopped_beats++;
      if (beat.strobe != '0) begin
        fail($sformatf(
             "W beat at 0x%016x first offered %0d cycles after the error response of the transfer at 0x%016x has WSTRB 0x%08x, expected zero (quiet.txt line %0d)",
             address, beat.offered_at - quiet[late].armed_at, quiet[late].failing_low, beat.strobe,
             quiet[late].line));
      end
    end else if (beat.strobe == '0 && !abort_begun) begin
      fail($sformatf(
           "W beat at 0x%016x has WSTRB zero outside an abort and not after an error response that stops its burst",
           address));
    end else if (beat.strobe != '0 && beat.strobe != '1) begin
      fail($sformatf("W beat at 0x%016x has WSTRB 0x%08x", address, beat.strobe));
    end
  endfunction

  function automatic void arm_quiet(input burst_t burst);
    int unsigned count;
    count = 0;
    foreach (quiet[i]) begin
      if (!quiet[i].armed &&
          meets(burst.address, burst.beats, quiet[i].failing_low, quiet[i].failing_high)) begin
        quiet[i].armed = 1'b1;
        quiet[i].answered = 1'b1;
        quiet[i].armed_at = cycle_count;
        count++;
      end
    end
    if (count != 0) begin
      note($sformatf("error response at 0x%016x: %0d ranges kept quiet", burst.address, count));
    end
  endfunction

  // Every group marked has met at least two jobs, and every listed beat has come
  function automatic void finish();
    int unsigned groups[int unsigned];
    foreach (sum_beats[share0]) begin
      for (int index = 0; index < sum_beats[share0].size(); index++) begin
        fail($sformatf("sums.txt line %0d: the beat at 0x%016x%s was not written",
                       sum_beats[share0][index].line, share0,
                       sum_beats[share0][index].paired ? " or its share 1" : ""));
      end
    end
    if (sums_total != 0) begin
      note($sformatf("%0d of %0d beats checked by range and share sum", sums_checked, sums_total));
    end
    if (quiet.size() != 0) begin
      note($sformatf("%0d W beats of later instructions offered after an error response",
                     stopped_beats));
    end
    foreach (quiet[i]) begin
      if (!quiet[i].answered && !quiet[i].maybe_unanswered) begin
        fail($sformatf("quiet.txt line %0d: the transfer at 0x%016x never had an error response",
                       quiet[i].line, quiet[i].failing_low));
      end
    end
    foreach (mark_group[tag]) begin
      groups[mark_group[tag]] = 1;
    end
    foreach (groups[group]) begin
      if (!group_seen.exists(group) || group_seen[group] < 2) begin
        fail($sformatf("cycle group %0d saw %0d completions, it needs two or more", group,
                       group_seen.exists(group) ? group_seen[group] : 0));
      end else begin
        note($sformatf("cycle group %0d: %0d jobs of %0d cycles", group, group_seen[group],
                       group_cycles[group]));
      end
    end
  endfunction

  // One ID on both channels
  ar_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> m_axi_arid == '0)
  else fail("AR with an ID other than 0");

  aw_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> m_axi_awid == '0)
  else fail("AW with an ID other than 0");

  always @(posedge clk) begin
    record_seen = 1'b0;
    share1_read_seen = 1'b0;
    share1_write_seen = 1'b0;
    zero_strobe_seen = 1'b0;
    if (in_reset) begin
      clear();
    end else begin
      if (w_burst_open && !m_axi_wvalid && aborts_seen == aborts_written) begin
        fail("WVALID low inside a write burst");
      end
      if (m_axi_wvalid && m_axi_wready) w_burst_open = !m_axi_wlast;

      if (m_axi_arvalid && m_axi_arready) begin
        check_quiet("AR", m_axi_araddr, int'(m_axi_arlen) + 1,
                    ar_waiting ? ar_offered_at : cycle_count);
        reads.push_back('{address: m_axi_araddr, beats: int'(m_axi_arlen) + 1, seen: 0,
                          queue: in_queue(m_axi_araddr, 1'b0)});
        if (reads[$].queue) begin
          queue_reads++;
          if (queue_reads > MAX_QUEUE_READS) begin
            fail($sformatf("%0d descriptor reads in flight", queue_reads));
          end
        end
        take_ar(m_axi_araddr, int'(m_axi_arlen) + 1);
        if (read_mark_armed && m_axi_araddr >= read_mark_low && m_axi_araddr <= read_mark_high)
        begin
          read_mark_armed = 1'b0;
          read_mark_seen  = 1'b1;
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        check_quiet("AW", m_axi_awaddr, int'(m_axi_awlen) + 1,
                    aw_waiting ? aw_offered_at : cycle_count);
        writes.push_back('{address: m_axi_awaddr, beats: int'(m_axi_awlen) + 1, seen: 0,
                           queue: in_queue(m_axi_awaddr, 1'b1)});
        if (writes[$].queue) begin
          queue_writes++;
          if (queue_writes > MAX_QUEUE_WRITES) begin
            fail($sformatf("%0d completion writes in flight", queue_writes));
          end
        end
      end

      if (m_axi_arvalid && !m_axi_arready && !ar_waiting) begin
        ar_offered_at = cycle_count;
      end
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      if (m_axi_awvalid && !m_axi_awready && !aw_waiting) begin
        aw_offered_at = cycle_count;
      end
      aw_waiting = m_axi_awvalid && !m_axi_awready;

      if (m_axi_rvalid && m_axi_rready && reads.size() != 0) begin
        if (m_axi_rresp[1]) begin
          arm_quiet(reads[0]);
        end
        take_data_beat(reads[0].address + 64'(BEAT_BYTES * reads[0].seen), 1'b0);
        reads[0].seen++;
        if (reads[0].seen == reads[0].beats) begin
          if (reads[0].queue) begin
            queue_reads--;
          end
          void'(reads.pop_front());
        end
      end

      // W may run ahead of its AW; such beats are placed when the AW comes
      if (m_axi_wvalid && m_axi_wready) begin
        early.push_back('{data: m_axi_wdata, strobe: m_axi_wstrb, last: m_axi_wlast,
                          offered_at: w_waiting ? w_offered_at : cycle_count});
      end
      if (m_axi_wvalid && !m_axi_wready && !w_waiting) begin
        w_offered_at = cycle_count;
      end
      w_waiting = m_axi_wvalid && !m_axi_wready;
      while (early.size() != 0 && writes.size() > write_beats_ahead) begin
        place_write_beat(early.pop_front());
      end

      if (m_axi_bvalid && m_axi_bready && writes.size() != 0) begin
        if (m_axi_bresp[1]) begin
          arm_quiet(writes[0]);
        end
        if (writes[0].queue) begin
          queue_writes--;
        end
        void'(writes.pop_front());
        if (write_beats_ahead != 0) begin
          write_beats_ahead--;
        end
      end
    end
  end

  // Test-plan cover points seen at the manager port
  cover_msk_status_ok :
  cover property (@(posedge clk) record_seen && record_status == 8'd0);
  cover_msk_status_illegal :
  cover property (@(posedge clk) record_seen && record_status == 8'd1);
  cover_msk_status_desc_error :
  cover property (@(posedge clk) record_seen && record_status == 8'd2);
  cover_msk_status_bus_error :
  cover property (@(posedge clk) record_seen && record_status == 8'd3);
  cover_msk_status_aborted :
  cover property (@(posedge clk) record_seen && record_status == 8'd4);
  cover_msk_share1_read :
  cover property (@(posedge clk) share1_read_seen);
  cover_msk_share1_write :
  cover property (@(posedge clk) share1_write_seen);
  cover_msk_zero_strobes :
  cover property (@(posedge clk) zero_strobe_seen);
  cover_msk_reads_16 :
  cover property (@(posedge clk) !in_reset && reads.size() == 16);
  cover_msk_writes_16 :
  cover property (@(posedge clk) !in_reset && writes.size() == 16);
  cover_msk_reset_with_reads :
  cover property (@(posedge clk) in_reset && $past(!in_reset && reads.size() != 0));

endmodule
// verilator lint_on UNUSEDSIGNAL
