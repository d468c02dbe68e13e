// Valley search of one read level
module tkn_rrs_valley (
    clk,
    rst_n,
    val_begin,
    val_apply,
    val_p4,
    val_step,
    val_base,
    val_cur_ones,
    val_cur_known,
    val_point_base,
    val_point_last,
    val_probe_offset,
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

  input wire clk;
  input wire rst_n;
  input wire val_begin;
  input wire val_apply;
  input wire val_p4;
  input wire [TKN_OFS_W-1:0] val_step;
  input wire [TKN_OFS_W-1:0] val_base;
  input wire [TKN_ONES_W-1:0] val_cur_ones;
  input wire val_cur_known;
  output wire val_point_base;
  output wire val_point_last;
  output wire [TKN_OFS_W-1:0] val_probe_offset;
  output wire [TKN_OFS_W-1:0] val_result;

  // Point index in offset order, the base being point P/2
  reg [POINT_W-1:0] rrs_point;
  reg [TKN_ONES_W-1:0] rrs_prev_ones;
  reg rrs_prev_known;
  reg signed [WIDE_W-1:0] rrs_prev_offset;
  reg [DIFF_W-1:0] rrs_best_diff;
  reg signed [WIDE_W-1:0] rrs_best_lower;
  reg rrs_measured;

  wire [POINT_W-1:0] rrs_base_point;
  wire [POINT_W-1:0] rrs_last_point;
  wire signed [WIDE_W-1:0] rrs_base_wide;
  wire signed [WIDE_W-1:0] rrs_step_wide;
  reg signed [WIDE_W-1:0] rrs_point_offset;
  wire [TKN_ONES_W-1:0] rrs_diff_magnitude;
  wire [DIFF_W-1:0] rrs_diff;
  wire rrs_take_interval;
  wire signed [WIDE_W-1:0] rrs_lower_next;
  wire signed [WIDE_W-1:0] rrs_result_wide;
  wire rrs_both_known;
  wire [TKN_OFS_W-1:0] rrs_point_saturated;

  // Saturate to a signed 8-bit offset
  function [TKN_OFS_W-1:0] saturate;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > OFS_MAX) begin
        saturate = OFS_MAX[TKN_OFS_W-1:0];
      end else if (value < OFS_MIN) begin
        saturate = OFS_MIN[TKN_OFS_W-1:0];
      end else begin
        saturate = value[TKN_OFS_W-1:0];
      end
    end
  endfunction

  assign rrs_base_point = val_p4 ? 3'd2 : 3'd1;
  assign rrs_last_point = val_p4 ? 3'd4 : 3'd2;
  assign rrs_base_wide  = {{(WIDE_W - TKN_OFS_W) {val_base[TKN_OFS_W-1]}}, val_base};
  assign rrs_step_wide  = {{(WIDE_W - TKN_OFS_W) {1'b0}}, val_step};

  // Offset of the current point: base + (point - P/2) * STEP
  always @(*) begin
    case (rrs_point)
      3'd0:
      rrs_point_offset = val_p4 ? rrs_base_wide - (rrs_step_wide <<< 1) : rrs_base_wide - rrs_step_wide;
      3'd1: rrs_point_offset = val_p4 ? rrs_base_wide - rrs_step_wide : rrs_base_wide;
      3'd2: rrs_point_offset = val_p4 ? rrs_base_wide : rrs_base_wide + rrs_step_wide;
      3'd3: rrs_point_offset = rrs_base_wide + rrs_step_wide;
      default: rrs_point_offset = rrs_base_wide + (rrs_step_wide <<< 1);
    endcase
  end

  // Interval below the current point; an unknown end gives the largest difference
  assign rrs_both_known = rrs_prev_known && val_cur_known;
  assign rrs_diff_magnitude = (rrs_prev_ones > val_cur_ones) ? rrs_prev_ones - val_cur_ones :
      val_cur_ones - rrs_prev_ones;
  assign rrs_diff = rrs_both_known ? {1'b0, rrs_diff_magnitude} : DIFF_LARGEST;
  assign rrs_take_interval = (rrs_point == 3'd1) || (rrs_diff < rrs_best_diff);
  assign rrs_lower_next = rrs_take_interval ? rrs_prev_offset : rrs_best_lower;
  assign rrs_result_wide = rrs_lower_next + (rrs_step_wide >>> 1);

  // Points are kept as the probes were sent, saturated
  assign rrs_point_saturated = saturate(rrs_point_offset);

  // Point counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_point <= {POINT_W{1'b0}};
    end else if (val_begin) begin
      rrs_point <= {POINT_W{1'b0}};
    end else if (val_apply) begin
      rrs_point <= rrs_point + 1'b1;
    end
  end

  // Previous point and the best interval so far
  always @(posedge clk) begin
    if (val_apply) begin
      rrs_prev_ones   <= val_cur_ones;
      rrs_prev_known  <= val_cur_known;
      rrs_prev_offset <= {{(WIDE_W - TKN_OFS_W) {rrs_point_saturated[TKN_OFS_W-1]}}, rrs_point_saturated};
      if (rrs_point != 3'd0 && rrs_take_interval) begin
        rrs_best_diff  <= rrs_diff;
        rrs_best_lower <= rrs_prev_offset;
      end
      if (rrs_point == 3'd1) begin
        rrs_measured <= rrs_both_known;
      end else if (rrs_point != 3'd0) begin
        rrs_measured <= rrs_measured || rrs_both_known;
      end
    end
  end

  // A level with no measured interval keeps its base offset
  assign val_point_base = (rrs_point == rrs_base_point);
  assign val_point_last = (rrs_point == rrs_last_point);
  assign val_probe_offset = rrs_point_saturated;
  assign val_result = (rrs_measured || rrs_both_known) ? saturate(rrs_result_wide) : val_base;

endmodule
