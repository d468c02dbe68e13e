// Bit-flipping syndrome loop

module tkn_bfd_loop (
    clk,
    rst_n,
    bfd_start,
    bfd_copy,
    ing_bfd_syn,
    bfd_sel_s3,
    bfd_shift_s3,
    bfd_fold_s3,
    bfd_need_same_s3,
    bfd_need_diff_s3,
    bfd_sweep_s3,
    bfd_dec_s3,
    bfd_diff_s3,
    bfd_flip_s4,
    bfd_code_s4,
    bfd_dec_s4
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer LANES = TKN_CODE_MAX_COL_DEG;
  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer SEL_W = LANES * TKN_ROWS;
  localparam integer CODE_W = 3;

  // Rows padded to a power of two for the select tree
  localparam integer TREE_ROWS = 16;

  input wire clk;
  input wire rst_n;
  input wire bfd_start;
  input wire bfd_copy;
  input wire [TKN_SYN_BITS-1:0] ing_bfd_syn;
  input wire [SEL_W-1:0] bfd_sel_s3;
  input wire [LANES*TKN_SHIFT_W-1:0] bfd_shift_s3;
  input wire bfd_fold_s3;
  input wire [LANES-1:0] bfd_need_same_s3;
  input wire [LANES-1:0] bfd_need_diff_s3;
  input wire bfd_sweep_s3;
  input wire [TKN_Z-1:0] bfd_dec_s3;
  input wire [TKN_Z-1:0] bfd_diff_s3;
  output reg [TKN_Z-1:0] bfd_flip_s4;
  output reg [CODE_W*TKN_Z-1:0] bfd_code_s4;
  output reg [TKN_Z-1:0] bfd_dec_s4;

  // True when some column places the row in the lane
  function lane_holds;
    input integer lane_index;
    input integer row_index;
    integer col;
    reg [ROW_W-1:0] lane_row;
    begin
      lane_holds = 1'b0;
      for (col = 0; col < TKN_COLS; col = col + 1) begin
        lane_row = TKN_CODE_COL_ROWS[ROW_W*(LANES*col+lane_index)+:ROW_W];
        if ({{(32 - ROW_W) {1'b0}}, lane_row} == row_index) begin
          lane_holds = 1'b1;
        end
      end
    end
  endfunction

  // OR the padded rows as a balanced tree
  function [TKN_Z-1:0] merge_rows;
    input [TREE_ROWS*TKN_Z-1:0] blocks;
    integer index;
    reg [8*TKN_Z-1:0] level_one;
    reg [4*TKN_Z-1:0] level_two;
    reg [2*TKN_Z-1:0] level_three;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        level_one[index*TKN_Z+:TKN_Z] = blocks[2*index*TKN_Z+:TKN_Z] |
            blocks[(2*index+1)*TKN_Z+:TKN_Z];
      end
      for (index = 0; index < 4; index = index + 1) begin
        level_two[index*TKN_Z+:TKN_Z] = level_one[2*index*TKN_Z+:TKN_Z] |
            level_one[(2*index+1)*TKN_Z+:TKN_Z];
      end
      for (index = 0; index < 2; index = index + 1) begin
        level_three[index*TKN_Z+:TKN_Z] = level_two[2*index*TKN_Z+:TKN_Z] |
            level_two[(2*index+1)*TKN_Z+:TKN_Z];
      end
      merge_rows = level_three[0+:TKN_Z] | level_three[TKN_Z+:TKN_Z];
    end
  endfunction

  wire [TKN_SYN_BITS-1:0] bfd_syn_q;

  wire [ LANES*TKN_Z-1:0] bfd_lane_turned;
  wire [ LANES*TKN_Z-1:0] bfd_lane_next;
  wire [       TKN_Z-1:0] bfd_check_a;
  wire [       TKN_Z-1:0] bfd_check_b;
  wire [       TKN_Z-1:0] bfd_check_c;
  wire [       TKN_Z-1:0] bfd_check_d;
  wire [ LANES*TKN_Z-1:0] bfd_at_least;
  wire [ LANES*TKN_Z-1:0] bfd_need;
  wire [ LANES*TKN_Z-1:0] bfd_vote_terms;
  wire [       TKN_Z-1:0] bfd_flip_vote;
  wire [       TKN_Z-1:0] bfd_flip;
  wire [CODE_W*TKN_Z-1:0] bfd_code_fold;
  wire [CODE_W*TKN_Z-1:0] bfd_code_vote;

  genvar lane;
  genvar row;
  genvar count;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [TREE_ROWS*TKN_Z-1:0] bfd_masked;
      wire [   TKN_Z-1:0] bfd_picked;

      // Select the lane row
      for (row = 0; row < TREE_ROWS; row = row + 1) begin : g_row
        if (row < TKN_ROWS && lane_holds(lane, row)) begin : g_held
          assign bfd_masked[row*TKN_Z+:TKN_Z] = {TKN_Z{bfd_sel_s3[lane*TKN_ROWS+row]}} &
              bfd_syn_q[row*TKN_Z+:TKN_Z];
        end else begin : g_never
          assign bfd_masked[row*TKN_Z+:TKN_Z] = {TKN_Z{1'b0}};
        end
      end

      assign bfd_picked = merge_rows(bfd_masked);

      // Turn the row into the frame of this column
      tkn_rot #(
          .WIDTH  (TKN_Z),
          .SHIFT_W(TKN_SHIFT_W)
      ) u_rot (
          .in   (bfd_picked),
          .shift(bfd_shift_s3[lane*TKN_SHIFT_W+:TKN_SHIFT_W]),
          .out  (bfd_lane_turned[lane*TKN_Z+:TKN_Z])
      );

      assign bfd_lane_next[lane*TKN_Z+:TKN_Z] = bfd_lane_turned[lane*TKN_Z+:TKN_Z] ^ bfd_flip;
    end
  endgenerate

  // Count the unsatisfied checks of every bit
  assign bfd_check_a = bfd_lane_turned[0*TKN_Z+:TKN_Z];
  assign bfd_check_b = bfd_lane_turned[1*TKN_Z+:TKN_Z];
  assign bfd_check_c = bfd_lane_turned[2*TKN_Z+:TKN_Z];
  assign bfd_check_d = bfd_lane_turned[3*TKN_Z+:TKN_Z];

  assign bfd_at_least[0*TKN_Z+:TKN_Z] = bfd_check_a | bfd_check_b | bfd_check_c | bfd_check_d;
  assign bfd_at_least[1*TKN_Z+:TKN_Z] = (bfd_check_a & bfd_check_b) |
      (bfd_check_a & bfd_check_c) | (bfd_check_a & bfd_check_d) | (bfd_check_b & bfd_check_c) |
      (bfd_check_b & bfd_check_d) | (bfd_check_c & bfd_check_d);
  assign bfd_at_least[2*TKN_Z+:TKN_Z] = (bfd_check_a & bfd_check_b & bfd_check_c) |
      (bfd_check_a & bfd_check_b & bfd_check_d) | (bfd_check_a & bfd_check_c & bfd_check_d) |
      (bfd_check_b & bfd_check_c & bfd_check_d);
  assign bfd_at_least[3*TKN_Z+:TKN_Z] = bfd_check_a & bfd_check_b & bfd_check_c & bfd_check_d;

  // Vote on every bit of the column
  generate
    for (count = 0; count < LANES; count = count + 1) begin : g_vote
      assign bfd_need[count*TKN_Z+:TKN_Z] = ({TKN_Z{bfd_need_diff_s3[count]}} & bfd_diff_s3) |
          ({TKN_Z{bfd_need_same_s3[count]}} & ~bfd_diff_s3);
      assign bfd_vote_terms[count*TKN_Z+:TKN_Z] = bfd_at_least[count*TKN_Z+:TKN_Z] &
          bfd_need[count*TKN_Z+:TKN_Z];
    end
  endgenerate

  // The sweep term uses lane 0, which holds the lower row of a staircase column
  assign bfd_flip_vote = bfd_vote_terms[0*TKN_Z+:TKN_Z] | bfd_vote_terms[1*TKN_Z+:TKN_Z] |
      bfd_vote_terms[2*TKN_Z+:TKN_Z] | bfd_vote_terms[3*TKN_Z+:TKN_Z] |
      ({TKN_Z{bfd_sweep_s3}} & bfd_check_a);
  assign bfd_flip = bfd_flip_vote | ({TKN_Z{bfd_fold_s3}} & bfd_dec_s3);

  // Encode the unsatisfied count for the weight pipeline
  //
  // A fold records the count u itself. A vote records u - 1 and the old
  // mismatch, since a flipped bit always has a count of 1 to 4.
  assign bfd_code_fold[0*TKN_Z+:TKN_Z] =
      (bfd_at_least[0*TKN_Z+:TKN_Z] & ~bfd_at_least[1*TKN_Z+:TKN_Z]) |
      (bfd_at_least[2*TKN_Z+:TKN_Z] & ~bfd_at_least[3*TKN_Z+:TKN_Z]);
  assign bfd_code_fold[1*TKN_Z+:TKN_Z] = bfd_at_least[1*TKN_Z+:TKN_Z] &
      ~bfd_at_least[3*TKN_Z+:TKN_Z];
  assign bfd_code_fold[2*TKN_Z+:TKN_Z] = bfd_at_least[3*TKN_Z+:TKN_Z];

  assign bfd_code_vote[0*TKN_Z+:TKN_Z] =
      (bfd_at_least[1*TKN_Z+:TKN_Z] & ~bfd_at_least[2*TKN_Z+:TKN_Z]) |
      bfd_at_least[3*TKN_Z+:TKN_Z];
  assign bfd_code_vote[1*TKN_Z+:TKN_Z] = bfd_at_least[2*TKN_Z+:TKN_Z];
  assign bfd_code_vote[2*TKN_Z+:TKN_Z] = bfd_diff_s3;

  // Write the rows back in the frame of this column
  generate
    for (row = 0; row < TKN_ROWS; row = row + 1) begin : g_write
      wire [LANES-1:0] bfd_hits;
      wire [LANES*TKN_Z-1:0] bfd_offered;
      wire [TKN_Z-1:0] bfd_merged;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_offer
        if (lane_holds(lane, row)) begin : g_held
          assign bfd_hits[lane] = bfd_sel_s3[lane*TKN_ROWS+row];
          assign bfd_offered[lane*TKN_Z+:TKN_Z] = {TKN_Z{bfd_hits[lane]}} &
              bfd_lane_next[lane*TKN_Z+:TKN_Z];
        end else begin : g_never
          assign bfd_hits[lane] = 1'b0;
          assign bfd_offered[lane*TKN_Z+:TKN_Z] = {TKN_Z{1'b0}};
        end
      end

      assign bfd_merged = (bfd_offered[0*TKN_Z+:TKN_Z] | bfd_offered[1*TKN_Z+:TKN_Z]) |
          (bfd_offered[2*TKN_Z+:TKN_Z] | bfd_offered[3*TKN_Z+:TKN_Z]);

      tkn_bfd_row u_row (
          .clk        (clk),
          .rst_n      (rst_n),
          .bfd_start  (bfd_start),
          .bfd_copy   (bfd_copy),
          .ing_bfd_row(ing_bfd_syn[row*TKN_Z+:TKN_Z]),
          .bfd_hit    (|bfd_hits),
          .bfd_merged (bfd_merged),
          .bfd_row_q  (bfd_syn_q[row*TKN_Z+:TKN_Z])
      );
    end
  endgenerate

  // Register the column result
  always @(posedge clk) begin
    bfd_flip_s4 <= bfd_flip;
    bfd_code_s4 <= bfd_fold_s3 ? bfd_code_fold : bfd_code_vote;
    bfd_dec_s4  <= bfd_dec_s3 ^ bfd_flip_vote;
  end

endmodule
