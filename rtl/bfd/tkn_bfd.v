// Bit-flipping decoder

module tkn_bfd (
    clk,
    rst_n,
    cbm_bfd_start,
    cbm_bfd_copy,
    cbm_bfd_weight,
    ing_bfd_syn,
    reg_bf_thr,
    bfd_busy,
    bfd_cbm_rx_rd_en,
    bfd_cbm_rx_rd_col,
    cbm_bfd_rx_rd_data,
    bfd_cbm_dec_rd_en,
    bfd_cbm_dec_rd_col,
    cbm_bfd_dec_rd_data,
    bfd_cbm_dec_wr_en,
    bfd_cbm_dec_wr_col,
    bfd_cbm_dec_wr_data,
    bfd_cbm_done,
    bfd_cbm_done_ok,
    bfd_cbm_done_iters,
    bfd_cbm_done_corr
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer LANES = TKN_CODE_MAX_COL_DEG;
  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer SEL_W = LANES * TKN_ROWS;
  localparam integer CODE_W = 3;
  localparam integer THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;
  localparam integer PASS_W = 4;
  localparam integer SETTING_W = TKN_THR_W + 1;
  localparam integer WEIGHT_W = TKN_CODE_WEIGHT_W;

  localparam integer LAST_COL_INDEX = TKN_COLS - 1;
  localparam integer THRESHOLD_COL_INDEX = TKN_INFO_COLS - 1;
  localparam integer MAX_ITERS = TKN_BF_MAX_ITERS;

  localparam [TKN_COL_W-1:0] FIRST_COL = {TKN_COL_W{1'b0}};
  localparam [TKN_COL_W-1:0] LAST_COL = LAST_COL_INDEX[TKN_COL_W-1:0];
  localparam [TKN_COL_W-1:0] THRESHOLD_COL = THRESHOLD_COL_INDEX[TKN_COL_W-1:0];
  localparam [WEIGHT_W-1:0] INFO_WEIGHT = 3'd4;
  localparam [WEIGHT_W-1:0] STAIR_WEIGHT = 3'd2;
  localparam [PASS_W-1:0] FOLD_PASS = 4'd0;
  localparam [PASS_W-1:0] FIRST_ITER = 4'd1;
  localparam [PASS_W-1:0] LAST_ITER = MAX_ITERS[PASS_W-1:0];
  localparam [TKN_ITER_W-1:0] FAIL_ITERS = MAX_ITERS[TKN_ITER_W-1:0];

  // Decoder states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire cbm_bfd_start;
  input wire cbm_bfd_copy;
  input wire [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  input wire [TKN_SYN_BITS-1:0] ing_bfd_syn;
  input wire [THR_TABLE_W-1:0] reg_bf_thr;
  output wire bfd_busy;
  output wire bfd_cbm_rx_rd_en;
  output wire [TKN_COL_W-1:0] bfd_cbm_rx_rd_col;
  input wire [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  output wire bfd_cbm_dec_rd_en;
  output wire [TKN_COL_W-1:0] bfd_cbm_dec_rd_col;
  input wire [TKN_Z-1:0] cbm_bfd_dec_rd_data;
  output wire bfd_cbm_dec_wr_en;
  output wire [TKN_COL_W-1:0] bfd_cbm_dec_wr_col;
  output wire [TKN_Z-1:0] bfd_cbm_dec_wr_data;
  output wire bfd_cbm_done;
  output wire bfd_cbm_done_ok;
  output wire [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  output wire [TKN_CORR_W-1:0] bfd_cbm_done_corr;

  // Pick the first table entry that covers the weight: {SWEEP, THR}
  function [SETTING_W-1:0] select_setting;
    input [THR_TABLE_W-1:0] table_bits;
    input [TKN_WEIGHT_W-1:0] weight;
    integer entry;
    begin
      select_setting = table_bits[(TKN_THR_ENTRIES-1)*TKN_THR_ENTRY_W+TKN_WEIGHT_W+:SETTING_W];
      for (entry = TKN_THR_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
        if (weight <= table_bits[entry*TKN_THR_ENTRY_W+:TKN_WEIGHT_W]) begin
          select_setting = table_bits[entry*TKN_THR_ENTRY_W+TKN_WEIGHT_W+:SETTING_W];
        end
      end
    end
  endfunction

  // Control
  reg [2:0] bfd_state_q;
  reg bfd_busy_q;
  reg bfd_copy_q;
  reg bfd_stop_q;
  reg [PASS_W-1:0] bfd_stop_iter_q;
  reg bfd_select_q;
  reg [SETTING_W-1:0] bfd_setting_next_q;
  reg [SETTING_W-1:0] bfd_setting_iter_q;
  reg bfd_done_q;
  reg bfd_done_ok_q;
  reg [TKN_ITER_W-1:0] bfd_done_iters_q;
  reg [TKN_CORR_W-1:0] bfd_done_corr_q;

  // Slot reads
  reg bfd_valid_s0;
  reg [TKN_COL_W-1:0] bfd_col_s0;
  reg [PASS_W-1:0] bfd_iter_s0;

  // Stage tags
  reg bfd_valid_s1;
  reg [TKN_COL_W-1:0] bfd_col_s1;
  reg [PASS_W-1:0] bfd_iter_s1;
  reg bfd_rx_dec_s1;
  reg bfd_valid_s2;
  reg [TKN_COL_W-1:0] bfd_col_s2;
  reg [PASS_W-1:0] bfd_iter_s2;
  reg bfd_rx_dec_s2;
  reg [WEIGHT_W-1:0] bfd_col_weight_s2;
  reg [LANES*ROW_W-1:0] bfd_rows_s2;
  reg [LANES*TKN_SHIFT_W-1:0] bfd_shifts_s2;
  reg bfd_valid_s3;
  reg [TKN_COL_W-1:0] bfd_col_s3;
  reg [PASS_W-1:0] bfd_iter_s3;
  reg bfd_fold_s3;
  reg [WEIGHT_W-1:0] bfd_col_weight_s3;
  reg bfd_valid_s4;
  reg [TKN_COL_W-1:0] bfd_col_s4;
  reg [PASS_W-1:0] bfd_iter_s4;
  reg bfd_fold_s4;
  reg [WEIGHT_W-1:0] bfd_col_weight_s4;
  reg bfd_valid_s5;
  reg bfd_valid_s6;
  reg bfd_valid_s7;
  reg bfd_valid_s8;
  reg [PASS_W-1:0] bfd_iter_s5;
  reg [PASS_W-1:0] bfd_iter_s6;
  reg [PASS_W-1:0] bfd_iter_s7;
  reg [PASS_W-1:0] bfd_iter_s8;
  reg bfd_vote_s5;
  reg bfd_vote_s6;
  reg bfd_vote_s7;
  reg bfd_vote_s8;
  reg bfd_select_s5;
  reg bfd_select_s6;
  reg bfd_select_s7;
  reg bfd_select_s8;

  // Loop inputs
  reg [SEL_W-1:0] bfd_sel_s3;
  reg [LANES*TKN_SHIFT_W-1:0] bfd_shifts_s3;
  reg [LANES-1:0] bfd_need_same_s3;
  reg [LANES-1:0] bfd_need_diff_s3;
  reg bfd_sweep_s3;
  reg [TKN_Z-1:0] bfd_dec_s3;
  reg [TKN_Z-1:0] bfd_diff_s3;

  wire bfd_start;
  wire [TKN_WEIGHT_W-1:0] bfd_init_weight;
  wire bfd_rx_dec_s0;
  wire bfd_last_col_s0;
  wire [PASS_W-1:0] bfd_next_iter_s0;
  wire bfd_stop_reads;
  wire bfd_pipe_busy;
  wire bfd_zero_s8;
  wire bfd_threshold_event;
  wire [SETTING_W-1:0] bfd_setting;
  wire [WEIGHT_W-1:0] bfd_col_weight_s1;
  wire [LANES*ROW_W-1:0] bfd_rows_s1;
  wire [LANES*TKN_SHIFT_W-1:0] bfd_shifts_s1;
  wire [TKN_Z-1:0] bfd_dec_data_s2;
  wire [SETTING_W-1:0] bfd_setting_s2;
  wire [TKN_THR_W-1:0] bfd_thr_s2;
  wire bfd_vote_s2;
  wire [TKN_Z-1:0] bfd_flip_s4;
  wire [CODE_W*TKN_Z-1:0] bfd_code_s4;
  wire [TKN_Z-1:0] bfd_dec_s4;
  wire [TKN_WEIGHT_W-1:0] bfd_weight_q;
  wire [TKN_CORR_W-1:0] bfd_corr_q;

  wire [SEL_W-1:0] bfd_sel_s2;

  genvar lane;
  genvar row;

  // Accept a start
  //
  // Each syndrome row registers the start for itself and loads or clears one
  // cycle later, so the ingest syndrome is sampled in the cycle after the
  // start. The first column reaches the loop three cycles after that.
  assign bfd_start = cbm_bfd_start && (bfd_state_q == ST_IDLE);
  assign bfd_init_weight = cbm_bfd_copy ? cbm_bfd_weight : {TKN_WEIGHT_W{1'b0}};

  // Plan the next read
  //
  // A copy start reads its first iteration's decision from the received slot
  // and finishes that pass after a zero syndrome, so every decision column
  // is written once.
  assign bfd_rx_dec_s0 = (bfd_iter_s0 == FOLD_PASS) || (bfd_copy_q && bfd_iter_s0 == FIRST_ITER);
  assign bfd_last_col_s0 = (bfd_col_s0 == LAST_COL);
  assign bfd_next_iter_s0 = bfd_last_col_s0 ? bfd_iter_s0 + 4'd1 : bfd_iter_s0;
  assign bfd_stop_reads = bfd_stop_q && !(bfd_copy_q && bfd_next_iter_s0 == FIRST_ITER);

  assign bfd_pipe_busy = bfd_valid_s0 || bfd_valid_s1 || bfd_valid_s2 || bfd_valid_s3 ||
      bfd_valid_s4 || bfd_valid_s5 || bfd_valid_s6 || bfd_valid_s7 || bfd_valid_s8;

  // Sequence the passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_state_q  <= ST_IDLE;
      bfd_busy_q   <= 1'b0;
      bfd_copy_q   <= 1'b0;
      bfd_valid_s0 <= 1'b0;
      bfd_col_s0   <= FIRST_COL;
      bfd_iter_s0  <= FOLD_PASS;
      bfd_select_q <= 1'b0;
      bfd_done_q   <= 1'b0;
    end else begin
      bfd_select_q <= 1'b0;
      bfd_done_q   <= 1'b0;

      case (bfd_state_q)
        ST_IDLE: begin
          if (bfd_start) begin
            bfd_state_q  <= ST_RUN;
            bfd_busy_q   <= 1'b1;
            bfd_copy_q   <= cbm_bfd_copy;
            bfd_select_q <= cbm_bfd_copy;
            bfd_valid_s0 <= 1'b1;
            bfd_col_s0   <= FIRST_COL;
            bfd_iter_s0  <= cbm_bfd_copy ? FIRST_ITER : FOLD_PASS;
          end
        end

        ST_RUN: begin
          if (bfd_last_col_s0 && bfd_iter_s0 == FOLD_PASS) begin
            bfd_state_q  <= ST_WAIT;
            bfd_valid_s0 <= 1'b0;
          end else if ((bfd_last_col_s0 && bfd_iter_s0 == LAST_ITER) || bfd_stop_reads) begin
            bfd_state_q  <= ST_DRAIN;
            bfd_valid_s0 <= 1'b0;
          end else begin
            bfd_col_s0  <= bfd_last_col_s0 ? FIRST_COL : bfd_col_s0 + 1'b1;
            bfd_iter_s0 <= bfd_next_iter_s0;
          end
        end

        // Start iteration 1 once the recomputed weight has settled, which is
        // when the last fold column selects the first threshold
        ST_WAIT: begin
          if (bfd_select_s8) begin
            bfd_state_q  <= ST_RUN;
            bfd_valid_s0 <= 1'b1;
            bfd_col_s0   <= FIRST_COL;
            bfd_iter_s0  <= FIRST_ITER;
          end
        end

        ST_DRAIN: begin
          if (!bfd_pipe_busy) begin
            bfd_state_q <= ST_DONE;
            bfd_done_q  <= 1'b1;
          end
        end

        default: begin
          bfd_state_q <= ST_IDLE;
          bfd_busy_q  <= 1'b0;
        end
      endcase
    end
  end

  // Read the received and decision columns
  assign bfd_cbm_rx_rd_en   = bfd_valid_s0;
  assign bfd_cbm_rx_rd_col  = bfd_col_s0;
  assign bfd_cbm_dec_rd_en  = bfd_valid_s0 && !bfd_rx_dec_s0;
  assign bfd_cbm_dec_rd_col = bfd_col_s0;

  // Look up the column while the slots are read
  tkn_bfd_table u_table (
      .bfd_col       (bfd_col_s1),
      .bfd_col_weight(bfd_col_weight_s1),
      .bfd_col_rows  (bfd_rows_s1),
      .bfd_col_shifts(bfd_shifts_s1)
  );

  // Carry the read tags while the slots answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_valid_s1 <= 1'b0;
      bfd_col_s1 <= FIRST_COL;
      bfd_iter_s1 <= FOLD_PASS;
      bfd_rx_dec_s1 <= 1'b0;
      bfd_valid_s2 <= 1'b0;
      bfd_col_s2 <= FIRST_COL;
      bfd_iter_s2 <= FOLD_PASS;
      bfd_rx_dec_s2 <= 1'b0;
      bfd_col_weight_s2 <= {WEIGHT_W{1'b0}};
      bfd_rows_s2 <= {LANES * ROW_W{1'b0}};
      bfd_shifts_s2 <= {LANES * TKN_SHIFT_W{1'b0}};
    end else begin
      bfd_valid_s1 <= bfd_valid_s0;
      bfd_col_s1 <= bfd_col_s0;
      bfd_iter_s1 <= bfd_iter_s0;
      bfd_rx_dec_s1 <= bfd_rx_dec_s0;
      bfd_valid_s2 <= bfd_valid_s1;
      bfd_col_s2 <= bfd_col_s1;
      bfd_iter_s2 <= bfd_iter_s1;
      bfd_rx_dec_s2 <= bfd_rx_dec_s1;
      bfd_col_weight_s2 <= bfd_col_weight_s1;
      bfd_rows_s2 <= bfd_rows_s1;
      bfd_shifts_s2 <= bfd_shifts_s1;
    end
  end

  // Decode the lane rows into row selects
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      for (row = 0; row < TKN_ROWS; row = row + 1) begin : g_row
        assign bfd_sel_s2[lane*TKN_ROWS+row] = bfd_valid_s2 &&
            (bfd_rows_s2[lane*ROW_W+:ROW_W] == row);
      end
    end
  endgenerate

  // Hold the threshold and sweep flag of the iteration in flight
  assign bfd_setting_s2 = (bfd_col_s2 == FIRST_COL) ? bfd_setting_next_q : bfd_setting_iter_q;
  assign bfd_thr_s2 = bfd_setting_s2[TKN_THR_W-1:0];
  assign bfd_vote_s2 = bfd_valid_s2 && bfd_iter_s2 != FOLD_PASS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_setting_iter_q <= {SETTING_W{1'b0}};
    end else if (bfd_vote_s2) begin
      bfd_setting_iter_q <= bfd_setting_s2;
    end
  end

  // Prepare the loop controls
  //
  // The need vectors are one-hot in the unsatisfied count a bit must reach,
  // for a bit that agrees with the received word and for one that differs.
  // An information bit needs max(1, T - x), so a count above 4 never flips.
  // A parity bit needs all its checks, or one when it differs, and the sweep
  // flips a staircase bit on its lower row alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_valid_s3 <= 1'b0;
      bfd_col_s3 <= FIRST_COL;
      bfd_iter_s3 <= FOLD_PASS;
      bfd_fold_s3 <= 1'b0;
      bfd_col_weight_s3 <= {WEIGHT_W{1'b0}};
      bfd_sel_s3 <= {SEL_W{1'b0}};
      bfd_shifts_s3 <= {LANES * TKN_SHIFT_W{1'b0}};
      bfd_need_same_s3 <= {LANES{1'b0}};
      bfd_need_diff_s3 <= {LANES{1'b0}};
      bfd_sweep_s3 <= 1'b0;
    end else begin
      bfd_valid_s3 <= bfd_valid_s2;
      bfd_col_s3 <= bfd_col_s2;
      bfd_iter_s3 <= bfd_iter_s2;
      bfd_fold_s3 <= bfd_valid_s2 && bfd_iter_s2 == FOLD_PASS;
      bfd_col_weight_s3 <= bfd_col_weight_s2;
      bfd_shifts_s3 <= bfd_shifts_s2;

      bfd_sel_s3 <= bfd_sel_s2;

      if (!bfd_vote_s2) begin
        bfd_need_same_s3 <= {LANES{1'b0}};
        bfd_need_diff_s3 <= {LANES{1'b0}};
      end else if (bfd_col_weight_s2 == INFO_WEIGHT) begin
        bfd_need_same_s3 <= {
          bfd_thr_s2 == 3'd4, bfd_thr_s2 == 3'd3, bfd_thr_s2 == 3'd2, bfd_thr_s2 <= 3'd1
        };
        bfd_need_diff_s3 <= {
          bfd_thr_s2 == 3'd5, bfd_thr_s2 == 3'd4, bfd_thr_s2 == 3'd3, bfd_thr_s2 <= 3'd2
        };
      end else begin
        bfd_need_same_s3 <= {
          bfd_col_weight_s2 == 3'd4,
          bfd_col_weight_s2 == 3'd3,
          bfd_col_weight_s2 == 3'd2,
          bfd_col_weight_s2 == 3'd1
        };
        bfd_need_diff_s3 <= 4'b0001;
      end

      bfd_sweep_s3 <= bfd_vote_s2 && bfd_setting_s2[TKN_THR_W] && bfd_col_weight_s2 == STAIR_WEIGHT;
    end
  end

  // Register the slot data
  assign bfd_dec_data_s2 = bfd_rx_dec_s2 ? cbm_bfd_rx_rd_data : cbm_bfd_dec_rd_data;

  always @(posedge clk) begin
    bfd_dec_s3  <= bfd_dec_data_s2;
    bfd_diff_s3 <= bfd_dec_data_s2 ^ cbm_bfd_rx_rd_data;
  end

  // Syndrome loop
  tkn_bfd_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .bfd_start       (bfd_start),
      .bfd_copy        (cbm_bfd_copy),
      .ing_bfd_syn     (ing_bfd_syn),
      .bfd_sel_s3      (bfd_sel_s3),
      .bfd_shift_s3    (bfd_shifts_s3),
      .bfd_fold_s3     (bfd_fold_s3),
      .bfd_need_same_s3(bfd_need_same_s3),
      .bfd_need_diff_s3(bfd_need_diff_s3),
      .bfd_sweep_s3    (bfd_sweep_s3),
      .bfd_dec_s3      (bfd_dec_s3),
      .bfd_diff_s3     (bfd_diff_s3),
      .bfd_flip_s4     (bfd_flip_s4),
      .bfd_code_s4     (bfd_code_s4),
      .bfd_dec_s4      (bfd_dec_s4)
  );

  // Write the decision column
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_valid_s4 <= 1'b0;
      bfd_col_s4 <= FIRST_COL;
      bfd_iter_s4 <= FOLD_PASS;
      bfd_fold_s4 <= 1'b0;
      bfd_col_weight_s4 <= {WEIGHT_W{1'b0}};
    end else begin
      bfd_valid_s4 <= bfd_valid_s3;
      bfd_col_s4 <= bfd_col_s3;
      bfd_iter_s4 <= bfd_iter_s3;
      bfd_fold_s4 <= bfd_fold_s3;
      bfd_col_weight_s4 <= bfd_col_weight_s3;
    end
  end

  assign bfd_cbm_dec_wr_en   = bfd_valid_s4;
  assign bfd_cbm_dec_wr_col  = bfd_col_s4;
  assign bfd_cbm_dec_wr_data = bfd_dec_s4;

  // Weight and corrected-bit counters
  tkn_bfd_count u_count (
      .clk              (clk),
      .rst_n            (rst_n),
      .bfd_init         (bfd_start),
      .bfd_init_weight  (bfd_init_weight),
      .bfd_valid_s4     (bfd_valid_s4),
      .bfd_fold_s4      (bfd_fold_s4),
      .bfd_col_weight_s4(bfd_col_weight_s4),
      .bfd_flip_s4      (bfd_flip_s4),
      .bfd_code_s4      (bfd_code_s4),
      .bfd_weight_q     (bfd_weight_q),
      .bfd_corr_q       (bfd_corr_q)
  );

  // Carry the tags to the weight check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_valid_s5  <= 1'b0;
      bfd_valid_s6  <= 1'b0;
      bfd_valid_s7  <= 1'b0;
      bfd_valid_s8  <= 1'b0;
      bfd_iter_s5   <= FOLD_PASS;
      bfd_iter_s6   <= FOLD_PASS;
      bfd_iter_s7   <= FOLD_PASS;
      bfd_iter_s8   <= FOLD_PASS;
      bfd_vote_s5   <= 1'b0;
      bfd_vote_s6   <= 1'b0;
      bfd_vote_s7   <= 1'b0;
      bfd_vote_s8   <= 1'b0;
      bfd_select_s5 <= 1'b0;
      bfd_select_s6 <= 1'b0;
      bfd_select_s7 <= 1'b0;
      bfd_select_s8 <= 1'b0;
    end else begin
      bfd_valid_s5 <= bfd_valid_s4;
      bfd_valid_s6 <= bfd_valid_s5;
      bfd_valid_s7 <= bfd_valid_s6;
      bfd_valid_s8 <= bfd_valid_s7;
      bfd_iter_s5 <= bfd_iter_s4;
      bfd_iter_s6 <= bfd_iter_s5;
      bfd_iter_s7 <= bfd_iter_s6;
      bfd_iter_s8 <= bfd_iter_s7;
      bfd_vote_s5 <= bfd_valid_s4 && !bfd_fold_s4;
      bfd_vote_s6 <= bfd_vote_s5;
      bfd_vote_s7 <= bfd_vote_s6;
      bfd_vote_s8 <= bfd_vote_s7;
      bfd_select_s5 <= bfd_valid_s4 && ((bfd_fold_s4 && bfd_col_s4 == LAST_COL) ||
          (!bfd_fold_s4 && bfd_col_s4 == THRESHOLD_COL && bfd_iter_s4 != LAST_ITER));
      bfd_select_s6 <= bfd_select_s5;
      bfd_select_s7 <= bfd_select_s6;
      bfd_select_s8 <= bfd_select_s7;
    end
  end

  // Stop on the first zero weight after a vote
  assign bfd_zero_s8 = bfd_vote_s8 && (bfd_weight_q == {TKN_WEIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_stop_q <= 1'b0;
      bfd_stop_iter_q <= FOLD_PASS;
    end else if (bfd_start) begin
      bfd_stop_q <= 1'b0;
      bfd_stop_iter_q <= FOLD_PASS;
    end else if (bfd_zero_s8 && !bfd_stop_q) begin
      bfd_stop_q <= 1'b1;
      bfd_stop_iter_q <= bfd_iter_s8;
    end
  end

  // Select the threshold and sweep flag of the next iteration
  assign bfd_threshold_event = bfd_select_q || bfd_select_s8;
  assign bfd_setting = select_setting(reg_bf_thr, bfd_weight_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_setting_next_q <= {SETTING_W{1'b0}};
    end else if (bfd_threshold_event) begin
      bfd_setting_next_q <= bfd_setting;
    end
  end

  // Report the outcome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_done_ok_q <= 1'b0;
      bfd_done_iters_q <= {TKN_ITER_W{1'b0}};
      bfd_done_corr_q <= {TKN_CORR_W{1'b0}};
    end else if (bfd_state_q == ST_DRAIN && !bfd_pipe_busy) begin
      bfd_done_ok_q <= bfd_stop_q;
      bfd_done_iters_q <= bfd_stop_q ? {1'b0, bfd_stop_iter_q} : FAIL_ITERS;
      bfd_done_corr_q <= bfd_corr_q;
    end
  end

  assign bfd_busy = bfd_busy_q;
  assign bfd_cbm_done = bfd_done_q;
  assign bfd_cbm_done_ok = bfd_done_ok_q;
  assign bfd_cbm_done_iters = bfd_done_iters_q;
  assign bfd_cbm_done_corr = bfd_done_corr_q;

endmodule
