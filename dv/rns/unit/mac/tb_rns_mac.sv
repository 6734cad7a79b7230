// Unit testbench of the RNS MAC array with the tile buffer, key FIFO, table store and output
// buffer, against an independent computation of every output block
module tb_rns_mac;

  import apy_pkg::*;
  import apy_rns_pkg::*;

  parameter int unsigned MACS = 16;
  parameter int unsigned UNITS = 60;

  localparam int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16;
  localparam int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS);
  localparam int unsigned GROUP_W = $clog2(TILE_WORDS / MACS);
  localparam int unsigned WIDE_W = 72;

  // BCONV table in slot 0 (S = 9 spans two matrix rows per target), KSIP and LINCOMB table with
  // E records in slot 1
  localparam int unsigned SOURCES = 9;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned MATRIX_ROW = (SOURCES + TARGETS + 1) / 2;
  localparam int unsigned MATRIX_ROWS = (SOURCES + 7) / 8;
  localparam int unsigned LIMBS = 4;
  localparam int unsigned DIGITS = 2;

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [TILE_WORDS-1:0][COEF_W-1:0] tile_t;

  typedef struct {
    logic key;
    logic [BLOCK_W-1:0] block;
    tile_t words;
  } landing_t;

  logic clk;
  logic rst_n;
  int unsigned errors;

  // MAC array ports
  logic ctrl_mac_op_valid;
  logic mac_ctrl_op_ready;
  rns_op_t ctrl_mac_op;
  logic mac_ctrl_job_done_valid;
  logic [JOB_W-1:0] mac_ctrl_job_done_job;
  logic [TERMS_W-1:0] mac_ctrl_tiles_freed;
  logic mac_ctrl_key_freed;
  logic dma_mac_tile_landed;
  logic dma_mac_key_landed;
  logic mac_dma_rhold;
  logic mac_tile_read_valid;
  logic [BLOCK_W-1:0] mac_tile_read_block;
  logic [TILE_ROW_SEL_W-1:0] mac_tile_read_row;
  logic [TILE_ROW_WORDS*COEF_W-1:0] tile_mac_read_data;
  logic mac_tile_wb_valid;
  logic [BLOCK_W-1:0] mac_tile_wb_block;
  logic [TILE_ROW_SEL_W-1:0] mac_tile_wb_row;
  logic [TILE_ROW_WORDS*COEF_W-1:0] mac_tile_wb_data;
  logic mac_key_read_valid;
  logic [KEY_TILE_W-1:0] mac_key_read_tile;
  logic [GROUP_W-1:0] mac_key_read_row;
  logic [MACS*COEF_W-1:0] key_mac_read_data;
  logic mac_table_read_valid;
  logic mac_table_read_slot;
  logic [TABLE_ROW_W-1:0] mac_table_read_row;
  logic [BEAT_W-1:0] table_mac_read_data;
  logic mac_obuf_write_valid;
  logic [GROUP_W-1:0] mac_obuf_write_row;
  logic mac_obuf_write_last;
  logic [MACS*COEF_W-1:0] mac_obuf_write_data;
  logic obuf_mac_freed;
  logic mac_lanes_busy;

  // Store ports driven by the testbench in place of the DMA
  logic dma_tile_land_valid;
  rns_tile_land_t dma_tile_land;
  logic dma_key_land_valid;
  rns_key_land_t dma_key_land;
  logic dma_table_land_valid;
  rns_table_land_t dma_table_land;
  logic table_ctrl_checked_valid;
  logic table_ctrl_checked_slot;
  logic table_ctrl_checked_error;
  logic obuf_dma_block_valid;
  logic dma_obuf_read_valid;
  logic [BEAT_INDEX_W-1:0] dma_obuf_read_beat;
  logic [BEAT_W-1:0] obuf_dma_read_data;
  logic dma_obuf_pop;

  // Tables
  logic [COEF_W-1:0] record_word[2][SOURCES+TARGETS][RECORD_WORDS];
  logic [COEF_W-1:0] matrix[TARGETS][SOURCES];

  // Work in flight
  landing_t landings[$];
  rns_op_t ops[$];
  tile_t expected[$];
  int unsigned landing_beat = 0;
  int unsigned blocks_allocated;
  int unsigned blocks_freed;
  int unsigned keys_allocated;
  int unsigned keys_freed;
  int unsigned markers_sent;
  int unsigned jobs_done;
  int unsigned blocks_checked;
  longint unsigned busy_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  apy_rns_mac #(
      .MACS(MACS)
  ) u_mac (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_mac_op_valid      (ctrl_mac_op_valid),
      .mac_ctrl_op_ready      (mac_ctrl_op_ready),
      .ctrl_mac_op            (ctrl_mac_op),
      .mac_ctrl_job_done_valid(mac_ctrl_job_done_valid),
      .mac_ctrl_job_done_job  (mac_ctrl_job_done_job),
      .mac_ctrl_tiles_freed   (mac_ctrl_tiles_freed),
      .mac_ctrl_key_freed     (mac_ctrl_key_freed),
      .dma_mac_tile_landed    (dma_mac_tile_landed),
      .dma_mac_key_landed     (dma_mac_key_landed),
      .mac_dma_rhold          (mac_dma_rhold),
      .mac_tile_read_valid    (mac_tile_read_valid),
      .mac_tile_read_block    (mac_tile_read_block),
      .mac_tile_read_row      (mac_tile_read_row),
      .tile_mac_read_data     (tile_mac_read_data),
      .mac_tile_wb_valid      (mac_tile_wb_valid),
      .mac_tile_wb_block      (mac_tile_wb_block),
      .mac_tile_wb_row        (mac_tile_wb_row),
      .mac_tile_wb_data       (mac_tile_wb_data),
      .mac_key_read_valid     (mac_key_read_valid),
      .mac_key_read_tile      (mac_key_read_tile),
      .mac_key_read_row       (mac_key_read_row),
      .key_mac_read_data      (key_mac_read_data),
      .mac_table_read_valid   (mac_table_read_valid),
      .mac_table_read_slot    (mac_table_read_slot),
      .mac_table_read_row     (mac_table_read_row),
      .table_mac_read_data    (table_mac_read_data),
      .mac_obuf_write_valid   (mac_obuf_write_valid),
      .mac_obuf_write_row     (mac_obuf_write_row),
      .mac_obuf_write_last    (mac_obuf_write_last),
      .mac_obuf_write_data    (mac_obuf_write_data),
      .obuf_mac_freed         (obuf_mac_freed),
      .mac_lanes_busy         (mac_lanes_busy)
  );

  apy_rns_tile #(
      .MACS(MACS)
  ) u_tile (
      .clk                (clk),
      .rst_n              (rst_n),
      .dma_tile_land_valid(dma_tile_land_valid),
      .dma_tile_land      (dma_tile_land),
      .mac_tile_wb_valid  (mac_tile_wb_valid),
      .mac_tile_wb_block  (mac_tile_wb_block),
      .mac_tile_wb_row    (mac_tile_wb_row),
      .mac_tile_wb_data   (mac_tile_wb_data),
      .mac_tile_read_valid(mac_tile_read_valid),
      .mac_tile_read_block(mac_tile_read_block),
      .mac_tile_read_row  (mac_tile_read_row),
      .tile_mac_read_data (tile_mac_read_data)
  );

  apy_rns_keyfifo #(
      .MACS(MACS)
  ) u_keyfifo (
      .clk               (clk),
      .rst_n             (rst_n),
      .dma_key_land_valid(dma_key_land_valid),
      .dma_key_land      (dma_key_land),
      .mac_key_read_valid(mac_key_read_valid),
      .mac_key_read_tile (mac_key_read_tile),
      .mac_key_read_row  (mac_key_read_row),
      .key_mac_read_data (key_mac_read_data)
  );

  apy_rns_table u_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dma_table_land_valid    (dma_table_land_valid),
      .dma_table_land          (dma_table_land),
      .ctrl_table_check_valid  (1'b0),
      .ctrl_table_check        ('0),
      .table_ctrl_checked_valid(table_ctrl_checked_valid),
      .table_ctrl_checked_slot (table_ctrl_checked_slot),
      .table_ctrl_checked_error(table_ctrl_checked_error),
      .mac_table_read_valid    (mac_table_read_valid),
      .mac_table_read_slot     (mac_table_read_slot),
      .mac_table_read_row      (mac_table_read_row),
      .table_mac_read_data     (table_mac_read_data)
  );

  apy_rns_obuf #(
      .MACS(MACS)
  ) u_obuf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mac_obuf_write_valid(mac_obuf_write_valid),
      .mac_obuf_write_row  (mac_obuf_write_row),
      .mac_obuf_write_last (mac_obuf_write_last),
      .mac_obuf_write_data (mac_obuf_write_data),
      .obuf_mac_freed      (obuf_mac_freed),
      .obuf_dma_block_valid(obuf_dma_block_valid),
      .dma_obuf_read_valid (dma_obuf_read_valid),
      .dma_obuf_read_beat  (dma_obuf_read_beat),
      .obuf_dma_read_data  (obuf_dma_read_data),
      .dma_obuf_pop        (dma_obuf_pop)
  );

  // The specification's result for an exact sum
  function automatic logic [COEF_W-1:0] reduce(input wide_t v, input logic [COEF_W-1:0] p,
                                               input logic [COEF_W-1:0] pinv);
    logic [COEF_W-1:0] m;
    wide_t t;
    m = COEF_W'(v[COEF_W-1:0] * pinv);
    t = (v + wide_t'(m) * wide_t'(p)) >> COEF_W;
    for (int shift = 5; shift >= 0; shift--) begin
      if (t >= (wide_t'(p) << shift)) t = t - (wide_t'(p) << shift);
    end
    return t[COEF_W-1:0];
  endfunction

  function automatic logic [COEF_W-1:0] neg_inverse(input logic [COEF_W-1:0] p);
    logic [COEF_W-1:0] inverse;
    inverse = p;
    for (int step = 0; step < 5; step++) inverse = inverse * (COEF_W'(2) - p * inverse);
    return -inverse;
  endfunction

  function automatic logic [COEF_W-1:0] random_modulus();
    case ($urandom_range(
        3
    ))
      0: return 32'h7fff_ffff;
      1: return 2 * $urandom_range(1, 200) + 1;
      default: return {1'b0, 30'($urandom()), 1'b1} | 32'd3;
    endcase
  endfunction

  function automatic logic [COEF_W-1:0] random_below(input logic [COEF_W-1:0] bound);
    return COEF_W'(({$urandom(), $urandom()}) % bound);
  endfunction

  function automatic tile_t random_tile();
    tile_t tile;
    for (int word = 0; word < TILE_WORDS; word++) begin
      case ($urandom_range(
          7
      ))
        0: tile[word] = '0;
        1: tile[word] = '1;
        default: tile[word] = $urandom();
      endcase
    end
    return tile;
  endfunction

  function automatic rns_op_t make_op(input int unsigned job, input int unsigned slot,
                                      input int unsigned block, input int unsigned terms,
                                      input rns_b_source_e source, input int unsigned record,
                                      input int unsigned matrix_row, input logic writeback,
                                      input logic after_writeback, input logic release_blocks);
    rns_op_t op;
    op = '0;
    op.job = JOB_W'(job);
    op.slot = slot[0];
    op.block = BLOCK_W'(block);
    op.terms = TERMS_W'(terms);
    op.b_source = source;
    op.record = RECORD_W'(record);
    op.matrix_row = TABLE_ROW_W'(matrix_row);
    op.writeback = writeback;
    op.after_writeback = after_writeback;
    op.release_blocks = release_blocks;
    return op;
  endfunction

  function automatic rns_op_t end_marker(input int unsigned job);
    rns_op_t op;
    op = '0;
    op.job = JOB_W'(job);
    op.end_marker = 1'b1;
    return op;
  endfunction

  // Landing space comes back from the MAC array
  always @(posedge clk) begin
    if (rst_n) begin
      blocks_freed <= blocks_freed + mac_ctrl_tiles_freed;
      keys_freed   <= keys_freed + mac_ctrl_key_freed;
      if (mac_ctrl_job_done_valid) jobs_done <= jobs_done + 1;
      if (mac_lanes_busy) busy_cycles <= busy_cycles + 1;
    end
  end

  // Tables, two rows to a cycle slot by slot
  task automatic land_tables();
    logic [BEAT_W/COEF_W-1:0][COEF_W-1:0] row;
    for (int slot = 0; slot < 2; slot++) begin
      int unsigned records;
      records = (slot == 0) ? SOURCES + TARGETS : LIMBS;
      for (int record = 0; record < records; record++) begin
        logic [COEF_W-1:0] p;
        p = random_modulus();
        record_word[slot][record][0] = p;
        record_word[slot][record][1] = neg_inverse(p);
        record_word[slot][record][2] = random_below(p);
        record_word[slot][record][3] = random_below(p);
      end
      for (int row_index = 0; row_index < (records + 1) / 2; row_index++) begin
        row = '0;
        for (int half = 0; half < 2; half++) begin
          if (2 * row_index + half < records) begin
            for (int word = 0; word < RECORD_WORDS; word++) begin
              row[4*half+word] = record_word[slot][2*row_index+half][word];
            end
          end
        end
        dma_table_land_valid <= 1'b1;
        dma_table_land <= '{slot: slot[0], row: TABLE_ROW_W'(row_index), data: row};
        @(posedge clk);
      end
    end
    for (int target = 0; target < TARGETS; target++) begin
      for (int source = 0; source < SOURCES; source++) begin
        matrix[target][source] = random_below(record_word[0][SOURCES+target][0]);
      end
      for (int row_index = 0; row_index < MATRIX_ROWS; row_index++) begin
        row = '0;
        for (int word = 0; word < 8; word++) begin
          if (8 * row_index + word < SOURCES) row[word] = matrix[target][8*row_index+word];
        end
        dma_table_land_valid <= 1'b1;
        dma_table_land <= '{
            slot: 1'b0,
            row: TABLE_ROW_W'(MATRIX_ROW + MATRIX_ROWS * target + row_index),
            data: row
        };
        @(posedge clk);
      end
    end
    dma_table_land_valid <= 1'b0;
  endtask

  // Units: data and key tiles to land, operations and expected output blocks
  task automatic wait_space(input int unsigned blocks, input int unsigned keys);
    while ((blocks_allocated + blocks - blocks_freed > TILE_BLOCKS) ||
           (keys_allocated + keys - keys_freed > KEY_TILES)) begin
      @(posedge clk);
    end
  endtask

  task automatic add_bconv(input int unsigned job);
    tile_t x[SOURCES];
    tile_t y[SOURCES];
    tile_t out;
    int unsigned base;
    wait_space(SOURCES, 0);
    base = blocks_allocated;
    blocks_allocated += SOURCES;
    for (int source = 0; source < SOURCES; source++) begin
      x[source] = random_tile();
      landings.push_back('{key: 1'b0, block: BLOCK_W'(base + source), words: x[source]});
      for (int word = 0; word < TILE_WORDS; word++) begin
        y[source][word] = reduce(
            wide_t'(x[source][word]) * wide_t'(record_word[0][source][2]),
            record_word[0][source][0],
            record_word[0][source][1]
        );
      end
      ops.push_back(make_op(job, 0, base + source, 1, B_RECORD, source, 0, 1'b1, 1'b0, 1'b0));
    end
    for (int target = 0; target < TARGETS; target++) begin
      for (int word = 0; word < TILE_WORDS; word++) begin
        wide_t sum;
        sum = '0;
        for (int source = 0; source < SOURCES; source++) begin
          sum += wide_t'(y[source][word]) * wide_t'(matrix[target][source]);
        end
        out[word] =
            reduce(sum, record_word[0][SOURCES+target][0], record_word[0][SOURCES+target][1]);
      end
      expected.push_back(out);
      ops.push_back(make_op(
                    job,
                    0,
                    base,
                    SOURCES,
                    B_MATRIX,
                    SOURCES + target,
                    MATRIX_ROW + MATRIX_ROWS * target,
                    1'b0,
                    1'b1,
                    target == TARGETS - 1
                    ));
    end
  endtask

  task automatic add_ksip(input int unsigned job, input int unsigned limb);
    tile_t digit[DIGITS];
    tile_t key[2][DIGITS];
    tile_t out;
    int unsigned base;
    wait_space(DIGITS, 2 * DIGITS);
    base = blocks_allocated;
    blocks_allocated += DIGITS;
    keys_allocated += 2 * DIGITS;
    for (int index = 0; index < DIGITS; index++) begin
      digit[index] = random_tile();
      landings.push_back('{key: 1'b0, block: BLOCK_W'(base + index), words: digit[index]});
    end
    for (int component = 0; component < 2; component++) begin
      for (int index = 0; index < DIGITS; index++) begin
        key[component][index] = random_tile();
        landings.push_back('{key: 1'b1, block: '0, words: key[component][index]});
      end
    end
    for (int component = 0; component < 2; component++) begin
      for (int word = 0; word < TILE_WORDS; word++) begin
        wide_t sum;
        sum = '0;
        for (int index = 0; index < DIGITS; index++) begin
          sum += wide_t'(digit[index][word]) * wide_t'(key[component][index][word]);
        end
        out[word] = reduce(sum, record_word[1][limb][0], record_word[1][limb][1]);
      end
      expected.push_back(out);
      ops.push_back(make_op(job, 1, base, DIGITS, B_KEY, limb, 0, 1'b0, 1'b0, component == 1));
    end
  endtask

  task automatic add_lincomb(input int unsigned job, input int unsigned limb,
                             input int unsigned operands);
    tile_t operand[2];
    tile_t out;
    int unsigned base;
    wait_space(operands, 0);
    base = blocks_allocated;
    blocks_allocated += operands;
    for (int index = 0; index < operands; index++) begin
      operand[index] = random_tile();
      landings.push_back('{key: 1'b0, block: BLOCK_W'(base + index), words: operand[index]});
    end
    for (int word = 0; word < TILE_WORDS; word++) begin
      wide_t sum;
      sum = '0;
      for (int index = 0; index < operands; index++) begin
        sum += wide_t'(operand[index][word]) * wide_t'(record_word[1][limb][2+index]);
      end
      out[word] = reduce(sum, record_word[1][limb][0], record_word[1][limb][1]);
    end
    expected.push_back(out);
    ops.push_back(make_op(job, 1, base, operands, B_RECORD, limb, 0, 1'b0, 1'b0, 1'b1));
  endtask

  // Landing: one beat a cycle in request order, with RREADY low whenever rhold is high
  initial begin
    dma_tile_land_valid = 1'b0;
    dma_key_land_valid = 1'b0;
    dma_mac_tile_landed = 1'b0;
    dma_mac_key_landed = 1'b0;
    dma_tile_land = '0;
    dma_key_land = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      dma_tile_land_valid <= 1'b0;
      dma_key_land_valid  <= 1'b0;
      dma_mac_tile_landed <= 1'b0;
      dma_mac_key_landed  <= 1'b0;
      if ((landings.size() != 0) && !mac_dma_rhold && ($urandom_range(7) != 0)) begin
        landing_t item;
        int unsigned beat;
        item = landings[0];
        beat = landing_beat;
        if (item.key) begin
          dma_key_land_valid <= 1'b1;
          dma_key_land <= '{
              write: 1'b1,
              last: (beat == TILE_BEATS - 1),
              beat: BEAT_INDEX_W'(beat),
              data: item.words[8*beat+:8]
          };
          dma_mac_key_landed <= (beat == TILE_BEATS - 1);
        end else begin
          dma_tile_land_valid <= 1'b1;
          dma_tile_land <= '{
              write: 1'b1,
              last: (beat == TILE_BEATS - 1),
              block: item.block,
              beat: BEAT_INDEX_W'(beat),
              data: item.words[8*beat+:8]
          };
          dma_mac_tile_landed <= (beat == TILE_BEATS - 1);
        end
        if (beat == TILE_BEATS - 1) begin
          landing_beat = 0;
          void'(landings.pop_front());
        end else begin
          landing_beat = beat + 1;
        end
      end
    end
  end

  // Operations with random gaps
  initial begin
    ctrl_mac_op_valid = 1'b0;
    ctrl_mac_op = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (ctrl_mac_op_valid && mac_ctrl_op_ready) void'(ops.pop_front());
      if ((ops.size() != 0) && ($urandom_range(5) != 0)) begin
        ctrl_mac_op_valid <= 1'b1;
        ctrl_mac_op <= ops[0];
      end else if (!(ctrl_mac_op_valid && !mac_ctrl_op_ready)) begin
        ctrl_mac_op_valid <= 1'b0;
      end
    end
  end

  // Output blocks: eight beats read, checked and popped
  initial begin
    dma_obuf_read_valid = 1'b0;
    dma_obuf_read_beat = '0;
    dma_obuf_pop = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      dma_obuf_pop <= 1'b0;
      if (obuf_dma_block_valid && !dma_obuf_pop && ($urandom_range(3) != 0)) begin
        tile_t got;
        for (int beat = 0; beat < TILE_BEATS; beat++) begin
          dma_obuf_read_valid <= 1'b1;
          dma_obuf_read_beat  <= BEAT_INDEX_W'(beat);
          @(posedge clk);
          if (beat > 0) got[8*(beat-1)+:8] = obuf_dma_read_data;
        end
        dma_obuf_read_valid <= 1'b0;
        @(posedge clk);
        got[8*(TILE_BEATS-1)+:8] = obuf_dma_read_data;
        dma_obuf_pop <= 1'b1;
        if (expected.size() == 0) begin
          $error("mac: output block without an expected one");
          errors++;
        end else begin
          tile_t want;
          want = expected.pop_front();
          for (int word = 0; word < TILE_WORDS; word++) begin
            if (got[word] !== want[word]) begin
              $error("mac: block %0d word %0d is %h, expected %h", blocks_checked, word, got[word],
                     want[word]);
              errors++;
            end
          end
        end
        blocks_checked++;
      end
    end
  end

  // Main sequence
  initial begin
    longint unsigned start_cycle;
    errors = 0;
    blocks_allocated = 0;
    blocks_freed = 0;
    keys_allocated = 0;
    keys_freed = 0;
    markers_sent = 0;
    jobs_done = 0;
    blocks_checked = 0;
    busy_cycles = 0;
    dma_table_land_valid = 1'b0;
    dma_table_land = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    land_tables();

    for (int unit = 0; unit < UNITS; unit++) begin
      case ($urandom_range(
          2
      ))
        0: add_bconv(unit % JOBS);
        1: add_ksip(unit % JOBS, $urandom_range(LIMBS - 1));
        default: add_lincomb(unit % JOBS, $urandom_range(LIMBS - 1), $urandom_range(1, 2));
      endcase
      ops.push_back(end_marker(unit % JOBS));
      markers_sent++;
    end

    fork
      begin
        wait ((ops.size() == 0) && (expected.size() == 0) && (jobs_done == markers_sent));
        repeat (20) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
        $error("mac: time-out with %0d blocks expected, %0d operations left", expected.size(),
               ops.size());
        errors++;
      end
    join_any
    disable fork;

    if (blocks_freed != blocks_allocated) begin
      $error("mac: %0d tile blocks freed of %0d", blocks_freed, blocks_allocated);
      errors++;
    end
    if (keys_freed != keys_allocated) begin
      $error("mac: %0d key tiles freed of %0d", keys_freed, keys_allocated);
      errors++;
    end
    $display("tb_rns_mac: MACS %0d, %0d units, %0d output blocks checked, %0d lane cycles", MACS,
             UNITS, blocks_checked, busy_cycles);
    if ((errors == 0) && (blocks_checked != 0)) $display("tb_rns_mac PASS");
    else $display("tb_rns_mac FAIL: %0d errors", errors);
    $finish;
  end

endmodule
