// Single-port RAM wrapper, one read or write a cycle, read data one cycle later
module apy_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

`ifdef APY_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLUMNS = WIDTH / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W-1:0] row;
    logic [ROWS-1:0][WIDTH-1:0] row_data;

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign row = addr[ADDR_W-1:MACRO_ADDR_W];

      // Row of the last read, selects the read mux
      always_ff @(posedge clk) begin
        if (enable && !write_enable) read_row_q <= row;
      end

      assign read_data = row_data[read_row_q];
    end else begin : g_one_row
      assign row = '0;
      assign read_data = row_data[0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (enable && (row == ROW_W'(r))),
            .we_in  (write_enable),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) memory_q[addr] <= write_data;
        else read_data_q <= memory_q[addr];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
