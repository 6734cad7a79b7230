// Rules of the RNS block's manager port, and its figures as PERF lines

// Only the handshakes, lengths and the descriptor's size word are read
// verilator lint_off UNUSEDSIGNAL
module tb_rns_port (
    input logic         clk,
    input logic         rst_n,
    input logic         in_reset,
    input logic         started,
    input logic         lanes_busy,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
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
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  import tb_pkg::*;

  localparam int unsigned MAX_READS = 16;
  localparam int unsigned MAX_WRITES = 16;
  localparam int unsigned MAX_DESCRIPTOR_READS = 4;
  localparam int unsigned MAX_COMPLETION_WRITES = 4;
  localparam int unsigned DESCRIPTOR_BYTES = 64;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned TILE_BYTES = 256;
  localparam int unsigned TABLE_BURST_ROWS = 8;
  localparam logic [7:0] DATA_BURST_LENGTH = 8'd7;
  localparam logic [7:0] DESCRIPTOR_BURST_LENGTH = 8'd1;
  localparam logic [3:0] OP_BCONV = 4'd1;
  localparam logic [3:0] OP_KSIP = 4'd2;
  localparam logic [3:0] OP_LINCOMB = 4'd3;
  localparam int unsigned MAX_TILES = 1024;
  localparam logic [11:0] RING_BASE = 12'h100;
  localparam logic [11:0] RING_STRIDE = 12'h040;
  localparam logic [11:0] RING_CONTROL = 12'h18;
  localparam logic [31:0] CONTROL_ABORT = 32'h2;

  // RREADY may be low for at most this many cycles per source limb of a unit
  localparam int unsigned HOLD_PER_LIMB = 4;

  typedef enum int {
    TRAFFIC_RING,
    TRAFFIC_TABLE,
    TRAFFIC_OTHER
  } traffic_e;

  typedef struct {
    traffic_e    kind;
    logic [63:0] address;
    int unsigned beats;
    int unsigned seen;
    int          job;
  } burst_t;

  // A fetched descriptor, as far as the port checks need it
  typedef struct {
    logic [3:0]      op;
    int              ring;
    int unsigned     tiles;
    int unsigned     terms;
    logic [63:0]     table_base;
    int unsigned     table_rows;
    int unsigned     table_rows_issued;
    logic [63:0]     source_base;
    logic [63:0]     source_size;
    logic [63:0]     output_base;
    logic [63:0]     output_size;
    longint unsigned tiles_read;
    longint unsigned tiles_landed;
    bit              stopped;
    logic [31:0]     tag;
    int unsigned     limbs;
    logic [63:0]     base[3];
    logic [63:0]     limb_stride[3];
    logic [63:0]     poly_stride[3];
    longint unsigned fetched;
    longint unsigned next_write;
    longint unsigned need_unit;
    bit              retired;
  } job_t;

  // Address classes from the rings as the register script set them up
  function automatic int submission_ring(input logic [63:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] != 0 && address >= ring_sq_base[ring] &&
          address < ring_sq_base[ring] + (64'(DESCRIPTOR_BYTES) << ring_size[ring])) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic bit in_submission_queue(input logic [63:0] address);
    return submission_ring(address) >= 0;
  endfunction

  function automatic bit in_completion_queue(input logic [63:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] != 0 && address >= ring_cq_base[ring] &&
          address < ring_cq_base[ring] + (64'(RECORD_BYTES) << ring_size[ring])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One ID on both channels
  ar_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> m_axi_arid == '0)
  else fail($sformatf("AR with ID %0d, the block uses ID 0", $sampled(m_axi_arid)));

  aw_id_zero :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> m_axi_awid == '0)
  else fail($sformatf("AW with ID %0d, the block uses ID 0", $sampled(m_axi_awid)));

  // Burst lengths: two-beat descriptors, one-beat completions, eight-beat
  // data, tables of up to eight beats
  ar_length :
  assert property (@(posedge clk) !in_reset && m_axi_arvalid |-> (in_submission_queue(
      m_axi_araddr
  ) ? m_axi_arlen == DESCRIPTOR_BURST_LENGTH : m_axi_arlen <= DATA_BURST_LENGTH))
  else
    fail($sformatf("AR at 0x%016x with ARLEN %0d", $sampled(m_axi_araddr), $sampled(m_axi_arlen)));

  aw_length :
  assert property (@(posedge clk) !in_reset && m_axi_awvalid |-> (in_completion_queue(
      m_axi_awaddr
  ) ? m_axi_awlen == '0 : m_axi_awlen == DATA_BURST_LENGTH))
  else
    fail($sformatf("AW at 0x%016x with AWLEN %0d", $sampled(m_axi_awaddr), $sampled(m_axi_awlen)));

  // Bursts in flight, AR to last R and AW to B
  logic [7:0] reads_open_q;
  logic [7:0] writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else if (in_reset) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 8'(m_axi_arvalid && m_axi_arready)
          - 8'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open_q <= writes_open_q + 8'(m_axi_awvalid && m_axi_awready)
          - 8'(m_axi_bvalid && m_axi_bready);
    end
  end

  reads_bound :
  assert property (@(posedge clk) !in_reset |-> reads_open_q <= 8'(MAX_READS))
  else fail($sformatf("%0d read bursts outstanding", $sampled(reads_open_q)));

  writes_bound :
  assert property (@(posedge clk) !in_reset |-> writes_open_q <= 8'(MAX_WRITES))
  else fail($sformatf("%0d write bursts outstanding", $sampled(writes_open_q)));

  r_in_flight :
  assert property (@(posedge clk) !in_reset && m_axi_rvalid |-> reads_open_q != '0)
  else fail("read data with no read burst outstanding");

  b_in_flight :
  assert property (@(posedge clk) !in_reset && m_axi_bvalid |-> writes_open_q != '0)
  else fail("write response with no write burst outstanding");

  // Bursts in request order, which is also the order of their responses
  burst_t reads[$];
  burst_t writes[$];
  int unsigned write_beats_ahead;
  int unsigned descriptor_reads;
  int unsigned completion_writes;
  bit zero_strobes;

  // Descriptors fetched since reset, and the one whose beats are arriving
  job_t jobs_seen[$];
  logic [255:0] descriptor_beat;
  bit descriptor_ok;

  // Aborts written per ring since reset, from the register port
  int unsigned ring_aborts[RINGS];
  bit abort_address_valid;
  logic [11:0] abort_address;
  bit abort_data_valid;
  logic [31:0] abort_data;

  // Jobs that the model lets stop, from stops.txt: each one's write beats
  // that may not come, in issue order, and the tiles whose error stops it
  string stop_cause[$];
  int stop_ring[$];
  int stop_first[$];
  int stop_count[$];
  int stop_next[$];
  bit stop_closed[$];
  bit stop_stopped[$];
  bit stop_done[$];
  logic [63:0] stop_beats[$];
  int stop_positions[logic [63:0]][$];
  int stop_by_error[logic [63:0]][$];

  // Hold budget of RREADY from the BCONV source tiles landed, and from the
  // whole of every stopped BCONV job, whose drained tiles are written back too
  longint unsigned hold_budget;
  longint unsigned hold_cycles;

  // Unit order: every R burst of a data tile answered since reset, by
  // address, with its cycle; the reads each job's units have needed so far;
  // the data AW waiting for its handshake and the job it was matched to
  longint unsigned answered[logic [63:0]][$];
  int unsigned unit_need[int][logic [63:0]];
  bit aw_checked;
  int aw_job;
  longint unsigned units_checked = 0;

  // Figures since reset
  longint unsigned cycle;
  longint unsigned busy_total;
  longint unsigned read_total;
  bit window_open;
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned busy_first;
  longint unsigned busy_last;
  longint unsigned read_first;
  longint unsigned read_last;
  int unsigned jobs;
  int unsigned bconv_units;

  initial begin
    string folder;
    clear();
    if (!$value$plusargs("vectors=%s", folder)) begin
      fail("no +vectors folder for stops.txt");
    end else begin
      load_stops({folder, "/stops.txt"});
    end
  end

  function automatic void load_stops(input string path);
    int file;
    int count;
    string kind;
    string cause;
    int ring;
    int beats;
    int errors;
    logic [63:0] address;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while (!$feof(
        file
    )) begin
      count = $fscanf(file, "%s", kind);
      if (count != 1) break;
      if (kind != "job") begin
        fail($sformatf("%s: '%s' where a job line was expected", path, kind));
        break;
      end
      count = $fscanf(file, "%s %d %d %d", cause, ring, beats, errors);
      if (count != 4 || !(cause inside {"abort", "maybe", "reset", "error"})) begin
        fail($sformatf("%s: unparsed job line", path));
        break;
      end
      stop_cause.push_back(cause);
      stop_ring.push_back(ring);
      stop_first.push_back(stop_beats.size());
      stop_count.push_back(beats);
      stop_next.push_back(0);
      stop_closed.push_back(1'b0);
      stop_stopped.push_back(1'b0);
      stop_done.push_back(1'b0);
      for (int k = 0; k < beats + errors; k++) begin
        count = $fscanf(file, "%s %h", kind, address);
        if (count != 2 || kind != (k < beats ? "beat" : "error")) begin
          fail($sformatf("%s: unparsed line in job %0d", path, stop_cause.size() - 1));
          $fclose(file);
          return;
        end
        if (k < beats) begin
          stop_positions[address].push_back(stop_beats.size());
          stop_beats.push_back(address);
        end else begin
          stop_by_error[address].push_back(stop_cause.size() - 1);
        end
      end
    end
    $fclose(file);
  endfunction

  function automatic void clear();
    reads.delete();
    writes.delete();
    jobs_seen.delete();
    write_beats_ahead = 0;
    descriptor_reads = 0;
    completion_writes = 0;
    zero_strobes = 1'b0;
    abort_address_valid = 1'b0;
    abort_data_valid = 1'b0;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_aborts[ring] = 0;
    end
    hold_budget = 0;
    hold_cycles = 0;
    answered.delete();
    unit_need.delete();
    aw_checked = 1'b0;
    aw_job = -1;
    cycle = 0;
    busy_total = 0;
    read_total = 0;
    window_open = 1'b0;
    jobs = 0;
    bconv_units = 0;
  endfunction

  // Reset forgets every job, so a job that had begun to write is over
  function automatic void reset_stops();
    foreach (stop_next[index]) begin
      if (stop_next[index] != 0) begin
        stop_done[index] = 1'b1;
      end
    end
  endfunction

  // A window runs from the first R beat that is not a descriptor to the last
  // B of a data write
  function automatic void show_window();
    longint unsigned span;
    if (!window_open || window_last < window_first) begin
      return;
    end
    span = window_last - window_first + 1;
    $display(
        "PERF rns_window jobs=%0d bconv_units=%0d first=%0d last=%0d span=%0d lanes_busy=%0d read_beats=%0d rready_low=%0d lanes=%0.1f reads=%0.1f",
        jobs, bconv_units, window_first, window_last, span, busy_last - busy_first,
        read_last - read_first, hold_cycles, 100.0 * real'(busy_last - busy_first) / real'(span),
        100.0 * real'(read_last - read_first) / real'(span));
  endfunction

  // Address arithmetic is modulo 2^64, so a range may wrap
  function automatic bit in_range(input logic [63:0] address, input logic [63:0] base,
                                  input logic [63:0] size);
    return address - base < size;
  endfunction

  function automatic int unsigned table_rows(input logic [3:0] op, input int unsigned terms,
                                             input int unsigned limbs);
    if (op == OP_BCONV) begin
      return (terms + limbs + 1) / 2 + limbs * ((terms + TABLE_BURST_ROWS - 1) / TABLE_BURST_ROWS);
    end
    return (limbs + 1) / 2;
  endfunction

  // The first beat holds the sizes, the table and group 0, the second groups 1 and 2
  function automatic void take_descriptor(input int ring, input logic [255:0] first,
                                          input logic [255:0] second);
    job_t job;
    logic [31:0] sizes;
    int unsigned limbs;
    int unsigned polys;
    logic [63:0] poly_stride;
    sizes = first[63:32];
    job.op = sizes[3:0];
    job.ring = ring;
    job.tiles = int'(sizes[15:5]);
    job.terms = int'(sizes[21:16]);
    limbs = int'(sizes[28:22]);
    job.table_base = first[127:64];
    job.table_rows = table_rows(job.op, job.terms, limbs);
    job.table_rows_issued = 0;
    job.source_base = first[191:128];
    poly_stride = 64'(first[255:224]);
    polys = (job.op == OP_BCONV) ? 1 : job.terms;
    job.source_size = 64'(polys - 1) * poly_stride +
        64'((job.op == OP_BCONV) ? job.terms - 1 : limbs - 1) * 64'(first[223:192]) +
        64'(TILE_BYTES * job.tiles);
    job.output_base = second[191:128];
    job.output_size = 64'((job.op == OP_KSIP) ? 1 : 0) * 64'(second[255:224]) +
        64'(limbs - 1) * 64'(second[223:192]) + 64'(TILE_BYTES * job.tiles);
    job.tiles_read = 0;
    job.tiles_landed = 0;
    job.stopped = 1'b0;
    job.tag = first[31:0];
    job.limbs = limbs;
    job.base = '{first[191:128], second[63:0], second[191:128]};
    job.limb_stride = '{64'(first[223:192]), 64'(second[95:64]), 64'(second[223:192])};
    job.poly_stride = '{64'(first[255:224]), 64'(second[127:96]), 64'(second[255:224])};
    job.fetched = cycle;
    job.next_write = 0;
    job.need_unit = 0;
    job.retired = 1'b0;
    jobs++;
    $display("PERF rns_job op=%0d tiles=%0d terms=%0d limbs=%0d fence=%0d", job.op, job.tiles,
             job.terms, limbs, sizes[4]);

    // Descriptors that the block refuses read no table and no data
    if (!(job.op inside {OP_BCONV, OP_KSIP, OP_LINCOMB}) ||
        !(job.tiles inside {[1 : MAX_TILES]}) || job.terms == 0 || limbs == 0 ||
        job.table_base[7:0] != '0) begin
      job.table_rows = 0;
    end
    if (job.op == OP_BCONV && job.table_rows != 0) begin
      bconv_units += job.tiles;
    end
    jobs_seen.push_back(job);
  endfunction

  // A stopped BCONV job may write back every unit it has, read or drained
  function automatic void stop_job(input int index);
    longint unsigned whole;
    if (jobs_seen[index].stopped || jobs_seen[index].op != OP_BCONV) begin
      jobs_seen[index].stopped = 1'b1;
      return;
    end
    whole = 64'(jobs_seen[index].terms) * 64'(jobs_seen[index].tiles);
    hold_budget += 64'(HOLD_PER_LIMB) * (whole - jobs_seen[index].tiles_landed);
    jobs_seen[index].tiles_read = whole;
    jobs_seen[index].tiles_landed = whole;
    jobs_seen[index].stopped = 1'b1;
  endfunction

  // A unit writes back only once its source tiles have landed
  function automatic void land_source_tile(input int index);
    if (jobs_seen[index].stopped || jobs_seen[index].tiles_landed >= jobs_seen[index].tiles_read) begin
      return;
    end
    jobs_seen[index].tiles_landed++;
    hold_budget += 64'(HOLD_PER_LIMB);
  endfunction

  // Tables are told from data by the ranges of the fetched descriptors whose
  // table has not been read in full
  function automatic int table_of(input logic [63:0] address);
    foreach (jobs_seen[index]) begin
      if (jobs_seen[index].table_rows_issued < jobs_seen[index].table_rows && in_range(
              address, jobs_seen[index].table_base, 64'(RECORD_BYTES * jobs_seen[index].table_rows)
          )) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int bconv_source_of(input logic [63:0] address);
    foreach (jobs_seen[index]) begin
      if (jobs_seen[index].op == OP_BCONV && jobs_seen[index].table_rows != 0 &&
          !jobs_seen[index].stopped &&
          jobs_seen[index].tiles_read < 64'(jobs_seen[index].terms) * 64'(jobs_seen[index].tiles) &&
          in_range(
              address, jobs_seen[index].source_base, jobs_seen[index].source_size
          )) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Units and their tiles, in the order of Jobs and host-memory order in the
  // interface specification
  function automatic logic [63:0] tile_address(input job_t job, input int unsigned group,
                                               input longint unsigned poly,
                                               input longint unsigned limb,
                                               input longint unsigned tile);
    return job.base[group] + 64'(poly) * job.poly_stride[group] +
        64'(limb) * job.limb_stride[group] + 64'(TILE_BYTES) * 64'(tile);
  endfunction

  function automatic longint unsigned writes_per_unit(input job_t job);
    case (job.op)
      OP_BCONV: return 64'(job.limbs);
      OP_KSIP: return 2;
      OP_LINCOMB: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned unit_count(input job_t job);
    return job.op == OP_BCONV ? 64'(job.tiles) : 64'(job.limbs) * 64'(job.tiles);
  endfunction

  function automatic logic [63:0] write_address(input job_t job, input longint unsigned unit,
                                                input longint unsigned index);
    longint unsigned limb;
    longint unsigned tile;
    if (job.op == OP_BCONV) begin
      return tile_address(job, 2, 0, index, unit);
    end
    limb = unit / 64'(job.tiles);
    tile = unit % 64'(job.tiles);
    return tile_address(job, 2, index, limb, tile);
  endfunction

  function automatic void unit_reads(input job_t job, input longint unsigned unit,
                                     output logic [63:0] addresses[$]);
    longint unsigned limb;
    longint unsigned tile;
    addresses.delete();
    if (job.op == OP_BCONV) begin
      for (int i = 0; i < int'(job.terms); i++) begin
        addresses.push_back(tile_address(job, 0, 0, i, unit));
      end
      return;
    end
    limb = unit / 64'(job.tiles);
    tile = unit % 64'(job.tiles);
    for (int j = 0; j < int'(job.terms); j++) begin
      addresses.push_back(tile_address(job, 0, j, limb, tile));
      if (job.op == OP_KSIP) begin
        addresses.push_back(tile_address(job, 1, 2 * j, limb, tile));
        addresses.push_back(tile_address(job, 1, 2 * j + 1, limb, tile));
      end
    end
  endfunction

  // A data AW belongs to the oldest job in flight whose next write it is
  function automatic int writing_job(input logic [63:0] address);
    foreach (jobs_seen[index]) begin
      if (!jobs_seen[index].retired && jobs_seen[index].next_write <
          unit_count(jobs_seen[index]) * writes_per_unit(jobs_seen[index]) &&
          write_address(jobs_seen[index],
                        jobs_seen[index].next_write / writes_per_unit(jobs_seen[index]),
                        jobs_seen[index].next_write % writes_per_unit(jobs_seen[index])) ==
          address) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned answered_since(input logic [63:0] address,
                                                 input longint unsigned first);
    int unsigned count;
    count = 0;
    if (answered.exists(address)) begin
      for (int k = answered[address].size() - 1; k >= 0 && answered[address][k] >= first; k--) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void add_need(input int job, input logic [63:0] address);
    int unsigned count;
    count = need_of(job, address);
    unit_need[job][address] = count + 1;
  endfunction

  function automatic int unsigned need_of(input int job, input logic [63:0] address);
    if (!unit_need.exists(job) || !unit_need[job].exists(address)) begin
      return 0;
    end
    return unit_need[job][address];
  endfunction

  // A unit's write is issued only after every read of the unit, and of the
  // units before it, has had its last R beat. A tile read twice by one job
  // needs two answers, and answers to other jobs' reads of a tile since the
  // job was fetched count too, so shared inputs make the check looser, never
  // stricter.
  function automatic void check_unit_write(input logic [63:0] address);
    logic [63:0] reads_of_unit[$];
    longint unsigned unit;
    aw_job = writing_job(address);
    if (aw_job < 0) begin
      fail($sformatf("data write at 0x%016x is the next write of no job in flight", address));
      return;
    end
    unit = jobs_seen[aw_job].next_write / writes_per_unit(jobs_seen[aw_job]);
    unit_reads(jobs_seen[aw_job], unit, reads_of_unit);
    if (jobs_seen[aw_job].need_unit <= unit) begin
      foreach (reads_of_unit[k]) begin
        add_need(aw_job, reads_of_unit[k]);
      end
      jobs_seen[aw_job].need_unit = unit + 1;
    end
    foreach (reads_of_unit[k]) begin
      if (answered_since(reads_of_unit[k], jobs_seen[aw_job].fetched) <
          need_of(aw_job, reads_of_unit[k])) begin
        fail($sformatf(
             "write at 0x%016x of job 0x%08x unit %0d issued before its read at 0x%016x was answered",
             address,
             jobs_seen[aw_job].tag,
             unit,
             reads_of_unit[k]
             ));
        break;
      end
    end
    units_checked++;
  endfunction

  // The completion's first word is the job tag, and a job ends after its writes
  function automatic void retire_job(input logic [63:0] address, input logic [31:0] tag);
    int ring;
    ring = -1;
    for (int r = 0; r < RINGS; r++) begin
      if (ring_size[r] != 0 && in_range(
              address, ring_cq_base[r], 64'(RECORD_BYTES) << ring_size[r]
          )) begin
        ring = r;
      end
    end
    foreach (jobs_seen[index]) begin
      if (!jobs_seen[index].retired && jobs_seen[index].ring == ring &&
          jobs_seen[index].tag == tag) begin
        jobs_seen[index].retired = 1'b1;
        unit_need.delete(index);
        return;
      end
    end
  endfunction

  function automatic void take_read_request(input logic [63:0] address, input logic [7:0] length);
    burst_t burst;
    int ring;
    int job;
    int unsigned row;
    ring  = submission_ring(address);
    burst = '{kind: TRAFFIC_OTHER, address: address, beats: int'(length) + 1, seen: 0, job: -1};
    if (ring >= 0) begin
      burst.kind = TRAFFIC_RING;
      burst.job  = ring;
      descriptor_reads++;
    end else begin
      job = table_of(address);
      if (job >= 0) begin
        burst.kind = TRAFFIC_TABLE;
        burst.job = job;
        row = int'((address - jobs_seen[job].table_base) / RECORD_BYTES);
        if (address[4:0] != '0 || burst.beats > TABLE_BURST_ROWS ||
            row + burst.beats > jobs_seen[job].table_rows) begin
          fail($sformatf(
               "table read at 0x%016x of %0d beats, the table has %0d rows from 0x%016x",
               address,
               burst.beats,
               jobs_seen[job].table_rows,
               jobs_seen[job].table_base
               ));
        end
        jobs_seen[job].table_rows_issued += burst.beats;
      end else begin
        if (length != DATA_BURST_LENGTH || address[7:0] != '0) begin
          fail($sformatf(
               "data read at 0x%016x with ARLEN %0d, tiles are eight beats at 256 bytes",
               address,
               length
               ));
        end
        job = bconv_source_of(address);
        if (job >= 0) begin
          burst.job = job;
          jobs_seen[job].tiles_read++;
        end
      end
    end
    reads.push_back(burst);
  endfunction

  // An error response stops the jobs that the model stops by it, and the
  // BCONV job whose source or output it hit
  function automatic void take_error(input logic [63:0] address);
    if (stop_by_error.exists(address)) begin
      int stopped[$];
      stopped = stop_by_error[address];
      foreach (stopped[k]) begin
        stop_stopped[stopped[k]] = 1'b1;
      end
    end
    foreach (jobs_seen[index]) begin
      if (in_range(
              address, jobs_seen[index].source_base, jobs_seen[index].source_size
          ) || in_range(
              address, jobs_seen[index].output_base, jobs_seen[index].output_size
          )) begin
        stop_job(index);
      end
    end
  endfunction

  function automatic void take_abort(input logic [11:0] address, input logic [31:0] data);
    int ring;
    if (address < RING_BASE || address >= RING_BASE + RING_STRIDE * RINGS ||
        (address - RING_BASE) % RING_STRIDE != RING_CONTROL || (data & CONTROL_ABORT) == 0) begin
      return;
    end
    ring = int'((address - RING_BASE) / RING_STRIDE);
    ring_aborts[ring]++;
    foreach (jobs_seen[index]) begin
      if (jobs_seen[index].ring == ring) begin
        stop_job(index);
      end
    end
  endfunction

  function automatic bit has_stopped(input int index);
    case (stop_cause[index])
      "abort", "maybe": return ring_aborts[stop_ring[index]] != 0;
      "error": return stop_stopped[index];
      default: return 1'b0;
    endcase
  endfunction

  // Beats that may not come form a prefix of their job's writes: a beat
  // without strobes comes only from a job that has stopped, and after it no
  // beat of that job carries strobes
  function automatic void check_stop_beat(input logic [63:0] address, input bit strobed);
    int positions[$];
    int position;
    int index;
    int offset;
    if (!stop_positions.exists(address)) begin
      if (!strobed) begin
        fail($sformatf(
             "write beat without strobes at 0x%016x, which no job that can stop writes", address));
      end
      return;
    end
    positions = stop_positions[address];
    foreach (positions[k]) begin
      position = positions[k];
      index = 0;
      while (index + 1 < stop_first.size() && stop_first[index+1] <= position) begin
        index++;
      end
      offset = position - stop_first[index];
      if (stop_done[index] || offset < stop_next[index]) begin
        continue;
      end
      if (offset > stop_next[index]) begin
        if (strobed && !stop_closed[index]) begin
          fail($sformatf(
               "write beat at 0x%016x skips %0d earlier beats of a job that may stop",
               address,
               offset - stop_next[index]
               ));
        end
        continue;
      end
      if (!strobed && !has_stopped(index)) begin
        fail($sformatf(
             "write beat without strobes at 0x%016x before its job (%s, ring %0d) stopped",
             address,
             stop_cause[index],
             stop_ring[index]
             ));
      end
      if (strobed && stop_closed[index]) begin
        fail($sformatf("write beat with strobes at 0x%016x after its job wrote one without", address
             ));
      end
      stop_closed[index] = stop_closed[index] || !strobed;
      stop_next[index]++;
      return;
    end
    if (!strobed) begin
      fail($sformatf("write beat without strobes at 0x%016x out of its job's write order", address
           ));
    end
  endfunction

  // A write beat of a stopped job may carry no strobes, and then neither may
  // the rest of its burst
  function automatic void take_write_beat(input logic [255:0] data, input logic [31:0] strobe,
                                         input bit last);
    burst_t burst;
    if (writes.size() <= write_beats_ahead) begin
      fail("write beat before its AW");
      return;
    end
    burst = writes[write_beats_ahead];
    if (strobe == '0) begin
      if (burst.kind == TRAFFIC_RING) begin
        fail("completion record written without strobes");
      end
      zero_strobes = 1'b1;
    end else if (zero_strobes) begin
      fail("write beat with strobes after one without in the same burst");
    end
    if (burst.kind != TRAFFIC_RING) begin
      check_stop_beat(burst.address + 64'(BEAT_BYTES * burst.seen), strobe != '0);
    end else begin
      retire_job(burst.address, data[31:0]);
    end
    burst.seen++;
    writes[write_beats_ahead] = burst;
    if (last) begin
      zero_strobes = 1'b0;
      write_beats_ahead++;
    end
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      if (cycle != 0) begin
        show_window();
        reset_stops();
      end
      clear();
    end else begin
      cycle++;
      if (lanes_busy === 1'b1) begin
        busy_total++;
      end

      // Data AWs, checked in their first valid cycle against the reads
      // answered in earlier cycles
      if (m_axi_awvalid && !aw_checked && !in_completion_queue(m_axi_awaddr)) begin
        check_unit_write(m_axi_awaddr);
        aw_checked = 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready && aw_checked) begin
        if (aw_job >= 0) begin
          jobs_seen[aw_job].next_write++;
        end
        aw_checked = 1'b0;
      end

      // Aborts as the register port takes them
      if (s_axil_awvalid && s_axil_awready) begin
        abort_address_valid = 1'b1;
        abort_address = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        abort_data_valid = 1'b1;
        abort_data = s_axil_wdata;
      end
      if (abort_address_valid && abort_data_valid) begin
        take_abort(abort_address, abort_data);
        abort_address_valid = 1'b0;
        abort_data_valid = 1'b0;
      end

      if (m_axi_arvalid && m_axi_arready) begin
        take_read_request(m_axi_araddr, m_axi_arlen);
      end

      if (m_axi_awvalid && m_axi_awready) begin
        writes.push_back('{kind: in_completion_queue(m_axi_awaddr) ? TRAFFIC_RING : TRAFFIC_OTHER,
                         address: m_axi_awaddr, beats: int'(m_axi_awlen) + 1, seen: 0, job: -1
                         });
        if (writes[$].kind == TRAFFIC_RING) begin
          completion_writes++;
        end
      end

      if (descriptor_reads > MAX_DESCRIPTOR_READS) begin
        fail($sformatf("%0d descriptor reads outstanding", descriptor_reads));
      end
      if (completion_writes > MAX_COMPLETION_WRITES) begin
        fail($sformatf("%0d completion writes outstanding", completion_writes));
      end

      if (m_axi_wvalid && m_axi_wready) begin
        take_write_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
      end

      if (m_axi_rvalid && m_axi_rready) begin
        read_total++;
        if (reads.size() != 0) begin
          if (m_axi_rresp != RESP_OKAY) begin
            take_error(reads[0].address);
          end
          if (reads[0].kind == TRAFFIC_RING) begin
            if (reads[0].seen == 0) begin
              descriptor_beat = m_axi_rdata;
              descriptor_ok   = m_axi_rresp == RESP_OKAY;
            end else if (descriptor_ok && m_axi_rresp == RESP_OKAY) begin
              take_descriptor(reads[0].job, descriptor_beat, m_axi_rdata);
            end
          end else begin
            if (!window_open) begin
              window_open  = 1'b1;
              window_first = cycle;
              window_last  = 0;
              busy_first   = busy_total - 64'(lanes_busy === 1'b1);
              read_first   = read_total - 1;
            end
          end
          reads[0].seen++;
          if (reads[0].seen == reads[0].beats) begin
            if (reads[0].kind == TRAFFIC_RING) begin
              descriptor_reads--;
            end else if (reads[0].kind == TRAFFIC_OTHER) begin
              answered[reads[0].address].push_back(cycle);
              if (reads[0].job >= 0) begin
                land_source_tile(reads[0].job);
              end
            end
            void'(reads.pop_front());
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (writes.size() != 0) begin
          if (m_axi_bresp != RESP_OKAY) begin
            take_error(writes[0].address);
          end
          if (writes[0].kind == TRAFFIC_RING) begin
            completion_writes--;
          end else if (window_open) begin
            window_last = cycle;
            busy_last   = busy_total;
            read_last   = read_total;
          end
          void'(writes.pop_front());
          if (write_beats_ahead != 0) begin
            write_beats_ahead--;
          end else begin
            fail("write response before the last beat of its burst");
          end
        end
      end

      // RREADY low only for BCONV write-back, 4S cycles for each unit whose
      // tiles have landed
      if (started && m_axi_rready !== 1'b1) begin
        hold_cycles++;
        if (hold_cycles > hold_budget) begin
          fail($sformatf(
               "RREADY low for %0d cycles since reset, the BCONV source tiles landed allow %0d",
               hold_cycles,
               hold_budget
               ));
        end
      end
    end
  end

  final begin
    show_window();
    $display("tb: %0d data writes checked against the reads of their units", units_checked);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind tb_top tb_rns_port u_rns_port (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_reset      (in_reset),
    .started       (started_q),
    .lanes_busy    (u_dut.mac_lanes_busy),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready)
);
