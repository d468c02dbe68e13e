// Channel read stream ingest
module tkn_ing (
    clk,
    rst_n,
    s_rd_tvalid,
    s_rd_tready,
    s_rd_tdata,
    s_rd_tlast,
    s_rd_tid,
    s_rd_tuser,
    ing_rrs_tag,
    rrs_ing_tag_valid,
    rrs_ing_tag_job,
    rrs_ing_tag_mask,
    rrs_ing_tag_dlv,
    rrs_ing_tag_code,
    rrs_ing_tag_sense,
    ing_rrs_dlv_valid,
    ing_rrs_dlv_tag,
    ing_rrs_dlv_cw,
    ing_jt_id,
    jt_ing_row,
    reg_erase_thr,
    cbm_ing_avail,
    ing_cbm_take,
    ing_cbm_wr_en,
    ing_cbm_wr_col,
    ing_cbm_wr_data,
    ing_cbm_done_valid,
    ing_cbm_done_kind,
    ing_cbm_done_job,
    ing_cbm_done_cw,
    ing_cbm_done_tag,
    ing_cbm_done_code,
    ing_cbm_done_weight,
    ing_cbm_done_ones,
    ing_bfd_syn,
    ing_reg_busy,
    ing_stream_err
);

  `include "tkn_defs.vh"

  localparam integer WORD_W = 16;
  localparam integer WORD_POP_LEVELS = 4;
  localparam integer WORD_ONES_W = WORD_POP_LEVELS + 1;
  localparam integer BEAT_W = 11;
  localparam integer WORD_SEL_W = 3;
  localparam integer ERASE_SUM_W = TKN_ONES_W + 1;

  localparam [BEAT_W-1:0] FIRST_BEAT = 0;
  localparam integer LAST_BEAT_INDEX = TKN_CW_BEATS - 1;
  localparam integer LAST_WORD_INDEX = TKN_BEATS_PER_COL - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam [WORD_SEL_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_SEL_W-1:0];
  localparam [ERASE_SUM_W-1:0] CW_BITS = TKN_CW_BITS[ERASE_SUM_W-1:0];

  input wire clk;
  input wire rst_n;

  // Channel read stream
  input wire s_rd_tvalid;
  output wire s_rd_tready;
  input wire [WORD_W-1:0] s_rd_tdata;
  input wire s_rd_tlast;
  input wire [TKN_TAG_W-1:0] s_rd_tid;
  input wire [TKN_CW_W-1:0] s_rd_tuser;

  // Tag lookup and delivery
  output wire [TKN_TAG_W-1:0] ing_rrs_tag;
  input wire rrs_ing_tag_valid;
  input wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  input wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  input wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  input wire [TKN_CODE_W-1:0] rrs_ing_tag_code;
  input wire [1:0] rrs_ing_tag_sense;
  output wire ing_rrs_dlv_valid;
  output wire [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  output wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  // Job table and settings
  output wire [TKN_JOB_W-1:0] ing_jt_id;
  input wire [TKN_ROW_W-1:0] jt_ing_row;
  input wire [TKN_ONES_W-1:0] reg_erase_thr;

  // Slots
  input wire cbm_ing_avail;
  output wire ing_cbm_take;
  output wire ing_cbm_wr_en;
  output wire [TKN_COL_W-1:0] ing_cbm_wr_col;
  output wire [TKN_Z-1:0] ing_cbm_wr_data;
  output wire ing_cbm_done_valid;
  output wire [TKN_KIND_W-1:0] ing_cbm_done_kind;
  output wire [TKN_JOB_W-1:0] ing_cbm_done_job;
  output wire [TKN_CW_W-1:0] ing_cbm_done_cw;
  output wire [TKN_TAG_W-1:0] ing_cbm_done_tag;
  output wire [TKN_CODE_W-1:0] ing_cbm_done_code;
  output wire [TKN_WEIGHT_W-1:0] ing_cbm_done_weight;
  output wire [TKN_ONES_W-1:0] ing_cbm_done_ones;

  // Syndrome and status
  output wire [TKN_SYN_BITS-1:0] ing_bfd_syn;
  output wire ing_reg_busy;
  output wire ing_stream_err;

  // Stream state
  reg                     open_q;
  reg  [      BEAT_W-1:0] beat_q;
  reg                     skip_q;
  reg                     slot_q;
  reg                     bad_q;
  reg  [   TKN_TAG_W-1:0] tag_q;
  reg  [    TKN_CW_W-1:0] cw_q;
  reg  [  TKN_ONES_W-1:0] thr_q;

  // Beat pipeline
  reg                     valid_s1;
  reg                     first_s1;
  reg                     end_s1;
  reg                     good_s1;
  reg  [      WORD_W-1:0] data_s1;
  reg                     valid_s2;
  reg  [      BEAT_W-1:0] beat_s1;
  reg  [      BEAT_W-1:0] beat_s2;
  reg  [      WORD_W-1:0] data_s2;
  reg  [TKN_Z-WORD_W-1:0] block_q;

  // Codeword fields and the finished codeword
  reg  [   TKN_JOB_W-1:0] job_q;
  reg  [  TKN_CODE_W-1:0] code_q;
  reg  [  TKN_ONES_W-1:0] ones_q;
  reg                     fin_q;
  reg                     fin_erased_q;
  reg  [   TKN_JOB_W-1:0] fin_job_q;
  reg  [    TKN_CW_W-1:0] fin_cw_q;
  reg  [   TKN_TAG_W-1:0] fin_tag_q;
  reg  [  TKN_CODE_W-1:0] fin_code_q;
  reg  [  TKN_ONES_W-1:0] fin_ones_q;

  wire                    need_slot;
  wire                    accept;
  wire                    beat_in;
  wire                    first_in;
  wire                    at_last;
  wire                    end_in;
  wire                    good_in;
  wire                    long_in;
  wire                    tag_ok;
  wire [ WORD_ONES_W-1:0] word_ones;
  wire [  TKN_ONES_W-1:0] ones_sum;
  wire [ ERASE_SUM_W-1:0] erase_sum;
  wire [      WORD_W-1:0] keystream;
  wire [      WORD_W-1:0] word_clear;
  wire [  WORD_SEL_W-1:0] word_sel;
  wire                    col_valid;
  wire [   TKN_COL_W-1:0] col_index;
  wire [       TKN_Z-1:0] col_data;
  wire                    blk_valid;
  wire [   TKN_COL_W-1:0] blk_col;
  wire [       TKN_Z-1:0] blk_data;
  wire [TKN_WEIGHT_W-1:0] weight;
  wire                    weight_done;
  wire                    syn_busy;
  wire                    done;
  wire [             1:0] sense_unused;

  // Open the stream one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // A first beat needs a slot unless ingest kept one from a discarded codeword
  assign need_slot = (beat_q == FIRST_BEAT) && !skip_q && !slot_q;
  assign s_rd_tready = open_q && (!need_slot || cbm_ing_avail);
  assign accept = s_rd_tvalid && s_rd_tready;
  assign ing_cbm_take = accept && need_slot;

  // Frame the codeword
  assign beat_in = accept && !skip_q;
  assign first_in = beat_in && (beat_q == FIRST_BEAT);
  assign at_last = (beat_q == LAST_BEAT);
  assign end_in = beat_in && (s_rd_tlast || at_last);
  assign long_in = beat_in && at_last && !s_rd_tlast;
  assign good_in = end_in && at_last && s_rd_tlast && !bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= FIRST_BEAT;
      skip_q <= 1'b0;
      slot_q <= 1'b0;
      tag_q  <= {TKN_TAG_W{1'b0}};
      cw_q   <= {TKN_CW_W{1'b0}};
      thr_q  <= {TKN_ONES_W{1'b0}};
    end else begin
      if (beat_in) begin
        beat_q <= end_in ? FIRST_BEAT : beat_q + 1'b1;
      end

      // Discard a long codeword's beats up to and including its TLAST
      if (long_in) begin
        skip_q <= 1'b1;
      end else if (accept && skip_q && s_rd_tlast) begin
        skip_q <= 1'b0;
      end

      if (ing_cbm_take) begin
        slot_q <= 1'b1;
      end else if (good_in) begin
        slot_q <= 1'b0;
      end

      if (first_in) begin
        tag_q <= s_rd_tid;
        cw_q  <= s_rd_tuser;
      end

      if (end_in) begin
        thr_q <= reg_erase_thr;
      end
    end
  end

  // Register the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      end_s1   <= 1'b0;
      good_s1  <= 1'b0;
      beat_s1  <= FIRST_BEAT;
    end else begin
      valid_s1 <= beat_in;
      if (beat_in) begin
        first_s1 <= first_in;
        end_s1   <= end_in;
        good_s1  <= good_in;
        beat_s1  <= beat_q;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_in) begin
      data_s1 <= s_rd_tdata;
    end
  end

  // Look up the tag at the first beat
  assign ing_rrs_tag = tag_q;
  assign ing_jt_id = rrs_ing_tag_job;
  assign tag_ok = rrs_ing_tag_valid && rrs_ing_tag_mask[cw_q] && !rrs_ing_tag_dlv[cw_q];
  assign sense_unused = rrs_ing_tag_sense;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q  <= 1'b0;
      job_q  <= {TKN_JOB_W{1'b0}};
      code_q <= {TKN_CODE_W{1'b0}};
    end else if (valid_s1 && first_s1) begin
      bad_q  <= !tag_ok;
      job_q  <= rrs_ing_tag_job;
      code_q <= rrs_ing_tag_code;
    end
  end

  // Count ones on the raw data
  tkn_ing_pop #(
      .LEVELS(WORD_POP_LEVELS)
  ) u_word_pop (
      .bits (data_s1),
      .count(word_ones)
  );

  assign ones_sum = (first_s1 ? {TKN_ONES_W{1'b0}} : ones_q) +
      {{(TKN_ONES_W - WORD_ONES_W) {1'b0}}, word_ones};
  assign erase_sum = {1'b0, ones_sum} + {1'b0, thr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_q <= {TKN_ONES_W{1'b0}};
    end else if (valid_s1) begin
      ones_q <= ones_sum;
    end
  end

  // Report the codeword's end
  assign ing_rrs_dlv_valid = valid_s1 && end_s1 && good_s1;
  assign ing_rrs_dlv_tag = tag_q;
  assign ing_rrs_dlv_cw = cw_q;
  assign ing_stream_err = valid_s1 && end_s1 && !good_s1;

  // Keep the finished codeword until its weight is known
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_q        <= 1'b0;
      fin_erased_q <= 1'b0;
      fin_job_q    <= {TKN_JOB_W{1'b0}};
      fin_cw_q     <= {TKN_CW_W{1'b0}};
      fin_tag_q    <= {TKN_TAG_W{1'b0}};
      fin_code_q   <= {TKN_CODE_W{1'b0}};
      fin_ones_q   <= {TKN_ONES_W{1'b0}};
    end else if (ing_rrs_dlv_valid) begin
      fin_q        <= 1'b1;
      fin_erased_q <= (erase_sum >= CW_BITS);
      fin_job_q    <= job_q;
      fin_cw_q     <= cw_q;
      fin_tag_q    <= tag_q;
      fin_code_q   <= code_q;
      fin_ones_q   <= ones_sum;
    end else if (done) begin
      fin_q <= 1'b0;
    end
  end

  // Descramble
  tkn_scr_lfsr u_lfsr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (valid_s1 && first_s1),
      .seed_cw  (cw_q),
      .seed_row (jt_ing_row),
      .advance  (valid_s1 && !first_s1),
      .keystream(keystream)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      beat_s2  <= FIRST_BEAT;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        beat_s2 <= beat_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      data_s2 <= data_s1;
    end
  end

  assign word_clear = data_s2 ^ keystream;

  // Assemble eight words into a column block
  assign word_sel   = beat_s2[WORD_SEL_W-1:0];
  assign col_valid  = valid_s2 && (word_sel == LAST_WORD);
  assign col_index  = beat_s2[BEAT_W-1:WORD_SEL_W];
  assign col_data   = {word_clear, block_q};

  genvar word;
  generate
    for (word = 0; word < TKN_BEATS_PER_COL - 1; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (valid_s2 && word_sel == word) begin
          block_q[word*WORD_W+:WORD_W] <= word_clear;
        end
      end
    end
  endgenerate

  // Syndrome and weight
  tkn_ing_syn u_syn (
      .clk        (clk),
      .rst_n      (rst_n),
      .col_valid  (col_valid),
      .col_index  (col_index),
      .col_data   (col_data),
      .blk_valid  (blk_valid),
      .blk_col    (blk_col),
      .blk_data   (blk_data),
      .syn        (ing_bfd_syn),
      .weight     (weight),
      .weight_done(weight_done),
      .busy       (syn_busy)
  );

  // Write the block to the slot
  assign ing_cbm_wr_en = blk_valid;
  assign ing_cbm_wr_col = blk_col;
  assign ing_cbm_wr_data = blk_data;

  // Hand the codeword over once the last column is written and counted
  assign done = fin_q && weight_done;
  assign ing_cbm_done_valid = done;
  assign ing_cbm_done_kind = fin_erased_q ? TKN_KIND_ERASED :
      (weight == {TKN_WEIGHT_W{1'b0}}) ? TKN_KIND_CLEAN : TKN_KIND_DECODE;
  assign ing_cbm_done_job = fin_job_q;
  assign ing_cbm_done_cw = fin_cw_q;
  assign ing_cbm_done_tag = fin_tag_q;
  assign ing_cbm_done_code = fin_code_q;
  assign ing_cbm_done_weight = weight;
  assign ing_cbm_done_ones = fin_ones_q;

  assign ing_reg_busy = (beat_q != FIRST_BEAT) || skip_q || valid_s1 || valid_s2 || fin_q ||
      syn_busy;

endmodule
