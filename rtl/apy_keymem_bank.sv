// One key bank: 256 lines of 512 bits in two single-port macros and an owner tag per line in
// flops. A request gets one access cycle, in which the tag is compared and the macros are read or
// written, and the next cycle zero-masks the read data into the response, so a foreign or free
// tag gives zeros and a fault after the same latency. Sweeps after reset and on a context release
// zero the lines and free their tags.
module apy_keymem_bank #(
    parameter int unsigned BANK = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // network ports
    input  apy_pkg::flit_t                      noc_bank_req_flit,
    input  logic                                noc_bank_req_valid,
    output logic                                bank_noc_req_credit,
    output apy_pkg::flit_t                      bank_noc_rsp_flit,
    output logic                                bank_noc_rsp_valid,
    input  logic                                noc_bank_rsp_credit,
    // sweeps
    input  logic                                key_bank_release_start,
    // held from the cycle after the start until busy falls
    input  logic           [apy_pkg::CTX_W-1:0] key_bank_release_ctx,
    output logic                                bank_key_release_busy,
    output logic                                bank_key_reset_busy
);

  import apy_pkg::*;

  localparam int unsigned FLIT_W = $bits(flit_t);
  localparam int unsigned LINES = KEY_LINES_PER_BANK;
  localparam int unsigned INDEX_W = $clog2(LINES);
  localparam int unsigned BANK_BITS = $clog2(KEY_BANKS);
  localparam int unsigned RX_COUNT_W = $clog2(BANK_RX_DEPTH + 1);
  localparam int unsigned RSP_DEPTH = 2;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_CREDIT_W = $clog2(NOC_IN_DEPTH + 1);

  typedef struct packed {
    flit_hdr_t         hdr;
    logic [LINE_W-1:0] data;
  } response_t;

  // Receive FIFO, bypassed when empty
  logic                                               rx_push_valid;
  logic                                               rx_push_ready;
  logic                                               rx_pop_valid;
  logic                                               rx_pop_ready;
  flit_t                                              rx_pop_flit;
  logic      [$clog2(BANK_RX_DEPTH+1)-1:0]            rx_count;
  logic      [$clog2(BANK_RX_DEPTH+1)-1:0]            rx_count_next;
  logic                                               rx_held_q;
  // Read by the bound checker only, because response room keeps the queue from overflowing
  // verilator lint_off UNUSEDSIGNAL
  logic                                               rsp_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  flit_t                                              head_flit;
  logic                                               head_valid;
  logic                                               head_read;
  logic                                               head_write_low;
  logic                                               head_write_high;
  logic      [                INDEX_W-1:0]            head_index;
  logic                                               head_take;
  logic                                               bank_credit_q;

  // Access stage
  logic      [                  LINES-1:0][CTX_W-1:0] tags_q;
  logic      [                  CTX_W-1:0]            access_tag;
  logic                                               access_wanted;
  logic                                               access_take;
  logic                                               read_hit;
  logic                                               write_ok;
  logic                                               response_room;
  logic                                               ram_enable;
  logic                                               ram_write;
  logic      [                INDEX_W-1:0]            ram_index;
  logic      [                 BEAT_W-1:0]            ram_low_write_data;
  logic      [                 BEAT_W-1:0]            ram_high_write_data;
  logic      [                 BEAT_W-1:0]            ram_low_read_data;
  logic      [                 BEAT_W-1:0]            ram_high_read_data;
  logic                                               tag_write;
  logic      [                  CTX_W-1:0]            tag_value;
  logic                                               tag_write_q;
  logic      [                INDEX_W-1:0]            tag_index_q;
  logic      [                  CTX_W-1:0]            tag_value_q;

  // Low half of a line write
  logic                                               low_valid_q;
  logic      [                       15:0]            low_addr_q;
  logic      [                  CTX_W-1:0]            low_ctx_q;
  logic      [                 BEAT_W-1:0]            low_data_q;
  logic      [                INDEX_W-1:0]            low_index;
  logic      [                  CTX_W-1:0]            low_line_tag;
  logic                                               low_line_ok;
  logic                                               low_match;

  // Sweeps
  logic                                               reset_sweep_q;
  logic                                               release_sweep_q;
  logic      [                INDEX_W-1:0]            sweep_index_q;
  logic                                               sweep_turn_q;
  logic                                               sweep_match;
  logic                                               sweep_grant;
  logic                                               sweep_step;
  logic                                               sweep_start;
  logic      [                INDEX_W-1:0]            sweep_next_line;
  logic      [                  CTX_W-1:0]            next_line_tag;
  logic      [                  CTX_W-1:0]            sweep_tag;
  logic                                               sweep_moved_q;
  logic      [                  CTX_W-1:0]            sweep_stored_q;
  logic      [                  CTX_W-1:0]            sweep_next_stored_q;

  // Mask stage
  logic                                               valid_s1;
  logic                                               keep_s1;
  flit_hdr_t                                          hdr_s1;
  flit_hdr_t                                          access_hdr;
  response_t                                          masked_s1;

  // Response queue and output register
  logic                                               rsp_push_valid;
  logic                                               rsp_pop_valid;
  logic                                               rsp_pop_ready;
  response_t                                          rsp_pop_entry;
  logic      [            RSP_COUNT_W-1:0]            rsp_count;
  response_t                                          next_entry;
  logic                                               next_valid;
  logic                                               next_two;
  logic                                               send_first;
  logic                                               send_second;
  logic                                               second_pending_q;
  logic      [                 BEAT_W-1:0]            second_data_q;
  logic                                               rsp_credit_available;
  logic      [           RSP_CREDIT_W-1:0]            rsp_credits;
  logic                                               out_valid_q;
  flit_t                                              out_flit_q;

  // Stored tag of a line with the pending tag write applied. Every input is an argument,
  // because a continuous assignment evaluates a function again only when an argument changes.
  function automatic logic [CTX_W-1:0] current_tag(
      input logic pending, input logic [INDEX_W-1:0] pending_index,
      input logic [CTX_W-1:0] pending_value, input logic [INDEX_W-1:0] index,
      input logic [CTX_W-1:0] stored);
    return (pending && (pending_index == index)) ? pending_value : stored;
  endfunction

  // Receive path
  apy_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(BANK_RX_DEPTH)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_push_valid),
      .push_ready(rx_push_ready),
      .push_data (noc_bank_req_flit),
      .pop_valid (rx_pop_valid),
      .pop_ready (rx_pop_ready),
      .pop_data  (rx_pop_flit),
      .count     (rx_count)
  );

  // The header of the head flit is picked by a copy of the FIFO's occupancy, so that the wide
  // select of the data bits stays off the tag path
  assign rx_count_next = rx_count + RX_COUNT_W'(rx_push_valid && rx_push_ready) -
      RX_COUNT_W'(rx_pop_valid && rx_pop_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_held_q <= 1'b0;
    end else begin
      rx_held_q <= (rx_count_next != '0);
    end
  end

  assign head_valid = rx_held_q || noc_bank_req_valid;
  assign head_flit.hdr = rx_held_q ? rx_pop_flit.hdr : noc_bank_req_flit.hdr;
  assign head_flit.data = rx_pop_valid ? rx_pop_flit.data : noc_bank_req_flit.data;
  assign head_read = (head_flit.hdr.ftype == FLIT_KEY_RD);
  assign head_write_low = (head_flit.hdr.ftype == FLIT_KEY_WR) && !head_flit.hdr.last;
  assign head_write_high = (head_flit.hdr.ftype == FLIT_KEY_WR) && head_flit.hdr.last;
  assign head_index = head_flit.hdr.addr[BANK_BITS+:INDEX_W];

  // Nothing leaves the receive FIFO during the reset sweep. The low flit of a write only fills
  // its register and other flit types are dropped, so neither needs the access cycle.
  assign head_take = head_valid && !reset_sweep_q &&
      (access_take || !(head_read || head_write_high));
  assign rx_pop_ready = head_take && rx_pop_valid;
  assign rx_push_valid = noc_bank_req_valid && !(head_take && !rx_pop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_credit_q <= 1'b0;
    end else begin
      bank_credit_q <= head_take;
    end
  end

  assign bank_noc_req_credit = bank_credit_q;

  // Access arbitration. The sweep takes the bank only for lines of the released context, and
  // a waiting sweep wins the next cycle, so it gets at least every other cycle under traffic.
  // A request that meets the sweep on one line is ordered by the access cycle. Ahead of the
  // sweep step it sees the old owner (a foreign write is dropped), and after it the line is free,
  // so a read faults and a write of any context takes the line. A wanted access loses only to a
  // waiting sweep, and access_take says so directly to keep the heavily loaded sweep_grant off
  // the receive path.
  assign response_room = (32'(rsp_count) + 32'(valid_s1)) < RSP_DEPTH;
  assign access_wanted = head_valid && (head_read || head_write_high) && response_room &&
      !reset_sweep_q;
  assign sweep_match = release_sweep_q && (sweep_tag == key_bank_release_ctx);
  assign sweep_grant = reset_sweep_q || (sweep_match && (sweep_turn_q || !access_wanted));
  assign access_take = access_wanted && !(sweep_match && sweep_turn_q);
  assign sweep_step = reset_sweep_q || (release_sweep_q && (!sweep_match || sweep_grant));

  // Tag check. A write is kept only on a free or own line and when both of its flits carry one
  // address and context. Context 0 owns nothing, so it neither reads nor writes a line.
  assign access_tag = current_tag(
      tag_write_q, tag_index_q, tag_value_q, head_index, tags_q[head_index]
  );
  assign read_hit = (head_flit.hdr.ctx != '0) && (access_tag == head_flit.hdr.ctx);

  // A write is checked against the line of its low flit, which is held in registers, and then
  // only has to match the high flit's address and context. This keeps the tag array read off
  // the macro enable. When both flits match, the two lines and contexts are the same.
  assign low_index = low_addr_q[BANK_BITS+:INDEX_W];
  assign low_line_tag = current_tag(
      tag_write_q, tag_index_q, tag_value_q, low_index, tags_q[low_index]
  );
  assign low_line_ok = (low_ctx_q != '0) && ((low_line_tag == '0) || (low_line_tag == low_ctx_q));
  assign low_match = (low_addr_q == head_flit.hdr.addr) && (low_ctx_q == head_flit.hdr.ctx);
  assign write_ok = low_valid_q && low_line_ok && low_match;

  // Macro access
  assign ram_enable = sweep_grant || (access_take && (head_read || write_ok));
  assign ram_write = sweep_grant || head_write_high;
  assign ram_index = sweep_grant ? sweep_index_q : head_index;
  assign ram_low_write_data = low_data_q & {BEAT_W{!sweep_grant}};
  assign ram_high_write_data = head_flit.data & {BEAT_W{!sweep_grant}};

  apy_ram_1rw #(
      .DEPTH(LINES),
      .WIDTH(BEAT_W)
  ) u_ram_low (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(ram_write),
      .addr        (ram_index),
      .write_data  (ram_low_write_data),
      .read_data   (ram_low_read_data)
  );

  apy_ram_1rw #(
      .DEPTH(LINES),
      .WIDTH(BEAT_W)
  ) u_ram_high (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(ram_write),
      .addr        (ram_index),
      .write_data  (ram_high_write_data),
      .read_data   (ram_high_read_data)
  );

  // Tags. A tag write lands one cycle after its access cycle, because the write decision comes
  // too late to fan out to every tag flop. Reads in that cycle take the pending value instead.
  assign tag_write = sweep_grant || (access_take && head_write_high && write_ok);
  assign tag_value = sweep_grant ? '0 : head_flit.hdr.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_q <= 1'b0;
    end else begin
      tag_write_q <= tag_write;
    end
  end

  // Index and value load in every cycle and count only under tag_write_q
  always_ff @(posedge clk) begin
    tag_index_q <= ram_index;
    tag_value_q <= tag_value;
  end

  for (genvar l = 0; l < LINES; l++) begin : g_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tags_q[l] <= '0;
      end else if (tag_write_q && (tag_index_q == INDEX_W'(l))) begin
        tags_q[l] <= tag_value_q;
      end
    end
  end

  // Low half of a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
    end else if (head_take && (head_write_low || head_write_high)) begin
      low_valid_q <= head_write_low;
    end
  end

  // A low flit is always taken outside the reset sweep, and spelling out that condition keeps
  // the access arbitration off the enables of the wide data register
  always_ff @(posedge clk) begin
    if (head_valid && !reset_sweep_q && head_write_low) begin
      low_addr_q <= head_flit.hdr.addr;
      low_ctx_q  <= head_flit.hdr.ctx;
      low_data_q <= head_flit.data;
    end
  end

  // Sweep walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sweep_q <= 1'b1;
      release_sweep_q <= 1'b0;
      sweep_index_q <= '0;
      sweep_turn_q <= 1'b0;
    end else begin
      if (sweep_step) begin
        sweep_index_q <= sweep_index_q + 1'b1;
        if (sweep_index_q == INDEX_W'(LINES - 1)) begin
          reset_sweep_q   <= 1'b0;
          release_sweep_q <= 1'b0;
        end
      end else if (sweep_start) begin
        release_sweep_q <= 1'b1;
        sweep_index_q   <= '0;
      end
      sweep_turn_q <= sweep_match && !sweep_grant;
    end
  end

  // Tag of the line under the sweep. A read of the whole tag array comes too late for the
  // arbitration, so two registers follow the stored tags of that line and the next, and the
  // pending tag write is applied as for an access. Both load in every cycle from registered
  // indexes, and the late step decision only loads sweep_moved_q, which picks between them in
  // the next cycle. Otherwise synthesis folds the step into the index of the tag array read.
  // An idle bank rests on line 0 and follows its tag, so a sweep start needs no read of its own.
  assign sweep_start = key_bank_release_start && !reset_sweep_q && !release_sweep_q;
  assign sweep_next_line = sweep_index_q + 1'b1;
  assign sweep_tag = current_tag(
      tag_write_q,
      tag_index_q,
      tag_value_q,
      sweep_index_q,
      sweep_moved_q ? sweep_next_stored_q : sweep_stored_q
  );
  assign next_line_tag = current_tag(
      tag_write_q, tag_index_q, tag_value_q, sweep_next_line, tags_q[sweep_next_line]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_moved_q       <= 1'b0;
      sweep_stored_q      <= '0;
      sweep_next_stored_q <= '0;
    end else begin
      sweep_moved_q       <= sweep_step;
      sweep_stored_q      <= sweep_tag;
      sweep_next_stored_q <= next_line_tag;
    end
  end

  assign bank_key_reset_busy   = reset_sweep_q;
  assign bank_key_release_busy = release_sweep_q;

  // Response header, built in the access cycle
  always_comb begin
    access_hdr       = head_flit.hdr;
    access_hdr.src   = bank_node(4'(BANK));
    access_hdr.dst   = head_flit.hdr.src;
    access_hdr.ftype = head_read ? FLIT_KEY_RD_DATA : FLIT_KEY_WR_ACK;
    access_hdr.fault = head_read ? !read_hit : !write_ok;
    access_hdr.last  = !head_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= access_take;
    end
  end

  always_ff @(posedge clk) begin
    if (access_take) begin
      hdr_s1  <= access_hdr;
      keep_s1 <= head_read && read_hit;
    end
  end

  // Zero mask, also clears the unknown read port after a write
  assign masked_s1.hdr  = hdr_s1;
  assign masked_s1.data = {ram_high_read_data, ram_low_read_data} & {LINE_W{keep_s1}};

  // Response queue, bypassed when empty
  apy_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push_valid),
      .push_ready(rsp_push_ready),
      .push_data (masked_s1),
      .pop_valid (rsp_pop_valid),
      .pop_ready (rsp_pop_ready),
      .pop_data  (rsp_pop_entry),
      .count     (rsp_count)
  );

  assign next_valid = rsp_pop_valid || valid_s1;
  assign next_entry = rsp_pop_valid ? rsp_pop_entry : masked_s1;
  assign next_two = is_two_flit(next_entry.hdr.ftype);
  assign send_second = second_pending_q;
  assign send_first = !second_pending_q && next_valid &&
      (next_two ? (rsp_credits >= RSP_CREDIT_W'(2)) : rsp_credit_available);
  assign rsp_pop_ready = send_first && rsp_pop_valid;
  assign rsp_push_valid = valid_s1 && !(send_first && !rsp_pop_valid);

  apy_credit_tx #(
      .DEPTH(NOC_IN_DEPTH)
  ) u_rsp_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (send_first || send_second),
      .credit_return(noc_bank_rsp_credit),
      .available    (rsp_credit_available),
      .credits      (rsp_credits)
  );

  // Output register, the second flit of a line follows the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      second_pending_q <= 1'b0;
    end else begin
      out_valid_q <= send_first || send_second;
      second_pending_q <= send_first && next_two;
    end
  end

  always_ff @(posedge clk) begin
    if (send_second) begin
      out_flit_q.hdr.last <= 1'b1;
      out_flit_q.data <= second_data_q;
    end else if (send_first) begin
      out_flit_q.hdr  <= next_entry.hdr;
      out_flit_q.data <= next_entry.data[BEAT_W-1:0];
      second_data_q   <= next_entry.data[LINE_W-1:BEAT_W];
    end
  end

  assign bank_noc_rsp_flit  = out_flit_q;
  assign bank_noc_rsp_valid = out_valid_q;

endmodule
