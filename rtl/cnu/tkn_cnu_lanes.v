// Group of check-node lanes

module tkn_cnu_lanes #(
    parameter LANES = 16
) (
    clk,
    rst_n,
    cnu_clear,
    cnu_copy,
    cnu_clear_next,
    cnu_load_next,
    cnu_row_in,
    cnu_rd_pos_s1,
    cnu_rd_sign_s1,
    cnu_rd_msg_s2,
    cnu_rd_valid_s3,
    cnu_rd_first_s3,
    cnu_rd_last_s3,
    cnu_rd_pos_s3,
    cnu_rd_set_s3,
    cnu_rd_v2c_s3,
    cnu_wr_pos_s1,
    cnu_wr_set_s1,
    cnu_wr_sign_s1,
    cnu_wr_msg_s2,
    cnu_wr_edge_sign_s2,
    cnu_row_out
);

  `include "tkn_code.vh"

  localparam integer POS_W = TKN_CODE_DEG_W;
  localparam integer MAG_W = 5;
  localparam integer Q_W = 6;
  localparam integer SCALED_W = 4;
  localparam integer MSG_W = 5;
  localparam integer ROW_W = POS_W + 2 * SCALED_W;
  localparam integer FIN_W = ROW_W + 1;
  localparam integer PRODUCT_W = MAG_W + 2;
  localparam [MAG_W-1:0] MAG_MAX = 5'd31;
  localparam [SCALED_W-1:0] SCALED_MAX = 4'd15;
  localparam [POS_W-1:0] FIRST_POS = {POS_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire cnu_clear;
  input wire cnu_copy;
  input wire cnu_clear_next;
  input wire cnu_load_next;
  input wire [LANES*ROW_W-1:0] cnu_row_in;
  input wire [POS_W-1:0] cnu_rd_pos_s1;
  input wire [LANES-1:0] cnu_rd_sign_s1;
  output wire [LANES*MSG_W-1:0] cnu_rd_msg_s2;
  input wire cnu_rd_valid_s3;
  input wire cnu_rd_first_s3;
  input wire cnu_rd_last_s3;
  input wire [POS_W-1:0] cnu_rd_pos_s3;
  input wire cnu_rd_set_s3;
  input wire [LANES*Q_W-1:0] cnu_rd_v2c_s3;
  input wire [POS_W-1:0] cnu_wr_pos_s1;
  input wire cnu_wr_set_s1;
  input wire [LANES-1:0] cnu_wr_sign_s1;
  output wire [LANES*MSG_W-1:0] cnu_wr_msg_s2;
  output wire [LANES-1:0] cnu_wr_edge_sign_s2;
  output wire [LANES*ROW_W-1:0] cnu_row_out;

  // Own copies of the s2 tags and signs, and of the row-data write set
  reg [POS_W-1:0] cnu_rd_pos_s2;
  reg [LANES-1:0] cnu_rd_sign_s2;
  reg [POS_W-1:0] cnu_wr_pos_s2;
  reg cnu_wr_set_s2;
  reg [LANES-1:0] cnu_wr_sign_s2;
  reg cnu_row_set;

  // Apply a sign to a magnitude as a two's-complement message
  function [MSG_W-1:0] signed_message;
    input negative;
    input [SCALED_W-1:0] magnitude;
    begin
      signed_message = negative ? ({MSG_W{1'b0}} - {1'b0, magnitude}) : {1'b0, magnitude};
    end
  endfunction

  genvar lane;

  // Copy the s2 tags inside the group, so that the s2 messages start at its
  // own flops and a tag broadcast across tkn_cnu ends at a flop. The copies
  // reset as those of tkn_lsd_ctrl do.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_rd_pos_s2 <= FIRST_POS;
      cnu_wr_pos_s2 <= FIRST_POS;
      cnu_wr_set_s2 <= 1'b0;
    end else begin
      cnu_rd_pos_s2 <= cnu_rd_pos_s1;
      cnu_wr_pos_s2 <= cnu_wr_pos_s1;
      cnu_wr_set_s2 <= cnu_wr_set_s1;
    end
  end

  // Register the signs, which arrive as late macro data
  always @(posedge clk) begin
    cnu_rd_sign_s2 <= cnu_rd_sign_s1;
    cnu_wr_sign_s2 <= cnu_wr_sign_s1;
  end

  // Take the set of a finished layer for its row-data write-back, as the
  // write-back counter of tkn_cnu does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_row_set <= 1'b0;
    end else if (!cnu_clear && cnu_rd_valid_s3 && cnu_rd_last_s3) begin
      cnu_row_set <= cnu_rd_set_s3;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // Row data of the layer being read and of the next one: {index, min2, min1}
      reg [ROW_W-1:0] cnu_old_q;
      reg [ROW_W-1:0] cnu_next_q;

      // Running minima and sign product of the layer being read
      reg [MAG_W-1:0] cnu_min1_q;
      reg [MAG_W-1:0] cnu_min2_q;
      reg [POS_W-1:0] cnu_index_q;
      reg cnu_sign_q;

      // Two sets of finished layers: {sign product, index, scaled min2, scaled min1}
      reg [FIN_W-1:0] cnu_fin_q[0:1];

      wire [SCALED_W-1:0] cnu_old_min1;
      wire [SCALED_W-1:0] cnu_old_min2;
      wire [POS_W-1:0] cnu_old_index;
      wire [Q_W-1:0] cnu_v2c;
      wire [MAG_W-1:0] cnu_magnitude;
      wire [MAG_W-1:0] cnu_min1_in;
      wire [MAG_W-1:0] cnu_min2_in;
      wire [POS_W-1:0] cnu_index_in;
      wire cnu_sign_in;
      wire cnu_below_min1;
      wire cnu_below_min2;
      wire [MAG_W-1:0] cnu_min1_next;
      wire [MAG_W-1:0] cnu_min2_next;
      wire [POS_W-1:0] cnu_index_next;
      wire cnu_sign_next;
      wire [PRODUCT_W-1:0] cnu_min1_x3;
      wire [PRODUCT_W-1:0] cnu_min2_x3;
      wire [1:0] cnu_min1_frac_unused;
      wire [1:0] cnu_min2_frac_unused;
      wire [SCALED_W-1:0] cnu_min1_scaled;
      wire [SCALED_W-1:0] cnu_min2_scaled;
      wire [FIN_W-1:0] cnu_fin_wr;
      wire [SCALED_W-1:0] cnu_new_magnitude;

      // Rebuild the old check message of the edge being read
      assign cnu_old_min1 = cnu_old_q[0+:SCALED_W];
      assign cnu_old_min2 = cnu_old_q[SCALED_W+:SCALED_W];
      assign cnu_old_index = cnu_old_q[2*SCALED_W+:POS_W];
      assign cnu_rd_msg_s2[MSG_W*lane+:MSG_W] = signed_message(
          cnu_rd_sign_s2[lane], (cnu_rd_pos_s2 == cnu_old_index) ? cnu_old_min2 : cnu_old_min1
      );

      // Hold the row data; a clear stands for the zero messages before iteration 1
      always @(posedge clk) begin
        if (cnu_clear) begin
          cnu_old_q <= {ROW_W{1'b0}};
        end else if (cnu_copy) begin
          cnu_old_q <= cnu_next_q;
        end
        if (cnu_clear || cnu_clear_next) begin
          cnu_next_q <= {ROW_W{1'b0}};
        end else if (cnu_load_next) begin
          cnu_next_q <= cnu_row_in[ROW_W*lane+:ROW_W];
        end
      end

      // Fold one variable message into the minima and the sign product
      assign cnu_v2c = cnu_rd_v2c_s3[Q_W*lane+:Q_W];
      assign cnu_magnitude = cnu_v2c[Q_W-1] ? ({MAG_W{1'b0}} - cnu_v2c[MAG_W-1:0]) :
          cnu_v2c[MAG_W-1:0];
      assign cnu_min1_in = cnu_rd_first_s3 ? MAG_MAX : cnu_min1_q;
      assign cnu_min2_in = cnu_rd_first_s3 ? MAG_MAX : cnu_min2_q;
      assign cnu_index_in = cnu_rd_first_s3 ? FIRST_POS : cnu_index_q;
      assign cnu_sign_in = cnu_rd_first_s3 ? 1'b0 : cnu_sign_q;
      assign cnu_below_min1 = (cnu_magnitude < cnu_min1_in);
      assign cnu_below_min2 = (cnu_magnitude < cnu_min2_in);
      assign cnu_min1_next = cnu_below_min1 ? cnu_magnitude : cnu_min1_in;
      assign cnu_min2_next = cnu_below_min1 ? cnu_min1_in :
          cnu_below_min2 ? cnu_magnitude : cnu_min2_in;
      assign cnu_index_next = cnu_below_min1 ? cnu_rd_pos_s3 : cnu_index_in;
      assign cnu_sign_next = cnu_sign_in ^ cnu_v2c[Q_W-1];

      always @(posedge clk) begin
        if (cnu_rd_valid_s3) begin
          cnu_min1_q  <= cnu_min1_next;
          cnu_min2_q  <= cnu_min2_next;
          cnu_index_q <= cnu_index_next;
          cnu_sign_q  <= cnu_sign_next;
        end
      end

      // Scale by 0.75, rounding to nearest, and saturate to the 4-bit message magnitude
      assign cnu_min1_x3 = {2'b00, cnu_min1_next} + {1'b0, cnu_min1_next, 1'b0} +
          {{(PRODUCT_W - 1) {1'b0}}, 1'b1};
      assign cnu_min2_x3 = {2'b00, cnu_min2_next} + {1'b0, cnu_min2_next, 1'b0} +
          {{(PRODUCT_W - 1) {1'b0}}, 1'b1};
      assign cnu_min1_frac_unused = cnu_min1_x3[1:0];
      assign cnu_min2_frac_unused = cnu_min2_x3[1:0];
      assign cnu_min1_scaled = (cnu_min1_x3[PRODUCT_W-1:2] > {1'b0, SCALED_MAX}) ? SCALED_MAX :
          cnu_min1_x3[SCALED_W+1:2];
      assign cnu_min2_scaled = (cnu_min2_x3[PRODUCT_W-1:2] > {1'b0, SCALED_MAX}) ? SCALED_MAX :
          cnu_min2_x3[SCALED_W+1:2];

      // Finish a layer at its last circulant
      always @(posedge clk) begin
        if (cnu_rd_valid_s3 && cnu_rd_last_s3) begin
          cnu_fin_q[cnu_rd_set_s3] <= {
            cnu_sign_next, cnu_index_next, cnu_min2_scaled, cnu_min1_scaled
          };
        end
      end

      // Build the new check message of the edge being written
      assign cnu_fin_wr = cnu_fin_q[cnu_wr_set_s2];
      assign cnu_new_magnitude = (cnu_wr_pos_s2 == cnu_fin_wr[2*SCALED_W+:POS_W]) ?
          cnu_fin_wr[SCALED_W+:SCALED_W] : cnu_fin_wr[0+:SCALED_W];
      assign cnu_wr_edge_sign_s2[lane] = cnu_fin_wr[FIN_W-1] ^ cnu_wr_sign_s2[lane];
      assign cnu_wr_msg_s2[MSG_W*lane+:MSG_W] = signed_message(
          cnu_wr_edge_sign_s2[lane], cnu_new_magnitude
      );

      // Offer a finished layer's row data for the row-data RAM
      assign cnu_row_out[ROW_W*lane+:ROW_W] = cnu_fin_q[cnu_row_set][ROW_W-1:0];
    end
  endgenerate

endmodule
