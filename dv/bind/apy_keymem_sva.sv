// Checker for one key bank, bound into apy_keymem_bank
// Checkers take whole flits and compare only some of their fields
// verilator lint_off UNUSEDSIGNAL
module apy_keymem_sva #(
    parameter int unsigned BANK = 0
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input apy_pkg::flit_t                                                  noc_bank_req_flit,
    input logic                                                            noc_bank_req_valid,
    input apy_pkg::flit_t                                                  bank_noc_rsp_flit,
    input logic                                                            bank_noc_rsp_valid,
    input logic                                                            rx_push_valid,
    input logic                                                            rx_push_ready,
    input logic                                                            rsp_push_valid,
    input logic                                                            rsp_push_ready,
    input logic           [           $clog2(apy_pkg::NOC_IN_DEPTH+1)-1:0] rsp_credits,
    input apy_pkg::flit_t                                                  head_flit,
    input logic                                                            head_read,
    input logic                                                            head_take,
    input logic                                                            access_take,
    input logic           [                            apy_pkg::CTX_W-1:0] access_tag,
    input logic                                                            read_hit,
    input logic                                                            write_ok,
    input logic                                                            tag_write,
    input logic                                                            sweep_grant,
    input logic                                                            reset_sweep_q,
    input logic                                                            release_sweep_q,
    input logic           [                                           7:0] sweep_index_q,
    input logic                                                            sweep_moved_q,
    input logic           [                            apy_pkg::CTX_W-1:0] sweep_stored_q,
    input logic           [                            apy_pkg::CTX_W-1:0] sweep_next_stored_q,
    input logic           [   apy_pkg::KEY_LINES_PER_BANK-1:0][apy_pkg::CTX_W-1:0] tags_q,
    input logic           [                            apy_pkg::CTX_W-1:0] key_bank_release_ctx,
    input logic                                                            valid_s1,
    input logic                                                            keep_s1,
    input logic           [apy_pkg::LINE_W+$bits(apy_pkg::flit_hdr_t)-1:0] masked_s1
);

  import apy_pkg::*;

  localparam int unsigned LINES = KEY_LINES_PER_BANK;

  logic [$clog2(2 * LINES + 2)-1:0] release_cycles_q;
  logic [$clog2(LINES + 2)-1:0] reset_cycles_q;
  flit_hdr_t masked_hdr;
  logic [LINE_W-1:0] masked_data;

  assign masked_hdr  = masked_s1[LINE_W+:$bits(flit_hdr_t)];
  assign masked_data = masked_s1[LINE_W-1:0];

  // Queues
  a_rx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push_valid |-> rx_push_ready);

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_push_ready);

  a_rsp_credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rsp_credits) <= NOC_IN_DEPTH);

  // Requests
  a_request_for_this_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      noc_bank_req_valid |-> (noc_bank_req_flit.hdr.dst == bank_node(
      4'(BANK)
  )) && (noc_bank_req_flit.hdr.addr[3:0] == 4'(BANK)));

  a_write_flits_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      noc_bank_req_valid && (noc_bank_req_flit.hdr.ftype == FLIT_KEY_WR) &&
      !noc_bank_req_flit.hdr.last
      |=> noc_bank_req_valid && (noc_bank_req_flit.hdr.ftype == FLIT_KEY_WR) &&
          noc_bank_req_flit.hdr.last &&
          (noc_bank_req_flit.hdr.addr == $past(
      noc_bank_req_flit.hdr.addr
  )) && (noc_bank_req_flit.hdr.ctx == $past(
      noc_bank_req_flit.hdr.ctx
  )));

  a_reset_sweep_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) reset_sweep_q |-> !head_take);

  a_sweep_excludes_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_grant && access_take));

  // Isolation
  a_tag_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_write && !sweep_grant |-> write_ok && (head_flit.hdr.ctx != '0));

  a_foreign_read_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_take && head_read && ((access_tag != head_flit.hdr.ctx) || (access_tag == '0))
      |=> !keep_s1 && (masked_data == '0) && masked_hdr.fault);

  a_hit_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hit |-> (access_tag == head_flit.hdr.ctx) && (access_tag != '0));

  a_mask_follows_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s1 && (masked_data != '0) |-> keep_s1 && !masked_hdr.fault);

  a_fault_zero_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_noc_rsp_valid && bank_noc_rsp_flit.hdr.fault |-> bank_noc_rsp_flit.data == '0);

  // Responses
  a_response_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) bank_noc_rsp_valid && is_two_flit(
      bank_noc_rsp_flit.hdr.ftype
  ) && !bank_noc_rsp_flit.hdr.last |=> bank_noc_rsp_valid && bank_noc_rsp_flit.hdr.last &&
      (bank_noc_rsp_flit.hdr.ftype == $past(
      bank_noc_rsp_flit.hdr.ftype
  )) && (bank_noc_rsp_flit.hdr.addr == $past(
      bank_noc_rsp_flit.hdr.addr
  )) && (bank_noc_rsp_flit.hdr.ctx == $past(
      bank_noc_rsp_flit.hdr.ctx
  )) && (bank_noc_rsp_flit.hdr.fault == $past(
      bank_noc_rsp_flit.hdr.fault
  )));

  // Sweep lengths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_cycles_q <= '0;
      reset_cycles_q   <= '0;
    end else begin
      release_cycles_q <= release_sweep_q ? release_cycles_q + 1'b1 : '0;
      reset_cycles_q   <= reset_sweep_q ? reset_cycles_q + 1'b1 : '0;
    end
  end

  a_release_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(release_cycles_q) <= 2 * LINES);

  // Sweep tag register, which a sweep start reads for line 0
  a_sweep_idle_on_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reset_sweep_q && !release_sweep_q |-> (sweep_index_q == '0));

  a_sweep_tag_follows_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_moved_q ? sweep_next_stored_q : sweep_stored_q) == tags_q[sweep_index_q]);

  // The bank compares tags with the port's context in every sweep cycle, so the key memory
  // must hold it for the whole sweep
  a_release_context_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_sweep_q && $past(release_sweep_q) |-> $stable(key_bank_release_ctx));

  a_reset_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reset_cycles_q) <= LINES);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind apy_keymem_bank apy_keymem_sva #(.BANK(BANK)) u_keymem_sva (.*);
