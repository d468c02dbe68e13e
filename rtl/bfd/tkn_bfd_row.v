// Bit-flipping syndrome row

module tkn_bfd_row (
    clk,
    rst_n,
    bfd_start,
    bfd_copy,
    ing_bfd_row,
    bfd_hit,
    bfd_merged,
    bfd_row_q
);

  `include "tkn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire bfd_start;
  input wire bfd_copy;
  input wire [TKN_Z-1:0] ing_bfd_row;
  input wire bfd_hit;
  input wire [TKN_Z-1:0] bfd_merged;
  output reg [TKN_Z-1:0] bfd_row_q;

  reg bfd_load_q;
  reg bfd_clear_q;

  // Register the start for this row alone
  //
  // Every row keeps its own copy of the load and clear enables, so that no
  // net drives more than the row's 128 flops. The row sits in a module of its
  // own so that synthesis cannot merge the copies.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_load_q  <= 1'b0;
      bfd_clear_q <= 1'b0;
    end else begin
      bfd_load_q  <= bfd_start && bfd_copy;
      bfd_clear_q <= bfd_start && !bfd_copy;
    end
  end

  // Load, clear or update the row
  //
  // The rows load or clear one cycle after a start, while no column is in the
  // loop, and the merged update is zero in a cycle without a hit. At most one
  // of the three terms is live, so the update needs no multiplexer.
  wire bfd_keep;

  assign bfd_keep = !(bfd_load_q || bfd_clear_q || bfd_hit);

  always @(posedge clk) begin
    bfd_row_q <= (ing_bfd_row & {TKN_Z{bfd_load_q}}) | bfd_merged | (bfd_row_q & {TKN_Z{bfd_keep}});
  end

endmodule
