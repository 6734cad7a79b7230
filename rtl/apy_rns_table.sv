// Table store: two slots of 256-bit rows, each in a register file of its own,
// so the MAC array reads its slot in every cycle while the other slot lands
// or is checked. Check requests wait in a queue of two, at most one per slot,
// and one checker (apy_rns_table_check) walks them in order.
module apy_rns_table
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // landing
    input  logic                               dma_table_land_valid,
    input  rns_table_land_t                    dma_table_land,
    // check
    input  logic                               ctrl_table_check_valid,
    input  rns_table_check_t                   ctrl_table_check,
    output logic                               table_ctrl_checked_valid,
    output logic                               table_ctrl_checked_slot,
    output logic                               table_ctrl_checked_error,
    // MAC array read, data one cycle later
    input  logic                               mac_table_read_valid,
    input  logic                               mac_table_read_slot,
    input  logic             [TABLE_ROW_W-1:0] mac_table_read_row,
    output logic             [     BEAT_W-1:0] table_mac_read_data
);

  // Depth in whole register-file macros, which the RAM wrapper maps only at
  // multiples of 128 rows. The rows past TABLE_ROWS are never addressed.
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned RAM_DEPTH = ((TABLE_ROWS + MACRO_ROWS - 1) / MACRO_ROWS) * MACRO_ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned CHECK_W = $bits(rns_table_check_t);

  // Check queue
  logic                                         queue_check_valid;
  logic                                         check_queue_ready;
  rns_table_check_t                             queue_check;
  // Every slot has one check outstanding at most, so the queue never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         queue_push_ready;
  logic             [$clog2(TABLE_SLOTS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH(CHECK_W),
      .DEPTH(TABLE_SLOTS)
  ) u_check_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctrl_table_check_valid),
      .push_ready(queue_push_ready),
      .push_data (ctrl_table_check),
      .pop_valid (queue_check_valid),
      .pop_ready (check_queue_ready),
      .pop_data  (queue_check),
      .count     (queue_count)
  );

  // Checker
  logic                   check_ram_read_valid;
  logic                   check_ram_read_slot;
  logic [TABLE_ROW_W-1:0] check_ram_read_row;
  logic [     BEAT_W-1:0] ram_check_read_data;

  apy_rns_table_check u_check (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .queue_check_valid       (queue_check_valid),
      .check_queue_ready       (check_queue_ready),
      .queue_check             (queue_check),
      .check_ram_read_valid    (check_ram_read_valid),
      .check_ram_read_slot     (check_ram_read_slot),
      .check_ram_read_row      (check_ram_read_row),
      .ram_check_read_data     (ram_check_read_data),
      .table_ctrl_checked_valid(table_ctrl_checked_valid),
      .table_ctrl_checked_slot (table_ctrl_checked_slot),
      .table_ctrl_checked_error(table_ctrl_checked_error)
  );

  // Slot RAMs. A slot under check is never read by the MAC array, which
  // nevertheless wins the port, so its reads are never refused.
  logic [TABLE_SLOTS-1:0][BEAT_W-1:0] slot_read_data;
  logic                               mac_slot_q;
  logic                               check_slot_q;

  for (genvar slot = 0; slot < TABLE_SLOTS; slot++) begin : g_slot
    logic                  mac_read;
    logic                  check_read;
    logic [RAM_ADDR_W-1:0] read_addr;

    assign mac_read = mac_table_read_valid && (mac_table_read_slot == 1'(slot));
    assign check_read = check_ram_read_valid && (check_ram_read_slot == 1'(slot));
    assign read_addr = mac_read ? RAM_ADDR_W'(mac_table_read_row) : RAM_ADDR_W'(check_ram_read_row);

    apy_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH (BEAT_W),
        .MASK_W(1)
    ) u_ram (
        .clk         (clk),
        .read_enable (mac_read || check_read),
        .read_addr   (read_addr),
        .read_data   (slot_read_data[slot]),
        .write_enable(dma_table_land_valid && (dma_table_land.slot == 1'(slot))),
        .write_addr  (RAM_ADDR_W'(dma_table_land.row)),
        .write_data  (dma_table_land.data),
        .write_mask  (1'b1)
    );
  end

  // Read data to the reader of each slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_slot_q   <= 1'b0;
      check_slot_q <= 1'b0;
    end else begin
      if (mac_table_read_valid) mac_slot_q <= mac_table_read_slot;
      if (check_ram_read_valid) check_slot_q <= check_ram_read_slot;
    end
  end

  assign table_mac_read_data = slot_read_data[mac_slot_q];
  assign ram_check_read_data = slot_read_data[check_slot_q];

endmodule
