// Checks that no burst of a later instruction issues once a job's failing transfer is answered in error
module tb_quiet_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] m_axi_awid,
    input logic [63:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [ 3:0] m_axi_bid,
    input logic [ 1:0] m_axi_bresp,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 3:0] m_axi_arid,
    input logic [63:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 3:0] m_axi_rid,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready
);
  import tb_pkg::*;

  typedef struct {
    logic [63:0]     failing_low;
    logic [63:0]     failing_high;
    logic [63:0]     low;
    logic [63:0]     high;
    int unsigned     line;
    bit              armed;
    bit              answered;
    longint unsigned armed_at;
  } range_t;

  typedef struct {
    logic [63:0] low;
    logic [63:0] high;
  } span_t;

  range_t ranges[$];

  // Host range of the burst outstanding on each ID
  span_t read_span[AXI_IDS];
  span_t write_span[AXI_IDS];

  // Cycle in which the address now offered was first offered
  longint unsigned ar_offered_at;
  longint unsigned aw_offered_at;
  bit ar_waiting;
  bit aw_waiting;

  function automatic bit load(input string folder);
    int file;
    int number;
    string line;
    string words[$];
    logic [255:0] value[4];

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
      if (words.size() != 4 || !parse_hex(
              words[0], value[0]
          ) || !parse_hex(
              words[1], value[1]
          ) || !parse_hex(
              words[2], value[2]
          ) || !parse_hex(
              words[3], value[3]
          ) || value[0] > value[1] || value[2] > value[3] || value[1][255:64] != 0 ||
              value[3][255:64] != 0) begin
        fail($sformatf("quiet.txt line %0d not understood: %s", number, line));
        $fclose(file);
        return 1'b0;
      end
      ranges.push_back('{failing_low: value[0][63:0], failing_high: value[1][63:0],
                       low: value[2][63:0], high: value[3][63:0], line: number, armed: 1'b0,
                       answered: 1'b0, armed_at: 0});
    end
    $fclose(file);
    if (ranges.size() != 0) begin
      note($sformatf("quiet ranges: %0d", ranges.size()));
    end
    return 1'b1;
  endfunction

  function automatic span_t burst_span(input logic [63:0] address, input logic [7:0] length);
    return '{low: address, high: address + 64'((int'(length) + 1) * BEAT_BYTES - 1)};
  endfunction

  function automatic bit overlaps(input span_t span, input logic [63:0] low,
                                  input logic [63:0] high);
    return span.low <= high && span.high >= low;
  endfunction

  // A burst first offered after an armed range's error response may not touch it
  function automatic void check_burst(input string kind, input span_t span,
                                      input longint unsigned offered_at);
    foreach (ranges[i]) begin
      if (ranges[i].armed && offered_at > ranges[i].armed_at && overlaps(
              span, ranges[i].low, ranges[i].high
          )) begin
        fail($sformatf(
             "%s burst at 0x%016x offered %0d cycles after the error response of the transfer at 0x%016x (quiet.txt line %0d)",
             kind,
             span.low,
             offered_at - ranges[i].armed_at,
             ranges[i].failing_low,
             ranges[i].line
             ));
      end
    end
  endfunction

  function automatic void arm(input span_t span);
    foreach (ranges[i]) begin
      if (!ranges[i].armed && overlaps(span, ranges[i].failing_low, ranges[i].failing_high)) begin
        ranges[i].armed = 1'b1;
        ranges[i].answered = 1'b1;
        ranges[i].armed_at = cycle_count;
        note($sformatf(
             "error response at 0x%016x: 0x%016x to 0x%016x kept quiet",
             span.low,
             ranges[i].low,
             ranges[i].high
             ));
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      foreach (ranges[i]) begin
        ranges[i].armed = 1'b0;
      end
    end else begin : sample
      span_t read_failed;
      span_t write_failed;
      bit read_error;
      bit write_error;

      // Responses name their burst before this cycle's addresses take an ID
      read_error   = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];
      write_error  = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];
      read_failed  = read_span[m_axi_rid];
      write_failed = write_span[m_axi_bid];

      if (m_axi_arvalid && m_axi_arready) begin
        check_burst("read", burst_span(m_axi_araddr, m_axi_arlen),
                    ar_waiting ? ar_offered_at : cycle_count);
        read_span[m_axi_arid] = burst_span(m_axi_araddr, m_axi_arlen);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        check_burst("write", burst_span(m_axi_awaddr, m_axi_awlen),
                    aw_waiting ? aw_offered_at : cycle_count);
        write_span[m_axi_awid] = burst_span(m_axi_awaddr, m_axi_awlen);
      end

      // An address offered and not taken must stay until it is, so it was issued when first offered
      if (m_axi_arvalid && !m_axi_arready && !ar_waiting) begin
        ar_offered_at <= cycle_count;
      end
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      if (m_axi_awvalid && !m_axi_awready && !aw_waiting) begin
        aw_offered_at <= cycle_count;
      end
      aw_waiting <= m_axi_awvalid && !m_axi_awready;

      if (read_error) begin
        arm(read_failed);
      end
      if (write_error) begin
        arm(write_failed);
      end
    end
  end

  // Every listed transfer must have been answered in error, or nothing was checked
  function automatic void finish();
    foreach (ranges[i]) begin
      if (!ranges[i].answered) begin
        fail($sformatf(
             "quiet.txt line %0d: the transfer at 0x%016x never had an error response",
             ranges[i].line,
             ranges[i].failing_low
             ));
      end
    end
  endfunction

endmodule
