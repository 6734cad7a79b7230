// Key isolation of a key bank, the property of its proof in simulation: both flits of a read
// whose access found the line free or owned by another context carry zeros
module apy_keymem_formal_sva (
    input logic           clk,
    input logic           rst_n,
    input logic           access_take,
    input logic           head_read,
    input logic           read_hit,
    input apy_pkg::flit_t bank_noc_rsp_flit,
    input logic           bank_noc_rsp_valid
);

  import apy_pkg::*;

  // Responses leave in access order, at most four after their access
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);

  logic [TRACK_DEPTH-1:0] foreign_q;
  logic [TRACK_W-1:0] count_q;
  logic second_foreign_q;
  logic first_flit;
  logic response_foreign;
  logic pop;

  assign first_flit = bank_noc_rsp_valid && !((bank_noc_rsp_flit.hdr.ftype == FLIT_KEY_RD_DATA) &&
      bank_noc_rsp_flit.hdr.last);
  assign pop = first_flit && (count_q != '0);
  assign response_foreign = first_flit ? foreign_q[0] : second_foreign_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreign_q <= '0;
      count_q <= '0;
      second_foreign_q <= 1'b0;
    end else begin
      automatic logic [TRACK_DEPTH-1:0] next = pop ? (foreign_q >> 1) : foreign_q;
      automatic int unsigned used = 32'(count_q) - 32'(pop);
      if (access_take && (used < TRACK_DEPTH)) next[used] = head_read && !read_hit;
      foreign_q <= next;
      count_q   <= TRACK_W'(used + 32'(access_take));
      if (first_flit) second_foreign_q <= foreign_q[0];
    end
  end

  a_response_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) first_flit |-> count_q != '0)
  else $error("keymem: response without an access");

  a_foreign_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_noc_rsp_valid && (bank_noc_rsp_flit.hdr.ftype == FLIT_KEY_RD_DATA) &&
       response_foreign) |-> (bank_noc_rsp_flit.data == '0))
  else
    $error(
        "keymem: data of a foreign or free line leaves for context %0d", bank_noc_rsp_flit.hdr.ctx
    );

endmodule

bind apy_keymem_bank apy_keymem_formal_sva u_keymem_formal_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .access_take       (access_take),
    .head_read         (head_read),
    .read_hit          (read_hit),
    .bank_noc_rsp_flit (bank_noc_rsp_flit),
    .bank_noc_rsp_valid(bank_noc_rsp_valid)
);
