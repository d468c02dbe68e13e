// Tracking cache proof harness

module tkn_rlt_formal (
    clk,
    rst_n,
    rrs_rlt_lu_valid,
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rrs_rlt_up_valid,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    rrs_rlt_up_code,
    reg_rlt_shift,
    reg_rlt_flush,
    reg_rlt_flush_die,
    reg_rlt_age_period,
    reg_rlt_age_now,
    reg_retry_commit
);

  `include "tkn_defs.vh"

  localparam integer PERIOD_W = 32;

  input logic clk;
  input logic rst_n;
  input logic rrs_rlt_lu_valid;
  input logic [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  input logic [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  input logic rrs_rlt_up_valid;
  input logic [TKN_DIE_W-1:0] rrs_rlt_up_die;
  input logic [TKN_ROW_W-1:0] rrs_rlt_up_row;
  input logic [TKN_CODE_W-1:0] rrs_rlt_up_code;
  input logic [TKN_RLT_SHIFT_W-1:0] reg_rlt_shift;
  input logic reg_rlt_flush;
  input logic [TKN_DIE_W-1:0] reg_rlt_flush_die;
  input logic [PERIOD_W-1:0] reg_rlt_age_period;
  input logic reg_rlt_age_now;
  input logic reg_retry_commit;

  logic rlt_rrs_lu_ready;
  logic rlt_rrs_lu_resp;
  logic rlt_rrs_lu_hit;
  logic [TKN_CODE_W-1:0] rlt_rrs_lu_code;
  logic rlt_rrs_up_ready;
  logic rlt_reg_busy;

  tkn_rlt u_rlt (
      .clk               (clk),
      .rst_n             (rst_n),
      .rrs_rlt_lu_valid  (rrs_rlt_lu_valid),
      .rlt_rrs_lu_ready  (rlt_rrs_lu_ready),
      .rrs_rlt_lu_die    (rrs_rlt_lu_die),
      .rrs_rlt_lu_row    (rrs_rlt_lu_row),
      .rlt_rrs_lu_resp   (rlt_rrs_lu_resp),
      .rlt_rrs_lu_hit    (rlt_rrs_lu_hit),
      .rlt_rrs_lu_code   (rlt_rrs_lu_code),
      .rrs_rlt_up_valid  (rrs_rlt_up_valid),
      .rlt_rrs_up_ready  (rlt_rrs_up_ready),
      .rrs_rlt_up_die    (rrs_rlt_up_die),
      .rrs_rlt_up_row    (rrs_rlt_up_row),
      .rrs_rlt_up_code   (rrs_rlt_up_code),
      .reg_rlt_shift     (reg_rlt_shift),
      .reg_rlt_flush     (reg_rlt_flush),
      .reg_rlt_flush_die (reg_rlt_flush_die),
      .reg_rlt_age_period(reg_rlt_age_period),
      .reg_rlt_age_now   (reg_rlt_age_now),
      .reg_retry_commit  (reg_retry_commit),
      .rlt_reg_busy      (rlt_reg_busy)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

endmodule
