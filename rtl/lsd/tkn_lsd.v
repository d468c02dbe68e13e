// Layered min-sum decoder

module tkn_lsd (
    clk,
    rst_n,
    cbm_sws_owner,
    cbm_lsd_start,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    sfb_lsd_app_rd_en,
    sfb_lsd_app_rd_col,
    lsd_sfb_app_rd_data,
    sfb_lsd_app_wr_en,
    sfb_lsd_app_wr_col,
    sfb_lsd_app_wr_data,
    cbm_lsd_rd_en,
    cbm_lsd_rd_col,
    lsd_cbm_rd_sign
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer EDGE_W = TKN_CODE_EDGE_W;
  localparam integer LAYER_W = TKN_CODE_LAYER_W;
  localparam integer POS_W = TKN_CODE_DEG_W;
  localparam integer LAYERS = TKN_CODE_ROWS;
  localparam integer Q_W = 6;
  localparam integer MSG_W = 5;
  localparam integer V2C_W = Q_W + 1;
  localparam integer V2C_ROW_W = TKN_Z * V2C_W;
  localparam integer V2C_DEPTH = 38;
  localparam integer V2C_PTR_W = 6;
  localparam integer V2C_COUNT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [TKN_SWS_W-1:0] cbm_sws_owner;
  input wire cbm_lsd_start;
  output wire lsd_cbm_done;
  output wire lsd_cbm_done_ok;
  output wire [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  input wire sfb_lsd_app_rd_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  output wire [TKN_APP_ROW_W-1:0] lsd_sfb_app_rd_data;
  input wire sfb_lsd_app_wr_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  input wire [TKN_APP_ROW_W-1:0] sfb_lsd_app_wr_data;
  input wire cbm_lsd_rd_en;
  input wire [TKN_COL_W-1:0] cbm_lsd_rd_col;
  output wire [TKN_Z-1:0] lsd_cbm_rd_sign;

  // Datapath registers
  reg [V2C_ROW_W-1:0] lsd_rd_v2c_s3;
  reg [V2C_ROW_W-1:0] lsd_wr_v2c_s2;
  reg [TKN_APP_ROW_W-1:0] lsd_wr_app_s3;
  reg [TKN_Z-1:0] lsd_wr_changed_s3;

  wire lsd_start;
  wire lsd_rd_issue_s0;
  wire [TKN_COL_W-1:0] lsd_rd_col_s0;
  wire [EDGE_W-1:0] lsd_rd_edge_s0;
  wire lsd_rd_check_s0;
  wire lsd_rd_push_s2;
  wire [TKN_SHIFT_W-1:0] lsd_rd_shift_s2;
  wire [POS_W-1:0] lsd_rd_pos_s1;
  wire lsd_rd_last_s2;
  wire [LAYER_W-1:0] lsd_rd_layer_s2;
  wire lsd_rd_iter1_s2;
  wire lsd_rd_valid_s3;
  wire lsd_rd_check_s3;
  wire lsd_rd_first_s3;
  wire lsd_rd_last_s3;
  wire [POS_W-1:0] lsd_rd_pos_s3;
  wire [LAYER_W-1:0] lsd_rd_layer_s3;
  wire lsd_rd_set_s3;
  wire [V2C_COUNT_W-1:0] lsd_v2c_count;
  wire lsd_wr_pop_s0;
  wire [POS_W-1:0] lsd_wr_pos_s1;
  wire lsd_wr_set_s1;
  wire lsd_wr_valid_s3;
  wire lsd_wr_first_s3;
  wire [LAYER_W-1:0] lsd_wr_layer_s3;
  wire [TKN_COL_W-1:0] lsd_wr_col_s3;
  wire [TKN_SHIFT_W-1:0] lsd_wr_shift_s3;
  wire [EDGE_W-1:0] lsd_wr_edge_s3;
  wire lsd_wr_set_s3;
  wire [LAYERS-1:0] lsd_flags;
  wire lsd_rd_sat_s3;
  wire lsd_all_set_s3;
  wire lsd_rd_msg_s0;
  wire lsd_rd_msg_s2;
  wire lsd_rd_msg_s3;

  wire [TKN_APP_ROW_W-1:0] lsd_app_s2;
  wire [TKN_APP_ROW_W-1:0] lsd_rd_app_s2;
  wire [TKN_Z*MSG_W-1:0] lsd_rd_old_msg_s2;
  wire [V2C_ROW_W-1:0] lsd_rd_v2c_s2;
  wire [TKN_Z*Q_W-1:0] lsd_rd_q_s3;
  wire [TKN_Z-1:0] lsd_rd_hd_s3;
  wire [V2C_ROW_W-1:0] lsd_wr_v2c_s1;
  wire [TKN_Z-1:0] lsd_wr_sign_s1;
  wire [TKN_Z*MSG_W-1:0] lsd_wr_new_msg_s2;
  wire [TKN_APP_ROW_W-1:0] lsd_wr_app_s2;
  wire [TKN_Z-1:0] lsd_wr_changed_s2;
  wire [TKN_APP_ROW_W-1:0] lsd_wr_app_rot_s3;
  wire [TKN_SHIFT_W-1:0] lsd_wr_unshift_s3;

  genvar lane;
  genvar plane;

  // Schedule, scoreboard and stop control
  tkn_lsd_ctrl #(
      .V2C_DEPTH(V2C_DEPTH),
      .COUNT_W  (V2C_COUNT_W)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cbm_lsd_start     (cbm_lsd_start),
      .lsd_cbm_done      (lsd_cbm_done),
      .lsd_cbm_done_ok   (lsd_cbm_done_ok),
      .lsd_cbm_done_iters(lsd_cbm_done_iters),
      .lsd_start         (lsd_start),
      .lsd_rd_issue_s0   (lsd_rd_issue_s0),
      .lsd_rd_col_s0     (lsd_rd_col_s0),
      .lsd_rd_edge_s0    (lsd_rd_edge_s0),
      .lsd_rd_check_s0   (lsd_rd_check_s0),
      .lsd_rd_msg_s2     (lsd_rd_msg_s2),
      .lsd_rd_shift_s2   (lsd_rd_shift_s2),
      .lsd_rd_pos_s1     (lsd_rd_pos_s1),
      .lsd_rd_last_s2    (lsd_rd_last_s2),
      .lsd_rd_layer_s2   (lsd_rd_layer_s2),
      .lsd_rd_iter1_s2   (lsd_rd_iter1_s2),
      .lsd_rd_valid_s3   (lsd_rd_valid_s3),
      .lsd_rd_check_s3   (lsd_rd_check_s3),
      .lsd_rd_msg_s3     (lsd_rd_msg_s3),
      .lsd_rd_push_s2    (lsd_rd_push_s2),
      .lsd_rd_first_s3   (lsd_rd_first_s3),
      .lsd_rd_last_s3    (lsd_rd_last_s3),
      .lsd_rd_pos_s3     (lsd_rd_pos_s3),
      .lsd_rd_layer_s3   (lsd_rd_layer_s3),
      .lsd_rd_set_s3     (lsd_rd_set_s3),
      .lsd_v2c_count     (lsd_v2c_count),
      .lsd_wr_pop_s0     (lsd_wr_pop_s0),
      .lsd_wr_pos_s1     (lsd_wr_pos_s1),
      .lsd_wr_set_s1     (lsd_wr_set_s1),
      .lsd_wr_valid_s3   (lsd_wr_valid_s3),
      .lsd_wr_first_s3   (lsd_wr_first_s3),
      .lsd_wr_layer_s3   (lsd_wr_layer_s3),
      .lsd_wr_col_s3     (lsd_wr_col_s3),
      .lsd_wr_shift_s3   (lsd_wr_shift_s3),
      .lsd_wr_edge_s3    (lsd_wr_edge_s3),
      .lsd_wr_set_s3     (lsd_wr_set_s3),
      .lsd_flags         (lsd_flags),
      .lsd_rd_sat_s3     (lsd_rd_sat_s3),
      .lsd_all_set_s3    (lsd_all_set_s3)
  );

  // APP memory, shared with the builder and the output port by owner
  tkn_lsd_app u_app (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_sws_owner      (cbm_sws_owner),
      .sfb_lsd_app_rd_en  (sfb_lsd_app_rd_en),
      .sfb_lsd_app_rd_col (sfb_lsd_app_rd_col),
      .lsd_sfb_app_rd_data(lsd_sfb_app_rd_data),
      .sfb_lsd_app_wr_en  (sfb_lsd_app_wr_en),
      .sfb_lsd_app_wr_col (sfb_lsd_app_wr_col),
      .sfb_lsd_app_wr_data(sfb_lsd_app_wr_data),
      .cbm_lsd_rd_en      (cbm_lsd_rd_en),
      .cbm_lsd_rd_col     (cbm_lsd_rd_col),
      .lsd_cbm_rd_sign    (lsd_cbm_rd_sign),
      .lsd_app_rd_en      (lsd_rd_issue_s0),
      .lsd_app_rd_col     (lsd_rd_col_s0),
      .lsd_app_wr_en      (lsd_wr_valid_s3),
      .lsd_app_wr_col     (lsd_wr_col_s3),
      .lsd_app_wr_data    (lsd_wr_app_rot_s3),
      .lsd_app_rd_data    (lsd_app_s2)
  );

  // Reads that carry a message; the check pass after iteration 20 only reads
  assign lsd_rd_msg_s0 = lsd_rd_issue_s0 && !lsd_rd_check_s0;

  // Rotate the APP word into check order, one bit plane at a time
  generate
    for (plane = 0; plane < TKN_APP_W; plane = plane + 1) begin : g_rd_plane
      wire [TKN_Z-1:0] lsd_plane_in;
      wire [TKN_Z-1:0] lsd_plane_out;

      for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_lane
        assign lsd_plane_in[lane] = lsd_app_s2[TKN_APP_W*lane+plane];
        assign lsd_rd_app_s2[TKN_APP_W*lane+plane] = lsd_plane_out[lane];
      end

      tkn_rot #(
          .WIDTH  (TKN_Z),
          .SHIFT_W(TKN_SHIFT_W)
      ) u_rot (
          .in   (lsd_plane_in),
          .shift(lsd_rd_shift_s2),
          .out  (lsd_plane_out)
      );
    end
  endgenerate

  // Check lanes and message storage
  tkn_cnu u_cnu (
      .clk                (clk),
      .rst_n              (rst_n),
      .lsd_cnu_start      (lsd_start),
      .lsd_cnu_rd_en_s0   (lsd_rd_msg_s0),
      .lsd_cnu_rd_edge_s0 (lsd_rd_edge_s0),
      .lsd_cnu_rd_valid_s2(lsd_rd_msg_s2),
      .lsd_cnu_rd_pos_s1  (lsd_rd_pos_s1),
      .lsd_cnu_rd_last_s2 (lsd_rd_last_s2),
      .lsd_cnu_rd_layer_s2(lsd_rd_layer_s2),
      .lsd_cnu_rd_iter1_s2(lsd_rd_iter1_s2),
      .cnu_lsd_rd_msg_s2  (lsd_rd_old_msg_s2),
      .lsd_cnu_rd_valid_s3(lsd_rd_msg_s3),
      .lsd_cnu_rd_first_s3(lsd_rd_first_s3),
      .lsd_cnu_rd_last_s3 (lsd_rd_last_s3),
      .lsd_cnu_rd_pos_s3  (lsd_rd_pos_s3),
      .lsd_cnu_rd_layer_s3(lsd_rd_layer_s3),
      .lsd_cnu_rd_set_s3  (lsd_rd_set_s3),
      .lsd_cnu_rd_v2c_s3  (lsd_rd_q_s3),
      .lsd_cnu_wr_pos_s1  (lsd_wr_pos_s1),
      .lsd_cnu_wr_set_s1  (lsd_wr_set_s1),
      .lsd_cnu_wr_sign_s1 (lsd_wr_sign_s1),
      .cnu_lsd_wr_msg_s2  (lsd_wr_new_msg_s2),
      .lsd_cnu_wr_en_s3   (lsd_wr_valid_s3),
      .lsd_cnu_wr_edge_s3 (lsd_wr_edge_s3)
  );

  // Variable lanes: subtract the old message on the way in, add the new one on the way out
  tkn_lsd_vnu u_vnu (
      .lsd_rd_app_s2    (lsd_rd_app_s2),
      .lsd_rd_msg_s2    (lsd_rd_old_msg_s2),
      .lsd_rd_v2c_s2    (lsd_rd_v2c_s2),
      .lsd_wr_v2c_s2    (lsd_wr_v2c_s2),
      .lsd_wr_msg_s2    (lsd_wr_new_msg_s2),
      .lsd_wr_app_s2    (lsd_wr_app_s2),
      .lsd_wr_changed_s2(lsd_wr_changed_s2)
  );

  always @(posedge clk) begin
    lsd_rd_v2c_s3 <= lsd_rd_v2c_s2;
  end

  // Split the FIFO word into the message for the check lanes and the decision for the flags
  generate
    for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_split
      assign lsd_rd_q_s3[Q_W*lane+:Q_W] = lsd_rd_v2c_s3[V2C_W*lane+:Q_W];
      assign lsd_rd_hd_s3[lane] = lsd_rd_v2c_s3[V2C_W*lane+Q_W];
      assign lsd_wr_sign_s1[lane] = lsd_wr_v2c_s1[V2C_W*lane+Q_W-1];
    end
  endgenerate

  // Variable-to-check messages and old decisions between the read and write phases
  tkn_lsd_v2c #(
      .DEPTH  (V2C_DEPTH),
      .WIDTH  (V2C_ROW_W),
      .PTR_W  (V2C_PTR_W),
      .COUNT_W(V2C_COUNT_W)
  ) u_v2c (
      .clk              (clk),
      .rst_n            (rst_n),
      .lsd_v2c_clear    (lsd_start),
      .lsd_v2c_push_s2  (lsd_rd_push_s2),
      .lsd_v2c_push_data(lsd_rd_v2c_s3),
      .lsd_v2c_pop      (lsd_wr_pop_s0),
      .lsd_v2c_pop_data (lsd_wr_v2c_s1),
      .lsd_v2c_count    (lsd_v2c_count)
  );

  // Register the late macro data, then the new APP values
  always @(posedge clk) begin
    lsd_wr_v2c_s2 <= lsd_wr_v2c_s1;
    lsd_wr_app_s3 <= lsd_wr_app_s2;
    lsd_wr_changed_s3 <= lsd_wr_changed_s2;
  end

  // Rotate the new APP values back into column order
  assign lsd_wr_unshift_s3 = {TKN_SHIFT_W{1'b0}} - lsd_wr_shift_s3;

  generate
    for (plane = 0; plane < TKN_APP_W; plane = plane + 1) begin : g_wr_plane
      wire [TKN_Z-1:0] lsd_plane_in;
      wire [TKN_Z-1:0] lsd_plane_out;

      for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_lane
        assign lsd_plane_in[lane] = lsd_wr_app_s3[TKN_APP_W*lane+plane];
        assign lsd_wr_app_rot_s3[TKN_APP_W*lane+plane] = lsd_plane_out[lane];
      end

      tkn_rot #(
          .WIDTH  (TKN_Z),
          .SHIFT_W(TKN_SHIFT_W)
      ) u_rot (
          .in   (lsd_plane_in),
          .shift(lsd_wr_unshift_s3),
          .out  (lsd_plane_out)
      );
    end
  endgenerate

  // Layer flags and early stop
  tkn_lsd_stop u_stop (
      .clk              (clk),
      .rst_n            (rst_n),
      .lsd_stop_clear   (lsd_start),
      .lsd_rd_valid_s3  (lsd_rd_valid_s3),
      .lsd_rd_check_s3  (lsd_rd_check_s3),
      .lsd_rd_first_s3  (lsd_rd_first_s3),
      .lsd_rd_last_s3   (lsd_rd_last_s3),
      .lsd_rd_set_s3    (lsd_rd_set_s3),
      .lsd_rd_hd_s3     (lsd_rd_hd_s3),
      .lsd_rd_sat_s3    (lsd_rd_sat_s3),
      .lsd_wr_valid_s3  (lsd_wr_valid_s3),
      .lsd_wr_first_s3  (lsd_wr_first_s3),
      .lsd_wr_layer_s3  (lsd_wr_layer_s3),
      .lsd_wr_col_s3    (lsd_wr_col_s3),
      .lsd_wr_set_s3    (lsd_wr_set_s3),
      .lsd_wr_changed_s3(lsd_wr_changed_s3),
      .lsd_all_set_s3   (lsd_all_set_s3),
      .lsd_flags        (lsd_flags)
  );

endmodule
