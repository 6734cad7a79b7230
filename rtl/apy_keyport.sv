// The key port runs KLOAD and KSTORE against the key memory, one command at a time.
// KLOAD sends a line read only once room for both response flits is reserved in the
// receive FIFO, and parks each response flit's words until their banks free. KSTORE
// gathers a line's eight words in one of two assembly buffers and sends it as a
// two-flit write. The command is done when every response is in and every word has landed.
module apy_keyport
  import apy_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // sequencer
    input  logic                                       seq_key_cmd_valid,
    output logic                                       key_seq_cmd_ready,
    input  key_cmd_t                                   seq_key_cmd,
    output logic                                       key_seq_done_valid,
    output cmd_done_t                                  key_seq_done,
    output logic                                       key_seq_idle,
    input  logic      [           3:0]                 seq_key_log2n,
    input  logic      [     CTX_W-1:0]                 seq_key_ctx,
    input  logic                                       seq_key_job_id,
    // network, requests out
    output flit_t                                      core_noc_req_flit,
    output logic                                       core_noc_req_valid,
    input  logic                                       noc_core_req_credit,
    // network, responses in
    input  flit_t                                      noc_core_rsp_flit,
    input  logic                                       noc_core_rsp_valid,
    output logic                                       core_noc_rsp_credit,
    // scratchpad write port
    output logic      [SPAD_BANKS-1:0]                 key_spad_wr_req,
    output logic      [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_wr_row,
    output logic      [SPAD_BANKS-1:0][    WORD_W-1:0] key_spad_wr_data,
    input  logic      [SPAD_BANKS-1:0]                 spad_key_wr_grant,
    // scratchpad read port
    output logic      [SPAD_BANKS-1:0]                 key_spad_rd_req,
    output logic      [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_rd_row,
    input  logic      [SPAD_BANKS-1:0]                 spad_key_rd_grant,
    input  logic      [SPAD_BANKS-1:0][    WORD_W-1:0] spad_rd_data
);

  localparam int unsigned FLIT_WORDS = BEAT_W / WORD_W;
  localparam int unsigned LINE_WORDS = LINE_W / WORD_W;
  localparam int unsigned POSITION_W = $clog2(FLIT_WORDS);
  localparam int unsigned BANK_W = $clog2(SPAD_BANKS);
  localparam int unsigned WORD_INDEX_W = $clog2(MAX_N / 2);
  localparam int unsigned LINE_INDEX_W = $clog2(MAX_N / 16);
  localparam int unsigned LINE_COUNT_W = LINE_INDEX_W + 1;
  localparam int unsigned FAULT_COUNT_W = 16;
  localparam int unsigned ROOM_W = $clog2(CORE_INIT_RX_DEPTH + 1);
  localparam int unsigned REQ_CREDIT_W = $clog2(NOC_IN_DEPTH + 1);
  localparam int unsigned ASM_ENTRIES = 2;
  localparam int unsigned ASM_PTR_W = $clog2(ASM_ENTRIES);
  localparam int unsigned ASM_COUNT_W = $clog2(ASM_ENTRIES + 1);

  // Read only by the bound checker, so lint would call them unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_push_ready;
  logic [ROOM_W-1:0] rx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header fields and reserved bits that this port ignores
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BANK_W-1:0] word_bank(input logic [WORD_INDEX_W-1:0] word);
    return word[2:0] ^ word[5:3] ^ word[8:6] ^ {1'b0, word[10:9]};
  endfunction

  // Command
  logic cmd_active_q;
  logic cmd_store_q;
  logic [1:0] cmd_slot_q;
  logic [KEY_LINE_W-1:0] cmd_line_q;
  logic [3:0] cmd_tag_q;
  logic cmd_job_id_q;
  logic [CTX_W-1:0] cmd_ctx_q;
  logic [LINE_COUNT_W-1:0] cmd_lines_q;
  logic [LINE_COUNT_W-1:0] issue_count_q;
  logic [LINE_COUNT_W-1:0] done_count_q;
  logic cmd_accept;
  logic cmd_finish;
  logic done_valid_q;
  cmd_done_t done_q;

  // Faults
  logic [FAULT_COUNT_W-1:0] fault_count_q;
  logic fault_line_valid_q;
  logic [KEY_LINE_W-1:0] fault_line_q;
  logic half_fault_q;
  logic line_done;
  logic line_fault;
  logic fault_line_lower;

  // Request output
  logic load_issue;
  logic store_first;
  logic store_second_q;
  logic req_send;
  logic req_credit_available;
  logic [REQ_CREDIT_W-1:0] req_credits;
  logic [KEY_LINE_W-1:0] next_line;
  logic req_valid_q;
  flit_t req_flit_q;

  // Response FIFO and reservation
  logic [LINE_INDEX_W-1:0] rx_push_index;
  logic [LINE_INDEX_W+$bits(flit_t)-1:0] rx_head_entry;
  flit_t rx_head;
  logic [FLIT_WORDS-1:0][WORD_W-1:0] head_words;
  logic rx_head_valid;
  logic rx_pop;
  logic [ROOM_W-1:0] rx_room_q;
  logic rsp_credit_q;
  logic head_is_data;
  logic head_is_ack;
  logic head_is_other;
  logic [LINE_INDEX_W-1:0] head_index;
  logic [SPAD_BANKS-1:0] head_banks;
  logic [SPAD_BANKS-1:0][POSITION_W-1:0] head_position;
  logic data_take;

  // Parked write words, one per bank
  logic [SPAD_BANKS-1:0] wr_valid_q;
  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] wr_row_q;
  logic [SPAD_BANKS-1:0][WORD_W-1:0] wr_data_q;

  // Store read stage and return
  logic [SPAD_BANKS-1:0] rd_pending_q;
  logic [LINE_INDEX_W-1:0] rd_index_q;
  logic [ASM_PTR_W-1:0] rd_entry_q;
  logic [BANK_W-1:0] rd_digit;
  logic rd_free;
  logic rd_start;
  logic [ASM_ENTRIES-1:0] rd_entry_hot;
  logic [SPAD_BANKS-1:0] rd_digit_hot;
  logic [SPAD_BANKS-1:0] ret_valid;
  logic [ASM_ENTRIES+SPAD_BANKS-1:0] ret_info;
  logic [ASM_ENTRIES-1:0] ret_entry_hot;
  logic [SPAD_BANKS-1:0] ret_digit_hot;
  logic [LINE_WORDS-1:0] ret_word_valid;
  logic [LINE_WORDS-1:0][WORD_W-1:0] ret_word_data;

  // Line assembly
  logic [WORD_W-1:0] asm_word_q[ASM_ENTRIES][LINE_WORDS];
  logic [ASM_ENTRIES-1:0][LINE_WORDS-1:0] asm_have_q;
  logic [KEY_LINE_W-1:0] asm_line_q[ASM_ENTRIES];
  logic [ASM_PTR_W-1:0] asm_alloc_ptr_q;
  logic [ASM_PTR_W-1:0] asm_send_ptr_q;
  logic [ASM_COUNT_W-1:0] asm_used_q;

  // Command accept and finish
  assign key_seq_cmd_ready = !cmd_active_q;
  assign key_seq_idle = !cmd_active_q;
  assign cmd_accept = seq_key_cmd_valid && !cmd_active_q;
  assign cmd_finish = cmd_active_q && (done_count_q == cmd_lines_q) && (wr_valid_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_active_q  <= 1'b0;
      cmd_store_q   <= 1'b0;
      cmd_slot_q    <= '0;
      cmd_line_q    <= '0;
      cmd_tag_q     <= '0;
      cmd_job_id_q  <= 1'b0;
      cmd_ctx_q     <= '0;
      cmd_lines_q   <= '0;
      issue_count_q <= '0;
      done_count_q  <= '0;
      done_valid_q  <= 1'b0;
    end else begin
      done_valid_q <= cmd_finish;
      if (cmd_accept) begin
        cmd_active_q  <= 1'b1;
        cmd_store_q   <= seq_key_cmd.store;
        cmd_slot_q    <= seq_key_cmd.slot;
        cmd_line_q    <= seq_key_cmd.line;
        cmd_tag_q     <= seq_key_cmd.tag;
        cmd_job_id_q  <= seq_key_job_id;
        cmd_ctx_q     <= seq_key_ctx;
        cmd_lines_q   <= LINE_COUNT_W'(1'b1) << (seq_key_log2n - 4'd4);
        issue_count_q <= '0;
        done_count_q  <= '0;
      end else begin
        if (cmd_finish) cmd_active_q <= 1'b0;
        if (load_issue || rd_start) issue_count_q <= issue_count_q + 1'b1;
        if (line_done) done_count_q <= done_count_q + 1'b1;
      end
    end
  end

  // Fault record of the running command. Responses of different banks can pass each other, so
  // the lowest faulting line is kept rather than the first to arrive.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_count_q      <= '0;
      fault_line_valid_q <= 1'b0;
      fault_line_q       <= '0;
      half_fault_q       <= 1'b0;
    end else if (cmd_accept) begin
      fault_count_q      <= '0;
      fault_line_valid_q <= 1'b0;
      fault_line_q       <= '0;
      half_fault_q       <= 1'b0;
    end else begin
      if (data_take && !head_hdr.last) half_fault_q <= head_hdr.fault;
      if (line_fault) begin
        if (fault_count_q != '1) fault_count_q <= fault_count_q + 1'b1;
        if (!fault_line_valid_q || fault_line_lower) begin
          fault_line_valid_q <= 1'b1;
          fault_line_q       <= head_hdr.addr[KEY_LINE_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_finish) begin
      done_q.tag              <= cmd_tag_q;
      done_q.job_id           <= cmd_job_id_q;
      done_q.error            <= 1'b0;
      done_q.fault_count      <= fault_count_q;
      done_q.fault_line_valid <= fault_line_valid_q;
      done_q.fault_line       <= fault_line_q;
    end
  end

  assign key_seq_done_valid = done_valid_q;
  assign key_seq_done = done_q;

  // Requests
  assign next_line = cmd_line_q + KEY_LINE_W'(issue_count_q);
  assign load_issue = cmd_active_q && !cmd_store_q && (issue_count_q != cmd_lines_q)
      && req_credit_available && (rx_room_q >= ROOM_W'(2'd2));

  // A key write goes out as two flits on consecutive cycles, so both credits are
  // taken up front and the acknowledgement slot is reserved with the first flit.
  assign store_first = !store_second_q && (asm_used_q != '0) && (&asm_have_q[asm_send_ptr_q])
      && (req_credits >= REQ_CREDIT_W'(2'd2)) && (rx_room_q != '0);
  assign req_send = load_issue || store_first || store_second_q;

  apy_credit_tx #(
      .DEPTH(NOC_IN_DEPTH)
  ) u_req_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (req_send),
      .credit_return(noc_core_req_credit),
      .available    (req_credit_available),
      .credits      (req_credits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      store_second_q <= 1'b0;
    end else begin
      req_valid_q    <= req_send;
      store_second_q <= store_first;
    end
  end

  always_ff @(posedge clk) begin
    if (req_send) begin
      req_flit_q.hdr.src    <= core_node(4'(CORE_ID));
      req_flit_q.hdr.ctx    <= cmd_ctx_q;
      req_flit_q.hdr.job_id <= cmd_job_id_q;
      req_flit_q.hdr.tag    <= cmd_tag_q;
      req_flit_q.hdr.fault  <= 1'b0;
      if (load_issue) begin
        req_flit_q.hdr.dst   <= bank_node(next_line[3:0]);
        req_flit_q.hdr.ftype <= FLIT_KEY_RD;
        req_flit_q.hdr.addr  <= 16'(next_line);
        req_flit_q.hdr.last  <= 1'b1;
        req_flit_q.data      <= '0;
      end else begin
        req_flit_q.hdr.dst   <= bank_node(asm_line_q[asm_send_ptr_q][3:0]);
        req_flit_q.hdr.ftype <= FLIT_KEY_WR;
        req_flit_q.hdr.addr  <= 16'(asm_line_q[asm_send_ptr_q]);
        req_flit_q.hdr.last  <= store_second_q;
        for (int unsigned e = 0; e < FLIT_WORDS; e++) begin
          req_flit_q.data[WORD_W*e+:WORD_W] <=
              asm_word_q[asm_send_ptr_q][store_second_q ? FLIT_WORDS + e : e];
        end
      end
    end
  end

  assign core_noc_req_valid = req_valid_q;
  assign core_noc_req_flit  = req_flit_q;

  // Response FIFO. The line index of a flit within the command is worked out as the flit
  // arrives and queued beside it, which keeps the subtraction off the paths from the head. A
  // command's responses all arrive and leave while its line is held.
  apy_fifo #(
      .WIDTH(LINE_INDEX_W + $bits(flit_t)),
      .DEPTH(CORE_INIT_RX_DEPTH)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(noc_core_rsp_valid),
      .push_ready(rx_push_ready),
      .push_data ({rx_push_index, noc_core_rsp_flit}),
      .pop_valid (rx_head_valid),
      .pop_ready (rx_pop),
      .pop_data  (rx_head_entry),
      .count     (rx_count)
  );

  assign rx_push_index = LINE_INDEX_W'(noc_core_rsp_flit.hdr.addr[KEY_LINE_W-1:0] - cmd_line_q);
  assign rx_head = rx_head_entry[$bits(flit_t)-1:0];
  assign head_hdr = rx_head.hdr;
  assign head_words = rx_head.data;
  assign head_is_data = rx_head_valid && (head_hdr.ftype == FLIT_KEY_RD_DATA);
  assign head_is_ack = rx_head_valid && (head_hdr.ftype == FLIT_KEY_WR_ACK);
  assign head_is_other = rx_head_valid && !head_is_data && !head_is_ack;
  assign head_index = rx_head_entry[$bits(flit_t)+:LINE_INDEX_W];

  // Flit 0 of a line carries words 8i to 8i+3, flit 1 words 8i+4 to 8i+7
  always_comb begin
    head_banks = '0;
    head_position = '0;
    for (int unsigned e = 0; e < FLIT_WORDS; e++) begin
      logic [BANK_W-1:0] bank;
      bank = word_bank({head_index, head_hdr.last, POSITION_W'(e)});
      head_banks[bank] = 1'b1;
      head_position[bank] = POSITION_W'(e);
    end
  end

  assign data_take = head_is_data && ((head_banks & wr_valid_q) == '0);
  assign rx_pop = data_take || head_is_ack || head_is_other;
  assign line_done = (data_take && head_hdr.last) || head_is_ack;
  assign line_fault = line_done && (head_hdr.fault || (head_is_data && half_fault_q));
  assign fault_line_lower = head_hdr.addr[KEY_LINE_W-1:0] < fault_line_q;

  // Every popped flit frees one reserved place and returns one network credit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_room_q    <= ROOM_W'(CORE_INIT_RX_DEPTH);
      rsp_credit_q <= 1'b0;
    end else begin
      rx_room_q <= rx_room_q - (load_issue ? ROOM_W'(2) : '0) - (store_first ? ROOM_W'(1) : '0)
          + (rx_pop ? ROOM_W'(1) : '0);
      rsp_credit_q <= rx_pop;
    end
  end

  assign core_noc_rsp_credit = rsp_credit_q;

  // Parked write words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
        if (data_take && head_banks[b]) wr_valid_q[b] <= 1'b1;
        else if (spad_key_wr_grant[b]) wr_valid_q[b] <= 1'b0;
      end
    end
  end

  // A faulting line lands as zeros whatever the bank returned. A free slot loads every cycle,
  // because data_take comes too late to fan out to every data flop, and a word that is taken
  // always finds its slot free.
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
      if (!wr_valid_q[b]) begin
        wr_row_q[b]  <= {cmd_slot_q, head_index};
        wr_data_q[b] <= head_hdr.fault ? '0 : head_words[head_position[b]];
      end
    end
  end

  assign key_spad_wr_req = wr_valid_q;
  assign key_spad_wr_row = wr_row_q;
  assign key_spad_wr_data = wr_data_q;

  // Store read stage, eight banks of one row per line
  assign rd_free = (rd_pending_q & ~spad_key_rd_grant) == '0;
  assign rd_start = cmd_active_q && cmd_store_q && (issue_count_q != cmd_lines_q)
      && rd_free && (asm_used_q != ASM_COUNT_W'(ASM_ENTRIES));
  assign rd_digit = rd_index_q[2:0] ^ rd_index_q[5:3] ^ {1'b0, rd_index_q[7:6]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_pending_q <= '0;
    else if (rd_start) rd_pending_q <= '1;
    else rd_pending_q <= rd_pending_q & ~spad_key_rd_grant;
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      rd_index_q <= issue_count_q[LINE_INDEX_W-1:0];
      rd_entry_q <= asm_alloc_ptr_q;
    end
  end

  assign key_spad_rd_req = rd_pending_q;
  always_comb begin
    for (int unsigned b = 0; b < SPAD_BANKS; b++) key_spad_rd_row[b] = {cmd_slot_q, rd_index_q};
  end

  // The entry and digit travel one-hot, because in binary their few bits fanned out to every
  // word of both assembly buffers and missed the clock
  always_comb begin
    for (int unsigned e = 0; e < ASM_ENTRIES; e++) rd_entry_hot[e] = (rd_entry_q == ASM_PTR_W'(e));
    for (int unsigned d = 0; d < SPAD_BANKS; d++) rd_digit_hot[d] = (rd_digit == BANK_W'(d));
  end

  apy_read_pipe #(
      .BANKS  (SPAD_BANKS),
      .LATENCY(SPAD_RD_LATENCY),
      .INFO_W (ASM_ENTRIES + SPAD_BANKS)
  ) u_read_pipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_valid  (spad_key_rd_grant & rd_pending_q),
      .read_info   ({rd_entry_hot, rd_digit_hot}),
      .return_valid(ret_valid),
      .return_info (ret_info)
  );

  assign {ret_entry_hot, ret_digit_hot} = ret_info;

  // Word w of the line comes from bank w ^ digit
  always_comb begin
    ret_word_valid = '0;
    ret_word_data  = '0;
    for (int unsigned w = 0; w < LINE_WORDS; w++) begin
      for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
        if (ret_digit_hot[BANK_W'(w)^BANK_W'(b)]) begin
          ret_word_valid[w] = ret_word_valid[w] | ret_valid[b];
          ret_word_data[w]  = ret_word_data[w] | spad_rd_data[b];
        end
      end
    end
  end

  // Line assembly, word w of line i coming from bank w ^ digit(i)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_have_q      <= '0;
      asm_alloc_ptr_q <= '0;
      asm_send_ptr_q  <= '0;
      asm_used_q      <= '0;
    end else begin
      if (store_second_q) begin
        asm_have_q[asm_send_ptr_q] <= '0;
        asm_send_ptr_q <= asm_send_ptr_q + 1'b1;
      end
      for (int unsigned e = 0; e < ASM_ENTRIES; e++) begin
        for (int unsigned w = 0; w < LINE_WORDS; w++) begin
          if (ret_entry_hot[e] && ret_word_valid[w]) asm_have_q[e][w] <= 1'b1;
        end
      end
      if (rd_start) asm_alloc_ptr_q <= asm_alloc_ptr_q + 1'b1;
      if (rd_start != store_second_q) begin
        asm_used_q <= rd_start ? asm_used_q + 1'b1 : asm_used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) asm_line_q[asm_alloc_ptr_q] <= next_line;
    for (int unsigned e = 0; e < ASM_ENTRIES; e++) begin
      for (int unsigned w = 0; w < LINE_WORDS; w++) begin
        if (ret_entry_hot[e] && ret_word_valid[w]) asm_word_q[e][w] <= ret_word_data[w];
      end
    end
  end

endmodule
