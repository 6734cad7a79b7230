// Owner of the watched key line and the paint of its reads, kept apart from the bank
module apy_keymem_fv_owner (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [               7:0] watched_line,
    input  logic [apy_pkg::CTX_W-1:0] watched_ctx,
    // tag update the bank decides in its access cycle
    input  logic                      tag_write,
    input  logic [apy_pkg::CTX_W-1:0] tag_value,
    // macro access
    input  logic                      ram_read,
    input  logic [               7:0] ram_index,
    output logic [apy_pkg::CTX_W-1:0] owner_q,
    output logic                      painted_q
);

  import apy_pkg::*;

  // Tags reset to free, like the bank's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (tag_write && (ram_index == watched_line)) begin
      owner_q <= tag_value;
    end
  end

  // A read of the watched line paints the macro output while the line is not the watched
  // context's. The paint holds until the next read, as the macro's read port does.
  always_ff @(posedge clk) begin
    if (ram_read) painted_q <= (ram_index == watched_line) && (owner_q != watched_ctx);
  end

endmodule
