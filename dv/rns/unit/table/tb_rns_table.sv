// Unit testbench of the RNS table store: table checks against the rules computed here, MAC reads beside landing and checks
module tb_rns_table;

  import apy_pkg::*;
  import apy_rns_pkg::*;

  localparam int unsigned ROW_WORDS = BEAT_WORDS;
  localparam int unsigned ANSWER_TIMEOUT = 2000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned OVERLAP_CASES = 60;
  localparam logic [31:0] MODULUS_LIMIT = 32'h8000_0000;
  localparam int unsigned SOURCE_COUNTS[4] = '{1, 8, 9, 32};

  typedef logic [31:0] word_t;

  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_EVEN,
    FAULT_ONE,
    FAULT_LARGE,
    FAULT_INVERSE,
    FAULT_CONSTANT0,
    FAULT_CONSTANT1,
    FAULT_MATRIX
  } fault_e;

  typedef enum int unsigned {
    AT_FIRST,
    AT_MIDDLE,
    AT_LAST
  } position_e;

  typedef struct {
    rns_op_e     op;
    int unsigned terms;
    int unsigned limbs;
    fault_e      fault;
    position_e   position;
  } case_t;

  typedef struct {
    logic   slot;
    logic   error;
    string  sizes;
    longint requested;
    logic   isolated;
  } answer_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned errors;

  // Store ports
  logic dma_table_land_valid;
  rns_table_land_t dma_table_land;
  logic ctrl_table_check_valid;
  rns_table_check_t ctrl_table_check;
  logic table_ctrl_checked_valid;
  logic table_ctrl_checked_slot;
  logic table_ctrl_checked_error;
  logic mac_table_read_valid;
  logic mac_table_read_slot;
  logic [TABLE_ROW_W-1:0] mac_table_read_row;
  logic [BEAT_W-1:0] table_mac_read_data;

  apy_rns_table u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dma_table_land_valid    (dma_table_land_valid),
      .dma_table_land          (dma_table_land),
      .ctrl_table_check_valid  (ctrl_table_check_valid),
      .ctrl_table_check        (ctrl_table_check),
      .table_ctrl_checked_valid(table_ctrl_checked_valid),
      .table_ctrl_checked_slot (table_ctrl_checked_slot),
      .table_ctrl_checked_error(table_ctrl_checked_error),
      .mac_table_read_valid    (mac_table_read_valid),
      .mac_table_read_slot     (mac_table_read_slot),
      .mac_table_read_row      (mac_table_read_row),
      .table_mac_read_data     (table_mac_read_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("tb_rns_table: %s", message);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_rns_table FAIL after %0d errors", errors);
  endtask

  // Table words of the case being built, and what each slot holds
  word_t work[TABLE_ROWS][ROW_WORDS];
  word_t slot_rows[TABLE_SLOTS][TABLE_ROWS][ROW_WORDS];
  int unsigned slot_size[TABLE_SLOTS];
  logic [TABLE_SLOTS-1:0] slot_good;
  logic [TABLE_SLOTS-1:0] slot_waiting;

  // Sizes

  function automatic int unsigned record_count(input case_t c);
    return (c.op == OP_BCONV) ? c.terms + c.limbs : c.limbs;
  endfunction

  function automatic int unsigned matrix_rows(input case_t c);
    return (c.terms + 7) / 8;
  endfunction

  function automatic int unsigned matrix_base(input case_t c);
    return (record_count(c) + 1) / 2;
  endfunction

  function automatic int unsigned table_rows(input case_t c);
    return matrix_base(c) + ((c.op == OP_BCONV) ? c.limbs * matrix_rows(c) : 0);
  endfunction

  function automatic string size_key(input case_t c);
    return $sformatf("op %0d terms %0d limbs %0d", c.op, c.terms, c.limbs);
  endfunction

  // Record r is words 4 (r mod 2) to 4 (r mod 2) + 3 of row r / 2
  function automatic word_t record_word(input int unsigned record, input int unsigned field);
    return work[record/2][4*(record%2)+field];
  endfunction

  function automatic void set_record_word(input int unsigned record, input int unsigned field,
                                          input word_t value);
    work[record/2][4*(record%2)+field] = value;
  endfunction

  // w'_ij of target j
  function automatic void set_matrix_word(input case_t c, input int unsigned target,
                                          input int unsigned source, input word_t value);
    work[matrix_base(c)+target*matrix_rows(c)+source/8][source%8] = value;
  endfunction

  function automatic word_t matrix_word(input case_t c, input int unsigned target,
                                        input int unsigned source);
    return work[matrix_base(c)+target*matrix_rows(c)+source/8][source%8];
  endfunction

  // The rules of the table check, straight from their definition
  function automatic logic expect_error(input case_t c);
    logic  error;
    word_t modulus;
    error = 1'b0;
    for (int unsigned record = 0; record < record_count(c); record++) begin
      modulus = record_word(record, 0);
      if ((modulus % 2 == 0) || (modulus < 3) || (modulus >= MODULUS_LIMIT)) error = 1'b1;
      if (32'(longint'(modulus) * longint'(record_word(record, 1))) != 32'hFFFF_FFFF) error = 1'b1;
      if ((c.op == OP_BCONV) && (record < c.terms) && (record_word(record, 2) >= modulus)) begin
        error = 1'b1;
      end
      if ((c.op == OP_LINCOMB) && (record_word(record, 2) >= modulus)) error = 1'b1;
      if ((c.op == OP_LINCOMB) && (c.terms == 2) && (record_word(record, 3) >= modulus)) begin
        error = 1'b1;
      end
    end
    if (c.op == OP_BCONV) begin
      for (int unsigned target = 0; target < c.limbs; target++) begin
        modulus = record_word(c.terms + target, 0);
        for (int unsigned source = 0; source < c.terms; source++) begin
          if (matrix_word(c, target, source) >= modulus) error = 1'b1;
        end
      end
    end
    return error;
  endfunction

  // Building tables

  function automatic word_t random_modulus();
    int unsigned pick;
    word_t modulus;
    pick = $urandom_range(0, 9);
    if (pick == 0) return 32'd3;
    if (pick == 1) return MODULUS_LIMIT - 1;
    modulus = ($urandom() | 32'd1) & (MODULUS_LIMIT - 1);
    return (modulus < 3) ? 32'd3 : modulus;
  endfunction

  // -p^-1 mod 2^32 by Newton steps, each doubling the correct low bits
  function automatic word_t negative_inverse(input word_t modulus);
    word_t inverse;
    inverse = modulus;
    for (int step = 0; step < 5; step++) inverse = inverse * (32'd2 - modulus * inverse);
    return -inverse;
  endfunction

  function automatic word_t constant_below(input word_t modulus);
    int unsigned pick;
    pick = $urandom_range(0, 5);
    if (pick == 0) return 32'd0;
    if (pick == 1) return modulus - 1;
    return $urandom() % modulus;
  endfunction

  function automatic word_t constant_at_or_above(input word_t modulus);
    if ($urandom_range(0, 1) == 0) return modulus;
    return modulus + ($urandom() % (32'hFFFF_FFFF - modulus + 1));
  endfunction

  function automatic int unsigned pick_index(input position_e position, input int unsigned count);
    case (position)
      AT_FIRST:  return 0;
      AT_MIDDLE: return count / 2;
      default:   return count - 1;
    endcase
  endfunction

  // A good table with random reserved words, then the case's fault
  function automatic void build_table(input case_t c);
    int unsigned records;
    int unsigned record;
    int unsigned target;
    int unsigned source;
    int unsigned item;
    word_t modulus;
    records = record_count(c);
    for (int unsigned row = 0; row < TABLE_ROWS; row++) begin
      for (int unsigned word = 0; word < ROW_WORDS; word++) work[row][word] = $urandom();
    end
    for (record = 0; record < records; record++) begin
      modulus = random_modulus();
      set_record_word(record, 0, modulus);
      set_record_word(record, 1, negative_inverse(modulus));
      if (((c.op == OP_BCONV) && (record < c.terms)) || (c.op == OP_LINCOMB)) begin
        set_record_word(record, 2, constant_below(modulus));
      end
      if ((c.op == OP_LINCOMB) && (c.terms == 2))
        set_record_word(record, 3, constant_below(modulus));
    end
    if (c.op == OP_BCONV) begin
      for (target = 0; target < c.limbs; target++) begin
        modulus = record_word(c.terms + target, 0);
        for (source = 0; source < c.terms; source++) begin
          set_matrix_word(c, target, source, constant_below(modulus));
        end
      end
    end

    // The fault
    case (c.fault)
      FAULT_EVEN, FAULT_ONE, FAULT_LARGE, FAULT_INVERSE: begin
        record  = pick_index(c.position, records);
        modulus = record_word(record, 0);
        case (c.fault)
          FAULT_EVEN: set_record_word(record, 0, modulus - 1);
          FAULT_INVERSE: begin
            set_record_word(record, 1, record_word(record, 1) ^ (32'd1 << $urandom_range(0, 31)));
          end
          default: begin
            // A modulus out of range with its own p' and constants that keep
            // every other rule, so that only the range fails
            modulus = (c.fault == FAULT_ONE) ? 32'd1 : (MODULUS_LIMIT | $urandom() | 32'd1);
            set_record_word(record, 0, modulus);
            set_record_word(record, 1, negative_inverse(modulus));
            set_record_word(record, 2, 32'd0);
            set_record_word(record, 3, 32'd0);
            if ((c.op == OP_BCONV) && (record >= c.terms)) begin
              for (source = 0; source < c.terms; source++) begin
                set_matrix_word(c, record - c.terms, source, 32'd0);
              end
            end
          end
        endcase
      end
      FAULT_CONSTANT0, FAULT_CONSTANT1: begin
        item = pick_index(c.position, (c.op == OP_BCONV) ? c.terms : records);
        set_record_word(item, (c.fault == FAULT_CONSTANT0) ? 2 : 3, constant_at_or_above(
                        record_word(item, 0)));
      end
      FAULT_MATRIX: begin
        item   = pick_index(c.position, c.limbs * c.terms);
        target = item / c.terms;
        source = item % c.terms;
        set_matrix_word(c, target, source, constant_at_or_above(record_word(c.terms + target, 0)));
      end
      default: ;
    endcase
  endfunction

  // Driving

  initial begin
    dma_table_land_valid = 1'b0;
    dma_table_land = '0;
    ctrl_table_check_valid = 1'b0;
    ctrl_table_check = '0;
  end

  // Lands the work table into a slot, in row order with random gaps
  task automatic land(input logic slot, input case_t c, input logic gaps = 1'b1);
    int unsigned rows;
    rows = table_rows(c);
    // The MAC reads of the slot stop a cycle before its first row lands
    if (slot_good[slot]) begin
      slot_good[slot] = 1'b0;
      @(negedge clk);
    end
    slot_size[slot] = rows;
    for (int unsigned row = 0; row < rows; row++) begin
      while (gaps && ($urandom_range(0, 3) == 0)) @(negedge clk);
      dma_table_land_valid = 1'b1;
      dma_table_land.slot  = slot;
      dma_table_land.row   = TABLE_ROW_W'(row);
      for (int unsigned word = 0; word < ROW_WORDS; word++) begin
        dma_table_land.data[32*word+:32] = work[row][word];
        slot_rows[slot][row][word] = work[row][word];
      end
      @(negedge clk);
      dma_table_land_valid = 1'b0;
      dma_table_land.data  = 'x;
    end
  endtask

  answer_t expected[$];
  int unsigned answers;
  int latency_of[string];

  task automatic request(input logic slot, input case_t c, input logic isolated);
    answer_t answer;
    ctrl_table_check_valid = 1'b1;
    ctrl_table_check.slot = slot;
    ctrl_table_check.op = c.op;
    ctrl_table_check.terms = SOURCES_W'(c.terms);
    ctrl_table_check.limbs = LIMBS_W'(c.limbs);
    answer.slot = slot;
    answer.error = expect_error(c);
    answer.sizes = size_key(c);
    answer.requested = cycle;
    answer.isolated = isolated;
    slot_waiting[slot] = 1'b1;
    expected.push_back(answer);
    @(negedge clk);
    ctrl_table_check_valid = 1'b0;
  endtask

  task automatic wait_answered(input logic slot);
    int unsigned waited;
    waited = 0;
    while (slot_waiting[slot]) begin
      @(negedge clk);
      waited++;
      if (waited > ANSWER_TIMEOUT) $fatal(1, "tb_rns_table FAIL: no answer for slot %0d", slot);
    end
  endtask

  // Answers in request order, with the latency of an isolated check the same
  // for every table of the same sizes
  always @(posedge clk) begin
    answer_t answer;
    longint  latency;
    if (rst_n && table_ctrl_checked_valid) begin
      if (expected.size() == 0) begin
        fail("answer without a request");
      end else begin
        answer = expected.pop_front();
        answers++;
        latency = cycle - answer.requested;
        if (table_ctrl_checked_slot != answer.slot) begin
          fail($sformatf("answer for slot %0d, expected %0d", table_ctrl_checked_slot, answer.slot
               ));
        end
        if (table_ctrl_checked_error !== answer.error) begin
          fail($sformatf(
               "%s: error %b, expected %b", answer.sizes, table_ctrl_checked_error, answer.error));
        end
        if (answer.isolated) begin
          if (!latency_of.exists(answer.sizes)) begin
            latency_of[answer.sizes] = int'(latency);
          end else if (latency_of[answer.sizes] != int'(latency)) begin
            fail($sformatf(
                 "%s: answer after %0d cycles, earlier %0d",
                 answer.sizes,
                 latency,
                 latency_of[answer.sizes]
                 ));
          end
        end
        slot_waiting[answer.slot] = 1'b0;
        slot_good[answer.slot] = !table_ctrl_checked_error;
      end
    end
  end

  // MAC reads of a slot that checked good, in random cycles, checked one
  // cycle later: never refused or delayed, whatever the other slot does
  logic reads_enabled;
  logic read_pending;
  logic read_slot_q;
  int unsigned read_row_q;
  int unsigned reads_checked;

  always @(negedge clk) begin
    logic slot;
    mac_table_read_valid = 1'b0;
    mac_table_read_slot  = 1'b0;
    mac_table_read_row   = '0;
    if (rst_n && reads_enabled && ($urandom_range(0, 9) < 7)) begin
      slot = 1'($urandom_range(0, 1));
      if (!slot_good[slot]) slot = !slot;
      if (slot_good[slot] && (slot_size[slot] != 0)) begin
        mac_table_read_valid = 1'b1;
        mac_table_read_slot  = slot;
        mac_table_read_row   = TABLE_ROW_W'($urandom_range(0, slot_size[slot] - 1));
      end
    end
  end

  always @(posedge clk) begin
    word_t got;
    if (rst_n && read_pending) begin
      for (int unsigned word = 0; word < ROW_WORDS; word++) begin
        got = table_mac_read_data[32*word+:32];
        if (got !== slot_rows[read_slot_q][read_row_q][word]) begin
          fail($sformatf(
               "MAC read of slot %0d row %0d word %0d: %h, expected %h",
               read_slot_q,
               read_row_q,
               word,
               got,
               slot_rows[read_slot_q][read_row_q][word]
               ));
        end
      end
      reads_checked++;
    end
    read_pending <= rst_n && mac_table_read_valid;
    read_slot_q  <= mac_table_read_slot;
    read_row_q   <= int'(mac_table_read_row);
  end

  // Cases

  case_t sweep[$];
  case_t sizes[$];

  function automatic void add_size(input rns_op_e op, input int unsigned terms,
                                   input int unsigned limbs);
    case_t c;
    c.op = op;
    c.terms = terms;
    c.limbs = limbs;
    c.fault = FAULT_NONE;
    c.position = AT_FIRST;
    sizes.push_back(c);
  endfunction

  function automatic logic fault_applies(input case_t c, input fault_e fault);
    case (fault)
      FAULT_CONSTANT0: return c.op != OP_KSIP;
      FAULT_CONSTANT1: return (c.op == OP_LINCOMB) && (c.terms == 2);
      FAULT_MATRIX: return c.op == OP_BCONV;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void build_sweep();
    case_t c;
    foreach (sizes[index]) begin
      c = sizes[index];
      c.fault = FAULT_NONE;
      sweep.push_back(c);
      sweep.push_back(c);
      for (int fault = FAULT_EVEN; fault <= FAULT_MATRIX; fault++) begin
        if (!fault_applies(c, fault_e'(fault))) continue;
        for (int position = AT_FIRST; position <= AT_LAST; position++) begin
          c.fault = fault_e'(fault);
          c.position = position_e'(position);
          sweep.push_back(c);
        end
      end
    end
  endfunction

  function automatic case_t good_case();
    case_t c;
    c.op = OP_LINCOMB;
    c.terms = 2;
    c.limbs = 9;
    c.fault = FAULT_NONE;
    c.position = AT_FIRST;
    return c;
  endfunction

  // A good table in a slot, checked, for the MAC reads while the other slot works
  task automatic settle_good(input logic slot);
    case_t c;
    c = good_case();
    build_table(c);
    land(slot, c);
    request(slot, c, 1'b0);
    wait_answered(slot);
    if (!slot_good[slot]) fail("good table checked bad");
  endtask

  task automatic run_isolated(input logic slot, input case_t c);
    build_table(c);
    if (expect_error(c) != (c.fault != FAULT_NONE)) begin
      fail($sformatf(
           "%s fault %0d at %0d: the table does not break the rules as intended",
           size_key(
               c
           ),
           c.fault,
           c.position
           ));
    end
    land(slot, c);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    request(slot, c, 1'b1);
    wait_answered(slot);
  endtask

  // Back to back: the next table lands into one slot while the other is
  // checked, and a check may wait behind the other one
  task automatic run_overlap();
    case_t c;
    logic  slot;
    slot = 1'b0;
    for (int unsigned index = 0; index < OVERLAP_CASES; index++) begin
      c = sizes[$urandom_range(0, sizes.size()-1)];
      do begin
        c.fault = fault_e'($urandom_range(FAULT_NONE, FAULT_MATRIX));
      end while (!fault_applies(
          c, c.fault
      ));
      if ($urandom_range(0, 1) == 0) c.fault = FAULT_NONE;
      c.position = position_e'($urandom_range(AT_FIRST, AT_LAST));
      build_table(c);
      wait_answered(slot);
      land(slot, c);
      request(slot, c, 1'b0);
      slot = !slot;
    end
    wait_answered(1'b0);
    wait_answered(1'b1);
  endtask

  // Reset in the middle of a check: no answer comes, and a landing beat and a
  // check right after reset work
  task automatic run_reset();
    case_t c;
    c.op = OP_BCONV;
    c.terms = 32;
    c.limbs = 64;
    c.fault = FAULT_NONE;
    c.position = AT_FIRST;
    build_table(c);
    land(1'b0, c);
    request(1'b0, c, 1'b0);
    repeat ($urandom_range(5, 200)) @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    slot_waiting = '0;
    slot_good = '0;
    repeat (3) @(negedge clk);
    c.op = OP_KSIP;
    c.terms = 3;
    c.limbs = 8;
    build_table(c);
    rst_n = 1'b1;
    land(1'b1, c, 1'b0);
    request(1'b1, c, 1'b0);
    wait_answered(1'b1);
    repeat (400) @(negedge clk);
    if (expected.size() != 0) fail("answers missing after reset");
  endtask

  initial begin
    int unsigned half;
    errors = 0;
    answers = 0;
    reads_checked = 0;
    reads_enabled = 1'b0;
    read_pending = 1'b0;
    slot_good = '0;
    slot_waiting = '0;
    slot_size[0] = 0;
    slot_size[1] = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every operation at the sizes of the plan, odd record counts among them
    foreach (SOURCE_COUNTS[index]) begin
      add_size(OP_BCONV, SOURCE_COUNTS[index], 1);
      add_size(OP_BCONV, SOURCE_COUNTS[index], 64);
    end
    add_size(OP_BCONV, 3, 4);
    add_size(OP_KSIP, 1, 1);
    add_size(OP_KSIP, 3, 8);
    add_size(OP_KSIP, 16, 9);
    add_size(OP_KSIP, 2, 64);
    add_size(OP_LINCOMB, 1, 1);
    add_size(OP_LINCOMB, 2, 1);
    add_size(OP_LINCOMB, 1, 9);
    add_size(OP_LINCOMB, 2, 9);
    add_size(OP_LINCOMB, 1, 64);
    add_size(OP_LINCOMB, 2, 64);
    build_sweep();

    // Sweep in slot 0, then slot 1, with MAC reads of the other slot
    reads_enabled = 1'b1;
    settle_good(1'b1);
    half = sweep.size() / 2;
    for (int unsigned index = 0; index < sweep.size(); index++) begin
      if (index == half) settle_good(1'b0);
      run_isolated((index < half) ? 1'b0 : 1'b1, sweep[index]);
    end
    $display("tb_rns_table: sweep of %0d tables done at cycle %0d", sweep.size(), cycle);
    foreach (latency_of[key])
    $display("tb_rns_table: %s answers after %0d cycles", key, latency_of[key]);

    run_overlap();
    $display("tb_rns_table: %0d overlapped tables done at cycle %0d", OVERLAP_CASES, cycle);

    run_reset();

    if (expected.size() != 0) fail($sformatf("%0d answers missing", expected.size()));
    if (reads_checked == 0) fail("no MAC read was checked");
    if (errors != 0) $fatal(1, "tb_rns_table FAIL with %0d errors", errors);
    $display("tb_rns_table PASS: %0d checks, %0d MAC reads, %0d cycles", answers, reads_checked,
             cycle);
    $finish;
  end

endmodule
