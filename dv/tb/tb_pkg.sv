// Shared state, random source and file parsing of the top-level testbench
package tb_pkg;

  localparam int unsigned RINGS = 8;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_IDS = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // First failure wins the summary line
  int unsigned fail_count = 0;
  string fail_reason = "";

  // Summary counters
  longint unsigned cycle_count = 0;
  int unsigned writes_checked = 0;
  int unsigned writes_null = 0;
  int unsigned completions_seen = 0;
  int unsigned read_beats = 0;
  int unsigned interleaved_beats = 0;
  int unsigned error_beats = 0;
  bit verbose = 1'b0;
  bit keep_going = 1'b0;
  int unsigned aborts_written = 0;

  // Completion queues as the register script configured them
  logic [63:0] ring_cq_base[RINGS];
  logic [63:0] ring_sq_base[RINGS];
  logic [3:0] ring_size[RINGS];
  bit ring_enabled[RINGS];

  function automatic void fail(input string reason);
    if (fail_count == 0) begin
      fail_reason = reason;
    end
    fail_count++;
    $display("ERROR: cycle %0d: %s", cycle_count, reason);
  endfunction

  // A failure ends the test soon, unless +tb_keep_going asks to see more
  function automatic bit stopping();
    return fail_count != 0 && !keep_going;
  endfunction

  function automatic void note(input string text);
    $display("tb: cycle %0d: %s", cycle_count, text);
  endfunction

  // Random source
  //
  // Every component owns one generator seeded from +seed and its own salt, so
  // the traffic of one component does not shift when another draws more.
  class tb_random;
    logic [63:0] state;

    function new(input longint unsigned seed, input longint unsigned salt);
      state = (seed * 64'h9e37_79b9_7f4a_7c15) ^ (salt * 64'hbf58_476d_1ce4_e5b9) ^ 64'h2545_f491_4f6c_dd1d;
      if (state == '0) begin
        state = 64'h1;
      end
      void'(next());
      void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32] ^ state[31:0];
    endfunction

    // Value in [low, high]
    function int unsigned range(input int unsigned low, input int unsigned high);
      if (high <= low) begin
        return low;
      end
      return low + (next() % (high - low + 1));
    endfunction

    function bit percent(input int unsigned chance);
      return (next() % 100) < chance;
    endfunction
  endclass

  // Line parsing

  // Character codes, because not every simulator reads every string escape
  localparam byte CHAR_TAB = 8'd9;
  localparam byte CHAR_LINE_FEED = 8'd10;
  localparam byte CHAR_CARRIAGE_RETURN = 8'd13;
  localparam byte CHAR_SPACE = 8'd32;

  function automatic bit is_space(input byte character);
    return (character == CHAR_SPACE) || (character == CHAR_TAB) || (character == CHAR_LINE_FEED)
        || (character == CHAR_CARRIAGE_RETURN);
  endfunction

  function automatic void split_words(input string line, output string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line.getc(i))) begin
        if (start >= 0) begin
          words.push_back(line.substr(start, i - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // Hex word of up to 64 digits, no prefix
  function automatic bit parse_hex(input string text, output logic [DATA_W-1:0] value);
    byte character;
    logic [3:0] digit;
    value = '0;
    if (text.len() == 0 || text.len() > DATA_W / 4) begin
      return 1'b0;
    end
    for (int i = 0; i < text.len(); i++) begin
      character = text.getc(i);
      if (character >= "0" && character <= "9") begin
        digit = 4'(32'(character) - 32'("0"));
      end else if (character >= "a" && character <= "f") begin
        digit = 4'(32'(character) - 32'("a") + 10);
      end else if (character >= "A" && character <= "F") begin
        digit = 4'(32'(character) - 32'("A") + 10);
      end else begin
        return 1'b0;
      end
      value = {value[DATA_W-5:0], digit};
    end
    return 1'b1;
  endfunction

  function automatic bit parse_dec(input string text, output longint unsigned value);
    byte character;
    value = 0;
    if (text.len() == 0 || text.len() > 18) begin
      return 1'b0;
    end
    for (int i = 0; i < text.len(); i++) begin
      character = text.getc(i);
      if (character < "0" || character > "9") begin
        return 1'b0;
      end
      value = value * 10 + 64'(character) - 64'("0");
    end
    return 1'b1;
  endfunction

  // Next line of a file without its newline; zero at the end of the file
  function automatic bit read_line(input int file, output string line);
    int count;
    line  = "";
    count = $fgets(line, file);
    if (count <= 0) begin
      return 1'b0;
    end
    while (line.len() > 0 && is_space(
        line.getc(line.len() - 1)
    )) begin
      line = line.substr(0, line.len() - 2);
    end
    return 1'b1;
  endfunction

  function automatic logic [DATA_W-1:0] strobe_bits(input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] bits;
    for (int i = 0; i < STRB_W; i++) begin
      bits[8*i+:8] = {8{strobe[i]}};
    end
    return bits;
  endfunction

  function automatic string status_name(input logic [7:0] status);
    case (status)
      8'h00:   return "OK";
      8'h01:   return "ILLEGAL";
      8'h02:   return "DESC_ERROR";
      8'h03:   return "BUS_ERROR";
      8'h04:   return "ABORTED";
      default: return $sformatf("0x%02x", status);
    endcase
  endfunction

endpackage
