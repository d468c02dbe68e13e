// LLR table reads seen by the scoreboard

module tkn_tb_llr_probe (
    clk,
    rst_n,
    sfb_llr_rd_en,
    sfb_llr_rd_idx
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sfb_llr_rd_en;
  input logic [TKN_LUT_W-1:0] sfb_llr_rd_idx;

  // Report each table read in the cycle tkn_reg serves it
  always @(posedge clk) begin
    if (rst_n && sfb_llr_rd_en === 1'b1 && tkn_tb_pkg::env != null)
      tkn_tb_pkg::env.sb.on_llr_read(int'(sfb_llr_rd_idx));
  end

endmodule

bind tkn_reg tkn_tb_llr_probe u_tb_llr_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .sfb_llr_rd_en (sfb_llr_rd_en),
    .sfb_llr_rd_idx(sfb_llr_rd_idx)
);
