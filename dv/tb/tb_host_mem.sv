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
    bit              pinned;
  } read_burst_t;

  typedef struct {
    int unsigned serial;
    logic [3:0]  id;
    logic [63:0] address;
    int unsigned beats;
    int unsigned received;
    logic [1:0]  resp;
    bit          pinned;
  } write_burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strobe;
    bit           presented;
  } write_beat_t;

  typedef struct {
    int unsigned     serial;
    logic [3:0]      id;
    logic [63:0]     address;
    int unsigned     beats;
    logic [1:0]      resp;
    longint unsigned due;
    bit              pinned;
    bit              parked;
  } write_resp_t;

  // Gather profile: responses wait until this many bursts are outstanding,
  // or until no burst has been issued for GATHER_IDLE cycles
  localparam int unsigned PROFILE_GATHER = 4;
  localparam int unsigned GATHER_COUNT = AXI_IDS;
  localparam int unsigned GATHER_IDLE = 64;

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

  // Read latency of the test's own, in place of the profile's
  bit read_latency_set = 1'b0;
  int unsigned read_latency_min;
  int unsigned read_latency_max;

  // Timing of the data itself, from the vectors' host_options.txt. Off, read
  // data is taken as each beat is sent and write data lands beat by beat.
  // On, a read burst takes all its data when it sends its first beat, and a
  // write burst's data becomes visible together at its WLAST beat.
  bit read_data_at_first_beat = 1'b0;
  bit write_data_at_last = 1'b0;
  logic [255:0] read_snapshot[longint unsigned];
  logic [63:0] held_address[$];
  logic [255:0] held_data[$];
  logic [31:0] held_strobe[$];

  // Gather rounds: bursts up to released_serial may be answered
  int unsigned released_serial;
  int unsigned gather_idle;
  int unsigned gather_rounds;
  bit gather_reverse;

  // Hold and freeze under script control
  bit holding;
  bit holding_reads;
  bit holding_writes;
  bit frozen;
  int unsigned hold_total;
  int unsigned hold_reads;
  int unsigned hold_writes;

  // Host ranges of jobs being cut short, per ring, and rings whose checks are armed
  logic [63:0] watch_low[$];
  logic [63:0] watch_high[$];
  int unsigned watch_ring[$];
  bit watch_armed[RINGS];

  // Completion writes of these rings get their response only when the script
  // lets it go, so the host can consume an entry ahead of CQ_TAIL
  bit park_ring[RINGS];

  // Bursts touching a delay range are answered exactly that range's cycles
  // after their AR or their last write beat
  logic [63:0] delay_low[$];
  logic [63:0] delay_high[$];
  int unsigned delay_cycles[$];

  // AXI keeps a presented beat or address stable, so a W beat already valid
  // when an abort is written may still carry its strobes, and an AW or AR
  // already valid still goes out
  bit w_presented_at_abort;
  bit aw_presented_at_abort;
  bit ar_presented_at_abort;

  // Requests of the register script. The script runs on the same clock edge
  // as the channel block below and either may go first, so a request waits
  // for the next edge's pass, where it takes effect whatever the order was.
  typedef enum int {
    REQUEST_PROFILE,
    REQUEST_HOLD,
    REQUEST_RELEASE,
    REQUEST_WATCH_ADD,
    REQUEST_WATCH_ARM,
    REQUEST_ABORT,
    REQUEST_PARK,
    REQUEST_UNPARK,
    REQUEST_DELAY
  } request_kind_e;

  typedef struct {
    request_kind_e   kind;
    longint unsigned cycle;
    int unsigned     value[5];
    logic [63:0]     low;
    logic [63:0]     high;
  } request_t;

  request_t requests[$];

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random = new(seed, 2);
    if (!$value$plusargs("mem_profile=%d", profile)) begin
      profile = int'(seed % 4);
    end
    apply_profile(profile);
    foreach (stall_left[i]) begin
      stall_left[i] = 0;
    end
    next_serial = 1;
    read_last_serial = 0;
    local_cycle = 0;
    released_serial = 0;
    gather_idle = 0;
    gather_rounds = 0;
    gather_reverse = 1'b0;
    holding = 1'b0;
    frozen = 1'b0;
    foreach (watch_armed[ring]) begin
      watch_armed[ring] = 1'b0;
    end
    foreach (park_ring[ring]) begin
      park_ring[ring] = 1'b0;
    end
  end

  function automatic void apply_profile(input int unsigned number);
    profile = number;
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
      PROFILE_GATHER: begin
        aw_ready_pct = 100;
        w_ready_pct = 100;
        ar_ready_pct = 100;
        r_gap_pct = 0;
        b_gap_pct = 0;
        latency_min = 0;
        latency_max = 0;
        slow_pct = 0;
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
  endfunction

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
    if (!load_options({folder, "/host_options.txt"})) begin
      return 1'b0;
    end
    note($sformatf(
         "host memory: %0d beats, %0d error ranges, profile %0d",
         memory.num(),
         error_low.size(),
         profile
         ));
    return 1'b1;
  endfunction

  // Options are optional: a test without the file keeps the defaults
  function automatic bit load_options(input string path);
    int file;
    int number;
    string line;
    string words[$];
    file = $fopen(path, "r");
    if (file == 0) begin
      return 1'b1;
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
      if (words.size() == 1 && words[0] == "read_data_at_first_beat") begin
        read_data_at_first_beat = 1'b1;
      end else if (words.size() == 1 && words[0] == "write_data_at_last") begin
        write_data_at_last = 1'b1;
      end else begin
        fail($sformatf("host_options.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      note({"host memory: option ", words[0]});
    end
    $fclose(file);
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

  function automatic void set_read_latency(input int unsigned low, input int unsigned high);
    read_latency_set = 1'b1;
    read_latency_min = low;
    read_latency_max = high;
  endfunction

  // A burst due at cycle d shows its first beat in cycle d + 1, so a test's
  // latency counts from AR to that beat
  function automatic int unsigned read_due_latency();
    int unsigned cycles;
    if (!read_latency_set) begin
      return latency();
    end
    cycles = random.range(read_latency_min, read_latency_max);
    return cycles == 0 ? 0 : cycles - 1;
  endfunction

  // AXI keeps the responses of one ID in request order, so only the oldest
  // burst of each ID may answer
  function automatic bit oldest_read_of_id(input int unsigned index);
    for (int i = 0; i < int'(index); i++) begin
      if (reads[i].id == reads[index].id) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit oldest_response_of_id(input int unsigned index);
    for (int i = 0; i < int'(index); i++) begin
      if (responses[i].id == responses[index].id) begin
        return 1'b0;
      end
    end
    return 1'b1;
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
      if (beat.strobe != '0 && !beat.presented) begin
        check_watched_store(address);
      end
      if (resp != RESP_OKAY) begin
        error_beats++;
        if (writes[0].resp == RESP_OKAY) begin
          writes[0].resp = resp;
        end
      end else if (write_data_at_last) begin
        held_address.push_back(address);
        held_data.push_back(beat.data);
        held_strobe.push_back(beat.strobe);
      end else begin
        poke(address, beat.data, beat.strobe);
      end
      writes[0].received++;
      if (writes[0].received == writes[0].beats) begin
        foreach (held_address[i]) begin
          poke(held_address[i], held_data[i], held_strobe[i]);
        end
        held_address.delete();
        held_data.delete();
        held_strobe.delete();
        responses.push_back(
            '{serial: writes[0].serial, id: writes[0].id, address: writes[0].address,
            beats: writes[0].beats, resp: writes[0].resp, due: local_cycle + 64'(latency()),
            pinned: writes[0].pinned, parked: parked_completion(writes[0].address)});
        if (fixed_latency(writes[0].address, writes[0].beats) >= 0) begin
          responses[responses.size()-1].due = local_cycle +
              64'(fixed_latency(writes[0].address, writes[0].beats));
        end
        if (responses[responses.size()-1].parked) begin
          note($sformatf(
               "host memory: response of completion write ID %0d at 0x%016x parked",
               writes[0].id,
               writes[0].address
               ));
        end
        void'(writes.pop_front());
      end
    end
  endfunction

  function automatic longint unsigned snapshot_key(input int unsigned serial,
                                                   input int unsigned beat);
    return {32'(serial), 32'(beat)};
  endfunction

  function automatic void show_read();
    int unsigned ready[$];
    int unsigned pick;
    logic [63:0] address;
    logic [1:0] resp;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].due <= local_cycle && released(
              reads[i].serial
          ) && !reads[i].pinned && oldest_read_of_id(
              i
          )) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    pick = ready[random.range(0, ready.size()-1)];
    address = reads[pick].address + 64'(BEAT_BYTES * reads[pick].sent);
    resp = beat_resp(address);
    if (read_data_at_first_beat && reads[pick].sent == 0) begin
      for (int beat = 0; beat < int'(reads[pick].beats); beat++) begin
        read_snapshot[snapshot_key(reads[pick].serial, beat)] =
            peek(reads[pick].address + 64'(BEAT_BYTES * beat));
      end
    end
    m_axi_rvalid <= 1'b1;
    m_axi_rid <= reads[pick].id;
    m_axi_rresp <= resp;
    m_axi_rdata <= (resp != RESP_OKAY) ? ERROR_DATA :
        read_data_at_first_beat ? read_snapshot[snapshot_key(reads[pick].serial, reads[pick].sent)] :
        peek(address);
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
      if (responses[i].due <= local_cycle && released(
              responses[i].serial
          ) && !responses[i].pinned && !responses[i].parked && oldest_response_of_id(
              i
          )) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    if (profile == PROFILE_GATHER && gather_reverse) begin
      pick = ready[0];
      foreach (ready[i]) begin
        if (responses[ready[i]].serial > responses[pick].serial) begin
          pick = ready[i];
        end
      end
    end else begin
      pick = ready[random.range(0, ready.size()-1)];
    end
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
        if (read_data_at_first_beat) begin
          read_snapshot.delete(snapshot_key(reads[i].serial, reads[i].sent));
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

  // Outstanding bursts as the manager port sees them: AR to last R, AW to B
  function automatic int unsigned outstanding_reads();
    return reads.size();
  endfunction

  function automatic int unsigned outstanding_writes();
    return writes.size() + responses.size();
  endfunction

  function automatic string describe_outstanding();
    string read_ids;
    string write_ids;
    read_ids  = "";
    write_ids = "";
    foreach (reads[i]) begin
      read_ids = {read_ids, $sformatf(" %0d", reads[i].id)};
    end
    foreach (writes[i]) begin
      write_ids = {write_ids, $sformatf(" %0d", writes[i].id)};
    end
    foreach (responses[i]) begin
      write_ids = {write_ids, $sformatf(" %0d", responses[i].id)};
    end
    return $sformatf(
        "%0d bursts outstanding (reads %0d, IDs%s; writes %0d, IDs%s)",
        outstanding_reads() + outstanding_writes(),
        outstanding_reads(),
        read_ids,
        outstanding_writes(),
        write_ids
    );
  endfunction

  // Gather rounds
  function automatic bit released(input int unsigned serial);
    return profile != PROFILE_GATHER || holding || serial <= released_serial;
  endfunction

  function automatic bit round_open();
    foreach (reads[i]) begin
      if (reads[i].serial <= released_serial) begin
        return 1'b1;
      end
    end
    foreach (writes[i]) begin
      if (writes[i].serial <= released_serial) begin
        return 1'b1;
      end
    end
    foreach (responses[i]) begin
      if (responses[i].serial <= released_serial) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void gather();
    int unsigned total;
    total = outstanding_reads() + outstanding_writes();
    if (round_open() || total == 0) begin
      return;
    end
    if (total >= GATHER_COUNT || gather_idle >= GATHER_IDLE) begin
      released_serial = next_serial - 1;
      gather_reverse  = random.percent(50);
      gather_rounds++;
      if (verbose) begin
        note($sformatf(
             "host memory: gather round %0d answers %0d bursts in %s order",
             gather_rounds,
             total,
             gather_reverse ? "reverse" : "random"
             ));
      end
    end
  endfunction

  // Hold and freeze
  function automatic void hold_responses(input int unsigned total, input int unsigned min_reads,
                                         input int unsigned min_writes, input bit with_reads,
                                         input bit with_writes);
    holding = 1'b1;
    holding_reads = with_reads;
    holding_writes = with_writes;
    frozen = 1'b0;
    hold_total = total;
    hold_reads = min_reads;
    hold_writes = min_writes;
    note($sformatf(
         "host memory: holding %0d reads, %0d writes%s%s until %0d bursts are outstanding",
         min_reads,
         min_writes,
         with_reads ? ", all read data" : "",
         with_writes ? ", all write responses" : "",
         total
         ));
  endfunction

  // The first bursts seen while holding are pinned until enough of each kind are
  function automatic void pin();
    int unsigned reads_pinned;
    int unsigned writes_pinned;
    reads_pinned  = 0;
    writes_pinned = 0;
    foreach (reads[i]) begin
      reads_pinned += reads[i].pinned;
    end
    foreach (writes[i]) begin
      writes_pinned += writes[i].pinned;
    end
    foreach (responses[i]) begin
      writes_pinned += responses[i].pinned;
    end
    foreach (reads[i]) begin
      if (reads_pinned < hold_reads && !reads[i].pinned) begin
        reads[i].pinned = 1'b1;
        reads_pinned++;
      end
    end
    foreach (writes[i]) begin
      if (writes_pinned < hold_writes && !writes[i].pinned) begin
        writes[i].pinned = 1'b1;
        writes_pinned++;
      end
    end
    foreach (responses[i]) begin
      if (writes_pinned < hold_writes && !responses[i].pinned) begin
        responses[i].pinned = 1'b1;
        writes_pinned++;
      end
    end
  endfunction

  function automatic void check_freeze();
    if (!holding || frozen) begin
      return;
    end
    pin();
    if (outstanding_reads() + outstanding_writes() >= hold_total &&
        outstanding_reads() >= hold_reads && outstanding_writes() >= hold_writes) begin
      frozen = 1'b1;
      note({"host memory: port frozen with ", describe_outstanding()});
    end
  endfunction

  function automatic void unpin();
    foreach (reads[i]) begin
      reads[i].pinned = 1'b0;
    end
    foreach (writes[i]) begin
      writes[i].pinned = 1'b0;
    end
    foreach (responses[i]) begin
      responses[i].pinned = 1'b0;
    end
  endfunction

  // Held transactions are answered within spread cycles, in random order
  function automatic void release_held(input int unsigned spread);
    note({"host memory: port released with ", describe_outstanding()});
    unpin();
    holding = 1'b0;
    holding_reads = 1'b0;
    holding_writes = 1'b0;
    frozen = 1'b0;
    foreach (reads[i]) begin
      reads[i].due = local_cycle + 64'(random.range(0, spread));
    end
    foreach (responses[i]) begin
      responses[i].due = local_cycle + 64'(random.range(0, spread));
    end
    released_serial = next_serial - 1;
  endfunction

  // Watched jobs
  function automatic void watch_add(input int unsigned ring, input logic [63:0] low,
                                    input logic [63:0] high);
    // A ring armed for an earlier abort starts over, so its next job's own traffic is not flagged
    if (watch_armed[ring]) begin
      watch_armed[ring] = 1'b0;
      for (int i = watch_ring.size() - 1; i >= 0; i--) begin
        if (watch_ring[i] == ring) begin
          watch_low.delete(i);
          watch_high.delete(i);
          watch_ring.delete(i);
        end
      end
    end
    watch_low.push_back(low);
    watch_high.push_back(high);
    watch_ring.push_back(ring);
  endfunction

  function automatic void watch_arm(input int unsigned ring);
    watch_armed[ring] = 1'b1;
    note($sformatf("host memory: ring %0d armed, %s", ring, describe_outstanding()));
  endfunction

  function automatic bit watched(input int unsigned ring, input logic [63:0] address,
                                 input int unsigned beats);
    logic [63:0] last;
    last = address + 64'(beats * BEAT_BYTES - 1);
    foreach (watch_low[i]) begin
      if (watch_ring[i] == ring && address <= watch_high[i] && last >= watch_low[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An armed ring's job may not start a burst
  function automatic void check_watched_burst(input bit write, input logic [3:0] id,
                                              input logic [63:0] address, input int unsigned beats);
    foreach (watch_armed[ring]) begin
      if (watch_armed[ring] && watched(ring, address, beats)) begin
        fail($sformatf(
             "%s burst ID %0d at 0x%016x of ring %0d's aborted job issued after the abort",
             write ? "write" : "read",
             id,
             address,
             ring
             ));
      end
    end
  endfunction

  // Nor store a byte
  function automatic void check_watched_store(input logic [63:0] address);
    foreach (watch_armed[ring]) begin
      if (watch_armed[ring] && watched(ring, address, 1)) begin
        fail($sformatf(
             "write beat at 0x%016x of ring %0d's aborted job has strobes after the abort",
             address,
             ring
             ));
      end
    end
  endfunction

  // Nor end before its bursts: its completion waits for their last responses
  function automatic void check_completion_order(input logic [63:0] address);
    logic [63:0] span;
    foreach (watch_armed[ring]) begin
      span = 64'(BEAT_BYTES) << ring_size[ring];
      if (!watch_armed[ring] || ring_size[ring] == 0 || address < ring_cq_base[ring] ||
          address >= ring_cq_base[ring] + span) begin
        continue;
      end
      foreach (reads[i]) begin
        if (watched(ring, reads[i].address, reads[i].beats)) begin
          fail($sformatf(
               "completion of ring %0d issued while read ID %0d of its job is outstanding",
               ring,
               reads[i].id
               ));
        end
      end
      foreach (writes[i]) begin
        if (watched(ring, writes[i].address, writes[i].beats)) begin
          fail($sformatf(
               "completion of ring %0d issued while write ID %0d of its job is outstanding",
               ring,
               writes[i].id
               ));
        end
      end
      foreach (responses[i]) begin
        if (watched(ring, responses[i].address, responses[i].beats)) begin
          fail($sformatf(
               "completion of ring %0d issued before the write response of ID %0d of its job",
               ring,
               responses[i].id
               ));
        end
      end
    end
  endfunction

  // Parked completion responses
  function automatic int completion_ring(input logic [63:0] address);
    foreach (ring_cq_base[ring]) begin
      if (ring_size[ring] != 0 && address >= ring_cq_base[ring] &&
          address < ring_cq_base[ring] + (64'(BEAT_BYTES) << ring_size[ring])) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic bit parked_completion(input logic [63:0] address);
    int ring;
    ring = completion_ring(address);
    return ring >= 0 && park_ring[ring];
  endfunction

  function automatic void park(input int unsigned ring, input bit on);
    park_ring[ring] = on;
    note(
        $sformatf(
        "host memory: completion responses of ring %0d %s", ring, on ? "parked" : "no longer parked"
        ));
    if (!on) begin
      foreach (responses[i]) begin
        if (responses[i].parked && completion_ring(responses[i].address) == int'(ring)) begin
          responses[i].parked = 1'b0;
          responses[i].due = local_cycle;
        end
      end
    end
  endfunction

  // The oldest parked response of the entry goes back on the next free B cycle
  function automatic void unpark(input int unsigned ring, input int unsigned slot);
    logic [63:0] address;
    address = ring_cq_base[ring] + 64'(BEAT_BYTES * slot);
    foreach (responses[i]) begin
      if (responses[i].parked && responses[i].address == address) begin
        responses[i].parked = 1'b0;
        responses[i].due = local_cycle;
        note($sformatf(
             "host memory: parked response of ID %0d at 0x%016x let go", responses[i].id, address));
        return;
      end
    end
    fail($sformatf(
         "no parked completion response of ring %0d entry %0d at 0x%016x", ring, slot, address));
  endfunction

  // Fixed latency of the first delay range a burst touches, or -1
  function automatic int fixed_latency(input logic [63:0] address, input int unsigned beats);
    foreach (delay_low[i]) begin
      if (address <= delay_high[i] && address + 64'(beats * BEAT_BYTES - 1) >= delay_low[i]) begin
        return int'(delay_cycles[i]);
      end
    end
    return -1;
  endfunction

  function automatic void add_delay(input bit add, input int unsigned cycles,
                                    input logic [63:0] low, input logic [63:0] high);
    if (!add) begin
      delay_low.delete();
      delay_high.delete();
      delay_cycles.delete();
      note("host memory: delay ranges cleared");
      return;
    end
    delay_low.push_back(low);
    delay_high.push_back(high);
    delay_cycles.push_back(cycles);
    note($sformatf(
         "host memory: bursts at 0x%016x to 0x%016x answered after %0d cycles", low, high, cycles));
  endfunction

  // Script requests

  function automatic void post(input request_kind_e kind, input int unsigned value0,
                               input int unsigned value1 = 0, input int unsigned value2 = 0,
                               input int unsigned value3 = 0, input int unsigned value4 = 0,
                               input logic [63:0] low = '0, input logic [63:0] high = '0);
    request_t entry;
    entry.kind  = kind;
    entry.cycle = cycle_count;
    entry.value = '{value0, value1, value2, value3, value4};
    entry.low   = low;
    entry.high  = high;
    requests.push_back(entry);
  endfunction

  function automatic void request_profile(input int unsigned number);
    post(REQUEST_PROFILE, number);
  endfunction

  function automatic void request_hold(input int unsigned total, input int unsigned min_reads,
                                       input int unsigned min_writes, input bit with_reads,
                                       input bit with_writes);
    post(REQUEST_HOLD, total, min_reads, min_writes, int'(with_reads), int'(with_writes));
  endfunction

  function automatic void request_release(input int unsigned spread);
    post(REQUEST_RELEASE, spread);
  endfunction

  function automatic void request_watch_add(input int unsigned ring, input logic [63:0] low,
                                            input logic [63:0] high);
    post(REQUEST_WATCH_ADD, ring, 0, 0, 0, 0, low, high);
  endfunction

  function automatic void request_watch_arm(input int unsigned ring);
    post(REQUEST_WATCH_ARM, ring);
  endfunction

  function automatic void request_park(input int unsigned ring, input bit on);
    post(REQUEST_PARK, ring, int'(on));
  endfunction

  function automatic void request_unpark(input int unsigned ring, input int unsigned slot);
    post(REQUEST_UNPARK, ring, slot);
  endfunction

  function automatic void request_delay(input bit on, input int unsigned cycles,
                                        input logic [63:0] low, input logic [63:0] high);
    post(REQUEST_DELAY, int'(on), cycles, 0, 0, 0, low, high);
  endfunction

  // Called on the edge that completes the abort write. The script sees the
  // handshake signals as they were before that edge, and an address or beat
  // still waiting after it is the one that may go out as it is.
  function automatic void note_abort();
    post(REQUEST_ABORT, int'(m_axi_awvalid && !m_axi_awready), int'(m_axi_wvalid && !m_axi_wready),
         int'(m_axi_arvalid && !m_axi_arready));
  endfunction

  function automatic void apply_request(input request_t entry);
    case (entry.kind)
      REQUEST_PROFILE: apply_profile(entry.value[0]);
      REQUEST_HOLD:
      hold_responses(entry.value[0], entry.value[1], entry.value[2], entry.value[3][0],
                     entry.value[4][0]);
      REQUEST_RELEASE: release_held(entry.value[0]);
      REQUEST_WATCH_ADD: watch_add(entry.value[0], entry.low, entry.high);
      REQUEST_WATCH_ARM: watch_arm(entry.value[0]);
      REQUEST_PARK: park(entry.value[0], entry.value[1][0]);
      REQUEST_UNPARK: unpark(entry.value[0], entry.value[1]);
      REQUEST_DELAY: add_delay(entry.value[0][0], entry.value[1], entry.low, entry.high);
      REQUEST_ABORT: begin
        aw_presented_at_abort = entry.value[0][0];
        w_presented_at_abort  = entry.value[1][0];
        ar_presented_at_abort = entry.value[2][0];
      end
      default: ;
    endcase
  endfunction

  function automatic void clear_controls();
    w_presented_at_abort = 1'b0;
    aw_presented_at_abort = 1'b0;
    ar_presented_at_abort = 1'b0;
    holding = 1'b0;
    holding_reads = 1'b0;
    holding_writes = 1'b0;
    frozen = 1'b0;
    watch_low.delete();
    watch_high.delete();
    watch_ring.delete();
    foreach (watch_armed[ring]) begin
      watch_armed[ring] = 1'b0;
    end
    foreach (park_ring[ring]) begin
      park_ring[ring] = 1'b0;
    end
    delay_low.delete();
    delay_high.delete();
    delay_cycles.delete();
  endfunction

  // Channels
  //
  // Outstanding transactions are dropped at reset but memory contents stay,
  // as host memory keeps its data when its interconnect is reset.
  always @(posedge clk or negedge rst_n) begin
    while (requests.size() != 0 && requests[0].cycle < cycle_count) begin
      apply_request(requests.pop_front());
    end

    if (!rst_n) begin
      reads.delete();
      writes.delete();
      write_beats.delete();
      responses.delete();
      read_snapshot.delete();
      held_address.delete();
      held_data.delete();
      held_strobe.delete();
      read_last_serial = 0;
      released_serial = next_serial - 1;
      gather_idle = 0;
      clear_controls();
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
      gather_idle++;
      if (m_axi_awvalid && m_axi_awready) begin
        if (!aw_presented_at_abort) begin
          check_watched_burst(1'b1, m_axi_awid, m_axi_awaddr, int'(m_axi_awlen) + 1);
        end
        aw_presented_at_abort = 1'b0;
        check_completion_order(m_axi_awaddr);
        writes.push_back('{serial: next_serial, id: m_axi_awid, address: m_axi_awaddr,
                         beats: int'(m_axi_awlen) + 1, received: 0, resp: RESP_OKAY,
                         pinned: 1'b0});
        next_serial++;
        gather_idle = 0;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        write_beats.push_back('{data: m_axi_wdata, strobe: m_axi_wstrb,
                              presented: w_presented_at_abort});
        w_presented_at_abort = 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (!ar_presented_at_abort) begin
          check_watched_burst(1'b0, m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1);
        end
        ar_presented_at_abort = 1'b0;
        gather_idle = 0;
        reads.push_back('{serial: next_serial, id: m_axi_arid, address: m_axi_araddr,
                        beats: int'(m_axi_arlen) + 1, sent: 0,
                        due: local_cycle + 64'(read_due_latency()), pinned: 1'b0});
        if (fixed_latency(m_axi_araddr, int'(m_axi_arlen) + 1) >= 0) begin
          reads[reads.size()-1].due = local_cycle +
              64'(fixed_latency(m_axi_araddr, int'(m_axi_arlen) + 1));
        end
        next_serial++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        retire_read();
      end
      if (m_axi_bvalid && m_axi_bready) begin
        retire_response();
      end
      take_write_beats();
      check_freeze();
      if (profile == PROFILE_GATHER && !holding) begin
        gather();
      end

      // Read data, one beat of any ready burst
      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (!random.percent(r_gap_pct) && !frozen && !(holding && holding_reads)) begin
          show_read();
        end
      end

      // Write responses in any order
      if (!m_axi_bvalid || m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        if (!random.percent(b_gap_pct) && !frozen && !(holding && holding_writes)) begin
          show_response();
        end
      end

      m_axi_awready <= ready_now(0, aw_ready_pct) && !frozen;
      m_axi_wready  <= ready_now(1, w_ready_pct) && !frozen;
      m_axi_arready <= ready_now(2, ar_ready_pct) && !frozen;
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
