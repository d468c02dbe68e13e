// Soft information builder
module tkn_sfb (
    clk,
    rst_n,
    cbm_sws_owner,
    ing_sfb_start,
    ing_sfb_pair,
    ing_sfb_col_valid,
    ing_sfb_col,
    ing_sfb_col_data,
    ing_sfb_end,
    ing_sfb_end_good,
    sfb_lsd_app_rd_en,
    sfb_lsd_app_rd_col,
    lsd_sfb_app_rd_data,
    sfb_lsd_app_wr_en,
    sfb_lsd_app_wr_col,
    sfb_lsd_app_wr_data,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut,
    sfb_cbm_conv_done,
    cbm_sfb_rb_start,
    sfb_cbm_rb_done,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    sfb_reg_aw_valid,
    reg_sfb_aw_ready,
    sfb_reg_aw_addr,
    sfb_reg_aw_len,
    sfb_reg_w_valid,
    reg_sfb_w_ready,
    sfb_reg_w_data,
    sfb_reg_w_last,
    reg_sfb_b_valid,
    sfb_reg_b_ready,
    reg_sfb_b_err,
    sfb_reg_ar_valid,
    reg_sfb_ar_ready,
    sfb_reg_ar_addr,
    sfb_reg_ar_len,
    reg_sfb_r_valid,
    sfb_reg_r_ready,
    reg_sfb_r_data,
    reg_sfb_r_err,
    reg_sfb_r_last,
    reg_scratch_addr,
    sfb_llr_rd_en,
    sfb_llr_rd_idx,
    reg_llr_rd_data,
    reg_sfb_bin_clear,
    reg_sfb_bin_idx,
    sfb_reg_bin_data
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer BINS_W = TKN_Z * TKN_BIN_W;
  localparam integer LEVEL_W = 2;
  localparam integer SIGN_BIT = TKN_APP_W - 1;
  localparam integer INIT_W = 5;
  localparam integer INIT_TABLE_W = TKN_BINS * INIT_W;
  localparam integer PAD_W = TKN_APP_W - INIT_W;
  localparam integer MAG_W = TKN_LLR_W - 1;
  localparam integer STAGED_PAD_W = TKN_APP_W - TKN_BIN_STAGE - 1;
  localparam integer LAST_COL_INDEX = TKN_COLS - 1;
  localparam integer LAST_BEAT_INDEX = TKN_SPILL_COL_BEATS - 1;
  localparam [TKN_COL_W-1:0] LAST_COL = LAST_COL_INDEX[TKN_COL_W-1:0];
  localparam [TKN_COL_W-1:0] COL_COUNT = TKN_COLS[TKN_COL_W-1:0];
  localparam [2:0] LAST_BEAT = LAST_BEAT_INDEX[2:0];
  localparam [2:0] QUEUE_DEPTH = 3'd2;
  localparam [LEVEL_W-1:0] LEVEL_TOP = 2'd3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CONV = 3'd1;
  localparam [2:0] ST_RB_WAIT = 3'd2;
  localparam [2:0] ST_RB_PASS = 3'd3;
  localparam [2:0] ST_COMMIT = 3'd4;
  localparam [2:0] ST_TABLE = 3'd5;

  // APP accesses: centre write, merge of an offset read, conversion, sign load
  localparam [1:0] KIND_CENTRE = 2'd0;
  localparam [1:0] KIND_MERGE = 2'd1;
  localparam [1:0] KIND_CONV = 2'd2;
  localparam [1:0] KIND_SIGN = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [TKN_SWS_W-1:0] cbm_sws_owner;

  input wire ing_sfb_start;
  input wire [TKN_PAIR_W-1:0] ing_sfb_pair;
  input wire ing_sfb_col_valid;
  input wire [TKN_COL_W-1:0] ing_sfb_col;
  input wire [TKN_Z-1:0] ing_sfb_col_data;
  input wire ing_sfb_end;
  input wire ing_sfb_end_good;

  output wire sfb_lsd_app_rd_en;
  output wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  input wire [TKN_APP_ROW_W-1:0] lsd_sfb_app_rd_data;
  output wire sfb_lsd_app_wr_en;
  output wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  output wire [TKN_APP_ROW_W-1:0] sfb_lsd_app_wr_data;

  input wire rrs_sfb_conv_valid;
  output wire sfb_rrs_conv_ready;
  input wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  output wire sfb_cbm_conv_done;

  input wire cbm_sfb_rb_start;
  output wire sfb_cbm_rb_done;
  output wire sfb_rrs_rb_valid;
  output wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  output wire sfb_rrs_rb_missing;

  output wire sfb_reg_aw_valid;
  input wire reg_sfb_aw_ready;
  output wire [AW-1:0] sfb_reg_aw_addr;
  output wire [TKN_AXI_LEN_W-1:0] sfb_reg_aw_len;
  output wire sfb_reg_w_valid;
  input wire reg_sfb_w_ready;
  output wire [DW-1:0] sfb_reg_w_data;
  output wire sfb_reg_w_last;
  input wire reg_sfb_b_valid;
  output wire sfb_reg_b_ready;
  input wire reg_sfb_b_err;
  output wire sfb_reg_ar_valid;
  input wire reg_sfb_ar_ready;
  output wire [AW-1:0] sfb_reg_ar_addr;
  output wire [TKN_AXI_LEN_W-1:0] sfb_reg_ar_len;
  input wire reg_sfb_r_valid;
  output wire sfb_reg_r_ready;
  input wire [DW-1:0] reg_sfb_r_data;
  input wire reg_sfb_r_err;
  input wire reg_sfb_r_last;

  input wire [AW-1:0] reg_scratch_addr;
  output wire sfb_llr_rd_en;
  output wire [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  input wire [TKN_LLR_TABLE_W-1:0] reg_llr_rd_data;
  input wire reg_sfb_bin_clear;
  input wire [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  output wire [31:0] sfb_reg_bin_data;

  reg [2:0] sfb_state;

  // Soft reads
  wire sfb_build_open;
  wire sfb_read_start;
  wire sfb_read_col;
  wire sfb_read_end;
  wire [TKN_COL_W-1:0] sfb_read_reached;
  reg sfb_read_active;
  reg [TKN_PAIR_W-1:0] sfb_read_pair;
  reg [TKN_COL_W-1:0] sfb_read_cols;
  reg [TKN_Z-1:0] sfb_col_q;

  // Staging bits of the last good offset read, and columns overwritten since
  reg sfb_staged_valid;
  reg [TKN_PAIR_W-1:0] sfb_staged_pair;
  reg [TKN_COL_W-1:0] sfb_bad_cols;
  wire [LEVEL_W-1:0] sfb_staged_level;

  // Merge of a soft read column, one stage ahead of its APP read
  reg sfb_merge_v_s0;
  reg [TKN_COL_W-1:0] sfb_merge_col_s0;
  reg [1:0] sfb_merge_kind_s0;
  reg sfb_merge_fold_s0;
  reg [LEVEL_W-1:0] sfb_merge_level_s0;

  // APP reads and their returns
  wire sfb_app_issue;
  reg [TKN_COL_W-1:0] sfb_issue_col;
  reg [1:0] sfb_issue_kind;
  reg sfb_issue_fold;
  reg [LEVEL_W-1:0] sfb_issue_level;
  reg sfb_app_v_s1;
  reg [TKN_COL_W-1:0] sfb_app_col_s1;
  reg [1:0] sfb_app_kind_s1;
  reg sfb_app_fold_s1;
  reg [LEVEL_W-1:0] sfb_app_level_s1;
  reg sfb_app_v_s2;
  reg [TKN_COL_W-1:0] sfb_app_col_s2;
  reg [1:0] sfb_app_kind_s2;
  reg sfb_app_fold_s2;
  reg [LEVEL_W-1:0] sfb_app_level_s2;
  reg sfb_app_v_s3;
  reg [TKN_COL_W-1:0] sfb_app_col_s3;
  reg [1:0] sfb_app_kind_s3;
  reg sfb_app_fold_s3;
  reg [LEVEL_W-1:0] sfb_app_level_s3;
  wire [BINS_W-1:0] sfb_bins_s3;
  wire [TKN_Z-1:0] sfb_signs_s3;
  wire [TKN_APP_ROW_W-1:0] sfb_new_word_s3;

  // APP writes, registered before the memory
  reg sfb_app_wr_en_s4;
  reg [TKN_COL_W-1:0] sfb_app_wr_col_s4;
  reg [TKN_APP_ROW_W-1:0] sfb_app_wr_word;

  // Conversion
  wire sfb_conv_fire;
  reg sfb_conv_ready_q;
  reg sfb_llr_rd_en_q;
  reg [TKN_LUT_W-1:0] sfb_llr_rd_idx_q;
  reg sfb_llr_load;
  reg sfb_conv_last_q;
  reg sfb_conv_done_q;
  reg [INIT_TABLE_W-1:0] sfb_conv_table;
  reg [TKN_COL_W-1:0] sfb_conv_col;
  reg sfb_conv_issue_done;
  wire sfb_conv_issue;
  wire [2:0] sfb_conv_reserved;
  reg [INIT_TABLE_W-1:0] sfb_lut_twos;
  reg [MAG_W:0] sfb_lut_magnitude;
  integer bin_index;

  // Spill queue and bus
  wire sfb_queue_push;
  wire [1:0] sfb_queue_count;
  wire sfb_spill_busy;
  wire sfb_spill_err;
  wire sfb_read_idle;
  wire sfb_sign_wr_en;
  wire [TKN_Z-1:0] sfb_beat_signs;

  // Read-back
  wire sfb_rb_fire;
  wire sfb_pass_start;
  wire sfb_pass_end;
  wire sfb_r_fire;
  reg sfb_rb_retry;
  reg sfb_rb_err;
  reg sfb_rb_report_q;
  reg sfb_rb_missing_q;
  reg [TKN_COL_W-1:0] sfb_load_col;
  reg [1:0] sfb_buf_full;
  reg [1:0] sfb_buf_ready;
  reg [TKN_COL_W-1:0] sfb_beat_col;
  reg [2:0] sfb_beat_idx;
  wire sfb_sign_issue;
  wire sfb_count_busy;
  wire sfb_commit_start;
  wire sfb_commit_done;
  wire [TKN_CORR_W-1:0] sfb_stats_corr;

  // Accept soft reads only while the working set is being built
  assign sfb_build_open = (cbm_sws_owner == TKN_SWS_BUILD) && (sfb_state == ST_IDLE);
  assign sfb_read_start = ing_sfb_start && sfb_build_open && !sfb_conv_fire;
  assign sfb_read_col = ing_sfb_col_valid && sfb_build_open && sfb_read_active;
  assign sfb_read_end = ing_sfb_end && sfb_build_open && sfb_read_active;
  assign sfb_read_reached = sfb_read_col ? ing_sfb_col + 1'b1 : sfb_read_cols;
  assign sfb_staged_level = sfb_staged_pair - 1'b1;

  // Track the read and fold its outcome into the staging state. A centre
  // read starts a new sequence with no staged read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_read_active  <= 1'b0;
      sfb_read_pair    <= {TKN_PAIR_W{1'b0}};
      sfb_read_cols    <= {TKN_COL_W{1'b0}};
      sfb_staged_valid <= 1'b0;
      sfb_staged_pair  <= {TKN_PAIR_W{1'b0}};
      sfb_bad_cols     <= {TKN_COL_W{1'b0}};
    end else begin
      if (sfb_read_end) begin
        sfb_read_active <= 1'b0;
        if (sfb_read_pair != {TKN_PAIR_W{1'b0}}) begin
          if (ing_sfb_end_good) begin
            sfb_staged_valid <= 1'b1;
            sfb_staged_pair  <= sfb_read_pair;
            sfb_bad_cols     <= {TKN_COL_W{1'b0}};
          end else if (sfb_read_reached > sfb_bad_cols) begin
            sfb_bad_cols <= sfb_read_reached;
          end
        end
      end
      if (sfb_read_start) begin
        sfb_read_active <= 1'b1;
        sfb_read_pair   <= ing_sfb_pair;
        sfb_read_cols   <= {TKN_COL_W{1'b0}};
        if (ing_sfb_pair == {TKN_PAIR_W{1'b0}}) begin
          sfb_staged_valid <= 1'b0;
          sfb_bad_cols     <= {TKN_COL_W{1'b0}};
        end
      end else if (sfb_read_col) begin
        sfb_read_cols <= sfb_read_reached;
      end
    end
  end

  // Capture the column and decide its fold before the end of the read moves
  // the staging state
  always @(posedge clk) begin
    if (sfb_read_col) begin
      sfb_col_q <= ing_sfb_col_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_merge_v_s0     <= 1'b0;
      sfb_merge_col_s0   <= {TKN_COL_W{1'b0}};
      sfb_merge_kind_s0  <= KIND_CENTRE;
      sfb_merge_fold_s0  <= 1'b0;
      sfb_merge_level_s0 <= {LEVEL_W{1'b0}};
    end else begin
      sfb_merge_v_s0 <= sfb_read_col;
      if (sfb_read_col) begin
        sfb_merge_col_s0   <= ing_sfb_col;
        sfb_merge_kind_s0  <= (sfb_read_pair == {TKN_PAIR_W{1'b0}}) ? KIND_CENTRE : KIND_MERGE;
        sfb_merge_fold_s0  <= sfb_staged_valid && (ing_sfb_col >= sfb_bad_cols);
        sfb_merge_level_s0 <= sfb_staged_level;
      end
    end
  end

  // Pick one APP read per cycle from the merge, the conversion or the sign loads
  assign sfb_app_issue = sfb_merge_v_s0 || sfb_conv_issue || sfb_sign_issue;

  always @(*) begin
    if (sfb_conv_issue) begin
      sfb_issue_col   = sfb_conv_col;
      sfb_issue_kind  = KIND_CONV;
      sfb_issue_fold  = sfb_staged_valid && (sfb_conv_col >= sfb_bad_cols);
      sfb_issue_level = sfb_staged_level;
    end else if (sfb_sign_issue) begin
      sfb_issue_col   = sfb_load_col;
      sfb_issue_kind  = KIND_SIGN;
      sfb_issue_fold  = 1'b0;
      sfb_issue_level = sfb_staged_level;
    end else begin
      sfb_issue_col   = sfb_merge_col_s0;
      sfb_issue_kind  = sfb_merge_kind_s0;
      sfb_issue_fold  = sfb_merge_fold_s0;
      sfb_issue_level = sfb_merge_level_s0;
    end
  end

  // Issue the read from the stage 1 registers. The APP address fans out to
  // every slice of the memory, so it leaves the builder straight from a flop.
  // A merge's write reaches the macros five cycles after its read is issued,
  // and column blocks arrive at least 8 cycles apart, so no read sees a stale word.
  assign sfb_lsd_app_rd_en  = sfb_app_v_s1;
  assign sfb_lsd_app_rd_col = sfb_app_col_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_app_v_s1     <= 1'b0;
      sfb_app_col_s1   <= {TKN_COL_W{1'b0}};
      sfb_app_kind_s1  <= KIND_CENTRE;
      sfb_app_fold_s1  <= 1'b0;
      sfb_app_level_s1 <= {LEVEL_W{1'b0}};
      sfb_app_v_s2     <= 1'b0;
      sfb_app_col_s2   <= {TKN_COL_W{1'b0}};
      sfb_app_kind_s2  <= KIND_CENTRE;
      sfb_app_fold_s2  <= 1'b0;
      sfb_app_level_s2 <= {LEVEL_W{1'b0}};
      sfb_app_v_s3     <= 1'b0;
      sfb_app_col_s3   <= {TKN_COL_W{1'b0}};
      sfb_app_kind_s3  <= KIND_CENTRE;
      sfb_app_fold_s3  <= 1'b0;
      sfb_app_level_s3 <= {LEVEL_W{1'b0}};
    end else begin
      sfb_app_v_s1 <= sfb_app_issue;
      sfb_app_v_s2 <= sfb_app_v_s1;
      sfb_app_v_s3 <= sfb_app_v_s2;
      if (sfb_app_issue) begin
        sfb_app_col_s1   <= sfb_issue_col;
        sfb_app_kind_s1  <= sfb_issue_kind;
        sfb_app_fold_s1  <= sfb_issue_fold;
        sfb_app_level_s1 <= sfb_issue_level;
      end
      if (sfb_app_v_s1) begin
        sfb_app_col_s2   <= sfb_app_col_s1;
        sfb_app_kind_s2  <= sfb_app_kind_s1;
        sfb_app_fold_s2  <= sfb_app_fold_s1;
        sfb_app_level_s2 <= sfb_app_level_s1;
      end
      if (sfb_app_v_s2) begin
        sfb_app_col_s3   <= sfb_app_col_s2;
        sfb_app_kind_s3  <= sfb_app_kind_s2;
        sfb_app_fold_s3  <= sfb_app_fold_s2;
        sfb_app_level_s3 <= sfb_app_level_s2;
      end
    end
  end

  // Lanes: fold the staging bit, then write the merged bin or the LLR
  genvar lane;
  generate
    for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_lane
      wire [TKN_APP_W-1:0] sfb_old_word;
      wire sfb_bin_h;
      wire [LEVEL_W-1:0] sfb_level;
      wire sfb_staged;
      wire sfb_lower;
      wire [LEVEL_W-1:0] sfb_level_folded;
      wire [TKN_BIN_W-1:0] sfb_bin;
      wire [INIT_W-1:0] sfb_llr;
      wire sfb_read_bit;
      reg [TKN_APP_W-1:0] sfb_new_word;

      assign sfb_old_word = lsd_sfb_app_rd_data[TKN_APP_W*lane+:TKN_APP_W];
      assign sfb_bin_h = sfb_old_word[TKN_BIN_W-1];
      assign sfb_level = sfb_old_word[LEVEL_W-1:0];
      assign sfb_staged = sfb_old_word[TKN_BIN_STAGE];
      assign sfb_lower = sfb_app_fold_s3 && sfb_staged && (sfb_app_level_s3 < sfb_level);
      assign sfb_level_folded = sfb_lower ? sfb_app_level_s3 : sfb_level;
      assign sfb_bin = {sfb_bin_h, sfb_level_folded};
      assign sfb_llr = sfb_conv_table[INIT_W*sfb_bin+:INIT_W];
      assign sfb_read_bit = sfb_col_q[lane];

      always @(*) begin
        case (sfb_app_kind_s3)
          KIND_CENTRE: sfb_new_word = {{STAGED_PAD_W{1'b0}}, 1'b0, sfb_read_bit, LEVEL_TOP};
          KIND_MERGE:
          sfb_new_word = {
            {STAGED_PAD_W{1'b0}}, sfb_read_bit ^ sfb_bin_h, sfb_bin_h, sfb_level_folded
          };
          default: sfb_new_word = {{PAD_W{sfb_llr[INIT_W-1]}}, sfb_llr};
        endcase
      end

      assign sfb_new_word_s3[TKN_APP_W*lane+:TKN_APP_W] = sfb_new_word;
      assign sfb_bins_s3[TKN_BIN_W*lane+:TKN_BIN_W] = sfb_bin;
      assign sfb_signs_s3[lane] = sfb_old_word[SIGN_BIT];
    end
  endgenerate

  // Register the write, so that it leaves the builder from flops like the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_app_wr_en_s4  <= 1'b0;
      sfb_app_wr_col_s4 <= {TKN_COL_W{1'b0}};
    end else begin
      sfb_app_wr_en_s4 <= sfb_app_v_s3 && (sfb_app_kind_s3 != KIND_SIGN);
      if (sfb_app_v_s3) begin
        sfb_app_wr_col_s4 <= sfb_app_col_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (sfb_app_v_s3) begin
      sfb_app_wr_word <= sfb_new_word_s3;
    end
  end

  assign sfb_lsd_app_wr_en = sfb_app_wr_en_s4;
  assign sfb_lsd_app_wr_col = sfb_app_wr_col_s4;
  assign sfb_lsd_app_wr_data = sfb_app_wr_word;

  // Convert the table to initial APP values as it arrives. An entry's
  // magnitude e stays e up to 3 and becomes 2e - 3 above, so the reliable
  // bins reach 11 while the unreliable ones keep unit steps.
  always @(*) begin
    for (bin_index = 0; bin_index < TKN_BINS; bin_index = bin_index + 1) begin
      sfb_lut_magnitude = {1'b0, reg_llr_rd_data[TKN_LLR_W*bin_index+:MAG_W]};
      if (sfb_lut_magnitude > 4'd3) begin
        sfb_lut_magnitude = {sfb_lut_magnitude[MAG_W-1:0], 1'b0} - 4'd3;
      end
      if (reg_llr_rd_data[TKN_LLR_W*bin_index+TKN_LLR_W-1]) begin
        sfb_lut_twos[INIT_W*bin_index+:INIT_W] = {INIT_W{1'b0}} - {1'b0, sfb_lut_magnitude};
      end else begin
        sfb_lut_twos[INIT_W*bin_index+:INIT_W] = {1'b0, sfb_lut_magnitude};
      end
    end
  end

  // Read the conversion's table in the cycle after the handshake, and load
  // it in the cycle after that, when tkn_reg answers
  assign sfb_llr_rd_en  = sfb_llr_rd_en_q;
  assign sfb_llr_rd_idx = sfb_llr_rd_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_llr_rd_en_q  <= 1'b0;
      sfb_llr_rd_idx_q <= {TKN_LUT_W{1'b0}};
      sfb_llr_load     <= 1'b0;
    end else begin
      sfb_llr_rd_en_q <= sfb_conv_fire;
      sfb_llr_load    <= sfb_llr_rd_en_q;
      if (sfb_conv_fire) begin
        sfb_llr_rd_idx_q <= rrs_sfb_conv_lut;
      end
    end
  end

  // Conversion: a read is issued only when its bins will find room in the
  // spill queue, counting the reads still in flight
  assign sfb_conv_fire = rrs_sfb_conv_valid && sfb_rrs_conv_ready;
  assign sfb_rrs_conv_ready = sfb_conv_ready_q;
  assign sfb_conv_reserved = {1'b0, sfb_queue_count} + {2'b00, sfb_app_v_s1} +
      {2'b00, sfb_app_v_s2} + {2'b00, sfb_app_v_s3};
  assign sfb_conv_issue = (sfb_state == ST_CONV) && !sfb_conv_issue_done &&
      (sfb_conv_reserved < QUEUE_DEPTH);
  assign sfb_queue_push = sfb_app_v_s3 && (sfb_app_kind_s3 == KIND_CONV);
  assign sfb_cbm_conv_done = sfb_conv_done_q;

  // The ready comes from a flop, so it sees a release of the working set and
  // the start of a soft read one cycle late. The requester asks for the
  // conversion only after its last soft read and never in the cycle after a
  // release, and a soft read that starts in the cycle of the handshake is
  // not taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_conv_ready_q    <= 1'b0;
      sfb_conv_last_q     <= 1'b0;
      sfb_conv_done_q     <= 1'b0;
      sfb_conv_table      <= {INIT_TABLE_W{1'b0}};
      sfb_conv_col        <= {TKN_COL_W{1'b0}};
      sfb_conv_issue_done <= 1'b0;
    end else begin
      sfb_conv_ready_q <= (sfb_state == ST_IDLE) && (cbm_sws_owner == TKN_SWS_BUILD) &&
          !sfb_read_active && !ing_sfb_start && !sfb_merge_v_s0 && !sfb_app_v_s1 && !sfb_app_v_s2 &&
          !sfb_app_v_s3 && !sfb_app_wr_en_s4 && !sfb_spill_busy && !sfb_conv_fire &&
          !sfb_conv_last_q && !sfb_conv_done_q;
      // Signal the end one cycle after the last LLR write leaves, as the owner may move then
      sfb_conv_last_q <= sfb_queue_push && (sfb_app_col_s3 == LAST_COL);
      sfb_conv_done_q <= sfb_conv_last_q;
      if (sfb_llr_load) begin
        sfb_conv_table <= sfb_lut_twos;
      end
      if (sfb_conv_fire) begin
        sfb_conv_col        <= {TKN_COL_W{1'b0}};
        sfb_conv_issue_done <= 1'b0;
      end else if (sfb_conv_issue) begin
        sfb_conv_col <= sfb_conv_col + 1'b1;
        if (sfb_conv_col == LAST_COL) begin
          sfb_conv_issue_done <= 1'b1;
        end
      end
    end
  end

  // Control
  assign sfb_rb_fire = cbm_sfb_rb_start && (sfb_state == ST_IDLE);
  assign sfb_pass_start = ((sfb_state == ST_RB_WAIT) && !sfb_spill_busy && !sfb_spill_err) ||
      (sfb_pass_end && sfb_rb_err && !sfb_rb_retry);
  assign sfb_pass_end = (sfb_state == ST_RB_PASS) && sfb_read_idle && !sfb_count_busy &&
      !sfb_app_v_s1 && !sfb_app_v_s2 && !sfb_app_v_s3;
  assign sfb_commit_start = sfb_pass_end && !sfb_rb_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_state        <= ST_IDLE;
      sfb_rb_retry     <= 1'b0;
      sfb_rb_report_q  <= 1'b0;
      sfb_rb_missing_q <= 1'b0;
    end else begin
      sfb_rb_report_q <= 1'b0;
      case (sfb_state)
        ST_IDLE: begin
          if (sfb_conv_fire) begin
            sfb_state <= ST_TABLE;
          end else if (sfb_rb_fire) begin
            sfb_state        <= ST_RB_WAIT;
            sfb_rb_retry     <= 1'b0;
            sfb_rb_missing_q <= 1'b0;
          end
        end
        ST_TABLE: begin
          if (sfb_llr_load) begin
            sfb_state <= ST_CONV;
          end
        end
        ST_CONV: begin
          if (sfb_queue_push && (sfb_app_col_s3 == LAST_COL)) begin
            sfb_state <= ST_IDLE;
          end
        end
        ST_RB_WAIT: begin
          if (!sfb_spill_busy) begin
            if (sfb_spill_err) begin
              sfb_rb_missing_q <= 1'b1;
              sfb_rb_report_q  <= 1'b1;
              sfb_state        <= ST_IDLE;
            end else begin
              sfb_state <= ST_RB_PASS;
            end
          end
        end
        ST_RB_PASS: begin
          if (sfb_pass_end) begin
            if (!sfb_rb_err) begin
              sfb_state <= ST_COMMIT;
            end else if (!sfb_rb_retry) begin
              sfb_rb_retry <= 1'b1;
            end else begin
              sfb_rb_missing_q <= 1'b1;
              sfb_rb_report_q  <= 1'b1;
              sfb_state        <= ST_IDLE;
            end
          end
        end
        ST_COMMIT: begin
          if (sfb_commit_done) begin
            sfb_rb_report_q <= 1'b1;
            sfb_state       <= ST_IDLE;
          end
        end
        default: sfb_state <= ST_IDLE;
      endcase
    end
  end

  assign sfb_cbm_rb_done = sfb_rb_report_q;
  assign sfb_rrs_rb_valid = sfb_rb_report_q;
  assign sfb_rrs_rb_missing = sfb_rb_missing_q;
  assign sfb_rrs_rb_corr = sfb_rb_missing_q ? {TKN_CORR_W{1'b0}} : sfb_stats_corr;

  // Read-back: load the signs of up to two columns into the idle spill queue,
  // and take a beat only when the signs of its column are in. Loads go on
  // after an error response for the beats still owed, and stop once none are.
  assign sfb_sign_issue = (sfb_state == ST_RB_PASS) && !sfb_read_idle &&
      (sfb_load_col != COL_COUNT) && !sfb_buf_full[sfb_load_col[0]];
  assign sfb_sign_wr_en = sfb_app_v_s3 && (sfb_app_kind_s3 == KIND_SIGN);
  assign sfb_reg_r_ready = (sfb_state == ST_RB_PASS) && sfb_buf_ready[sfb_beat_col[0]];
  assign sfb_r_fire = reg_sfb_r_valid && sfb_reg_r_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_rb_err    <= 1'b0;
      sfb_load_col  <= {TKN_COL_W{1'b0}};
      sfb_buf_full  <= 2'b00;
      sfb_buf_ready <= 2'b00;
      sfb_beat_col  <= {TKN_COL_W{1'b0}};
      sfb_beat_idx  <= 3'd0;
    end else if (sfb_pass_start) begin
      sfb_rb_err    <= 1'b0;
      sfb_load_col  <= {TKN_COL_W{1'b0}};
      sfb_buf_full  <= 2'b00;
      sfb_buf_ready <= 2'b00;
      sfb_beat_col  <= {TKN_COL_W{1'b0}};
      sfb_beat_idx  <= 3'd0;
    end else begin
      if (sfb_sign_issue) begin
        sfb_load_col <= sfb_load_col + 1'b1;
        sfb_buf_full[sfb_load_col[0]] <= 1'b1;
      end
      if (sfb_sign_wr_en) begin
        sfb_buf_ready[sfb_app_col_s3[0]] <= 1'b1;
      end
      if (sfb_r_fire) begin
        sfb_rb_err <= sfb_rb_err || reg_sfb_r_err;
        if (sfb_beat_idx == LAST_BEAT) begin
          sfb_beat_idx <= 3'd0;
          sfb_beat_col <= sfb_beat_col + 1'b1;
          sfb_buf_full[sfb_beat_col[0]] <= 1'b0;
          sfb_buf_ready[sfb_beat_col[0]] <= 1'b0;
        end else begin
          sfb_beat_idx <= sfb_beat_idx + 1'b1;
        end
      end
    end
  end

  tkn_sfb_spill #(
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_spill (
      .clk             (clk),
      .rst_n           (rst_n),
      .spill_start     (sfb_conv_fire),
      .read_start      (sfb_pass_start),
      .scratch_addr    (reg_scratch_addr),
      .queue_push      (sfb_queue_push),
      .queue_bins      (sfb_bins_s3),
      .queue_count     (sfb_queue_count),
      .sign_wr_en      (sfb_sign_wr_en),
      .sign_wr_idx     (sfb_app_col_s3[0]),
      .sign_wr_data    (sfb_signs_s3),
      .sign_rd_idx     (sfb_beat_col[0]),
      .sign_rd_data    (sfb_beat_signs),
      .read_stop       (sfb_rb_err),
      .read_beat       (sfb_r_fire),
      .spill_busy      (sfb_spill_busy),
      .spill_err       (sfb_spill_err),
      .read_idle       (sfb_read_idle),
      .sfb_reg_aw_valid(sfb_reg_aw_valid),
      .reg_sfb_aw_ready(reg_sfb_aw_ready),
      .sfb_reg_aw_addr (sfb_reg_aw_addr),
      .sfb_reg_aw_len  (sfb_reg_aw_len),
      .sfb_reg_w_valid (sfb_reg_w_valid),
      .reg_sfb_w_ready (reg_sfb_w_ready),
      .sfb_reg_w_data  (sfb_reg_w_data),
      .sfb_reg_w_last  (sfb_reg_w_last),
      .reg_sfb_b_valid (reg_sfb_b_valid),
      .sfb_reg_b_ready (sfb_reg_b_ready),
      .reg_sfb_b_err   (reg_sfb_b_err),
      .sfb_reg_ar_valid(sfb_reg_ar_valid),
      .reg_sfb_ar_ready(reg_sfb_ar_ready),
      .sfb_reg_ar_addr (sfb_reg_ar_addr),
      .sfb_reg_ar_len  (sfb_reg_ar_len)
  );

  tkn_sfb_stats u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_clear        (sfb_pass_start),
      .beat_valid       (sfb_r_fire),
      .beat_data        (reg_sfb_r_data),
      .beat_index       (sfb_beat_idx),
      .beat_signs       (sfb_beat_signs),
      .count_busy       (sfb_count_busy),
      .commit_start     (sfb_commit_start),
      .commit_done      (sfb_commit_done),
      .corr             (sfb_stats_corr),
      .reg_sfb_bin_clear(reg_sfb_bin_clear),
      .reg_sfb_bin_idx  (reg_sfb_bin_idx),
      .sfb_reg_bin_data (sfb_reg_bin_data)
  );

  wire sfb_last_unused;
  assign sfb_last_unused = reg_sfb_r_last;

endmodule
