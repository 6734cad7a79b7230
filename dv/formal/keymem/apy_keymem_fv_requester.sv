// Requester of the key isolation proofs
module apy_keymem_fv_requester #(
    parameter int unsigned CREDITS = 4,
    parameter int unsigned HELD    = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               send,
    input  apy_pkg::flit_hdr_t hdr,
    output apy_pkg::flit_t     req_flit,
    output logic               req_valid,
    input  logic               req_credit,
    input  logic               rsp_valid,
    input  logic               pop,
    output logic               rsp_credit
);

  import apy_pkg::*;

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned HELD_W = $clog2(HELD + 2);

  logic                     write;
  logic      [CREDIT_W-1:0] credits_q;
  logic                     second_pending_q;
  flit_hdr_t                second_hdr_q;
  logic      [  HELD_W-1:0] held_q;

  // Credit rule, the second flit of a line write right behind the first
  assign write = (hdr.ftype == FLIT_KEY_WR);
  assign req_valid = second_pending_q || (send && (credits_q >= (write ? 2 : 1)));

  always_comb begin
    req_flit = '0;
    if (second_pending_q) begin
      req_flit.hdr = second_hdr_q;
      req_flit.hdr.last = 1'b1;
    end else begin
      req_flit.hdr = hdr;
      req_flit.hdr.last = !write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(CREDITS);
      second_pending_q <= 1'b0;
      held_q <= '0;
    end else begin
      credits_q <= credits_q - CREDIT_W'(req_valid) + CREDIT_W'(req_credit);
      second_pending_q <= req_valid && !second_pending_q && write;
      held_q <= held_q + HELD_W'(rsp_valid) - HELD_W'(rsp_credit);
    end
  end

  always_ff @(posedge clk) begin
    if (!second_pending_q) second_hdr_q <= req_flit.hdr;
  end

  // Responses are popped at any time
  assign rsp_credit = pop && (held_q != '0);

endmodule
