// Ring engine of the dispatcher. It keeps the pointers of the eight rings and
// drives the DMA control port with up to four descriptor reads and four
// completion writes in flight, each under a tag that its responses carry back
// in command order. A ring is fetched from only while every job it has fetched
// or is fetching still has a free completion entry reserved. Descriptors are
// handed over raw with their ring, and the consumer decodes and checks them.
module apy_dispatch_ring
  import apy_pkg::*;
  import apy_host_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // registers
    input  ring_cfg_t    [               RINGS-1:0] regs_disp_ring_cfg,
    input  logic         [               RINGS-1:0] regs_disp_enable_set,
    input  logic         [               RINGS-1:0] regs_disp_enable_clear,
    input  logic         [               RINGS-1:0] regs_disp_abort,
    output ring_status_t [               RINGS-1:0] disp_regs_ring_status,
    output logic         [               RINGS-1:0] disp_regs_compl_written,
    output logic         [               RINGS-1:0] disp_regs_ring_error,
    // DMA control port
    output logic                                    disp_dma_ctl_valid,
    input  logic                                    dma_disp_ctl_ready,
    output ctl_cmd_t                                disp_dma_ctl,
    input  logic                                    dma_disp_rsp_valid,
    input  ctl_rsp_t                                dma_disp_rsp,
    // descriptor buffer
    output logic                                    ring_buf_push_valid,
    output logic         [              LINE_W-1:0] ring_buf_push_desc,
    output logic         [              RING_W-1:0] ring_buf_push_ring,
    input  logic         [$clog2(DESC_DEPTH+1)-1:0] buf_ring_count,
    // completion queue
    input  logic                                    cq_ring_valid,
    output logic                                    ring_cq_pop,
    input  compl_entry_t                            cq_ring_entry,
    // abort state for the dispatcher
    output logic         [               RINGS-1:0] ring_aborting
);

  localparam logic [1:0] DESC_BEATS = 2'd2;
  localparam logic [1:0] COMPL_BEATS = 2'd1;
  localparam int unsigned TAGS = 4;
  localparam int unsigned TAG_INDEX_W = 2;
  localparam int unsigned HELD_W = 3;
  localparam int unsigned ROOM_W = $clog2(DESC_DEPTH + 1) + 1;

  typedef enum logic [1:0] {
    CTL_CHOOSE,
    CTL_LOOKUP,
    CTL_PREP,
    CTL_CMD
  } ctl_state_e;

  ctl_state_e                   ctl_state_q;
  logic                         ctl_write_q;
  logic       [     RING_W-1:0] ctl_ring_q;
  logic       [  CTL_TAG_W-1:0] ctl_tag_q;
  logic       [    COUNT_W-1:0] ctl_count_q;
  logic                         prefer_fetch_q;

  // Tag tables. Responses come back in command order, so each kind hands out
  // its tags in rotation and only the ring of each tag is kept.
  logic       [TAG_INDEX_W-1:0] read_next_q;
  logic       [     HELD_W-1:0] read_held_q;
  logic       [     RING_W-1:0] read_ring_q    [ TAGS];
  logic       [TAG_INDEX_W-1:0] write_next_q;
  logic       [     HELD_W-1:0] write_held_q;
  logic       [     RING_W-1:0] write_ring_q   [ TAGS];

  // Ring state
  logic       [      RINGS-1:0] enabled_q;
  logic       [      RINGS-1:0] aborting_q;
  logic       [      RINGS-1:0] error_q;
  logic       [    COUNT_W-1:0] sq_head_q      [RINGS];
  logic       [    COUNT_W-1:0] fetch_q        [RINGS];
  logic       [    COUNT_W-1:0] cq_tail_q      [RINGS];
  logic       [    COUNT_W-1:0] write_q        [RINGS];
  logic       [      RINGS-1:0] ring_active;
  logic       [      RINGS-1:0] ring_idle;
  logic       [      RINGS-1:0] fetch_ok_d;
  logic       [      RINGS-1:0] fetch_ok_q;
  logic       [      RINGS-1:0] read_chosen;
  logic       [      RINGS-1:0] write_chosen;
  logic       [      RINGS-1:0] head_advance;
  logic       [      RINGS-1:0] read_dropped;
  logic       [      RINGS-1:0] tail_advance;
  logic       [      RINGS-1:0] fetch_error;
  logic       [      RINGS-1:0] write_error;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    // The fetch rule reads the counters and size only
    /* verilator lint_off UNUSEDSIGNAL */
    ring_cfg_t               cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [COUNT_W-1:0] reserved;
    logic                    room;
    logic                    pending;
    logic                    abort_done;
    logic      [COUNT_W-1:0] fetch_up;
    logic      [COUNT_W-1:0] fetch_down;

    assign cfg = regs_disp_ring_cfg[ring];
    assign ring_active[ring] = enabled_q[ring] && !aborting_q[ring] && !error_q[ring];
    assign ring_idle[ring] = (fetch_q[ring] == sq_head_q[ring]) &&
        (sq_head_q[ring] == cq_tail_q[ring]);

    // Fetched or being fetched and not consumed by the host
    assign reserved = fetch_q[ring] - cfg.cq_head;
    assign room = (reserved & ~size_mask(cfg.size)) == '0;
    assign pending = cfg.sq_tail != fetch_q[ring];
    assign fetch_ok_d[ring] = ring_active[ring] && pending && room;
    assign abort_done = aborting_q[ring] && ring_idle[ring];

    // F + 1 and F - 1 are built bit by bit from the register alone. Written as adders, they
    // were merged by synthesis into one adder behind the late choice.
    for (genvar b = 0; b < COUNT_W; b++) begin : g_bit
      if (b == 0) begin : g_low
        assign fetch_up[b]   = !fetch_q[ring][b];
        assign fetch_down[b] = !fetch_q[ring][b];
      end else begin : g_high
        assign fetch_up[b]   = fetch_q[ring][b] ^ (&fetch_q[ring][b-1:0]);
        assign fetch_down[b] = fetch_q[ring][b] ^ !(|fetch_q[ring][b-1:0]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enabled_q[ring]  <= 1'b0;
        aborting_q[ring] <= 1'b0;
        error_q[ring]    <= 1'b0;
        sq_head_q[ring]  <= '0;
        fetch_q[ring]    <= '0;
        cq_tail_q[ring]  <= '0;
        write_q[ring]    <= '0;
        fetch_ok_q[ring] <= 1'b0;
      end else begin
        fetch_ok_q[ring] <= fetch_ok_d[ring];

        if (regs_disp_enable_set[ring]) enabled_q[ring] <= 1'b1;
        else if (regs_disp_enable_clear[ring] || abort_done) enabled_q[ring] <= 1'b0;

        if (regs_disp_abort[ring]) aborting_q[ring] <= 1'b1;
        else if (abort_done || regs_disp_enable_set[ring]) aborting_q[ring] <= 1'b0;

        if (regs_disp_enable_set[ring]) error_q[ring] <= 1'b0;
        else if (fetch_error[ring] || write_error[ring]) error_q[ring] <= 1'b1;

        // A choice and a drop of the same ring can meet, so F takes both
        if (regs_disp_enable_set[ring]) begin
          sq_head_q[ring] <= '0;
          fetch_q[ring]   <= '0;
          cq_tail_q[ring] <= '0;
          write_q[ring]   <= '0;
        end else begin
          if (head_advance[ring]) sq_head_q[ring] <= sq_head_q[ring] + 1'b1;
          if (read_chosen[ring] != read_dropped[ring]) begin
            fetch_q[ring] <= read_chosen[ring] ? fetch_up : fetch_down;
          end
          if (tail_advance[ring]) cq_tail_q[ring] <= cq_tail_q[ring] + 1'b1;
          if (write_chosen[ring]) write_q[ring] <= write_q[ring] + 1'b1;
        end
      end
    end

    assign disp_regs_ring_status[ring] = '{
            enabled: enabled_q[ring],
            idle: ring_idle[ring],
            error: error_q[ring],
            aborting: aborting_q[ring],
            sq_head: sq_head_q[ring],
            cq_tail: cq_tail_q[ring]
        };
  end

  assign ring_aborting = aborting_q;

  // Ring and command choice. A read needs a buffer entry for its descriptor,
  // counted from the read tags held and the entries already buffered.
  logic [ RINGS-1:0] fetch_request;
  // The ring engine uses the grant index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ RINGS-1:0] fetch_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_W-1:0] fetch_grant_index;
  logic              read_room;
  logic              write_room;
  logic              choose_write;
  logic              choose_fetch;

  assign read_room = ROOM_W'(buf_ring_count) + ROOM_W'(read_held_q) < ROOM_W'(DESC_DEPTH);
  assign write_room = write_held_q < HELD_W'(TAGS);
  assign fetch_request = fetch_ok_q & ring_active & {RINGS{read_room}};
  assign choose_write = (ctl_state_q == CTL_CHOOSE) && cq_ring_valid && write_room &&
      (!prefer_fetch_q || (fetch_request == '0));
  assign choose_fetch = (ctl_state_q == CTL_CHOOSE) && !choose_write && (fetch_request != '0);
  assign ring_cq_pop = choose_write;

  apy_rr_arb #(
      .N(RINGS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_request),
      .advance    (choose_fetch),
      .grant      (fetch_grant),
      .grant_index(fetch_grant_index)
  );

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_choice
    assign read_chosen[ring]  = choose_fetch && (fetch_grant_index == RING_W'(ring));
    assign write_chosen[ring] = choose_write && (cq_ring_entry.ring == RING_W'(ring));
  end

  // Command build
  // The entry address is built over two states, to keep the ring mux, the size
  // mask and a 59-bit carry chain out of one cycle. The lookup state adds the
  // entry offset to the low bits of the ring's base, and the prepare state
  // carries into the high bits. Both queues count in 32-byte units here, a
  // descriptor being two.
  localparam int unsigned UNIT_SHIFT = 5;
  localparam int unsigned UNIT_ADDR_W = HOST_ADDR_W - UNIT_SHIFT;
  localparam int unsigned OFFSET_W = COUNT_W + 1;
  localparam int unsigned HIGH_W = UNIT_ADDR_W - OFFSET_W;

  // The record does not carry its ring, and a command needs the bases and size only
  /* verilator lint_off UNUSEDSIGNAL */
  compl_entry_t                   compl_q;
  ring_cfg_t                      lookup_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    COUNT_W-1:0] lookup_index;
  logic         [UNIT_ADDR_W-1:0] lookup_base;
  logic         [   OFFSET_W-1:0] lookup_offset;
  logic         [     HIGH_W-1:0] lookup_high_q;
  logic         [     OFFSET_W:0] lookup_low_q;
  logic                           lookup_phase_q;
  logic         [HOST_ADDR_W-1:0] prep_addr;
  compl_t                         prep_record;
  logic                           ctl_valid_q;
  ctl_cmd_t                       ctl_cmd_q;

  assign lookup_cfg = regs_disp_ring_cfg[ctl_ring_q];
  assign lookup_index = ctl_count_q & size_mask(lookup_cfg.size);

  assign lookup_base = ctl_write_q ? lookup_cfg.cq_base : {lookup_cfg.sq_base, 1'b0};
  assign lookup_offset = ctl_write_q ? OFFSET_W'(lookup_index) : {lookup_index, 1'b0};

  always_ff @(posedge clk) begin
    if (ctl_state_q == CTL_LOOKUP) begin
      lookup_high_q  <= lookup_base[UNIT_ADDR_W-1:OFFSET_W];
      lookup_low_q   <= {1'b0, lookup_base[OFFSET_W-1:0]} + {1'b0, lookup_offset};
      lookup_phase_q <= !ctl_count_q[lookup_cfg.size];
    end
  end

  assign prep_addr = {
    lookup_high_q + HIGH_W'(lookup_low_q[OFFSET_W]), lookup_low_q[OFFSET_W-1:0], UNIT_SHIFT'(0)
  };

  // The phase bit is 1 on even passes through the queue
  always_comb begin
    prep_record = '0;
    prep_record.job_tag = compl_q.job_tag;
    prep_record.status = compl_q.status;
    prep_record.instr_index = compl_q.instr_index;
    prep_record.core = compl_q.core;
    prep_record.phase = lookup_phase_q;
    prep_record.fault_count = compl_q.fault_count;
    prep_record.fault_line = compl_q.fault_line;
    prep_record.fault_line_valid = compl_q.fault_line_valid;
    prep_record.cycles = compl_q.cycles;
  end

  always_ff @(posedge clk) begin
    if (choose_write) compl_q <= cq_ring_entry;

    if (ctl_state_q == CTL_PREP) begin
      ctl_cmd_q.write <= ctl_write_q;
      ctl_cmd_q.tag <= ctl_tag_q;
      ctl_cmd_q.host_addr <= prep_addr;
      ctl_cmd_q.beats <= ctl_write_q ? COMPL_BEATS : DESC_BEATS;
      ctl_cmd_q.data <= ctl_write_q ? prep_record : '0;
    end
  end

  assign disp_dma_ctl_valid = ctl_valid_q;
  assign disp_dma_ctl = ctl_cmd_q;

  // Response collection. The two beats of a read always come back to back.
  logic                   rsp_read;
  logic                   rsp_write;
  logic                   read_last;
  logic [TAG_INDEX_W-1:0] rsp_index;
  logic                   rsp_half_q;
  logic                   rsp_error_q;
  logic [     BEAT_W-1:0] desc_low_q;
  logic [     BEAT_W-1:0] desc_high_q;
  logic                   push_valid_q;
  logic                   push_error_q;
  logic [     RING_W-1:0] push_ring_q;
  logic [     RING_W-1:0] rsp_write_ring;
  logic                   push_drop;
  logic                   push_slot;

  assign rsp_write = dma_disp_rsp_valid && dma_disp_rsp.tag[CTL_TAG_W-1];
  assign rsp_read = dma_disp_rsp_valid && !dma_disp_rsp.tag[CTL_TAG_W-1];
  assign read_last = rsp_read && dma_disp_rsp.last;
  assign rsp_index = dma_disp_rsp.tag[TAG_INDEX_W-1:0];
  assign rsp_write_ring = write_ring_q[rsp_index];

  always_ff @(posedge clk) begin
    if (rsp_read) begin
      if (!dma_disp_rsp.last) desc_low_q <= dma_disp_rsp.data;
      else desc_high_q <= dma_disp_rsp.data;
    end
  end

  // A read answered with one beat only is treated as failed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_half_q   <= 1'b0;
      rsp_error_q  <= 1'b0;
      push_valid_q <= 1'b0;
      push_error_q <= 1'b0;
      push_ring_q  <= '0;
    end else begin
      if (rsp_read) begin
        rsp_half_q  <= !dma_disp_rsp.last;
        rsp_error_q <= !dma_disp_rsp.last && dma_disp_rsp.error;
      end

      push_valid_q <= read_last;
      if (read_last) begin
        push_error_q <= rsp_error_q || dma_disp_rsp.error || !rsp_half_q;
        push_ring_q  <= read_ring_q[rsp_index];
      end
    end
  end

  // A read that failed, or whose ring is aborting or stopped, does not count
  // as fetched. Its buffer entry was reserved, so the push never waits.
  assign push_drop = push_error_q || aborting_q[push_ring_q] || error_q[push_ring_q];
  assign push_slot = push_valid_q && !push_drop;
  assign ring_buf_push_valid = push_slot;
  assign ring_buf_push_desc = {desc_high_q, desc_low_q};
  assign ring_buf_push_ring = push_ring_q;

  // Ring events
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_event
    logic push_own;
    logic write_own;

    assign push_own = push_ring_q == RING_W'(ring);
    assign write_own = rsp_write_ring == RING_W'(ring);
    assign head_advance[ring] = push_own && push_slot;
    assign read_dropped[ring] = push_own && push_valid_q && push_drop;
    assign fetch_error[ring] = push_own && push_valid_q && push_error_q;
    assign tail_advance[ring] = write_own && rsp_write;
    assign write_error[ring] = write_own && rsp_write && dma_disp_rsp.error;
    assign disp_regs_compl_written[ring] = write_own && rsp_write && !dma_disp_rsp.error;
    assign disp_regs_ring_error[ring] = fetch_error[ring] || write_error[ring];
  end

  // Tags. A read tag is freed in its push or drop cycle and a write tag by
  // its response.
  logic [RING_W-1:0] choice_ring;

  assign choice_ring = choose_write ? cq_ring_entry.ring : fetch_grant_index;

  always_ff @(posedge clk) begin
    if (choose_fetch) read_ring_q[read_next_q] <= fetch_grant_index;
    if (choose_write) write_ring_q[write_next_q] <= cq_ring_entry.ring;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_next_q  <= '0;
      read_held_q  <= '0;
      write_next_q <= '0;
      write_held_q <= '0;
    end else begin
      if (choose_fetch) read_next_q <= read_next_q + 1'b1;
      if (choose_fetch != push_valid_q) begin
        read_held_q <= choose_fetch ? read_held_q + 1'b1 : read_held_q - 1'b1;
      end

      if (choose_write) write_next_q <= write_next_q + 1'b1;
      if (choose_write != rsp_write) begin
        write_held_q <= choose_write ? write_held_q + 1'b1 : write_held_q - 1'b1;
      end
    end
  end

  // Control sequence: choose, look up, prepare, present until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state_q    <= CTL_CHOOSE;
      ctl_write_q    <= 1'b0;
      ctl_ring_q     <= '0;
      ctl_tag_q      <= '0;
      ctl_count_q    <= '0;
      prefer_fetch_q <= 1'b0;
      ctl_valid_q    <= 1'b0;
    end else begin
      unique case (ctl_state_q)
        CTL_CHOOSE: begin
          if (choose_write || choose_fetch) begin
            ctl_write_q    <= choose_write;
            ctl_ring_q     <= choice_ring;
            ctl_tag_q      <= choose_write ? {1'b1, write_next_q} : {1'b0, read_next_q};
            ctl_count_q    <= choose_write ? write_q[choice_ring] : fetch_q[choice_ring];
            prefer_fetch_q <= choose_write;
            ctl_state_q    <= CTL_LOOKUP;
          end
        end
        CTL_LOOKUP: ctl_state_q <= CTL_PREP;
        CTL_PREP: begin
          ctl_valid_q <= 1'b1;
          ctl_state_q <= CTL_CMD;
        end
        CTL_CMD: begin
          if (dma_disp_ctl_ready) begin
            ctl_valid_q <= 1'b0;
            ctl_state_q <= CTL_CHOOSE;
          end
        end
      endcase
    end
  end

endmodule
