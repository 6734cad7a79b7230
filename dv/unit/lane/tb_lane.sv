// Unit testbench of the butterfly lane and the twiddle store
module tb_lane;

  import apy_pkg::*;

  localparam int unsigned LANE_OPS = 200000;
  localparam int unsigned TWID_LOOKUPS = 100000;
  localparam int unsigned MAX_LANES = 8;
  localparam longint unsigned R = 64'h1_0000_0000;

  typedef struct {
    longint unsigned due;
    logic [31:0] x;
    logic [31:0] y;
  } lane_expect_t;

  typedef struct {
    longint unsigned due;
    logic [MAX_LANES-1:0][31:0] w;
  } twid_expect_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned rng_state;
  int unsigned errors;

  // Lane under test
  logic lane_in_valid;
  lane_in_t lane_in_data;
  logic [31:0] lane_q;
  logic [31:0] lane_qinv;
  logic lane_out_valid;
  lane_out_t lane_out_data;
  lane_expect_t lane_expect[$];
  int unsigned mode_count[8];

  // Twiddle stores at every lane count, fed one lookup
  logic seed_valid;
  logic [4:0] seed_addr;
  logic [255:0] seed_data;
  logic req_valid;
  logic req_buffer;
  logic [3:0] req_layers;
  logic [31:0] req_q;
  logic [31:0] req_qinv;
  logic [MAX_LANES-1:0][11:0] req_index;
  logic [MAX_LANES-1:0] req_negate;
  logic rsp_valid2;
  logic rsp_valid4;
  logic rsp_valid8;
  logic [1:0][31:0] rsp_w2;
  logic [3:0][31:0] rsp_w4;
  logic [7:0][31:0] rsp_w8;
  twid_expect_t twid_expect[$];

  // Seed model
  logic [31:0] model_a[2][64];
  logic [31:0] model_b[2][64];
  logic [31:0] buffer_q[2];
  logic buffer_ready[2];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  apy_lane u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_in_valid),
      .in_data  (lane_in_data),
      .q        (lane_q),
      .qinv     (lane_qinv),
      .out_valid(lane_out_valid),
      .out_data (lane_out_data)
  );

  apy_twiddle #(
      .LANES(2)
  ) u_twiddle2 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mover_twid_seed_valid(seed_valid),
      .mover_twid_seed_addr (seed_addr),
      .mover_twid_seed_data (seed_data),
      .exec_twid_req_valid  (req_valid),
      .exec_twid_req_buffer (req_buffer),
      .exec_twid_req_layers (req_layers),
      .exec_twid_req_q      (req_q),
      .exec_twid_req_qinv   (req_qinv),
      .exec_twid_req_index  (req_index[1:0]),
      .exec_twid_req_negate (req_negate[1:0]),
      .twid_exec_rsp_valid  (rsp_valid2),
      .twid_exec_rsp_w      (rsp_w2)
  );

  apy_twiddle #(
      .LANES(4)
  ) u_twiddle4 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mover_twid_seed_valid(seed_valid),
      .mover_twid_seed_addr (seed_addr),
      .mover_twid_seed_data (seed_data),
      .exec_twid_req_valid  (req_valid),
      .exec_twid_req_buffer (req_buffer),
      .exec_twid_req_layers (req_layers),
      .exec_twid_req_q      (req_q),
      .exec_twid_req_qinv   (req_qinv),
      .exec_twid_req_index  (req_index[3:0]),
      .exec_twid_req_negate (req_negate[3:0]),
      .twid_exec_rsp_valid  (rsp_valid4),
      .twid_exec_rsp_w      (rsp_w4)
  );

  apy_twiddle #(
      .LANES(8)
  ) u_twiddle8 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mover_twid_seed_valid(seed_valid),
      .mover_twid_seed_addr (seed_addr),
      .mover_twid_seed_data (seed_data),
      .exec_twid_req_valid  (req_valid),
      .exec_twid_req_buffer (req_buffer),
      .exec_twid_req_layers (req_layers),
      .exec_twid_req_q      (req_q),
      .exec_twid_req_qinv   (req_qinv),
      .exec_twid_req_index  (req_index),
      .exec_twid_req_negate (req_negate),
      .twid_exec_rsp_valid  (rsp_valid8),
      .twid_exec_rsp_w      (rsp_w8)
  );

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

  // Inverse of value mod modulus by the extended Euclid algorithm
  function automatic longint signed inverse_mod(longint signed value, longint signed modulus);
    longint signed old_r = value % modulus;
    longint signed r = modulus;
    longint signed old_s = 1;
    longint signed s = 0;
    longint signed quotient;
    longint signed swap;
    while (r != 0) begin
      quotient = old_r / r;
      swap = old_r - quotient * r;
      old_r = r;
      r = swap;
      swap = old_s - quotient * s;
      old_s = s;
      s = swap;
    end
    if (old_r != 1) $fatal(1, "no inverse of %0d mod %0d", value, modulus);
    return ((old_s % modulus) + modulus) % modulus;
  endfunction

  function automatic logic [31:0] make_qinv(logic [31:0] q);
    longint signed inverse = inverse_mod(longint'(q), longint'(R));
    return 32'(longint'(R) - inverse);
  endfunction

  // x * y / R mod q with 64-bit modular arithmetic
  function automatic logic [31:0] mont_ref(logic [31:0] x, logic [31:0] y, logic [31:0] q);
    longint unsigned modulus = longint'(q);
    longint unsigned r_inverse = longint'(inverse_mod(longint'(R % modulus), longint'(modulus)));
    return 32'(((longint'(x) * longint'(y)) % modulus) * r_inverse % modulus);
  endfunction

  function automatic logic [31:0] add_ref(logic [31:0] x, logic [31:0] y, logic [31:0] q);
    return 32'((longint'(x) + longint'(y)) % longint'(q));
  endfunction

  function automatic logic [31:0] sub_ref(logic [31:0] x, logic [31:0] y, logic [31:0] q);
    return 32'((longint'(x) + longint'(q) - longint'(y)) % longint'(q));
  endfunction

  // Operands in [0, q), corners half of the time
  function automatic logic [31:0] operand(logic [31:0] q);
    case (rand_below(
        8
    ))
      0: return 32'd0;
      1: return q - 32'd1;
      2: return 32'd1;
      3: return q >> 1;
      default: return 32'(rand_below(longint'(q)));
    endcase
  endfunction

  function automatic logic [31:0] random_odd_modulus();
    return 32'(rand_below(64'h4000_0000 - 2)) * 2 + 32'd3;
  endfunction

  // Idle inputs carry noise so nothing depends on them
  task automatic lane_idle();
    lane_in_valid = 1'b0;
    lane_in_data = '{
        mode: lane_mode_e'(rand_below(8)),
        first: 1'(rand64()),
        a: 32'(rand64()),
        b: 32'(rand64()),
        w: 32'(rand64())
    };
  endtask

  task automatic twid_idle();
    req_valid  = 1'b0;
    req_buffer = 1'(rand64());
    req_layers = 4'(rand64());
    req_index  = 96'({rand64(), rand64()});
    req_negate = 8'(rand64());
  endtask

  // Output checks, once a cycle on the falling edge
  task automatic check_outputs();
    lane_expect_t lane_head;
    twid_expect_t twid_head;
    if (lane_out_valid !== ((lane_expect.size() != 0) && (lane_expect[0].due == cycle))) begin
      $error("lane: out_valid %b at cycle %0d, expected %0d pending", lane_out_valid, cycle,
             lane_expect.size());
      errors++;
    end
    if ((lane_expect.size() != 0) && (lane_expect[0].due == cycle)) begin
      lane_head = lane_expect.pop_front();
      if ((lane_out_data.x !== lane_head.x) || (lane_out_data.y !== lane_head.y)) begin
        $error("lane: cycle %0d got x %0d y %0d, expected x %0d y %0d", cycle, lane_out_data.x,
               lane_out_data.y, lane_head.x, lane_head.y);
        errors++;
      end
    end
    if ((twid_expect.size() != 0) && (twid_expect[0].due == cycle)) begin
      twid_head = twid_expect.pop_front();
      if (!(rsp_valid2 && rsp_valid4 && rsp_valid8)) begin
        $error("twiddle: response missing at cycle %0d", cycle);
        errors++;
      end
      for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
        if ((rsp_w8[lane] !== twid_head.w[lane]) || ((lane < 4) && (rsp_w4[lane] !== twid_head.w[lane]))
            || ((lane < 2) && (rsp_w2[lane] !== twid_head.w[lane]))) begin
          $error("twiddle: cycle %0d lane %0d got %0d, expected %0d", cycle, lane, rsp_w8[lane],
                 twid_head.w[lane]);
          errors++;
        end
      end
    end else if (rsp_valid2 || rsp_valid4 || rsp_valid8) begin
      $error("twiddle: unexpected response at cycle %0d", cycle);
      errors++;
    end
  endtask

  // One lane input with its expected result
  task automatic lane_drive(lane_mode_e mode, logic first, logic [31:0] a, logic [31:0] b,
                            logic [31:0] w, logic [31:0] x, logic [31:0] y);
    lane_in_valid = 1'b1;
    lane_in_data  = '{mode: mode, first: first, a: a, b: b, w: w};
    lane_expect.push_back('{due: cycle + longint'(LANE_LATENCY), x: x, y: y});
    mode_count[mode]++;
  endtask

  // Next lane input: a random mode, MAC2 as a pair over two calls
  logic [31:0] mac_product;
  logic mac_pending;

  task automatic lane_step(logic [31:0] q);
    lane_mode_e mode;
    logic [31:0] a = operand(q);
    logic [31:0] b = operand(q);
    logic [31:0] w = operand(q);
    logic [31:0] product;
    if (mac_pending) begin
      product = mont_ref(a, b, q);
      lane_drive(MODE_MAC2, 1'b0, a, b, 32'(rand64()), add_ref(mac_product, product, q), '0);
      mac_pending = 1'b0;
      return;
    end
    mode = lane_mode_e'(rand_below(7));
    unique case (mode)
      MODE_CT: begin
        product = mont_ref(w, b, q);
        lane_drive(mode, 1'(rand64()), a, b, w, add_ref(a, product, q), sub_ref(a, product, q));
      end
      MODE_GS: begin
        lane_drive(mode, 1'(rand64()), a, b, w, add_ref(a, b, q), mont_ref(sub_ref(a, b, q), w, q));
      end
      MODE_PMUL: lane_drive(mode, 1'(rand64()), a, b, 32'(rand64()), mont_ref(a, b, q), '0);
      MODE_PADD: lane_drive(mode, 1'(rand64()), a, b, 32'(rand64()), add_ref(a, b, q), '0);
      MODE_PSUB: lane_drive(mode, 1'(rand64()), a, b, 32'(rand64()), sub_ref(a, b, q), '0);
      MODE_SCALE: lane_drive(mode, 1'(rand64()), a, operand(q), w, mont_ref(a, w, q), '0);
      MODE_MAC2: begin
        mac_product = mont_ref(a, b, q);
        mac_pending = 1'b1;
        lane_drive(mode, 1'b1, a, b, 32'(rand64()), '0, '0);
      end
      default: ;
    endcase
  endtask

  // Fresh seeds for one buffer under modulus q
  logic [31:0] pending_a[64];
  logic [31:0] pending_b[64];

  task automatic make_seeds(logic [31:0] q);
    for (int unsigned entry = 0; entry < 64; entry++) begin
      pending_a[entry] = operand(q);
      pending_b[entry] = operand(q);
    end
  endtask

  function automatic logic [255:0] seed_beat(int unsigned beat);
    logic [255:0] data;
    for (int unsigned entry = 0; entry < 8; entry++) begin
      data[32*entry+:32] = (beat < 8) ? pending_a[8*beat+entry] : pending_b[8*(beat-8)+entry];
    end
    return data;
  endfunction

  task automatic model_seed_write(logic buffer, int unsigned beat);
    for (int unsigned entry = 0; entry < 8; entry++) begin
      if (beat < 8) model_a[buffer][8*beat+entry] = pending_a[8*beat+entry];
      else model_b[buffer][8*(beat-8)+entry] = pending_b[8*(beat-8)+entry];
    end
  endtask

  // One lookup from the current seed model
  task automatic twid_lookup(logic buffer);
    int unsigned layers = 5 + int'(rand_below(8));
    int unsigned low_width = layers - layers / 2;
    int unsigned group = int'(rand_below(longint'(1) << (layers - 3)));
    int unsigned start = int'(rand_below(8));
    logic consecutive = (rand_below(2) == 0);
    logic [31:0] q = buffer_q[buffer];
    twid_expect_t expect_entry;
    expect_entry.due = cycle + longint'(TWID_LATENCY);
    req_valid = 1'b1;
    req_buffer = buffer;
    req_layers = 4'(layers);
    req_q = q;
    req_qinv = make_qinv(q);
    for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
      int unsigned k = 8 * group + (consecutive ? ((start + lane) % 8) : int'(rand_below(8)));
      logic [5:0] k_low = 6'(k % (1 << low_width));
      logic [5:0] k_high = 6'(k >> low_width);
      logic [31:0] zeta = mont_ref(model_a[buffer][k_low], model_b[buffer][k_high], q);
      req_index[lane] = 12'(k);
      req_negate[lane] = 1'(rand64());
      expect_entry.w[lane] = req_negate[lane] ? sub_ref(32'd0, zeta, q) : zeta;
    end
    twid_expect.push_back(expect_entry);
  endtask

  // Moduli, including the corners below 2^31 and the smallest
  logic [31:0] moduli[$] = '{
      32'd2147483647,
      32'd2147483645,
      32'd2147483629,
      32'd3,
      32'd5,
      32'd7,
      32'd17,
      32'd3329,
      32'd7681,
      32'd12289,
      32'd65537,
      32'd8380417,
      32'd1073741825
  };

  // Lane phase: moduli in turn, then random moduli alternating by input
  task automatic run_lane(int unsigned count);
    logic [31:0] q_pair[2];
    int unsigned per_modulus = count / (2 * moduli.size());
    int unsigned issued = 0;
    q_pair[0] = random_odd_modulus();
    q_pair[1] = 32'd3;
    while (issued < count) begin
      logic [31:0] q;
      if (mac_pending) begin
        q = lane_q;
      end else if (issued < per_modulus * moduli.size()) begin
        q = moduli[issued/per_modulus];
      end else begin
        if (rand_below(64) == 0) begin
          q_pair[0] = random_odd_modulus();
          q_pair[1] = (rand_below(4) == 0) ? moduli[rand_below(longint'(moduli.size()))] :
              random_odd_modulus();
        end
        q = q_pair[1'(rand64())];
      end
      @(negedge clk);
      check_outputs();
      twid_idle();
      if (!mac_pending && (rand_below(4) == 0)) begin
        lane_idle();
      end else begin
        lane_q = q;
        lane_qinv = make_qinv(q);
        lane_step(q);
        issued++;
      end
    end
  endtask

  // Twiddle phase: rewrites of one buffer under a new modulus while the other
  // is read, and under its own modulus while it is read
  task automatic run_twiddle(int unsigned count);
    int unsigned beat = 16;
    logic write_buffer = 1'b0;
    int unsigned done = 0;
    while ((done < count) || (beat < 16)) begin
      @(negedge clk);
      check_outputs();
      lane_idle();
      seed_valid = 1'b0;
      seed_addr  = 5'(rand64());
      seed_data  = {8{32'(rand64())}};
      twid_idle();

      // Lookups see the seeds as they were before this cycle's write
      if ((done < count) && (rand_below(8) != 0)) begin
        logic buffer = 1'(rand64());
        if (!buffer_ready[buffer]) buffer = !buffer;
        if (buffer_ready[buffer]) begin
          twid_lookup(buffer);
          done++;
        end
      end

      if ((beat == 16) && (rand_below(400) == 0)) begin
        write_buffer = 1'(rand64());
        if (rand_below(2) == 0) begin
          buffer_q[write_buffer] = (rand_below(3) == 0) ?
              moduli[rand_below(longint'(moduli.size()))] : random_odd_modulus();
          buffer_ready[write_buffer] = 1'b0;
        end
        make_seeds(buffer_q[write_buffer]);
        beat = 0;
      end
      if ((beat < 16) && (rand_below(2) == 0)) begin
        seed_valid = 1'b1;
        seed_addr  = {write_buffer, 4'(beat)};
        seed_data  = seed_beat(beat);
        model_seed_write(write_buffer, beat);
        beat++;
        if (beat == 16) buffer_ready[write_buffer] = 1'b1;
      end
    end
  endtask

  // Fill both buffers back to back
  task automatic load_buffers();
    for (int unsigned buffer = 0; buffer < 2; buffer++) begin
      buffer_q[buffer] = (buffer == 0) ? 32'd2147483647 : 32'd3329;
      make_seeds(buffer_q[buffer]);
      for (int unsigned beat = 0; beat < 16; beat++) begin
        @(negedge clk);
        check_outputs();
        seed_valid = 1'b1;
        seed_addr  = {1'(buffer), 4'(beat)};
        seed_data  = seed_beat(beat);
        model_seed_write(1'(buffer), beat);
      end
      buffer_ready[buffer] = 1'b1;
    end
    @(negedge clk);
    check_outputs();
    seed_valid = 1'b0;
  endtask

  task automatic drain(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      check_outputs();
      lane_idle();
      twid_idle();
    end
  endtask

  // Reset with work in flight, then an input in the first cycle after it
  task automatic reset_in_flight();
    for (int unsigned index = 0; index < 5; index++) begin
      @(negedge clk);
      check_outputs();
      lane_q = 32'd8380417;
      lane_qinv = make_qinv(lane_q);
      lane_step(lane_q);
      twid_lookup(1'b0);
    end
    @(negedge clk);
    rst_n = 1'b0;
    lane_idle();
    twid_idle();
    mac_pending = 1'b0;
    lane_expect.delete();
    twid_expect.delete();
    repeat (3) begin
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
    lane_q = 32'd12289;
    lane_qinv = make_qinv(lane_q);
    lane_drive(MODE_CT, 1'b0, 32'd12288, 32'd12288, 32'd12288, add_ref(
               32'd12288, mont_ref(32'd12288, 32'd12288, 32'd12289), 32'd12289), sub_ref(
               32'd12288, mont_ref(32'd12288, 32'd12288, 32'd12289), 32'd12289));
    twid_lookup(1'b1);
    drain(LANE_LATENCY + 2);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) rng_state = 1;
    rng_state = rng_state * 64'h9e37_79b9_7f4a_7c15 + 64'h1234_5678;
    errors = 0;
    cycle = 0;
    mac_pending = 1'b0;
    buffer_ready[0] = 1'b0;
    buffer_ready[1] = 1'b0;
    lane_q = 32'd3;
    lane_qinv = make_qinv(lane_q);
    req_q = 32'd3;
    req_qinv = make_qinv(req_q);
    seed_valid = 1'b0;
    seed_addr = '0;
    seed_data = '0;
    lane_idle();
    twid_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_lane(LANE_OPS);
    drain(LANE_LATENCY + 2);
    load_buffers();
    run_twiddle(TWID_LOOKUPS);
    drain(TWID_LATENCY + 2);
    reset_in_flight();

    for (int unsigned mode = 0; mode < 7; mode++) begin
      if (mode_count[mode] < LANE_OPS / 20) begin
        $error("lane: mode %0d ran only %0d times", mode, mode_count[mode]);
        errors++;
      end
    end
    if ((lane_expect.size() != 0) || (twid_expect.size() != 0)) begin
      $error("results still pending at the end");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_lane FAIL with %0d errors", errors);
    $display("tb_lane PASS: %0d lane inputs, %0d twiddle lookups, %0d cycles", LANE_OPS,
             TWID_LOOKUPS, cycle);
    $finish;
  end

endmodule
