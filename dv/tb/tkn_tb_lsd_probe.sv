// Layered decoder ends seen by the scoreboard

module tkn_tb_lsd_probe (
    clk,
    rst_n,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    check_entered
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic lsd_cbm_done;
  input logic lsd_cbm_done_ok;
  input logic [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  input logic check_entered;

  // Hold the entry to the check pass until the decode ends
  logic in_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_check_q <= 1'b0;
    else if (check_entered) in_check_q <= 1'b1;
    else if (lsd_cbm_done) in_check_q <= 1'b0;
  end

  // Report every end with the way it was reached
  always @(posedge clk) begin
    if (rst_n && lsd_cbm_done && tkn_tb_pkg::env != null)
      tkn_tb_pkg::env.sb.on_lsd_done(lsd_cbm_done_ok, int'(lsd_cbm_done_iters), in_check_q);
  end

endmodule

bind tkn_lsd tkn_tb_lsd_probe u_tb_lsd_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .lsd_cbm_done      (lsd_cbm_done),
    .lsd_cbm_done_ok   (lsd_cbm_done_ok),
    .lsd_cbm_done_iters(lsd_cbm_done_iters),
    .check_entered     (u_ctrl.lsd_enter_check)
);
