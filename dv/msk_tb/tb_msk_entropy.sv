// Entropy source of the Mask testbench: the model's words, one list per reset, with random stalls

module tb_msk_entropy (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_reset,
    input  logic        started,
    output logic        entropy_valid,
    output logic [31:0] entropy_data,
    input  logic        entropy_ready
);
  import tb_pkg::*;

  localparam longint unsigned UNLIMITED = 64'hffff_ffff;
  localparam int unsigned OFFER_PERCENT = 70;

  // Words of each reset period, the count its keyings must have taken, and
  // the limit in force from its start
  logic [31:0] words[int][$];
  longint unsigned needed[int];
  longint unsigned limit_at_reset[int];

  tb_random random;
  int epoch;
  int unsigned taken;
  longint unsigned taken_total[int];
  longint unsigned limit;
  int unsigned gap_fixed;
  int unsigned gap_spread;
  int unsigned offer_percent;
  int unsigned idle_left;
  bit dry_noted;

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random = new(seed, 7);
    epoch = -1;
    taken = 0;
    limit = UNLIMITED;
    gap_fixed = 0;
    gap_spread = 0;
    offer_percent = OFFER_PERCENT;
    idle_left = 0;
    dry_noted = 1'b0;
    entropy_valid = 1'b0;
    entropy_data = '0;
  end

  function automatic bit load(input string folder);
    int file;
    int number;
    string line;
    string words_of_line[$];
    longint unsigned index;
    longint unsigned value;
    logic [255:0] word;

    file = $fopen({folder, "/entropy.txt"}, "r");
    if (file == 0) begin
      fail({"cannot open ", folder, "/entropy.txt"});
      return 1'b0;
    end
    number = 0;
    while (read_line(
        file, line
    )) begin
      number++;
      split_words(line, words_of_line);
      if (words_of_line.size() == 0) begin
        continue;
      end
      if (words_of_line.size() != 3 || !parse_dec(words_of_line[1], index)) begin
        fail($sformatf("entropy.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      case (words_of_line[0])
        "E": begin
          if (!parse_hex(words_of_line[2], word) || word[255:32] != 0) begin
            fail($sformatf("entropy.txt line %0d: bad word %s", number, words_of_line[2]));
            $fclose(file);
            return 1'b0;
          end
          words[int'(index)].push_back(word[31:0]);
        end
        "U", "L": begin
          if (!parse_dec(words_of_line[2], value)) begin
            fail($sformatf("entropy.txt line %0d: bad count %s", number, words_of_line[2]));
            $fclose(file);
            return 1'b0;
          end
          if (words_of_line[0] == "U") begin
            needed[int'(index)] = value;
          end else begin
            limit_at_reset[int'(index)] = value;
          end
        end
        default: begin
          fail($sformatf("entropy.txt line %0d not understood: %s", number, line));
          $fclose(file);
          return 1'b0;
        end
      endcase
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // Script controls
  function automatic void set_gap(input int unsigned fixed, input int unsigned spread);
    gap_fixed  = fixed;
    gap_spread = spread;
    note($sformatf("entropy: gap %0d plus up to %0d cycles", fixed, spread));
  endfunction

  function automatic void set_offer(input int unsigned percent);
    offer_percent = percent;
    note($sformatf("entropy: a word offered in %0d%% of free cycles", percent));
  endfunction

  function automatic void set_limit(input longint unsigned value);
    limit = value;
    dry_noted = 1'b0;
    note($sformatf("entropy: limit %0d words since reset, %0d taken", value, taken));
  endfunction

  // A new reset period starts with its own list. Words taken before are
  // discarded by the block, so the model never counts them.
  always @(negedge rst_n) begin
    if (epoch >= 0) begin
      taken_total[epoch] = taken;
      note($sformatf("entropy: reset period %0d ends with %0d words taken", epoch, taken));
    end
    epoch++;
    taken = 0;
    idle_left = 0;
    dry_noted = 1'b0;
    limit = limit_at_reset.exists(epoch) ? limit_at_reset[epoch] : UNLIMITED;
  end

  // An offer does not outlive a reset: the next period's list starts afresh
  always @(posedge clk) begin
    if (!rst_n) begin
      entropy_valid <= 1'b0;
    end else if (epoch >= 0) begin
      if (entropy_valid && entropy_ready) begin
        if (in_reset) begin
          fail("entropy word taken while the block is in reset");
        end
        if (verbose) begin
          note($sformatf("entropy: word %0d of reset period %0d taken, 0x%08x", taken, epoch,
                         entropy_data));
        end
        taken++;
        idle_left = gap_fixed + random.range(0, gap_spread);
      end
      // An offer stays until it is taken
      if (!entropy_valid || entropy_ready) begin
        if (idle_left != 0) begin
          idle_left--;
          entropy_valid <= 1'b0;
        end else if (!words.exists(epoch) || taken >= words[epoch].size() || taken >= limit) begin
          entropy_valid <= 1'b0;
          if (!dry_noted) begin
            dry_noted = 1'b1;
            note($sformatf("entropy: source dry after %0d words in reset period %0d", taken, epoch));
          end
        end else if (random.percent(offer_percent)) begin
          entropy_valid <= 1'b1;
          entropy_data  <= words[epoch][taken];
        end else begin
          entropy_valid <= 1'b0;
        end
      end
    end
  end

  // Test-plan cover points of the entropy port
  cover_msk_entropy_taken :
  cover property (@(posedge clk) !in_reset && entropy_valid && entropy_ready);
  cover_msk_entropy_refused :
  cover property (@(posedge clk) !in_reset && entropy_valid && !entropy_ready);
  cover_msk_entropy_taken_back_to_back :
  cover property (@(posedge clk) !in_reset && entropy_valid && entropy_ready ##1
                  entropy_valid && entropy_ready);

  ready_low_in_reset :
  assert property (@(posedge clk) started && in_reset |-> !entropy_ready)
  else fail("entropy_ready high in reset");

  ready_known :
  assert property (@(posedge clk) started |-> !$isunknown(entropy_ready))
  else fail("entropy_ready unknown");

  // Every keying a finished job used has taken its words
  function automatic void finish();
    taken_total[epoch] = taken;
    foreach (needed[period]) begin
      if (period > epoch) begin
        fail($sformatf("entropy.txt has reset period %0d, the test reached %0d", period, epoch));
      end else if (taken_total[period] < needed[period]) begin
        fail($sformatf("reset period %0d: the block took %0d entropy words, its jobs' keyings need %0d",
                       period, taken_total[period], needed[period]));
      end else begin
        note($sformatf("entropy: reset period %0d took %0d words, keyings of its jobs used %0d",
                       period, taken_total[period], needed[period]));
      end
    end
  endfunction

endmodule
