// Read-back bin statistics
module tkn_sfb_stats (
    clk,
    rst_n,
    acc_clear,
    beat_valid,
    beat_data,
    beat_index,
    beat_signs,
    count_busy,
    commit_start,
    commit_done,
    corr,
    reg_sfb_bin_clear,
    reg_sfb_bin_idx,
    sfb_reg_bin_data
);

  `include "tkn_defs.vh"

  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer LANES = 22;
  localparam integer WINDOW_W = TKN_BIN_W * LANES;
  localparam integer CARRY_W = WINDOW_W - DW;
  localparam integer BEAT_COUNT_W = 5;
  localparam integer ACC_W = 15;
  localparam integer COUNTERS = 2 * TKN_BINS;
  localparam integer CNT_W = 32;
  localparam integer LAST_COUNTER_INDEX = COUNTERS - 1;
  localparam [TKN_BIN_IDX_W-1:0] LAST_COUNTER = LAST_COUNTER_INDEX[TKN_BIN_IDX_W-1:0];
  localparam [TKN_BIN_IDX_W-1:0] FIRST_FLIPS = TKN_BINS[TKN_BIN_IDX_W-1:0];

  // Lanes completed by each beat of a column: 21, 21 and 22, twice
  localparam [1:0] PHASE_ALIGNED = 2'd0;
  localparam [1:0] PHASE_ONE_BIT = 2'd1;
  localparam [1:0] PHASE_TWO_BITS = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire acc_clear;
  input wire beat_valid;
  input wire [DW-1:0] beat_data;
  input wire [2:0] beat_index;
  input wire [TKN_Z-1:0] beat_signs;
  output wire count_busy;
  input wire commit_start;
  output reg commit_done;
  output reg [TKN_CORR_W-1:0] corr;
  input wire reg_sfb_bin_clear;
  input wire [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  output reg [CNT_W-1:0] sfb_reg_bin_data;

  // Balanced count of 22 bits: full adders on triples, then a small tree
  function [BEAT_COUNT_W-1:0] count_lanes;
    input [LANES-1:0] bits;
    reg [3*8-1:0] sfb_padded;
    reg [2*8-1:0] sfb_trio;
    reg [3*4-1:0] sfb_six;
    reg [4*2-1:0] sfb_twelve;
    integer group;
    begin
      sfb_padded = {2'b00, bits};
      for (group = 0; group < 8; group = group + 1) begin
        sfb_trio[2*group] = sfb_padded[3*group] ^ sfb_padded[3*group+1] ^ sfb_padded[3*group+2];
        sfb_trio[2*group+1] = (sfb_padded[3*group] & sfb_padded[3*group+1]) |
            (sfb_padded[3*group+2] & (sfb_padded[3*group] ^ sfb_padded[3*group+1]));
      end
      for (group = 0; group < 4; group = group + 1) begin
        sfb_six[3*group+:3] = {1'b0, sfb_trio[4*group+:2]} + {1'b0, sfb_trio[4*group+2+:2]};
      end
      for (group = 0; group < 2; group = group + 1) begin
        sfb_twelve[4*group+:4] = {1'b0, sfb_six[6*group+:3]} + {1'b0, sfb_six[6*group+3+:3]};
      end
      count_lanes = {1'b0, sfb_twelve[3:0]} + {1'b0, sfb_twelve[7:4]};
    end
  endfunction

  reg [1:0] sfb_phase;
  reg [CARRY_W-1:0] sfb_carry;
  reg [WINDOW_W-1:0] sfb_window;
  reg [LANES-1:0] sfb_signs;
  wire [LANES-1:0] sfb_lane_valid;

  reg sfb_pc_valid_s1;
  reg [BEAT_COUNT_W*TKN_BINS-1:0] sfb_pc_bits_s1;
  reg [BEAT_COUNT_W*TKN_BINS-1:0] sfb_pc_flips_s1;
  reg [BEAT_COUNT_W*TKN_BINS-1:0] sfb_pc_bits;
  reg [BEAT_COUNT_W*TKN_BINS-1:0] sfb_pc_flips;

  reg [ACC_W-1:0] sfb_acc[0:COUNTERS-1];
  reg [CNT_W-1:0] sfb_counter[0:COUNTERS-1];
  reg sfb_commit_active;
  reg sfb_commit_blocked;
  reg [TKN_BIN_IDX_W-1:0] sfb_commit_idx;
  wire [ACC_W-1:0] sfb_commit_acc;
  wire [CNT_W:0] sfb_commit_sum;

  reg [LANES-1:0] sfb_hit;
  reg [LANES-1:0] sfb_flip;
  integer bin_value;
  integer lane;
  integer acc_index;
  integer cnt_index;

  // Place the beat's whole lanes in a window, after the bits of a lane that
  // began in the previous beat
  always @(*) begin
    case (beat_index)
      3'd0, 3'd3: sfb_phase = PHASE_ALIGNED;
      3'd1, 3'd4: sfb_phase = PHASE_ONE_BIT;
      default:    sfb_phase = PHASE_TWO_BITS;
    endcase
    case (sfb_phase)
      PHASE_ALIGNED: sfb_window = {{CARRY_W{1'b0}}, beat_data};
      PHASE_ONE_BIT: sfb_window = {1'b0, beat_data, sfb_carry[0]};
      default:       sfb_window = {beat_data, sfb_carry};
    endcase
    case (beat_index)
      3'd0:    sfb_signs = beat_signs[21:0];
      3'd1:    sfb_signs = beat_signs[42:21];
      3'd2:    sfb_signs = beat_signs[63:42];
      3'd3:    sfb_signs = beat_signs[85:64];
      3'd4:    sfb_signs = beat_signs[106:85];
      default: sfb_signs = beat_signs[127:106];
    endcase
  end

  assign sfb_lane_valid = {(sfb_phase == PHASE_TWO_BITS), {(LANES - 1) {1'b1}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_carry <= {CARRY_W{1'b0}};
    end else if (beat_valid) begin
      sfb_carry <= (sfb_phase == PHASE_ALIGNED) ? {1'b0, beat_data[DW-1]} :
          beat_data[DW-1:DW-CARRY_W];
    end
  end

  // Count lanes per bin, and those whose decision differs from h
  always @(*) begin
    sfb_hit  = {LANES{1'b0}};
    sfb_flip = {LANES{1'b0}};
    for (bin_value = 0; bin_value < TKN_BINS; bin_value = bin_value + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        sfb_hit[lane] = sfb_lane_valid[lane] &&
            (sfb_window[TKN_BIN_W*lane+:TKN_BIN_W] == bin_value[TKN_BIN_W-1:0]);
        sfb_flip[lane] = sfb_hit[lane] && (sfb_signs[lane] != bin_value[TKN_BIN_W-1]);
      end
      sfb_pc_bits[BEAT_COUNT_W*bin_value+:BEAT_COUNT_W]  = count_lanes(sfb_hit);
      sfb_pc_flips[BEAT_COUNT_W*bin_value+:BEAT_COUNT_W] = count_lanes(sfb_flip);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_pc_valid_s1 <= 1'b0;
      sfb_pc_bits_s1  <= {(BEAT_COUNT_W * TKN_BINS) {1'b0}};
      sfb_pc_flips_s1 <= {(BEAT_COUNT_W * TKN_BINS) {1'b0}};
    end else begin
      sfb_pc_valid_s1 <= beat_valid;
      if (beat_valid) begin
        sfb_pc_bits_s1  <= sfb_pc_bits;
        sfb_pc_flips_s1 <= sfb_pc_flips;
      end
    end
  end

  assign count_busy = sfb_pc_valid_s1;

  // Accumulate one read-back pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (acc_index = 0; acc_index < COUNTERS; acc_index = acc_index + 1) begin
        sfb_acc[acc_index] <= {ACC_W{1'b0}};
      end
    end else if (acc_clear) begin
      for (acc_index = 0; acc_index < COUNTERS; acc_index = acc_index + 1) begin
        sfb_acc[acc_index] <= {ACC_W{1'b0}};
      end
    end else if (sfb_pc_valid_s1) begin
      for (acc_index = 0; acc_index < TKN_BINS; acc_index = acc_index + 1) begin
        sfb_acc[acc_index] <= sfb_acc[acc_index] +
            {{(ACC_W - BEAT_COUNT_W) {1'b0}}, sfb_pc_bits_s1[BEAT_COUNT_W*acc_index+:BEAT_COUNT_W]};
        sfb_acc[TKN_BINS+acc_index] <= sfb_acc[TKN_BINS+acc_index] +
            {{(ACC_W - BEAT_COUNT_W) {1'b0}}, sfb_pc_flips_s1[BEAT_COUNT_W*acc_index+:BEAT_COUNT_W]};
      end
    end
  end

  // Commit a clean pass one counter per cycle. A clear during the commit
  // zeroes every counter and drops the rest of it, so the pass is counted
  // whole or not at all.
  assign sfb_commit_acc = sfb_acc[sfb_commit_idx];
  assign sfb_commit_sum = {1'b0, sfb_counter[sfb_commit_idx]} +
      {{(CNT_W + 1 - ACC_W) {1'b0}}, sfb_commit_acc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_commit_active  <= 1'b0;
      sfb_commit_blocked <= 1'b0;
      sfb_commit_idx     <= {TKN_BIN_IDX_W{1'b0}};
      commit_done        <= 1'b0;
      corr               <= {TKN_CORR_W{1'b0}};
    end else begin
      commit_done <= 1'b0;
      if (commit_start) begin
        sfb_commit_active  <= 1'b1;
        sfb_commit_blocked <= 1'b0;
        sfb_commit_idx     <= {TKN_BIN_IDX_W{1'b0}};
        corr               <= {TKN_CORR_W{1'b0}};
      end else if (sfb_commit_active) begin
        sfb_commit_idx <= sfb_commit_idx + 1'b1;
        if (reg_sfb_bin_clear) begin
          sfb_commit_blocked <= 1'b1;
        end
        if (sfb_commit_idx >= FIRST_FLIPS) begin
          corr <= corr + sfb_commit_acc;
        end
        if (sfb_commit_idx == LAST_COUNTER) begin
          sfb_commit_active <= 1'b0;
          commit_done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cnt_index = 0; cnt_index < COUNTERS; cnt_index = cnt_index + 1) begin
        sfb_counter[cnt_index] <= {CNT_W{1'b0}};
      end
    end else if (reg_sfb_bin_clear) begin
      for (cnt_index = 0; cnt_index < COUNTERS; cnt_index = cnt_index + 1) begin
        sfb_counter[cnt_index] <= {CNT_W{1'b0}};
      end
    end else if (sfb_commit_active && !sfb_commit_blocked) begin
      sfb_counter[sfb_commit_idx] <= sfb_commit_sum[CNT_W] ? {CNT_W{1'b1}} :
          sfb_commit_sum[CNT_W-1:0];
    end
  end

  // Answer the counter read from a register, one cycle after its index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_reg_bin_data <= {CNT_W{1'b0}};
    end else begin
      sfb_reg_bin_data <= sfb_counter[reg_sfb_bin_idx];
    end
  end

endmodule
