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
    reg_llr_act,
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
  input wire [TKN_LLR_ALL_W-1:0] reg_llr_act;
  input wire reg_sfb_bin_clear;
  input wire [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  output wire [31:0] sfb_reg_bin_data;

  reg [2:0] state;

  // Soft reads
  wire build_open;
  wire read_start;
  wire read_col;
  wire read_end;
  wire [TKN_COL_W-1:0] read_reached;
  reg read_active;
  reg [TKN_PAIR_W-1:0] read_pair;
  reg [TKN_COL_W-1:0] read_cols;
  reg [TKN_Z-1:0] col_q;

  // Staging bits of the last good offset read, and columns overwritten since
  reg staged_valid;
  reg [TKN_PAIR_W-1:0] staged_pair;
  reg [TKN_COL_W-1:0] bad_cols;
  wire [LEVEL_W-1:0] staged_level;

  // Merge of a soft read column, one stage ahead of its APP read
  reg merge_v_s0;
  reg [TKN_COL_W-1:0] merge_col_s0;
  reg [1:0] merge_kind_s0;
  reg merge_fold_s0;
  reg [LEVEL_W-1:0] merge_level_s0;

  // APP reads and their returns
  wire app_issue;
  reg [TKN_COL_W-1:0] issue_col;
  reg [1:0] issue_kind;
  reg issue_fold;
  reg [LEVEL_W-1:0] issue_level;
  reg app_v_s1;
  reg [TKN_COL_W-1:0] app_col_s1;
  reg [1:0] app_kind_s1;
  reg app_fold_s1;
  reg [LEVEL_W-1:0] app_level_s1;
  reg app_v_s2;
  reg [TKN_COL_W-1:0] app_col_s2;
  reg [1:0] app_kind_s2;
  reg app_fold_s2;
  reg [LEVEL_W-1:0] app_level_s2;
  reg app_v_s3;
  reg [TKN_COL_W-1:0] app_col_s3;
  reg [1:0] app_kind_s3;
  reg app_fold_s3;
  reg [LEVEL_W-1:0] app_level_s3;
  wire [BINS_W-1:0] bins_s3;
  wire [TKN_Z-1:0] signs_s3;
  wire [TKN_APP_ROW_W-1:0] new_word_s3;

  // APP writes, registered before the memory
  reg app_wr_en_s4;
  reg [TKN_COL_W-1:0] app_wr_col_s4;
  reg [TKN_APP_ROW_W-1:0] app_wr_word;

  // Conversion
  wire conv_fire;
  reg conv_ready_q;
  reg conv_last_q;
  reg conv_done_q;
  reg [INIT_TABLE_W-1:0] conv_table;
  reg [TKN_COL_W-1:0] conv_col;
  reg conv_issue_done;
  wire conv_issue;
  wire [2:0] conv_reserved;
  wire [TKN_LLR_TABLE_W-1:0] lut_word;
  reg [INIT_TABLE_W-1:0] lut_twos;
  reg [MAG_W:0] lut_magnitude;
  integer bin_index;

  // Spill queue and bus
  wire queue_push;
  wire [1:0] queue_count;
  wire spill_busy;
  wire spill_err;
  wire read_idle;
  wire sign_wr_en;
  wire [TKN_Z-1:0] beat_signs;

  // Read-back
  wire rb_fire;
  wire pass_start;
  wire pass_end;
  wire r_fire;
  reg rb_retry;
  reg rb_err;
  reg rb_report_q;
  reg rb_missing_q;
  reg [TKN_COL_W-1:0] load_col;
  reg [1:0] buf_full;
  reg [1:0] buf_ready;
  reg [TKN_COL_W-1:0] beat_col;
  reg [2:0] beat_idx;
  wire sign_issue;
  wire count_busy;
  wire commit_start;
  wire commit_done;
  wire [TKN_CORR_W-1:0] stats_corr;

  // Accept soft reads only while the working set is being built
  assign build_open = (cbm_sws_owner == TKN_SWS_BUILD) && (state == ST_IDLE);
  assign read_start = ing_sfb_start && build_open;
  assign read_col = ing_sfb_col_valid && build_open && read_active;
  assign read_end = ing_sfb_end && build_open && read_active;
  assign read_reached = read_col ? ing_sfb_col + 1'b1 : read_cols;
  assign staged_level = staged_pair - 1'b1;

  // Track the read and fold its outcome into the staging state. A centre
  // read starts a new sequence with no staged read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active  <= 1'b0;
      read_pair    <= {TKN_PAIR_W{1'b0}};
      read_cols    <= {TKN_COL_W{1'b0}};
      staged_valid <= 1'b0;
      staged_pair  <= {TKN_PAIR_W{1'b0}};
      bad_cols     <= {TKN_COL_W{1'b0}};
    end else begin
      if (read_end) begin
        read_active <= 1'b0;
        if (read_pair != {TKN_PAIR_W{1'b0}}) begin
          if (ing_sfb_end_good) begin
            staged_valid <= 1'b1;
            staged_pair  <= read_pair;
            bad_cols     <= {TKN_COL_W{1'b0}};
          end else if (read_reached > bad_cols) begin
            bad_cols <= read_reached;
          end
        end
      end
      if (read_start) begin
        read_active <= 1'b1;
        read_pair   <= ing_sfb_pair;
        read_cols   <= {TKN_COL_W{1'b0}};
        if (ing_sfb_pair == {TKN_PAIR_W{1'b0}}) begin
          staged_valid <= 1'b0;
          bad_cols     <= {TKN_COL_W{1'b0}};
        end
      end else if (read_col) begin
        read_cols <= read_reached;
      end
    end
  end

  // Capture the column and decide its fold before the end of the read moves
  // the staging state
  always @(posedge clk) begin
    if (read_col) begin
      col_q <= ing_sfb_col_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_v_s0     <= 1'b0;
      merge_col_s0   <= {TKN_COL_W{1'b0}};
      merge_kind_s0  <= KIND_CENTRE;
      merge_fold_s0  <= 1'b0;
      merge_level_s0 <= {LEVEL_W{1'b0}};
    end else begin
      merge_v_s0 <= read_col;
      if (read_col) begin
        merge_col_s0   <= ing_sfb_col;
        merge_kind_s0  <= (read_pair == {TKN_PAIR_W{1'b0}}) ? KIND_CENTRE : KIND_MERGE;
        merge_fold_s0  <= staged_valid && (ing_sfb_col >= bad_cols);
        merge_level_s0 <= staged_level;
      end
    end
  end

  // Pick one APP read per cycle from the merge, the conversion or the sign loads
  assign app_issue = merge_v_s0 || conv_issue || sign_issue;

  always @(*) begin
    if (conv_issue) begin
      issue_col   = conv_col;
      issue_kind  = KIND_CONV;
      issue_fold  = staged_valid && (conv_col >= bad_cols);
      issue_level = staged_level;
    end else if (sign_issue) begin
      issue_col   = load_col;
      issue_kind  = KIND_SIGN;
      issue_fold  = 1'b0;
      issue_level = staged_level;
    end else begin
      issue_col   = merge_col_s0;
      issue_kind  = merge_kind_s0;
      issue_fold  = merge_fold_s0;
      issue_level = merge_level_s0;
    end
  end

  // Issue the read from the stage 1 registers. The APP address fans out to
  // every slice of the memory, so it leaves the builder straight from a flop.
  // A merge's write reaches the macros five cycles after its read is issued,
  // and column blocks arrive at least 8 cycles apart, so no read sees a stale word.
  assign sfb_lsd_app_rd_en  = app_v_s1;
  assign sfb_lsd_app_rd_col = app_col_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_v_s1     <= 1'b0;
      app_col_s1   <= {TKN_COL_W{1'b0}};
      app_kind_s1  <= KIND_CENTRE;
      app_fold_s1  <= 1'b0;
      app_level_s1 <= {LEVEL_W{1'b0}};
      app_v_s2     <= 1'b0;
      app_col_s2   <= {TKN_COL_W{1'b0}};
      app_kind_s2  <= KIND_CENTRE;
      app_fold_s2  <= 1'b0;
      app_level_s2 <= {LEVEL_W{1'b0}};
      app_v_s3     <= 1'b0;
      app_col_s3   <= {TKN_COL_W{1'b0}};
      app_kind_s3  <= KIND_CENTRE;
      app_fold_s3  <= 1'b0;
      app_level_s3 <= {LEVEL_W{1'b0}};
    end else begin
      app_v_s1 <= app_issue;
      app_v_s2 <= app_v_s1;
      app_v_s3 <= app_v_s2;
      if (app_issue) begin
        app_col_s1   <= issue_col;
        app_kind_s1  <= issue_kind;
        app_fold_s1  <= issue_fold;
        app_level_s1 <= issue_level;
      end
      if (app_v_s1) begin
        app_col_s2   <= app_col_s1;
        app_kind_s2  <= app_kind_s1;
        app_fold_s2  <= app_fold_s1;
        app_level_s2 <= app_level_s1;
      end
      if (app_v_s2) begin
        app_col_s3   <= app_col_s2;
        app_kind_s3  <= app_kind_s2;
        app_fold_s3  <= app_fold_s2;
        app_level_s3 <= app_level_s2;
      end
    end
  end

  // Lanes: fold the staging bit, then write the merged bin or the LLR
  genvar lane;
  generate
    for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_lane
      wire [TKN_APP_W-1:0] old_word;
      wire bin_h;
      wire [LEVEL_W-1:0] level;
      wire staged;
      wire lower;
      wire [LEVEL_W-1:0] level_folded;
      wire [TKN_BIN_W-1:0] bin;
      wire [INIT_W-1:0] llr;
      wire read_bit;
      reg [TKN_APP_W-1:0] new_word;

      assign old_word = lsd_sfb_app_rd_data[TKN_APP_W*lane+:TKN_APP_W];
      assign bin_h = old_word[TKN_BIN_W-1];
      assign level = old_word[LEVEL_W-1:0];
      assign staged = old_word[TKN_BIN_STAGE];
      assign lower = app_fold_s3 && staged && (app_level_s3 < level);
      assign level_folded = lower ? app_level_s3 : level;
      assign bin = {bin_h, level_folded};
      assign llr = conv_table[INIT_W*bin+:INIT_W];
      assign read_bit = col_q[lane];

      always @(*) begin
        case (app_kind_s3)
          KIND_CENTRE: new_word = {{STAGED_PAD_W{1'b0}}, 1'b0, read_bit, LEVEL_TOP};
          KIND_MERGE:  new_word = {{STAGED_PAD_W{1'b0}}, read_bit ^ bin_h, bin_h, level_folded};
          default:     new_word = {{PAD_W{llr[INIT_W-1]}}, llr};
        endcase
      end

      assign new_word_s3[TKN_APP_W*lane+:TKN_APP_W] = new_word;
      assign bins_s3[TKN_BIN_W*lane+:TKN_BIN_W] = bin;
      assign signs_s3[lane] = old_word[SIGN_BIT];
    end
  endgenerate

  // Register the write, so that it leaves the builder from flops like the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_wr_en_s4  <= 1'b0;
      app_wr_col_s4 <= {TKN_COL_W{1'b0}};
    end else begin
      app_wr_en_s4 <= app_v_s3 && (app_kind_s3 != KIND_SIGN);
      if (app_v_s3) begin
        app_wr_col_s4 <= app_col_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (app_v_s3) begin
      app_wr_word <= new_word_s3;
    end
  end

  assign sfb_lsd_app_wr_en = app_wr_en_s4;
  assign sfb_lsd_app_wr_col = app_wr_col_s4;
  assign sfb_lsd_app_wr_data = app_wr_word;

  // Convert the job's table to initial APP values when it is latched. An
  // entry's magnitude e stays e up to 3 and becomes 2e - 3 above, so the
  // reliable bins reach 11 while the unreliable ones keep unit steps.
  assign lut_word = reg_llr_act[TKN_LLR_TABLE_W*rrs_sfb_conv_lut+:TKN_LLR_TABLE_W];

  always @(*) begin
    for (bin_index = 0; bin_index < TKN_BINS; bin_index = bin_index + 1) begin
      lut_magnitude = {1'b0, lut_word[TKN_LLR_W*bin_index+:MAG_W]};
      if (lut_magnitude > 4'd3) begin
        lut_magnitude = {lut_magnitude[MAG_W-1:0], 1'b0} - 4'd3;
      end
      if (lut_word[TKN_LLR_W*bin_index+TKN_LLR_W-1]) begin
        lut_twos[INIT_W*bin_index+:INIT_W] = {INIT_W{1'b0}} - {1'b0, lut_magnitude};
      end else begin
        lut_twos[INIT_W*bin_index+:INIT_W] = {1'b0, lut_magnitude};
      end
    end
  end

  // Conversion: a read is issued only when its bins will find room in the
  // spill queue, counting the reads still in flight
  assign conv_fire = rrs_sfb_conv_valid && sfb_rrs_conv_ready;
  // The registered ready is also gated by the owner and a starting read, so it
  // drops in the cycle a release takes the working set away
  assign sfb_rrs_conv_ready = conv_ready_q && (cbm_sws_owner == TKN_SWS_BUILD) && !read_active &&
      !ing_sfb_start;
  assign conv_reserved = {1'b0, queue_count} + {2'b00, app_v_s1} + {2'b00, app_v_s2} +
      {2'b00, app_v_s3};
  assign conv_issue = (state == ST_CONV) && !conv_issue_done && (conv_reserved < QUEUE_DEPTH);
  assign queue_push = app_v_s3 && (app_kind_s3 == KIND_CONV);
  assign sfb_cbm_conv_done = conv_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_ready_q    <= 1'b0;
      conv_last_q     <= 1'b0;
      conv_done_q     <= 1'b0;
      conv_table      <= {INIT_TABLE_W{1'b0}};
      conv_col        <= {TKN_COL_W{1'b0}};
      conv_issue_done <= 1'b0;
    end else begin
      conv_ready_q <= (state == ST_IDLE) && (cbm_sws_owner == TKN_SWS_BUILD) && !read_active &&
          !ing_sfb_start && !merge_v_s0 && !app_v_s1 && !app_v_s2 && !app_v_s3 && !app_wr_en_s4 &&
          !spill_busy && !conv_fire && !conv_last_q && !conv_done_q;
      // Signal the end one cycle after the last LLR write leaves, as the owner may move then
      conv_last_q <= queue_push && (app_col_s3 == LAST_COL);
      conv_done_q <= conv_last_q;
      if (conv_fire) begin
        conv_table      <= lut_twos;
        conv_col        <= {TKN_COL_W{1'b0}};
        conv_issue_done <= 1'b0;
      end else if (conv_issue) begin
        conv_col <= conv_col + 1'b1;
        if (conv_col == LAST_COL) begin
          conv_issue_done <= 1'b1;
        end
      end
    end
  end

  // Control
  assign rb_fire = cbm_sfb_rb_start && (state == ST_IDLE);
  assign pass_start = ((state == ST_RB_WAIT) && !spill_busy && !spill_err) ||
      (pass_end && rb_err && !rb_retry);
  assign pass_end = (state == ST_RB_PASS) && read_idle && !count_busy && !app_v_s1 && !app_v_s2 &&
      !app_v_s3;
  assign commit_start = pass_end && !rb_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      rb_retry     <= 1'b0;
      rb_report_q  <= 1'b0;
      rb_missing_q <= 1'b0;
    end else begin
      rb_report_q <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (conv_fire) begin
            state <= ST_CONV;
          end else if (rb_fire) begin
            state        <= ST_RB_WAIT;
            rb_retry     <= 1'b0;
            rb_missing_q <= 1'b0;
          end
        end
        ST_CONV: begin
          if (queue_push && (app_col_s3 == LAST_COL)) begin
            state <= ST_IDLE;
          end
        end
        ST_RB_WAIT: begin
          if (!spill_busy) begin
            if (spill_err) begin
              rb_missing_q <= 1'b1;
              rb_report_q  <= 1'b1;
              state        <= ST_IDLE;
            end else begin
              state <= ST_RB_PASS;
            end
          end
        end
        ST_RB_PASS: begin
          if (pass_end) begin
            if (!rb_err) begin
              state <= ST_COMMIT;
            end else if (!rb_retry) begin
              rb_retry <= 1'b1;
            end else begin
              rb_missing_q <= 1'b1;
              rb_report_q  <= 1'b1;
              state        <= ST_IDLE;
            end
          end
        end
        ST_COMMIT: begin
          if (commit_done) begin
            rb_report_q <= 1'b1;
            state       <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign sfb_cbm_rb_done = rb_report_q;
  assign sfb_rrs_rb_valid = rb_report_q;
  assign sfb_rrs_rb_missing = rb_missing_q;
  assign sfb_rrs_rb_corr = rb_missing_q ? {TKN_CORR_W{1'b0}} : stats_corr;

  // Read-back: load the signs of up to two columns into the idle spill queue,
  // and take a beat only when the signs of its column are in. Loads go on
  // after an error response for the beats still owed, and stop once none are.
  assign sign_issue = (state == ST_RB_PASS) && !read_idle && (load_col != COL_COUNT) &&
      !buf_full[load_col[0]];
  assign sign_wr_en = app_v_s3 && (app_kind_s3 == KIND_SIGN);
  assign sfb_reg_r_ready = (state == ST_RB_PASS) && buf_ready[beat_col[0]];
  assign r_fire = reg_sfb_r_valid && sfb_reg_r_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_err    <= 1'b0;
      load_col  <= {TKN_COL_W{1'b0}};
      buf_full  <= 2'b00;
      buf_ready <= 2'b00;
      beat_col  <= {TKN_COL_W{1'b0}};
      beat_idx  <= 3'd0;
    end else if (pass_start) begin
      rb_err    <= 1'b0;
      load_col  <= {TKN_COL_W{1'b0}};
      buf_full  <= 2'b00;
      buf_ready <= 2'b00;
      beat_col  <= {TKN_COL_W{1'b0}};
      beat_idx  <= 3'd0;
    end else begin
      if (sign_issue) begin
        load_col <= load_col + 1'b1;
        buf_full[load_col[0]] <= 1'b1;
      end
      if (sign_wr_en) begin
        buf_ready[app_col_s3[0]] <= 1'b1;
      end
      if (r_fire) begin
        rb_err <= rb_err || reg_sfb_r_err;
        if (beat_idx == LAST_BEAT) begin
          beat_idx <= 3'd0;
          beat_col <= beat_col + 1'b1;
          buf_full[beat_col[0]] <= 1'b0;
          buf_ready[beat_col[0]] <= 1'b0;
        end else begin
          beat_idx <= beat_idx + 1'b1;
        end
      end
    end
  end

  tkn_sfb_spill #(
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_spill (
      .clk             (clk),
      .rst_n           (rst_n),
      .spill_start     (conv_fire),
      .read_start      (pass_start),
      .scratch_addr    (reg_scratch_addr),
      .queue_push      (queue_push),
      .queue_bins      (bins_s3),
      .queue_count     (queue_count),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_idx     (app_col_s3[0]),
      .sign_wr_data    (signs_s3),
      .sign_rd_idx     (beat_col[0]),
      .sign_rd_data    (beat_signs),
      .read_stop       (rb_err),
      .read_beat       (r_fire),
      .spill_busy      (spill_busy),
      .spill_err       (spill_err),
      .read_idle       (read_idle),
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
      .acc_clear        (pass_start),
      .beat_valid       (r_fire),
      .beat_data        (reg_sfb_r_data),
      .beat_index       (beat_idx),
      .beat_signs       (beat_signs),
      .count_busy       (count_busy),
      .commit_start     (commit_start),
      .commit_done      (commit_done),
      .corr             (stats_corr),
      .reg_sfb_bin_clear(reg_sfb_bin_clear),
      .reg_sfb_bin_idx  (reg_sfb_bin_idx),
      .sfb_reg_bin_data (sfb_reg_bin_data)
  );

  wire unused_last;
  assign unused_last = reg_sfb_r_last;

endmodule
