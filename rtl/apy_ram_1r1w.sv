// One-read one-write RAM wrapper, read data one cycle after the read. A read
// of a row in the cycle it is written returns the old contents.
module apy_ram_1r1w #(
    parameter int unsigned DEPTH  = 768,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned MASK_W = 2
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [       MASK_W-1:0] write_mask
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PART_W = WIDTH / MASK_W;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

`ifdef APY_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096) && (DEPTH % MACRO_DEPTH == 0) &&
      (WIDTH % MACRO_WIDTH == 0);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLUMNS = WIDTH / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [WIDTH-1:0] bit_mask;

    for (genvar m = 0; m < MASK_W; m++) begin : g_mask
      assign bit_mask[m*PART_W+:PART_W] = {PART_W{write_mask[m]}};
    end

    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_q;
    logic [(1<<ROW_W)-1:0][WIDTH-1:0] row_data;

    if (ROWS > 1) begin : g_rows
      assign read_row  = read_addr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = write_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Macro of the last read, selects the output mux
    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable && (read_row == ROW_W'(r))),
            .raddr_in (read_addr[MACRO_ADDR_W-1:0]),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable && (write_row == ROW_W'(r))),
            .waddr_in (write_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (bit_mask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Rows past the last macro read as zero
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_spare_row
      assign row_data[r] = '0;
    end

    assign read_data = row_data[read_row_q];
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      // Rows past DEPTH read as zero, so a depth that is not a power of two
      // reads nothing outside the array
      if (read_enable) read_data_q <= (32'(read_addr) < DEPTH) ? memory_q[read_addr] : '0;
      for (int unsigned m = 0; m < MASK_W; m++) begin
        if (write_enable && write_mask[m]) begin
          memory_q[write_addr][m*PART_W+:PART_W] <= write_data[m*PART_W+:PART_W];
        end
      end
    end

    assign read_data = read_data_q;
  end

endmodule
