// Valley-search arithmetic, shared by the recovery contexts
module tkn_rrs_valley (
    val_begin,
    val_p4,
    val_step,
    val_base,
    val_point,
    val_prev_ones,
    val_prev_known,
    val_best_diff,
    val_best_point,
    val_measured,
    val_cur_ones,
    val_cur_known,
    val_next_point,
    val_next_best_diff,
    val_next_best_point,
    val_next_measured,
    val_next_offset,
    val_result
);

  `include "tkn_defs.vh"

  // Offsets of the points: base plus up to twice STEP either way
  localparam integer WIDE_W = TKN_OFS_W + 3;
  localparam integer DIFF_W = TKN_ONES_W + 1;
  localparam integer POINT_W = 3;
  localparam [DIFF_W-1:0] DIFF_LARGEST = {DIFF_W{1'b1}};
  localparam signed [WIDE_W-1:0] OFS_MAX = 127;
  localparam signed [WIDE_W-1:0] OFS_MIN = -128;

  input wire val_begin;
  input wire val_p4;
  input wire [TKN_OFS_W-1:0] val_step;
  input wire [TKN_OFS_W-1:0] val_base;
  input wire [POINT_W-1:0] val_point;
  input wire [TKN_ONES_W-1:0] val_prev_ones;
  input wire val_prev_known;
  input wire [DIFF_W-1:0] val_best_diff;
  input wire [POINT_W-1:0] val_best_point;
  input wire val_measured;
  input wire [TKN_ONES_W-1:0] val_cur_ones;
  input wire val_cur_known;
  output wire [POINT_W-1:0] val_next_point;
  output wire [DIFF_W-1:0] val_next_best_diff;
  output wire [POINT_W-1:0] val_next_best_point;
  output wire val_next_measured;
  output wire [TKN_OFS_W-1:0] val_next_offset;
  output wire [TKN_OFS_W-1:0] val_result;

  wire rrs_both_known;
  wire [TKN_ONES_W-1:0] rrs_diff_magnitude;
  wire [DIFF_W-1:0] rrs_diff;
  wire rrs_first_interval;
  wire rrs_take_interval;
  wire [TKN_OFS_W-1:0] rrs_lower;
  wire signed [WIDE_W-1:0] rrs_result_wide;

  // Offset of point k in offset order, base at P/2, saturated to a signed 8-bit offset
  function [TKN_OFS_W-1:0] point_offset;
    input [POINT_W-1:0] point;
    input p4;
    input [TKN_OFS_W-1:0] base;
    input [TKN_OFS_W-1:0] step;
    reg signed [WIDE_W-1:0] rrs_distance;
    reg signed [WIDE_W-1:0] rrs_value;
    reg [POINT_W-1:0] rrs_centre;
    begin
      rrs_centre = p4 ? 3'd2 : 3'd1;
      rrs_distance = ((point == rrs_centre + 3'd2) || (point + 3'd2 == rrs_centre)) ?
          {2'b00, step, 1'b0} : {3'b000, step};
      if (point == rrs_centre) begin
        rrs_distance = {WIDE_W{1'b0}};
      end
      rrs_value = {{(WIDE_W - TKN_OFS_W) {base[TKN_OFS_W-1]}}, base};
      rrs_value = (point < rrs_centre) ? rrs_value - rrs_distance : rrs_value + rrs_distance;
      if (rrs_value > OFS_MAX) begin
        point_offset = OFS_MAX[TKN_OFS_W-1:0];
      end else if (rrs_value < OFS_MIN) begin
        point_offset = OFS_MIN[TKN_OFS_W-1:0];
      end else begin
        point_offset = rrs_value[TKN_OFS_W-1:0];
      end
    end
  endfunction

  // Interval below the current point; an unknown end gives the largest difference
  assign rrs_both_known = val_prev_known && val_cur_known;
  assign rrs_diff_magnitude = (val_prev_ones > val_cur_ones) ? val_prev_ones - val_cur_ones :
      val_cur_ones - val_prev_ones;
  assign rrs_diff = rrs_both_known ? {1'b0, rrs_diff_magnitude} : DIFF_LARGEST;
  assign rrs_first_interval = (val_point == 3'd1);
  assign rrs_take_interval = rrs_first_interval || (rrs_diff < val_best_diff);

  // Next state of the context's search; point 0 opens no interval
  assign val_next_point = val_begin ? {POINT_W{1'b0}} : val_point + 1'b1;
  assign val_next_best_diff = (rrs_take_interval && (val_point != 3'd0)) ? rrs_diff : val_best_diff;
  assign val_next_best_point = (rrs_take_interval && (val_point != 3'd0)) ? val_point - 1'b1 : val_best_point;
  assign val_next_measured = rrs_first_interval ? rrs_both_known : (val_measured || rrs_both_known);
  assign val_next_offset = point_offset(val_next_point, val_p4, val_base, val_step);

  // Valley of the level from the finished search: the smallest interval's lower end
  // plus STEP / 2, or the base when no interval was measured. It takes a pass of its
  // own, which keeps the difference and the offset arithmetic out of one cycle.
  assign rrs_lower = point_offset(val_best_point, val_p4, val_base, val_step);
  assign rrs_result_wide = {{(WIDE_W - TKN_OFS_W) {rrs_lower[TKN_OFS_W-1]}}, rrs_lower} +
      {{(WIDE_W - TKN_OFS_W + 1) {1'b0}}, val_step[TKN_OFS_W-1:1]};
  assign val_result = !val_measured ? val_base :
      (rrs_result_wide > OFS_MAX) ? OFS_MAX[TKN_OFS_W-1:0] : rrs_result_wide[TKN_OFS_W-1:0];

endmodule
