// Bit-flipping weight and correction counters

module tkn_bfd_count (
    clk,
    rst_n,
    bfd_init,
    bfd_init_weight,
    bfd_valid_s4,
    bfd_fold_s4,
    bfd_col_weight_s4,
    bfd_flip_s4,
    bfd_code_s4,
    bfd_weight_q,
    bfd_corr_q
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer CODE_W = 3;
  localparam integer WEIGHT_W = TKN_CODE_WEIGHT_W;
  localparam integer PART_W = 32;
  localparam integer PARTS = TKN_Z / PART_W;
  localparam integer PART_COUNT_W = 6;
  localparam integer TOTAL_W = 8;
  localparam integer COUNTS = 4;
  localparam integer DELTA_W = TKN_WEIGHT_W;
  localparam integer CORR_DELTA_W = 10;

  input wire clk;
  input wire rst_n;
  input wire bfd_init;
  input wire [TKN_WEIGHT_W-1:0] bfd_init_weight;
  input wire bfd_valid_s4;
  input wire bfd_fold_s4;
  input wire [WEIGHT_W-1:0] bfd_col_weight_s4;
  input wire [TKN_Z-1:0] bfd_flip_s4;
  input wire [CODE_W*TKN_Z-1:0] bfd_code_s4;
  output reg [TKN_WEIGHT_W-1:0] bfd_weight_q;
  output reg [TKN_CORR_W-1:0] bfd_corr_q;

  // Count the ones of a 32-bit word with an adder tree
  function [PART_COUNT_W-1:0] count_ones;
    input [PART_W-1:0] bits;
    integer index;
    reg [3*8-1:0] nibbles;
    reg [4*4-1:0] bytes;
    reg [5*2-1:0] halves;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        nibbles[3*index+:3] = {2'b00, bits[4*index]} + {2'b00, bits[4*index+1]} +
            {2'b00, bits[4*index+2]} + {2'b00, bits[4*index+3]};
      end
      for (index = 0; index < 4; index = index + 1) begin
        bytes[4*index+:4] = {1'b0, nibbles[6*index+:3]} + {1'b0, nibbles[6*index+3+:3]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        halves[5*index+:5] = {1'b0, bytes[8*index+:4]} + {1'b0, bytes[8*index+4+:4]};
      end
      count_ones = {1'b0, halves[4:0]} + {1'b0, halves[9:5]};
    end
  endfunction

  reg  [COUNTS*PARTS*PART_COUNT_W-1:0] bfd_parts_s5;
  reg  [           COUNTS*TOTAL_W-1:0] bfd_totals_s6;
  reg  [                  DELTA_W-1:0] bfd_weight_delta_s7;
  reg  [             CORR_DELTA_W-1:0] bfd_corr_delta_s7;
  reg                                  bfd_valid_s5;
  reg                                  bfd_valid_s6;
  reg                                  bfd_valid_s7;
  reg                                  bfd_fold_s5;
  reg                                  bfd_fold_s6;
  reg  [                 WEIGHT_W-1:0] bfd_col_weight_s5;
  reg  [                 WEIGHT_W-1:0] bfd_col_weight_s6;

  wire [           COUNTS*TOTAL_W-1:0] bfd_totals;
  reg  [                  DELTA_W-1:0] bfd_weight_delta;
  reg  [             CORR_DELTA_W-1:0] bfd_corr_delta;
  wire [                  DELTA_W-1:0] bfd_weight_next;

  genvar count;
  genvar part;

  // Count each quarter of the flips and of the flipped code bits
  generate
    for (count = 0; count < COUNTS; count = count + 1) begin : g_count
      wire [TKN_Z-1:0] bfd_masked;

      if (count == 0) begin : g_flips
        assign bfd_masked = bfd_flip_s4;
      end else begin : g_code
        assign bfd_masked = bfd_flip_s4 & bfd_code_s4[(count-1)*TKN_Z+:TKN_Z];
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire [PART_COUNT_W-1:0] bfd_ones;

        assign bfd_ones = count_ones(bfd_masked[part*PART_W+:PART_W]);

        always @(posedge clk) begin
          bfd_parts_s5[(count*PARTS+part)*PART_COUNT_W+:PART_COUNT_W] <= bfd_ones;
        end
      end

      // Add the quarters
      assign bfd_totals[count*TOTAL_W+:TOTAL_W] =
          ({2'b00, bfd_parts_s5[(count*PARTS+0)*PART_COUNT_W+:PART_COUNT_W]} +
           {2'b00, bfd_parts_s5[(count*PARTS+1)*PART_COUNT_W+:PART_COUNT_W]}) +
          ({2'b00, bfd_parts_s5[(count*PARTS+2)*PART_COUNT_W+:PART_COUNT_W]} +
           {2'b00, bfd_parts_s5[(count*PARTS+3)*PART_COUNT_W+:PART_COUNT_W]});
    end
  endgenerate

  always @(posedge clk) begin
    bfd_totals_s6 <= bfd_totals;
  end

  // Turn the counts into weight and correction deltas
  //
  // A fold changes the weight by w - 2u per folded bit. A vote flip changes
  // it by (w - 2) - 2(u - 1) and the correction count by one, down when the
  // bit already differed from the received word.
  always @(*) begin : deltas
    reg [DELTA_W-1:0] flips;
    reg [DELTA_W-1:0] code_low;
    reg [DELTA_W-1:0] code_mid;
    reg [DELTA_W-1:0] code_high;
    reg [DELTA_W-1:0] scaled;

    flips = {{(DELTA_W - TOTAL_W) {1'b0}}, bfd_totals_s6[0*TOTAL_W+:TOTAL_W]};
    code_low = {{(DELTA_W - TOTAL_W) {1'b0}}, bfd_totals_s6[1*TOTAL_W+:TOTAL_W]};
    code_mid = {{(DELTA_W - TOTAL_W) {1'b0}}, bfd_totals_s6[2*TOTAL_W+:TOTAL_W]};
    code_high = {{(DELTA_W - TOTAL_W) {1'b0}}, bfd_totals_s6[3*TOTAL_W+:TOTAL_W]};

    if (bfd_fold_s6) begin
      case (bfd_col_weight_s6)
        3'd2: scaled = flips << 1;
        3'd3: scaled = flips + (flips << 1);
        default: scaled = flips << 2;
      endcase
      bfd_weight_delta = scaled - (code_low << 1) - (code_mid << 2) - (code_high << 3);
      bfd_corr_delta   = {CORR_DELTA_W{1'b0}};
    end else begin
      case (bfd_col_weight_s6)
        3'd2: scaled = {DELTA_W{1'b0}};
        3'd3: scaled = flips;
        default: scaled = flips << 1;
      endcase
      bfd_weight_delta = scaled - (code_low << 1) - (code_mid << 2);
      bfd_corr_delta   = flips[CORR_DELTA_W-1:0] - (code_high[CORR_DELTA_W-1:0] << 1);
    end
  end

  always @(posedge clk) begin
    bfd_weight_delta_s7 <= bfd_weight_delta;
    bfd_corr_delta_s7   <= bfd_corr_delta;
  end

  // Stage tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_valid_s5 <= 1'b0;
      bfd_valid_s6 <= 1'b0;
      bfd_valid_s7 <= 1'b0;
      bfd_fold_s5 <= 1'b0;
      bfd_fold_s6 <= 1'b0;
      bfd_col_weight_s5 <= {WEIGHT_W{1'b0}};
      bfd_col_weight_s6 <= {WEIGHT_W{1'b0}};
    end else begin
      bfd_valid_s5 <= bfd_valid_s4;
      bfd_valid_s6 <= bfd_valid_s5;
      bfd_valid_s7 <= bfd_valid_s6;
      bfd_fold_s5 <= bfd_fold_s4;
      bfd_fold_s6 <= bfd_fold_s5;
      bfd_col_weight_s5 <= bfd_col_weight_s4;
      bfd_col_weight_s6 <= bfd_col_weight_s5;
    end
  end

  // Accumulate the syndrome weight and the corrected bits
  assign bfd_weight_next = bfd_weight_q + bfd_weight_delta_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_weight_q <= {TKN_WEIGHT_W{1'b0}};
      bfd_corr_q   <= {TKN_CORR_W{1'b0}};
    end else if (bfd_init) begin
      bfd_weight_q <= bfd_init_weight;
      bfd_corr_q   <= {TKN_CORR_W{1'b0}};
    end else if (bfd_valid_s7) begin
      bfd_weight_q <= bfd_weight_next;
      bfd_corr_q <= bfd_corr_q +
          {{(TKN_CORR_W - CORR_DELTA_W) {bfd_corr_delta_s7[CORR_DELTA_W-1]}}, bfd_corr_delta_s7};
    end
  end

endmodule
