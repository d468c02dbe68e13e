// Layered decoder cover points

module tkn_lsd_cov (
    clk,
    rst_n,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    reading,
    rd_valid_s0,
    stall_wait,
    stall_full,
    check_entered
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic lsd_cbm_done;
  input logic lsd_cbm_done_ok;
  input logic [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  input logic reading;
  input logic rd_valid_s0;
  input logic stall_wait;
  input logic stall_full;
  input logic check_entered;

  // Track the check pass after the last iteration until the decode ends
  logic in_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_check_q <= 1'b0;
    else if (check_entered) in_check_q <= 1'b1;
    else if (lsd_cbm_done) in_check_q <= 1'b0;
  end

  // Read held by the hazard scoreboard and by a full message FIFO
  cov_lsd_hazard_stall :
  cover property (@(posedge clk) disable iff (!rst_n) reading && rd_valid_s0 && stall_wait);

  cov_lsd_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n) reading && rd_valid_s0 && stall_full);

  // Early stop and failure
  cov_lsd_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done && lsd_cbm_done_ok && int'(lsd_cbm_done_iters) < TKN_LSD_MAX_ITERS);

  cov_lsd_fail :
  cover property (@(posedge clk) disable iff (!rst_n) lsd_cbm_done && !lsd_cbm_done_ok);

  // Outcome decided by the check pass
  cov_lsd_check_success :
  cover property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done && lsd_cbm_done_ok && in_check_q && int'(lsd_cbm_done_iters) == TKN_LSD_MAX_ITERS);

  cov_lsd_check_failure :
  cover property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done && !lsd_cbm_done_ok && in_check_q && int'(lsd_cbm_done_iters) == TKN_LSD_MAX_ITERS);

endmodule
