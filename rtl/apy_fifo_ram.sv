// FIFO in a one-read one-write RAM, with the ports and timing of apy_fifo. The head and the
// entry behind it sit in two output registers and the RAM holds the rest. A push goes straight
// to the registers while the RAM part is empty, and a RAM read is issued whenever the registers
// will have room for its data, so the head is valid exactly when the count is nonzero.
module apy_fifo_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  // The array is padded to whole register-file macros (128 rows of 64 bits), the only
  // shape that the RAM wrapper maps to a macro. Rows past DEPTH are never used.
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned RAM_DEPTH = ((DEPTH + MACRO_ROWS - 1) / MACRO_ROWS) * MACRO_ROWS;
  localparam int unsigned RAM_WIDTH = ((WIDTH + MACRO_BITS - 1) / MACRO_BITS) * MACRO_BITS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Occupancy
  logic [  COUNT_W-1:0] count_q;
  logic [  COUNT_W-1:0] ram_count_q;
  logic                 push_fire;
  logic                 pop_fire;

  // RAM side
  logic [    PTR_W-1:0] write_ptr_q;
  logic [    PTR_W-1:0] read_ptr_q;
  logic                 read_pending_q;
  logic                 ram_write;
  logic                 ram_read;
  // Padding bits of the RAM word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_WIDTH-1:0] ram_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output registers
  logic                 out_valid_q;
  logic [    WIDTH-1:0] out_q;
  logic                 next_valid_q;
  logic [    WIDTH-1:0] next_q;
  logic                 left_none;
  logic                 left_one;
  logic                 left_two;
  logic                 room;
  logic                 direct;
  logic                 arrival;
  logic [    WIDTH-1:0] arrival_data;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign push_fire = push_valid && push_ready;
  assign pop_valid = out_valid_q;
  assign pop_fire = out_valid_q && pop_ready;
  assign pop_data = out_q;
  assign count = count_q;

  // Entries left in the output registers after this cycle's pop
  assign left_two = out_valid_q && next_valid_q && !pop_fire;
  assign left_one = (out_valid_q && !next_valid_q && !pop_fire) || (next_valid_q && pop_fire);
  assign left_none = !left_two && !left_one;

  // Room for one more entry once the pop and the RAM data of this cycle are placed. A read
  // issued now lands next cycle, and by then at most one register is taken.
  assign room = left_none || (left_one && !read_pending_q);
  assign direct = push_fire && (ram_count_q == '0) && room;
  assign ram_write = push_fire && !direct;
  assign ram_read = (ram_count_q != '0) && room;

  // The RAM data is older than this cycle's push, so it is placed first
  assign arrival = read_pending_q || direct;
  assign arrival_data = read_pending_q ? ram_read_data[WIDTH-1:0] : push_data;

  // Counters and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push_fire != pop_fire) count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      if (ram_write) write_ptr_q <= next_ptr(write_ptr_q);
      if (ram_read) read_ptr_q <= next_ptr(read_ptr_q);
      read_pending_q <= ram_read;
    end
  end

  apy_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (RAM_WIDTH),
      .MASK_W(1)
  ) u_ram (
      .clk         (clk),
      .read_enable (ram_read),
      .read_addr   (RAM_ADDR_W'(read_ptr_q)),
      .read_data   (ram_read_data),
      .write_enable(ram_write),
      .write_addr  (RAM_ADDR_W'(write_ptr_q)),
      .write_data  (RAM_WIDTH'(push_data)),
      .write_mask  (1'b1)
  );

  // Output register valid bits. With nothing left, the RAM data and a direct push can
  // arrive together and fill both registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= !left_none || arrival;
      next_valid_q <= left_two || (left_one && arrival) || (left_none && read_pending_q && direct);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fire && next_valid_q) out_q <= next_q;
    else if (left_none && arrival) out_q <= arrival_data;

    if (left_one && arrival) next_q <= arrival_data;
    else if (left_none && read_pending_q && direct) next_q <= push_data;
  end

endmodule
