// Tracking cache cover points

module tkn_rlt_cov (
    input logic clk,
    input logic rst_n,
    input logic rrs_rlt_lu_valid,
    input logic rlt_rrs_lu_ready,
    input logic rrs_rlt_up_valid,
    input logic rlt_rrs_up_ready,
    input logic reg_rlt_flush,
    input logic reg_rlt_age_now,
    input logic reg_retry_commit,
    input logic rlt_reg_busy
);

  // Sweeps requested by firmware, and a lookup or update held by one
  cov_rlt_flush :
  cover property (@(posedge clk) disable iff (!rst_n) reg_rlt_flush);

  cov_rlt_age_now :
  cover property (@(posedge clk) disable iff (!rst_n) reg_rlt_age_now);

  cov_rlt_commit_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) reg_retry_commit);

  cov_rlt_sweep_request_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      rlt_reg_busy && (reg_rlt_flush || reg_rlt_age_now || reg_retry_commit));

  cov_rlt_lookup_held :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_rlt_lu_valid && !rlt_rrs_lu_ready);

  cov_rlt_update_held :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_rlt_up_valid && !rlt_rrs_up_ready);

endmodule
