// Flop FIFO and RAM FIFO of one size side by side under the same traffic
module tb_fifo_ram_pair #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 100000
) (
    input  logic        clk,
    output logic        finished,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CHUNKS = (WIDTH + 63) / 64;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned RESET_ODDS = 2000;
  localparam int unsigned MIN_EVENTS = 4;

  typedef enum int unsigned {
    TRAFFIC_RANDOM,
    TRAFFIC_LEVEL,
    TRAFFIC_BURST
  } traffic_e;

  logic                          rst_n;
  logic                          push_valid;
  logic            [  WIDTH-1:0] push_data;
  logic                          pop_ready;

  // Reference outputs
  logic                          ref_push_ready;
  logic                          ref_pop_valid;
  logic            [  WIDTH-1:0] ref_pop_data;
  logic            [COUNT_W-1:0] ref_count;

  // RAM FIFO outputs
  logic                          ram_push_ready;
  logic                          ram_pop_valid;
  logic            [  WIDTH-1:0] ram_pop_data;
  logic            [COUNT_W-1:0] ram_count;

  // Scoreboard and traffic state
  logic            [  WIDTH-1:0] model          [      $];
  longint unsigned               rng_state;
  longint unsigned               cycle;
  traffic_e                      traffic;
  int unsigned                   phase_left;
  int unsigned                   push_eighths;
  int unsigned                   pop_eighths;
  int unsigned                   target;
  logic                          filling;
  int unsigned                   reset_left;

  // Coverage counts
  int unsigned                   both_at_level  [DEPTH+1];
  int unsigned                   full_refused;
  int unsigned                   empty_popped;
  int unsigned                   full_both;
  int unsigned                   resets_held;
  int unsigned                   resets_deep;
  int unsigned                   pushes;
  int unsigned                   pops;

  apy_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(ref_push_ready),
      .push_data (push_data),
      .pop_valid (ref_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (ref_pop_data),
      .count     (ref_count)
  );

  apy_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(ram_push_ready),
      .push_data (push_data),
      .pop_valid (ram_pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (ram_pop_data),
      .count     (ram_count)
  );

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic longint unsigned rand_below(longint unsigned limit);
    return (rand64() >> 1) % limit;
  endfunction

  function automatic logic chance(int unsigned eighths);
    return rand_below(8) < 64'(eighths);
  endfunction

  function automatic logic [WIDTH-1:0] rand_data();
    // The last chunk's bits past WIDTH are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CHUNKS-1:0][63:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) value[chunk] = rand64();
    return WIDTH'(value);
  endfunction

  task automatic fail(string message);
    $error("WIDTH %0d DEPTH %0d cycle %0d: %s", WIDTH, DEPTH, cycle, message);
    errors++;
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_fifo_ram FAIL after %0d errors", errors);
  endtask

  // Every output of both FIFOs against the scoreboard. The head data is only
  // defined while the head is valid.
  task automatic check_outputs();
    int unsigned size = model.size();
    logic want_ready = size < DEPTH;
    logic want_valid = size != 0;
    logic [COUNT_W-1:0] want_count = COUNT_W'(size);

    checks++;
    if (ref_push_ready !== want_ready) fail($sformatf("reference push_ready %b", ref_push_ready));
    if (ref_pop_valid !== want_valid) fail($sformatf("reference pop_valid %b", ref_pop_valid));
    if (ref_count !== want_count) fail($sformatf("reference count %0d", ref_count));
    if (want_valid && (ref_pop_data !== model[0])) begin
      fail($sformatf("reference pop_data %h, expected %h", ref_pop_data, model[0]));
    end

    if (ram_push_ready !== ref_push_ready) begin
      fail($sformatf("push_ready %b, reference %b", ram_push_ready, ref_push_ready));
    end
    if (ram_pop_valid !== ref_pop_valid) begin
      fail($sformatf("pop_valid %b, reference %b", ram_pop_valid, ref_pop_valid));
    end
    if (ram_count !== ref_count) fail($sformatf("count %0d, reference %0d", ram_count, ref_count));
    if (ref_pop_valid && (ram_pop_data !== ref_pop_data)) begin
      fail($sformatf("pop_data %h, reference %h", ram_pop_data, ref_pop_data));
    end
  endtask

  // Phase lengths are spread from one cycle to about a thousand
  task automatic new_phase();
    traffic = traffic_e'(rand_below(3));
    phase_left = 1 + 32'(rand_below(64'd1 << (3 + rand_below(8))));
    push_eighths = 32'(rand_below(9));
    pop_eighths = 32'(rand_below(9));
    target = 32'(rand_below(64'(DEPTH) + 1));
    filling = 1'(rand64());
  endtask

  // Push and pop requests of the next cycle
  task automatic choose_traffic(int unsigned size);
    if (phase_left == 0) new_phase();
    phase_left--;

    case (traffic)
      TRAFFIC_RANDOM: begin
        push_valid = chance(push_eighths);
        pop_ready  = chance(pop_eighths);
      end

      // Hover around one fill level, pushing and popping together at it
      TRAFFIC_LEVEL: begin
        push_valid = chance((size <= target) ? 7 : 1);
        pop_ready  = chance((size >= target) ? 7 : 1);
      end

      // Fill to full and drain to empty, one refused request at each end
      default: begin
        push_valid = filling;
        pop_ready  = !filling;
        if (filling && (size == DEPTH)) filling = 1'b0;
        else if (!filling && (size == 0)) filling = 1'b1;
      end
    endcase

    push_data = rand_data();
  endtask

  // One cycle, driven at the falling edge. A reset is asserted here, half a
  // cycle from the clock, and checked at once to see that it is asynchronous.
  task automatic step();
    int unsigned size = model.size();

    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (rand_below(64'(RESET_ODDS)) == 0) begin
      if (size != 0) resets_held++;
      if (size > 2) resets_deep++;
      rst_n = 1'b0;
      reset_left = 1 + 32'(rand_below(3));
      model.delete();
      size = 0;
      #1;
      check_outputs();
    end

    choose_traffic(size);

    if (rst_n) begin
      if (push_valid && pop_ready) both_at_level[size]++;
      if (push_valid && (size == DEPTH)) full_refused++;
      if (push_valid && pop_ready && (size == DEPTH)) full_both++;
      if (pop_ready && (size == 0)) empty_popped++;

      if (pop_ready && (size != 0)) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && (size != DEPTH)) begin
        model.push_back(push_data);
        pushes++;
      end
    end
  endtask

  initial begin
    finished = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = 1;
    rng_state = rng_state * 64'h9e37_79b9_7f4a_7c15 + 64'(WIDTH * 1000 + DEPTH);
    phase_left = 0;
    reset_left = 0;
    full_refused = 0;
    empty_popped = 0;
    full_both = 0;
    resets_held = 0;
    resets_deep = 0;
    pushes = 0;
    pops = 0;
    for (int unsigned level = 0; level <= DEPTH; level++) both_at_level[level] = 0;

    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    for (cycle = 0; cycle < 64'(CYCLES); cycle++) begin
      step();
      @(negedge clk);
      check_outputs();
    end

    // Coverage goals
    for (int unsigned level = 0; level <= DEPTH; level++) begin
      if (both_at_level[level] < MIN_EVENTS) begin
        fail($sformatf("push with pop at level %0d seen %0d times", level, both_at_level[level]));
      end
    end
    if (full_refused < MIN_EVENTS) fail($sformatf("push when full seen %0d times", full_refused));
    if (full_both < MIN_EVENTS) begin
      fail($sformatf("push with pop when full seen %0d times", full_both));
    end
    if (empty_popped < MIN_EVENTS) fail($sformatf("pop when empty seen %0d times", empty_popped));
    if (resets_held < MIN_EVENTS) fail($sformatf("reset with entries seen %0d times", resets_held));
    if (resets_deep < MIN_EVENTS) begin
      fail($sformatf("reset with over two entries seen %0d times", resets_deep));
    end

    $display("WIDTH %0d DEPTH %0d: %0d cycles, %0d pushes, %0d pops, %0d errors", WIDTH, DEPTH,
             CYCLES, pushes, pops, errors);
    $display(
        "WIDTH %0d DEPTH %0d: %0d pushes when full, %0d pops when empty, %0d resets with entries",
        WIDTH, DEPTH, full_refused, empty_popped, resets_held);
    finished = 1'b1;
  end

endmodule
