// Conversion starts seen by the scoreboard

module tkn_tb_sfb_probe (
    clk,
    rst_n,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready
);

  input logic clk;
  input logic rst_n;
  input logic rrs_sfb_conv_valid;
  input logic sfb_rrs_conv_ready;

  // Report the cycle of each accepted conversion request
  always @(posedge clk) begin
    if (rst_n && rrs_sfb_conv_valid === 1'b1 && sfb_rrs_conv_ready === 1'b1 && tkn_tb_pkg::env != null)
      tkn_tb_pkg::env.sb.on_conv_start();
  end

endmodule

bind tkn_sfb tkn_tb_sfb_probe u_tb_sfb_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .rrs_sfb_conv_valid(rrs_sfb_conv_valid),
    .sfb_rrs_conv_ready(sfb_rrs_conv_ready)
);
