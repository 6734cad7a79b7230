// Unit testbench of one key bank: accesses racing the sweeps, tag rules and response flow control
module tb_keybank;

  import apy_pkg::*;

  localparam int unsigned BANK = 5;
  localparam int unsigned LINES = KEY_LINES_PER_BANK;
  localparam int unsigned ROW_W = $clog2(LINES);
  localparam int unsigned INITIATORS = 3;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned SEARCH_LIMIT = 2 * LINES + 16;
  localparam int unsigned RELEASE_LIMIT = 2 * LINES + 4;
  localparam int unsigned RESET_SWEEP_CYCLES = 256;
  localparam int unsigned RESET_LIMIT = RESET_SWEEP_CYCLES + 4;
  localparam int unsigned RANDOM_REQUESTS = 12000;
  localparam int unsigned QUIET_TIMEOUT = 4000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned RACE_ROWS[6] = '{0, 1, 2, 100, 254, 255};

  // Reference state of one line. A line may have more than one possible state
  // while a release sweep runs, because the step on the line is not visible.
  typedef struct packed {
    logic [15:0]       sweep;
    logic [CTX_W-1:0]  tag;
    logic [LINE_W-1:0] data;
  } line_state_t;

  typedef struct {
    int unsigned       initiator;
    logic              write;
    logic [CTX_W-1:0]  ctx;
    logic [ROW_W-1:0]  row;
    logic [LINE_W-1:0] data;
    longint unsigned   sent;
    int unsigned       first_sweep;
    int unsigned       last_sweep;
    logic              done;
    logic              fault;
    logic [LINE_W-1:0] got;
    longint unsigned   latency;
  } request_t;

  // An entry of the access order: a request, or the end of a release sweep
  typedef struct {
    logic        sweep_end;
    int unsigned id;
    int unsigned sweep;
  } order_t;

  typedef enum int unsigned {
    DRAIN_ALWAYS,
    DRAIN_RANDOM,
    DRAIN_STALL,
    DRAIN_BURSTY
  } drain_e;

  typedef enum int unsigned {
    OUTCOME_OLD,
    OUTCOME_ZERO
  } outcome_e;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned rng_state;
  int unsigned errors;
  logic verbose;

  // Bank ports
  flit_t req_flit;
  logic req_valid;
  logic req_credit;
  flit_t rsp_flit;
  logic rsp_valid;
  logic rsp_credit;
  logic release_start;
  logic [CTX_W-1:0] release_ctx;
  logic release_busy;
  logic reset_busy;

  // Request side
  flit_t tx_queue[$];
  int unsigned tx_ids[$];
  int unsigned req_credits;
  logic tx_open_write;

  // Response side: the network input FIFO in front of the response plane
  flit_t net_fifo[$];
  drain_e drain_mode;
  int unsigned stall_left;
  flit_t first_half[INITIATORS];
  logic first_half_valid[INITIATORS];

  // Reference
  line_state_t candidates[LINES][$];
  request_t requests[int unsigned];
  order_t order[$];
  int unsigned outstanding[INITIATORS][$];
  int unsigned next_id;
  longint unsigned data_serial;

  // Sweeps
  int unsigned sweep_count;
  logic sweep_running;
  logic [CTX_W-1:0] sweep_ctx;
  logic [CTX_W-1:0] swept_ctx[int unsigned];
  longint unsigned sweep_started;
  longint unsigned sweep_longest;
  logic reset_running;
  longint unsigned reset_started;
  logic release_busy_seen;
  logic expect_second_flit;
  logic release_pending;
  logic [CTX_W-1:0] release_pending_ctx;
  event ticked;

  // Statistics
  longint unsigned quiet_latency;
  int unsigned quiet_reads;
  int unsigned outcome_count[string];
  int unsigned checked;
  int unsigned dropped;

  apy_keymem_bank #(
      .BANK(BANK)
  ) u_bank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .noc_bank_req_flit     (req_flit),
      .noc_bank_req_valid    (req_valid),
      .bank_noc_req_credit   (req_credit),
      .bank_noc_rsp_flit     (rsp_flit),
      .bank_noc_rsp_valid    (rsp_valid),
      .noc_bank_rsp_credit   (rsp_credit),
      .key_bank_release_start(release_start),
      .key_bank_release_ctx  (release_ctx),
      .bank_key_release_busy (release_busy),
      .bank_key_reset_busy   (reset_busy)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers, xorshift64* so both simulators draw the same sequence
  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic longint unsigned rand_below(longint unsigned limit);
    return (rand64() >> 1) % limit;
  endfunction

  function automatic node_t initiator_node(int unsigned initiator);
    return (initiator == INITIATORS - 1) ? dma_node() : core_node(4'(initiator));
  endfunction

  function automatic logic [15:0] line_addr(logic [ROW_W-1:0] row);
    return 16'({row, 4'(BANK)});
  endfunction

  // Line contents that no other write repeats, never zero
  function automatic logic [LINE_W-1:0] fresh_line(logic [CTX_W-1:0] ctx, logic [ROW_W-1:0] row);
    logic [LINE_W-1:0] data;
    data_serial++;
    for (int unsigned word = 0; word < LINE_W / 64; word++) data[64*word+:64] = rand64();
    data[63:0] = {8'hA5, ctx, 8'(row), 8'h00, 32'(data_serial)};
    return data;
  endfunction

  function automatic string describe(request_t entry);
    return $sformatf(
        "%s by initiator %0d ctx %0d row %0d sent at %0d",
        entry.write ? "write" : "read",
        entry.initiator,
        entry.ctx,
        entry.row,
        entry.sent
    );
  endfunction

  // Errors are counted so that one run shows them all, up to a limit
  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_keybank FAIL after %0d errors", errors);
  endtask

  // Reference state
  function automatic line_state_t sweep_step(line_state_t state, int unsigned sweep,
                                             logic [CTX_W-1:0] ctx);
    line_state_t next = state;
    next.sweep = 16'(sweep);
    if (state.tag == ctx) begin
      next.tag  = '0;
      next.data = '0;
    end
    return next;
  endfunction

  task automatic add_candidate(ref line_state_t list[$], input line_state_t state);
    foreach (list[index]) if (list[index] == state) return;
    list.push_back(state);
  endtask

  task automatic reference_reset();
    for (int unsigned row = 0; row < LINES; row++) begin
      candidates[row].delete();
      candidates[row].push_back('{sweep: 16'(sweep_count), tag: '0, data: '0});
    end
  endtask

  // Apply one answered request in access order and check it against every
  // state its line may have been in
  task automatic reference_access(int unsigned id);
    request_t entry = requests[id];
    line_state_t possible[$];
    line_state_t remaining[$];
    logic expect_fault;
    logic [LINE_W-1:0] expect_data;
    string options;

    // Sweeps that may have stepped on the line before this access, in order,
    // because a sweep starts only after the one before it has ended
    foreach (candidates[entry.row][index]) begin
      line_state_t state = candidates[entry.row][index];
      add_candidate(possible, state);
      for (int unsigned sweep = entry.first_sweep; sweep <= entry.last_sweep; sweep++) begin
        if ((sweep != 0) && (32'(state.sweep) < sweep)) begin
          state = sweep_step(state, sweep, swept_ctx[sweep]);
          add_candidate(possible, state);
        end
      end
    end

    options = "";
    foreach (possible[index]) begin
      line_state_t state = possible[index];
      if (entry.write) begin
        expect_fault = (state.tag != '0) && (state.tag != entry.ctx);
        if (entry.fault == expect_fault) begin
          if (!expect_fault) begin
            state.tag  = entry.ctx;
            state.data = entry.data;
          end
          add_candidate(remaining, state);
        end
        options = {options, $sformatf(" [tag %0d: fault %0d]", possible[index].tag, expect_fault)};
      end else begin
        expect_fault = (state.tag != entry.ctx) || (state.tag == '0);
        expect_data  = expect_fault ? '0 : state.data;
        if ((entry.fault == expect_fault) && (entry.got == expect_data)) begin
          add_candidate(remaining, state);
        end
        options = {
          options,
          $sformatf(" [tag %0d: fault %0d data %0h]", state.tag, expect_fault, expect_data[63:0])
        };
      end
    end

    if (remaining.size() == 0) begin
      fail($sformatf(
           "%s: got fault %0d data %0h, allowed%s",
           describe(
               entry
           ),
           entry.fault,
           entry.got[63:0],
           options
           ));
      // Resynchronise on the old states so that one fault gives one error
      remaining = candidates[entry.row];
    end
    candidates[entry.row] = remaining;
    checked++;
    if (verbose) begin
      $display("%0d: %s -> fault %0d data %0h, %0d states, first tag %0d", cycle, describe(entry),
               entry.fault, entry.got[63:0], remaining.size(), remaining[0].tag);
    end
  endtask

  task automatic reference_sweep_end(int unsigned sweep, logic [CTX_W-1:0] ctx);
    if (verbose) $display("%0d: sweep %0d of context %0d ends", cycle, sweep, ctx);
    for (int unsigned row = 0; row < LINES; row++) begin
      line_state_t next[$];
      foreach (candidates[row][index]) begin
        line_state_t state = candidates[row][index];
        add_candidate(next, (32'(state.sweep) < sweep) ? sweep_step(state, sweep, ctx) : state);
      end
      candidates[row] = next;
    end
  endtask

  task automatic reference_advance();
    while (order.size() != 0) begin
      if (order[0].sweep_end) begin
        reference_sweep_end(order[0].sweep, swept_ctx[order[0].sweep]);
      end else if (requests[order[0].id].done) begin
        reference_access(order[0].id);
      end else begin
        break;
      end
      void'(order.pop_front());
    end
  endtask

  // Responses as they leave the network FIFO
  task automatic take_response(flit_t flit);
    int unsigned initiator = INITIATORS;
    int unsigned id;
    for (int unsigned index = 0; index < INITIATORS; index++) begin
      if (flit.hdr.dst == initiator_node(index)) initiator = index;
    end
    if (initiator == INITIATORS) begin
      fail($sformatf("response to unknown node %0h", flit.hdr.dst));
      return;
    end
    if (outstanding[initiator].size() == 0) begin
      fail($sformatf("response to initiator %0d with nothing outstanding", initiator));
      return;
    end
    id = outstanding[initiator][0];
    if (flit.hdr.addr != line_addr(requests[id].row)) begin
      fail($sformatf("response address %0h for %s", flit.hdr.addr, describe(requests[id])));
    end

    if (requests[id].write) begin
      if ((flit.hdr.ftype != FLIT_KEY_WR_ACK) || !flit.hdr.last) begin
        fail($sformatf(
             "flit type %0d last %0d answers %s",
             flit.hdr.ftype,
             flit.hdr.last,
             describe(
                 requests[id]
             )
             ));
      end
      requests[id].fault = flit.hdr.fault;
      requests[id].done = 1'b1;
      requests[id].latency = cycle - requests[id].sent;
      void'(outstanding[initiator].pop_front());
    end else if (!first_half_valid[initiator]) begin
      if ((flit.hdr.ftype != FLIT_KEY_RD_DATA) || flit.hdr.last) begin
        fail($sformatf(
             "first read flit type %0d last %0d for %s",
             flit.hdr.ftype,
             flit.hdr.last,
             describe(
                 requests[id]
             )
             ));
      end
      first_half[initiator] = flit;
      first_half_valid[initiator] = 1'b1;
    end else begin
      if ((flit.hdr.ftype != FLIT_KEY_RD_DATA) || !flit.hdr.last ||
          (flit.hdr.fault != first_half[initiator].hdr.fault)) begin
        fail($sformatf(
             "second read flit type %0d last %0d fault %0d for %s",
             flit.hdr.ftype,
             flit.hdr.last,
             flit.hdr.fault,
             describe(
                 requests[id]
             )
             ));
      end
      first_half_valid[initiator] = 1'b0;
      requests[id].fault = first_half[initiator].hdr.fault;
      requests[id].got = {flit.data, first_half[initiator].data};
      requests[id].done = 1'b1;
      requests[id].latency = cycle - requests[id].sent;
      void'(outstanding[initiator].pop_front());
    end
  endtask

  function automatic logic drain_now();
    case (drain_mode)
      DRAIN_ALWAYS: return 1'b1;
      DRAIN_RANDOM: return rand_below(2) == 0;
      DRAIN_STALL:  return 1'b0;
      default: begin
        if (stall_left != 0) begin
          stall_left--;
          return 1'b0;
        end
        if (rand_below(16) == 0) stall_left = 1 + 32'(rand_below(40));
        return 1'b1;
      end
    endcase
  endfunction

  function automatic void meets_sweep(int unsigned id);
    if (requests[id].first_sweep == 0) requests[id].first_sweep = sweep_count;
    requests[id].last_sweep = sweep_count;
  endfunction

  // Every clock: take the bank's outputs of the last edge, then drive the
  // next. The stimulus thread waits for ticked, so what it queues goes out on
  // the following clock.
  always @(negedge clk) begin : drive
    logic [319:0] noise;
    logic start;
    logic [CTX_W-1:0] ctx;
    logic two_flit;
    int unsigned id;
    start = release_pending && rst_n;
    ctx = release_pending_ctx;
    release_pending = 1'b0;

    if (rst_n) begin
      if (req_credit) begin
        req_credits++;
        if (req_credits > BANK_RX_DEPTH) fail("request credit beyond the receive FIFO depth");
      end
      if (rsp_valid) begin
        if (net_fifo.size() >= NOC_IN_DEPTH) fail("response flit sent without a credit");
        net_fifo.push_back(rsp_flit);
      end
      if (rsp_valid && rsp_flit.hdr.fault && (rsp_flit.data != '0)) begin
        fail("response flit with fault and data");
      end

      // Read data flits leave back to back, whatever the credits
      if (expect_second_flit && !(rsp_valid && rsp_flit.hdr.last)) begin
        fail("read data flits not back to back");
      end
      expect_second_flit = rsp_valid && is_two_flit(rsp_flit.hdr.ftype) && !rsp_flit.hdr.last;
    end

    // Response plane
    rsp_credit = 1'b0;
    if (rst_n && (net_fifo.size() != 0) && drain_now()) begin
      rsp_credit = 1'b1;
      take_response(net_fifo.pop_front());
      reference_advance();
    end

    // Sweep status
    if (rst_n) begin
      if (reset_running && !reset_busy) begin
        reset_running = 1'b0;
        if (cycle - reset_started < RESET_SWEEP_CYCLES || cycle - reset_started > RESET_LIMIT) begin
          fail($sformatf("reset sweep took %0d cycles", cycle - reset_started));
        end
      end
      if (sweep_running && release_busy) release_busy_seen = 1'b1;
      if (sweep_running && release_busy_seen && !release_busy) begin
        sweep_running = 1'b0;
        if (cycle - sweep_started > sweep_longest) sweep_longest = cycle - sweep_started;
        if (cycle - sweep_started > RELEASE_LIMIT) begin
          fail($sformatf("release sweep took %0d cycles", cycle - sweep_started));
        end
        order.push_back('{sweep_end: 1'b1, id: 0, sweep: sweep_count});
        reference_advance();
      end
      if (sweep_running && !release_busy_seen && (cycle - sweep_started > 4)) begin
        fail("release sweep busy did not rise");
        release_busy_seen = 1'b1;
      end
      if (!sweep_running && release_busy) fail("release sweep busy without a release");
    end

    // Release command
    release_start = start;
    // The context stays on the port for the whole sweep, as the release
    // register holds it, because the bank compares against it while it walks
    if (start) release_ctx = ctx;
    if (start) begin
      sweep_count++;
      sweep_running = 1'b1;
      sweep_ctx = ctx;
      swept_ctx[sweep_count] = ctx;
      if (verbose) $display("%0d: sweep %0d of context %0d starts", cycle, sweep_count, ctx);
      sweep_started = cycle;
      release_busy_seen = 1'b0;
      for (int unsigned index = 0; index < INITIATORS; index++) begin
        for (int unsigned position = 0; position < outstanding[index].size(); position++) begin
          meets_sweep(outstanding[index][position]);
        end
      end
      for (int unsigned position = 0; position < tx_ids.size(); position++) begin
        meets_sweep(tx_ids[position]);
      end
    end

    // Request plane, both flits of a write back to back on two credits
    req_valid = 1'b0;
    if (!rst_n) begin
      rsp_credit = 1'b0;
      release_start = 1'b0;
    end
    noise = {rand64(), rand64(), rand64(), rand64(), rand64()};
    req_flit = noise[$bits(flit_t)-1:0];
    if (rst_n && (tx_queue.size() != 0)) begin
      two_flit = is_two_flit(tx_queue[0].hdr.ftype) && !tx_queue[0].hdr.last;
      if (tx_open_write || (req_credits >= (two_flit ? 2 : 1))) begin
        req_valid = 1'b1;
        req_flit  = tx_queue.pop_front();
        req_credits--;
        tx_open_write = two_flit;
        if (req_flit.hdr.last) begin
          id = tx_ids.pop_front();
          requests[id].sent = cycle;
          if (sweep_running) meets_sweep(id);
        end
      end
    end
    ->ticked;
  end

  task automatic tick(logic start = 1'b0, logic [CTX_W-1:0] ctx = '0);
    release_pending = start;
    release_pending_ctx = ctx;
    @(ticked);
  endtask


  // Queue a request; it leaves as soon as credits allow
  task automatic request(int unsigned initiator, logic write, logic [CTX_W-1:0] ctx,
                         logic [ROW_W-1:0] row, output int unsigned id);
    flit_t flit;
    request_t entry;
    id = next_id++;
    entry = '{
        initiator: initiator,
        write: write,
        ctx: ctx,
        row: row,
        data: write ? fresh_line(ctx, row) : '0,
        sent: 0,
        first_sweep: sweep_running ? sweep_count : 0,
        last_sweep: sweep_running ? sweep_count : 0,
        done: 1'b0,
        fault: 1'b0,
        got: '0,
        latency: 0
    };
    requests[id] = entry;
    order.push_back('{sweep_end: 1'b0, id: id, sweep: 0});
    outstanding[initiator].push_back(id);

    flit.hdr = '{
        src: initiator_node(initiator),
        dst: bank_node(4'(BANK)),
        ftype: write ? FLIT_KEY_WR : FLIT_KEY_RD,
        ctx: ctx,
        job_id: 1'(rand64()),
        tag: 4'(rand64()),
        addr: line_addr(row),
        fault: 1'b0,
        last: !write
    };
    flit.data = write ? entry.data[255:0] : {rand64(), rand64(), rand64(), rand64()};
    tx_queue.push_back(flit);
    if (write) begin
      flit.hdr.last = 1'b1;
      flit.data = entry.data[511:256];
      tx_queue.push_back(flit);
    end
    tx_ids.push_back(id);
  endtask

  function automatic logic bank_quiet();
    logic quiet = (tx_queue.size() == 0) && (net_fifo.size() == 0) && (order.size() == 0);
    for (int unsigned index = 0; index < INITIATORS; index++) begin
      quiet = quiet && (outstanding[index].size() == 0);
    end
    return quiet;
  endfunction

  task automatic wait_quiet();
    longint unsigned start = cycle;
    drain_mode = DRAIN_ALWAYS;
    while (!bank_quiet() || sweep_running || reset_running) begin
      tick();
      if (cycle - start > QUIET_TIMEOUT) begin
        fail("bank did not go quiet");
        $fatal(1, "tb_keybank FAIL: hang");
      end
    end
    tick();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic do_reset(int unsigned cycles);
    @(ticked);
    rst_n = 1'b0;
    req_valid = 1'b0;
    rsp_credit = 1'b0;
    release_start = 1'b0;
    release_pending = 1'b0;
    for (int unsigned index = 0; index < INITIATORS; index++) dropped += outstanding[index].size();
    tx_queue.delete();
    tx_ids.delete();
    net_fifo.delete();
    order.delete();
    for (int unsigned index = 0; index < INITIATORS; index++) begin
      outstanding[index].delete();
      first_half_valid[index] = 1'b0;
    end
    tx_open_write = 1'b0;
    expect_second_flit = 1'b0;
    sweep_running = 1'b0;
    repeat (cycles) @(ticked);
    rst_n = 1'b1;
    req_credits = BANK_RX_DEPTH;
    reference_reset();
    reset_running = 1'b1;
    reset_started = cycle;
  endtask

  // Own rows for a context with fresh data, then wait until the bank is quiet
  task automatic own_rows(logic [CTX_W-1:0] ctx, int unsigned first, int unsigned last);
    int unsigned id;
    for (int unsigned row = first; row <= last; row++) begin
      request(int'(rand_below(INITIATORS)), 1'b1, ctx, ROW_W'(row), id);
    end
    wait_quiet();
    for (int unsigned row = first; row <= last; row++) begin
      if (candidates[row].size() != 1 || candidates[row][0].tag != ctx) begin
        fail($sformatf("row %0d not owned by context %0d after its write", row, ctx));
      end
    end
  endtask

  function automatic outcome_e read_outcome(int unsigned id);
    return requests[id].fault ? OUTCOME_ZERO : OUTCOME_OLD;
  endfunction

  task automatic count(string name);
    if (outcome_count.exists(name)) outcome_count[name]++;
    else outcome_count[name] = 1;
  endtask

  // Rows owned by the released context in each layout
  task automatic layout_bounds(int unsigned layout, int unsigned row, output int unsigned first,
                               output int unsigned last);
    case (layout)
      0: begin
        first = row;
        last  = row;
      end
      1: begin
        first = (row == 0) ? 0 : row - 1;
        last  = (row == LINES - 1) ? row : row + 1;
      end
      default: begin
        first = 0;
        last  = LINES - 1;
      end
    endcase
  endtask

  // Release context 1 and read row by context 1 at offset cycles after the
  // release command, with a read by context 2 of the same row next to it
  task automatic read_trial(int unsigned layout, int unsigned row, int unsigned offset,
                            output outcome_e outcome);
    int unsigned first;
    int unsigned last;
    int unsigned owner_read;
    int unsigned foreign_read;
    layout_bounds(layout, row, first, last);
    own_rows(8'd1, first, last);
    if (last + 1 < LINES) own_rows(8'd2, last + 1, last + 1);

    for (int unsigned step = 0; step <= offset; step++) begin
      if (step == offset) begin
        request(0, 1'b0, 8'd1, ROW_W'(row), owner_read);
        request(1, 1'b0, 8'd2, ROW_W'(row), foreign_read);
      end
      tick(step == 0, 8'd1);
    end
    wait_quiet();

    outcome = read_outcome(owner_read);
    if (!requests[foreign_read].fault) fail("foreign read during the sweep without a fault");
    for (int unsigned line = first; line <= last; line++) begin
      if (candidates[line].size() != 1 || candidates[line][0].tag != '0) begin
        fail($sformatf("row %0d not free after its sweep", line));
      end
    end
  endtask

  // First offset at which the owner's read meets the cleared line, by
  // bisection, because the outcome changes once as the offset grows
  task automatic find_step(int unsigned layout, int unsigned row, output int unsigned step_at);
    int unsigned low = 0;
    int unsigned high = SEARCH_LIMIT;
    outcome_e outcome;
    read_trial(layout, row, low, outcome);
    if (outcome == OUTCOME_ZERO) begin
      step_at = 0;
      return;
    end
    read_trial(layout, row, high, outcome);
    if (outcome != OUTCOME_ZERO) fail($sformatf("row %0d still old %0d cycles on", row, high));
    while (high - low > 1) begin
      int unsigned middle = (low + high) / 2;
      read_trial(layout, row, middle, outcome);
      if (outcome == OUTCOME_ZERO) high = middle;
      else low = middle;
    end
    step_at = high;
  endtask

  // Every offset around the sweep step, counting what each gives
  task automatic read_race(int unsigned layout, int unsigned row);
    int unsigned step_at;
    outcome_e outcome;
    outcome_e previous = OUTCOME_OLD;
    int unsigned olds = 0;
    int unsigned zeros = 0;
    do_reset(3);
    wait_quiet();
    find_step(layout, row, step_at);
    for (
        int unsigned offset = (step_at > WINDOW) ? step_at - WINDOW : 0;
        offset <= step_at + WINDOW;
        offset++
    ) begin
      read_trial(layout, row, offset, outcome);
      if (outcome == OUTCOME_ZERO) zeros++;
      else olds++;
      if (previous == OUTCOME_ZERO && outcome == OUTCOME_OLD) begin
        fail($sformatf("row %0d old again at offset %0d after the sweep cleared it", row, offset));
      end
      previous = outcome;
      count($sformatf(
            "owner read %s, %0d cycles from the sweep step_at",
            outcome == OUTCOME_OLD ? "old" : "zero",
            int'(offset) - int'(step_at)
            ));
    end
    $display("read race layout %0d row %3d: sweep step_at at offset %0d, %0d old and %0d zero",
             layout, row, step_at, olds, zeros);
    if (step_at > 0 && (olds == 0 || zeros == 0)) fail("read race window missed the sweep step_at");
  endtask

  // A write by context 2 to row 40 and a read of it by context 1, the read
  // skew cycles after the write (before it when negative), the first of them
  // offset cycles after a release of context 1 when sweep is set
  task automatic write_trial(logic sweep, int unsigned offset, int signed skew,
                             logic owned_by_reader, output int unsigned write_id,
                             output int unsigned read_id);
    logic [ROW_W-1:0] row = ROW_W'(40);
    int unsigned gap = (skew < 0) ? -skew : skew;
    if (candidates[40].size() == 1 && candidates[40][0].tag == 8'd2) begin
      tick(1'b1, 8'd2);
      wait_quiet();
    end
    if (owned_by_reader) own_rows(8'd1, 39, 41);
    for (int unsigned step = 0; step <= offset + gap; step++) begin
      if (step == offset) begin
        if (skew < 0) request(0, 1'b0, 8'd1, row, read_id);
        else request(1, 1'b1, 8'd2, row, write_id);
      end
      if (step == offset + gap) begin
        if (skew < 0) request(1, 1'b1, 8'd2, row, write_id);
        else request(0, 1'b0, 8'd1, row, read_id);
      end
      tick(sweep && (step == 0), 8'd1);
    end
    wait_quiet();
  endtask

  task automatic write_races();
    int unsigned write_id;
    int unsigned read_id;
    int unsigned check_id;
    int unsigned step_at;

    // Free line retagged by context 2 while context 1 reads it
    for (int signed skew = -3; skew <= 3; skew++) begin
      do_reset(3);
      wait_quiet();
      write_trial(1'b0, 0, skew, 1'b0, write_id, read_id);
      if (requests[write_id].fault) fail("write to a free line faulted");
      if (!requests[read_id].fault) fail("read of a free or foreign line without a fault");
      request(2, 1'b0, 8'd2, ROW_W'(40), check_id);
      wait_quiet();
      if (requests[check_id].fault || requests[check_id].got != requests[write_id].data) begin
        fail("retagged line does not read back");
      end
      count("free line retagged by a write, other context's read faults");
    end

    // Context 2 writes a line of context 1 while context 1 reads it
    do_reset(3);
    wait_quiet();
    for (int signed skew = -3; skew <= 3; skew++) begin
      write_trial(1'b0, 0, skew, 1'b1, write_id, read_id);
      if (!requests[write_id].fault) fail("foreign write not dropped");
      if (requests[read_id].fault) fail("owner read faulted beside a foreign write");
      request(2, 1'b0, 8'd1, ROW_W'(40), check_id);
      wait_quiet();
      if (requests[check_id].fault || candidates[40].size() != 1 ||
          candidates[40][0].tag != 8'd1) begin
        fail("owner lost its line to a dropped write");
      end
      count("foreign write dropped, owner reads its line");
    end

    // The line being released is retagged by context 2 around its sweep step_at
    do_reset(3);
    wait_quiet();
    find_step(1, 40, step_at);
    for (
        int unsigned offset = (step_at > 2 * WINDOW) ? step_at - 2 * WINDOW : 0;
        offset <= step_at + 2 * WINDOW;
        offset++
    ) begin
      for (int signed skew = -1; skew <= 1; skew++) begin
        write_trial(1'b1, offset, skew, 1'b1, write_id, read_id);
        count($sformatf(
              "release race, skew %0d: write %s, owner read %s",
              skew,
              requests[write_id].fault ? "dropped" : "stored",
              requests[read_id].fault ? "zero" : "old"
              ));
        if (!requests[write_id].fault && !requests[read_id].fault && skew >= 0) begin
          fail("owner read its old line after the other context's write had stored");
        end
        if (candidates[40].size() != 1) fail("row 40 has more than one state after the sweep");
      end
    end
  endtask

  // Reads of other contexts on every cycle while every row is swept
  task automatic sweep_under_traffic(logic all_rows);
    int unsigned id;
    longint unsigned longest_before = 0;
    longint unsigned longest_during = 0;
    longint unsigned start;
    if (all_rows) own_rows(8'd3, 0, LINES - 1);
    else begin
      for (int unsigned row = 0; row < LINES; row += 2) own_rows(8'd3, row, row);
    end

    for (int unsigned phase = 0; phase < 2; phase++) begin
      int unsigned first_id = next_id;
      start = cycle;
      if (phase == 1) tick(1'b1, 8'd3);
      while (cycle < start + RELEASE_LIMIT + 40) begin
        if (tx_queue.size() < 2) begin
          request(int'(rand_below(2)), 1'b0, (rand_below(2) == 0) ? 8'd4 : 8'd5, ROW_W'(rand_below(
                  LINES)), id);
        end
        tick();
      end
      wait_quiet();
      for (int unsigned index = first_id; index < next_id; index++) begin
        if (phase == 0 && requests[index].latency > longest_before) begin
          longest_before = requests[index].latency;
        end
        if (phase == 1 && requests[index].latency > longest_during) begin
          longest_during = requests[index].latency;
        end
      end
    end
    $display("sweep under traffic (%s rows): longest read %0d cycles before, %0d during",
             all_rows ? "all" : "even", longest_before, longest_during);
    if (longest_during > longest_before + 1) begin
      fail($sformatf("a read waited %0d cycles behind the sweep", longest_during - longest_before));
    end
  endtask

  // Responses held back while reads and writes keep coming
  task automatic stalled_responses();
    int unsigned id;
    own_rows(8'd6, 10, 13);
    drain_mode = DRAIN_STALL;
    request(0, 1'b0, 8'd6, ROW_W'(10), id);
    request(1, 1'b0, 8'd6, ROW_W'(11), id);
    request(2, 1'b1, 8'd6, ROW_W'(12), id);
    request(0, 1'b1, 8'd7, ROW_W'(13), id);
    for (int unsigned index = 0; index < 12; index++) begin
      request(int'(index % INITIATORS), 1'(index % 3 == 2), (index % 2 == 0) ? 8'd6 : 8'd7,
              ROW_W'(10 + index % 4), id);
    end
    idle(100);
    if (net_fifo.size() > NOC_IN_DEPTH) fail("response FIFO overflow");
    for (int unsigned round = 0; round < 20; round++) begin
      drain_mode = DRAIN_RANDOM;
      idle(int'(rand_below(6)));
      drain_mode = DRAIN_STALL;
      idle(int'(rand_below(30)));
    end
    wait_quiet();
    count("stalled response plane");
  endtask

  // Equal latency for hits and faults into an idle bank
  task automatic quiet_latency_check();
    int unsigned id;
    own_rows(8'd8, 20, 21);
    for (int unsigned index = 0; index < 8; index++) begin
      request(int'(index % INITIATORS), 1'b0, (index % 2 == 0) ? 8'd8 : 8'd9,
              ROW_W'(20 + (index / 2) % 3), id);
      wait_quiet();
      if (quiet_reads == 0) quiet_latency = requests[id].latency;
      else if (requests[id].latency != quiet_latency) begin
        fail($sformatf(
             "read latency %0d into an idle bank, %0d before (fault %0d)",
             requests[id].latency,
             quiet_latency,
             requests[id].fault
             ));
      end
      quiet_reads++;
    end
  endtask

  // Random traffic on a few rows from three initiators, with releases
  task automatic random_traffic(int unsigned total, logic quiet_releases);
    int unsigned id;
    int unsigned issued = 0;
    logic [CTX_W-1:0] released = '0;
    while (issued < total) begin
      if (rand_below(500) == 0) drain_mode = drain_e'(rand_below(4));
      if (!sweep_running && !reset_running && (rand_below(300) == 0)) begin
        released = 8'(1 + rand_below(3));
        if (quiet_releases) begin
          // No request of the released context outstanding or sent during its sweep
          while (!bank_quiet()) begin
            drain_mode = DRAIN_ALWAYS;
            tick();
          end
        end
        tick(1'b1, released);
        continue;
      end
      if ((tx_queue.size() < 4) && (rand_below(3) != 0)) begin
        logic [CTX_W-1:0] ctx = 8'(1 + rand_below(3));
        if (quiet_releases && sweep_running) ctx = (sweep_ctx == 8'd3) ? 8'd1 : sweep_ctx + 8'd1;
        request(int'(rand_below(INITIATORS)), 1'(rand_below(3) == 0), ctx, ROW_W'(120 + rand_below(6
                )), id);
        issued++;
      end
      tick();
    end
    wait_quiet();
  endtask

  // Reset with traffic in flight, requests during the reset sweep and one in
  // the first cycle after reset
  task automatic reset_under_traffic();
    int unsigned id;
    int unsigned first_id;
    own_rows(8'd2, 50, 53);
    drain_mode = DRAIN_RANDOM;
    for (int unsigned index = 0; index < 6; index++) begin
      request(int'(index % INITIATORS), 1'(index % 2), 8'd2, ROW_W'(50 + index % 4), id);
    end
    idle(3);
    do_reset(1 + int'(rand_below(4)));
    first_id = next_id;
    request(0, 1'b0, 8'd2, ROW_W'(50), id);
    tick();
    request(1, 1'b1, 8'd2, ROW_W'(51), id);
    request(2, 1'b0, 8'd2, ROW_W'(51), id);
    idle(50);
    if (next_id != first_id + 3) fail("requests lost");
    for (int unsigned index = first_id; index < next_id; index++) begin
      if (requests[index].done) fail("request answered during the reset sweep");
    end
    wait_quiet();
    if (!requests[first_id].fault) fail("read after reset did not fault");
    count("reset under traffic");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = 1;
    rng_state = rng_state * 64'h9e37_79b9_7f4a_7c15 + 64'h1234_5678;
    errors = 0;
    verbose = $test$plusargs("tb_verbose");
    cycle = 0;
    next_id = 0;
    data_serial = 0;
    sweep_count = 0;
    sweep_longest = 0;
    quiet_reads = 0;
    checked = 0;
    dropped = 0;
    stall_left = 0;
    drain_mode = DRAIN_ALWAYS;
    release_start = 1'b0;
    release_pending = 1'b0;
    release_pending_ctx = '0;
    release_ctx = '0;
    req_valid = 1'b0;
    rst_n = 1'b0;
    req_flit = '0;
    rsp_credit = 1'b0;
    do_reset(3);

    // An access in the first cycle after reset waits for the reset sweep
    begin
      int unsigned id;
      request(0, 1'b0, 8'd1, ROW_W'(0), id);
      request(1, 1'b1, 8'd1, ROW_W'(0), id);
      request(2, 1'b0, 8'd1, ROW_W'(0), id);
      wait_quiet();
    end

    quiet_latency_check();

    // Reads meeting the release sweep, around the step on each row
    for (int unsigned index = 0; index < 6; index++) begin
      for (int unsigned layout = 0; layout < 3; layout++) begin
        if (layout == 2 && !(RACE_ROWS[index] inside {0, 100, 255})) continue;
        read_race(layout, RACE_ROWS[index]);
      end
    end

    write_races();
    do_reset(2);
    sweep_under_traffic(1'b1);
    do_reset(2);
    sweep_under_traffic(1'b0);
    stalled_responses();
    do_reset(4);
    random_traffic(RANDOM_REQUESTS, 1'b1);
    random_traffic(RANDOM_REQUESTS / 2, 1'b0);
    reset_under_traffic();
    quiet_latency_check();

    foreach (outcome_count[name]) $display("  %6d  %s", outcome_count[name], name);
    $display(
        "requests %0d, checked %0d, dropped by reset %0d, release sweeps %0d (longest %0d cycles)",
        next_id, checked, dropped, sweep_count, sweep_longest);
    $display("read latency into an idle bank %0d cycles", quiet_latency);
    if (checked + dropped != next_id) begin
      fail($sformatf("%0d requests never checked", next_id - checked - dropped));
    end
    if (errors != 0) $fatal(1, "tb_keybank FAIL with %0d errors", errors);
    $display("tb_keybank PASS: %0d requests, %0d cycles", next_id, cycle);
    $finish;
  end

endmodule
