// Address register that steps inside a page. A step replaces the offset in the
// page, and when the new offset carries, the page number goes up by one. The
// incremented page number is prepared in pieces a cycle ahead, each piece
// incremented alone, and a piece takes its increment when every piece below it
// is all ones. That keeps the page-wide carry chain out of the step cycle.
module apy_page_addr #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned OFFSET_W = 12,
    parameter int unsigned PIECES   = 4
) (
    input  logic              clk,
    input  logic              load,
    input  logic [ WIDTH-1:0] load_addr,
    input  logic              step,
    input  logic [OFFSET_W:0] step_offset,
    output logic [ WIDTH-1:0] addr
);

  localparam int unsigned PAGE_W = WIDTH - OFFSET_W;
  localparam int unsigned PIECE_W = PAGE_W / PIECES;

  typedef logic [PIECES-1:0][PIECE_W-1:0] page_t;

  if (PIECES * PIECE_W != PAGE_W) begin : g_piece_check
    $error("apy_page_addr needs a page number that splits into equal pieces");
  end

  logic  [OFFSET_W-1:0] offset_q;
  page_t                page_q;
  page_t                page_next;
  page_t                piece_next_q;
  logic  [  PIECES-1:0] piece_full_q;

  // The pieces follow the page number a cycle late, so a step must not come in
  // the cycle after a load or another step.
  always_ff @(posedge clk) begin
    for (int i = 0; i < PIECES; i++) begin
      piece_next_q[i] <= page_q[i] + 1'b1;
      piece_full_q[i] <= &page_q[i];
    end
  end

  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int i = 0; i < PIECES; i++) begin
      page_next[i] = carry ? piece_next_q[i] : page_q[i];
      carry = carry && piece_full_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      {page_q, offset_q} <= load_addr;
    end else if (step) begin
      offset_q <= step_offset[OFFSET_W-1:0];
      if (step_offset[OFFSET_W]) page_q <= page_next;
    end
  end

  assign addr = {page_q, offset_q};

endmodule
