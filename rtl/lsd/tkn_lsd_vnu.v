// Variable-node lanes

module tkn_lsd_vnu (
    lsd_rd_app_s2,
    lsd_rd_msg_s2,
    lsd_rd_v2c_s2,
    lsd_wr_v2c_s2,
    lsd_wr_msg_s2,
    lsd_wr_app_s2,
    lsd_wr_changed_s2
);

  `include "tkn_defs.vh"

  localparam integer MSG_W = 5;
  localparam integer Q_W = 6;
  localparam integer SUM_W = 8;
  localparam integer V2C_W = Q_W + 1;

  // Step 1 clips to the 6-bit variable message, step 5 to the 7-bit APP value
  localparam signed [SUM_W-1:0] Q_MAX = 8'sd31;
  localparam signed [SUM_W-1:0] Q_MIN = -8'sd31;
  localparam signed [SUM_W-1:0] APP_MAX = 8'sd63;
  localparam signed [SUM_W-1:0] APP_MIN = -8'sd63;

  input wire [TKN_APP_ROW_W-1:0] lsd_rd_app_s2;
  input wire [TKN_Z*MSG_W-1:0] lsd_rd_msg_s2;
  output wire [TKN_Z*V2C_W-1:0] lsd_rd_v2c_s2;
  input wire [TKN_Z*V2C_W-1:0] lsd_wr_v2c_s2;
  input wire [TKN_Z*MSG_W-1:0] lsd_wr_msg_s2;
  output wire [TKN_APP_ROW_W-1:0] lsd_wr_app_s2;
  output wire [TKN_Z-1:0] lsd_wr_changed_s2;

  genvar lane;

  generate
    for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_lane
      wire signed [SUM_W-1:0] lsd_rd_app;
      wire signed [SUM_W-1:0] lsd_rd_msg;
      wire signed [SUM_W-1:0] lsd_rd_diff;
      wire [Q_W-1:0] lsd_rd_q;
      wire signed [SUM_W-1:0] lsd_wr_q;
      wire signed [SUM_W-1:0] lsd_wr_msg;
      wire signed [SUM_W-1:0] lsd_wr_sum;
      wire [TKN_APP_W-1:0] lsd_wr_app;
      wire lsd_wr_old_sign;

      // Subtract the old check message and clip
      assign lsd_rd_app = {
        {(SUM_W - TKN_APP_W) {lsd_rd_app_s2[TKN_APP_W*lane+TKN_APP_W-1]}},
        lsd_rd_app_s2[TKN_APP_W*lane+:TKN_APP_W]
      };
      assign lsd_rd_msg = {
        {(SUM_W - MSG_W) {lsd_rd_msg_s2[MSG_W*lane+MSG_W-1]}}, lsd_rd_msg_s2[MSG_W*lane+:MSG_W]
      };
      assign lsd_rd_diff = lsd_rd_app - lsd_rd_msg;
      assign lsd_rd_q = (lsd_rd_diff > Q_MAX) ? Q_MAX[Q_W-1:0] :
          (lsd_rd_diff < Q_MIN) ? Q_MIN[Q_W-1:0] : lsd_rd_diff[Q_W-1:0];

      // Carry the old decision with the message
      assign lsd_rd_v2c_s2[V2C_W*lane+:V2C_W] = {lsd_rd_app[SUM_W-1], lsd_rd_q};

      // Add the new check message and clip
      assign lsd_wr_q = {
        {(SUM_W - Q_W) {lsd_wr_v2c_s2[V2C_W*lane+Q_W-1]}}, lsd_wr_v2c_s2[V2C_W*lane+:Q_W]
      };
      assign lsd_wr_old_sign = lsd_wr_v2c_s2[V2C_W*lane+Q_W];
      assign lsd_wr_msg = {
        {(SUM_W - MSG_W) {lsd_wr_msg_s2[MSG_W*lane+MSG_W-1]}}, lsd_wr_msg_s2[MSG_W*lane+:MSG_W]
      };
      assign lsd_wr_sum = lsd_wr_q + lsd_wr_msg;
      assign lsd_wr_app = (lsd_wr_sum > APP_MAX) ? APP_MAX[TKN_APP_W-1:0] :
          (lsd_wr_sum < APP_MIN) ? APP_MIN[TKN_APP_W-1:0] : lsd_wr_sum[TKN_APP_W-1:0];

      assign lsd_wr_app_s2[TKN_APP_W*lane+:TKN_APP_W] = lsd_wr_app;
      assign lsd_wr_changed_s2[lane] = lsd_wr_app[TKN_APP_W-1] ^ lsd_wr_old_sign;
    end
  endgenerate

endmodule
