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
    rrs_ing_tag_pair,
    ing_rrs_dlv_valid,
    ing_rrs_dlv_tag,
    ing_rrs_dlv_cw,
    ing_jt_id,
    jt_ing_row,
    reg_erase_thr,
    ing_cbm_req,
    cbm_ing_grant,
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
    ing_sfb_start,
    ing_sfb_pair,
    ing_sfb_col_valid,
    ing_sfb_col,
    ing_sfb_col_data,
    ing_sfb_end,
    ing_sfb_end_good,
    ing_rrs_soft_busy,
    ing_reg_busy,
    ing_stream_err
);

  parameter integer TKN_SOFT = 1;

  `include "tkn_defs.vh"

  localparam integer WORD_W = 16;
  localparam integer WORD_POP_LEVELS = 4;
  localparam integer WORD_ONES_W = WORD_POP_LEVELS + 1;
  localparam integer BEAT_W = 11;
  localparam integer WORD_SEL_W = 3;
  localparam integer ERASE_SUM_W = TKN_ONES_W + 1;

  localparam integer SKID_W = 2;
  localparam integer SKID_DATA_W = WORD_W + 1 + TKN_TAG_W + TKN_CW_W;
  localparam [SKID_W-1:0] SKID_EMPTY = 2'd0;
  localparam [SKID_W-1:0] SKID_FULL = 2'd2;

  localparam [BEAT_W-1:0] FIRST_BEAT = 0;
  localparam [BEAT_W-1:0] SLOT_BEAT = 7;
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
  input wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  output wire ing_rrs_dlv_valid;
  output wire [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  output wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  // Job table and settings
  output wire [TKN_JOB_W-1:0] ing_jt_id;
  input wire [TKN_ROW_W-1:0] jt_ing_row;
  input wire [TKN_ONES_W-1:0] reg_erase_thr;

  // Slots
  output reg ing_cbm_req;
  input wire cbm_ing_grant;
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

  // Syndrome
  output wire [TKN_SYN_BITS-1:0] ing_bfd_syn;

  // Soft reads to the soft-information builder
  output reg ing_sfb_start;
  output reg [TKN_PAIR_W-1:0] ing_sfb_pair;
  output wire ing_sfb_col_valid;
  output wire [TKN_COL_W-1:0] ing_sfb_col;
  output wire [TKN_Z-1:0] ing_sfb_col_data;
  output reg ing_sfb_end;
  output reg ing_sfb_end_good;
  output reg ing_rrs_soft_busy;

  // Status
  output wire ing_reg_busy;
  output wire ing_stream_err;

  // Skid buffer
  reg                     ing_ready_q;
  reg  [      SKID_W-1:0] ing_skid_count_q;
  reg                     ing_skid_rd_q;
  reg                     ing_skid_wr_q;
  reg  [ SKID_DATA_W-1:0] ing_skid_q      [0:1];
  reg  [      SKID_W-1:0] ing_skid_count_next;

  // Stream state
  reg  [      BEAT_W-1:0] ing_beat_q;
  reg                     ing_skip_q;
  reg                     ing_slot_q;
  reg                     ing_bad_q;
  reg                     ing_soft_q;
  reg                     ing_fwd_q;
  reg  [   TKN_TAG_W-1:0] ing_tag_q;
  reg  [    TKN_CW_W-1:0] ing_cw_q;
  reg  [  TKN_ONES_W-1:0] ing_thr_q;

  // Beat pipeline
  reg                     ing_valid_s1;
  reg                     ing_first_s1;
  reg                     ing_end_s1;
  reg                     ing_good_s1;
  reg  [      BEAT_W-1:0] ing_beat_s1;
  reg  [      WORD_W-1:0] ing_data_s1;
  reg                     ing_valid_s2;
  reg                     ing_first_s2;
  reg                     ing_end_s2;
  reg                     ing_good_s2;
  reg  [      BEAT_W-1:0] ing_beat_s2;
  reg  [      WORD_W-1:0] ing_data_s2;
  reg                     ing_valid_s3;
  reg                     ing_first_s3;
  reg                     ing_end_s3;
  reg                     ing_good_s3;
  reg                     ing_soft_s3;
  reg                     ing_fwd_s3;
  reg  [  TKN_PAIR_W-1:0] ing_pair_s3;
  reg  [      BEAT_W-1:0] ing_beat_s3;
  reg  [      WORD_W-1:0] ing_data_s3;
  reg                     ing_valid_s4;
  reg                     ing_first_s4;
  reg                     ing_end_s4;
  reg                     ing_good_s4;
  reg                     ing_soft_s4;
  reg                     ing_fwd_s4;
  reg  [  TKN_PAIR_W-1:0] ing_pair_s4;
  reg  [      BEAT_W-1:0] ing_beat_s4;
  reg  [      WORD_W-1:0] ing_data_s4;
  reg                     ing_valid_s5;
  reg                     ing_first_s5;
  reg                     ing_end_s5;
  reg                     ing_good_s5;
  reg                     ing_soft_s5;
  reg                     ing_fwd_s5;
  reg  [  TKN_PAIR_W-1:0] ing_pair_s5;
  reg  [      BEAT_W-1:0] ing_beat_s5;
  reg  [      WORD_W-1:0] ing_data_s5;
  reg  [TKN_Z-WORD_W-1:0] ing_block_q;

  // Codeword fields and the finished codeword
  reg  [   TKN_JOB_W-1:0] ing_job_q;
  reg  [  TKN_CODE_W-1:0] ing_code_q;
  reg  [  TKN_ONES_W-1:0] ing_ones_q;
  reg                     ing_fin_q;
  reg                     ing_fin_erased_q;
  reg  [   TKN_JOB_W-1:0] ing_fin_job_q;
  reg  [    TKN_CW_W-1:0] ing_fin_cw_q;
  reg  [   TKN_TAG_W-1:0] ing_fin_tag_q;
  reg  [  TKN_CODE_W-1:0] ing_fin_code_q;
  reg  [  TKN_ONES_W-1:0] ing_fin_ones_q;

  wire                    ing_push;
  wire                    ing_in_valid;
  wire [      WORD_W-1:0] ing_in_data;
  wire                    ing_in_last;
  wire [   TKN_TAG_W-1:0] ing_in_tid;
  wire [    TKN_CW_W-1:0] ing_in_tuser;
  wire                    ing_wait_slot;
  wire                    ing_ask;
  wire                    ing_accept;
  wire                    ing_beat_in;
  wire                    ing_first_in;
  wire                    ing_at_last;
  wire                    ing_end_in;
  wire                    ing_good_in;
  wire                    ing_long_in;
  wire                    ing_look_s2;
  wire                    ing_tag_ok;
  wire                    ing_tag_soft;
  wire                    ing_soft_s2;
  wire                    ing_fwd_s2;
  wire [ WORD_ONES_W-1:0] ing_word_ones;
  wire [  TKN_ONES_W-1:0] ing_ones_sum;
  wire [ ERASE_SUM_W-1:0] ing_erase_sum;
  wire [      WORD_W-1:0] ing_keystream;
  wire [      WORD_W-1:0] ing_word_clear;
  wire [  WORD_SEL_W-1:0] ing_word_sel;
  wire                    ing_col_valid;
  wire                    ing_hard_col_valid;
  wire [   TKN_COL_W-1:0] ing_col_index;
  wire [       TKN_Z-1:0] ing_col_data;
  wire                    ing_blk_valid;
  wire [   TKN_COL_W-1:0] ing_blk_col;
  wire [       TKN_Z-1:0] ing_blk_data;
  wire [TKN_WEIGHT_W-1:0] ing_weight;
  wire                    ing_weight_done;
  wire                    ing_syn_busy;
  wire                    ing_done;
  wire                    ing_head_opens;
  wire                    ing_next_opens;
  wire                    ing_fwd_open;
  wire                    ing_fwd_staged;

  // Take beats into a two-entry skid buffer. Ready is registered and drops
  // only when both entries may be full after this cycle, so a beat offered
  // while it is high always finds room.
  assign ing_push = s_rd_tvalid && s_rd_tready;
  assign s_rd_tready = ing_ready_q;
  assign ing_in_valid = (ing_skid_count_q != SKID_EMPTY);
  assign {ing_in_data, ing_in_last, ing_in_tid, ing_in_tuser} = ing_skid_q[ing_skid_rd_q];

  always @(*) begin
    ing_skid_count_next = ing_skid_count_q;
    if (ing_push && !ing_accept) begin
      ing_skid_count_next = ing_skid_count_q + 1'b1;
    end else if (!ing_push && ing_accept) begin
      ing_skid_count_next = ing_skid_count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ready_q      <= 1'b0;
      ing_skid_count_q <= SKID_EMPTY;
      ing_skid_rd_q    <= 1'b0;
      ing_skid_wr_q    <= 1'b0;
    end else begin
      ing_ready_q      <= (ing_skid_count_next != SKID_FULL);
      ing_skid_count_q <= ing_skid_count_next;
      if (ing_push) begin
        ing_skid_wr_q <= !ing_skid_wr_q;
      end
      if (ing_accept) begin
        ing_skid_rd_q <= !ing_skid_rd_q;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_push) begin
      ing_skid_q[ing_skid_wr_q] <= {s_rd_tdata, s_rd_tlast, s_rd_tid, s_rd_tuser};
    end
  end

  // A hard codeword waits at the last beat of its first column block until
  // its slot is held. Soft codewords never take a slot, and a slot kept from a
  // discarded codeword is reused.
  assign ing_wait_slot = (ing_beat_q == SLOT_BEAT) && !ing_skip_q && !ing_slot_q && !ing_soft_q;
  assign ing_accept = ing_in_valid && !ing_wait_slot;

  // Frame the codeword
  assign ing_beat_in = ing_accept && !ing_skip_q;
  assign ing_first_in = ing_beat_in && (ing_beat_q == FIRST_BEAT);
  assign ing_at_last = (ing_beat_q == LAST_BEAT);
  assign ing_end_in = ing_beat_in && (ing_in_last || ing_at_last);
  assign ing_long_in = ing_beat_in && ing_at_last && !ing_in_last;
  assign ing_good_in = ing_end_in && ing_at_last && ing_in_last && !ing_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_beat_q <= FIRST_BEAT;
      ing_skip_q <= 1'b0;
      ing_slot_q <= 1'b0;
      ing_tag_q  <= {TKN_TAG_W{1'b0}};
      ing_cw_q   <= {TKN_CW_W{1'b0}};
      ing_thr_q  <= {TKN_ONES_W{1'b0}};
    end else begin
      if (ing_beat_in) begin
        ing_beat_q <= ing_end_in ? FIRST_BEAT : ing_beat_q + 1'b1;
      end

      // Discard a long codeword's beats up to and including its TLAST
      if (ing_long_in) begin
        ing_skip_q <= 1'b1;
      end else if (ing_accept && ing_skip_q && ing_in_last) begin
        ing_skip_q <= 1'b0;
      end

      // A good hard codeword hands its slot on at its last beat
      if (cbm_ing_grant) begin
        ing_slot_q <= 1'b1;
      end else if (ing_good_in && !ing_soft_q) begin
        ing_slot_q <= 1'b0;
      end

      if (ing_first_in) begin
        ing_tag_q <= ing_in_tid;
        ing_cw_q  <= ing_in_tuser;
      end

      if (ing_end_in) begin
        ing_thr_q <= reg_erase_thr;
      end
    end
  end

  // Register the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s1 <= 1'b0;
      ing_first_s1 <= 1'b0;
      ing_end_s1   <= 1'b0;
      ing_good_s1  <= 1'b0;
      ing_beat_s1  <= FIRST_BEAT;
    end else begin
      ing_valid_s1 <= ing_beat_in;
      if (ing_beat_in) begin
        ing_first_s1 <= ing_first_in;
        ing_end_s1   <= ing_end_in;
        ing_good_s1  <= ing_good_in;
        ing_beat_s1  <= ing_beat_q;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_beat_in) begin
      ing_data_s1 <= ing_in_data;
    end
  end

  // Count ones on the raw data
  tkn_ing_pop #(
      .LEVELS(WORD_POP_LEVELS)
  ) u_word_pop (
      .ing_pop_bits (ing_data_s1),
      .ing_pop_count(ing_word_ones)
  );

  assign ing_ones_sum = (ing_first_s1 ? {TKN_ONES_W{1'b0}} : ing_ones_q) +
      {{(TKN_ONES_W - WORD_ONES_W) {1'b0}}, ing_word_ones};
  assign ing_erase_sum = {1'b0, ing_ones_sum} + {1'b0, ing_thr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ones_q <= {TKN_ONES_W{1'b0}};
    end else if (ing_valid_s1) begin
      ing_ones_q <= ing_ones_sum;
    end
  end

  // Report the codeword's end. A good codeword is a whole one, so its tag
  // lookup has long been taken.
  assign ing_rrs_dlv_valid = ing_valid_s1 && ing_end_s1 && ing_good_s1;
  assign ing_rrs_dlv_tag = ing_tag_q;
  assign ing_rrs_dlv_cw = ing_cw_q;
  assign ing_stream_err = ing_valid_s1 && ing_end_s1 && !ing_good_s1;

  // Keep a finished hard codeword until its weight is known
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_fin_q        <= 1'b0;
      ing_fin_erased_q <= 1'b0;
      ing_fin_job_q    <= {TKN_JOB_W{1'b0}};
      ing_fin_cw_q     <= {TKN_CW_W{1'b0}};
      ing_fin_tag_q    <= {TKN_TAG_W{1'b0}};
      ing_fin_code_q   <= {TKN_CODE_W{1'b0}};
      ing_fin_ones_q   <= {TKN_ONES_W{1'b0}};
    end else if (ing_rrs_dlv_valid && !ing_soft_q) begin
      ing_fin_q        <= 1'b1;
      ing_fin_erased_q <= (ing_erase_sum >= CW_BITS);
      ing_fin_job_q    <= ing_job_q;
      ing_fin_cw_q     <= ing_cw_q;
      ing_fin_tag_q    <= ing_tag_q;
      ing_fin_code_q   <= ing_code_q;
      ing_fin_ones_q   <= ing_ones_sum;
    end else if (ing_done) begin
      ing_fin_q <= 1'b0;
    end
  end

  // Carry the beat while the tag is looked up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s2 <= 1'b0;
      ing_first_s2 <= 1'b0;
      ing_end_s2   <= 1'b0;
      ing_good_s2  <= 1'b0;
      ing_beat_s2  <= FIRST_BEAT;
    end else begin
      ing_valid_s2 <= ing_valid_s1;
      if (ing_valid_s1) begin
        ing_first_s2 <= ing_first_s1;
        ing_end_s2   <= ing_end_s1;
        ing_good_s2  <= ing_good_s1;
        ing_beat_s2  <= ing_beat_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s1) begin
      ing_data_s2 <= ing_data_s1;
    end
  end

  // Present the tag in the cycle after the first beat and take the
  // registered result one cycle later, with the first beat in stage 2
  assign ing_rrs_tag = ing_tag_q;
  assign ing_look_s2 = ing_valid_s2 && ing_first_s2;
  assign ing_tag_ok = rrs_ing_tag_valid && rrs_ing_tag_mask[ing_cw_q] && !rrs_ing_tag_dlv[ing_cw_q];
  assign ing_tag_soft = (TKN_SOFT != 0) && rrs_ing_tag_valid &&
      (rrs_ing_tag_sense == TKN_SENSE_SOFT);

  // Soft reads, and those forwarded to the builder, for the beat in stage 2.
  // A codeword cut at its first beat carries no column and is not forwarded.
  assign ing_soft_s2 = ing_look_s2 ? ing_tag_soft : ing_soft_q;
  assign ing_fwd_s2 = ing_look_s2 ? (ing_tag_soft && ing_tag_ok && !ing_end_s2) : ing_fwd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bad_q  <= 1'b0;
      ing_soft_q <= 1'b0;
      ing_fwd_q  <= 1'b0;
      ing_job_q  <= {TKN_JOB_W{1'b0}};
      ing_code_q <= {TKN_CODE_W{1'b0}};
    end else if (ing_look_s2) begin
      ing_bad_q  <= !ing_tag_ok;
      ing_soft_q <= ing_tag_soft;
      ing_fwd_q  <= ing_tag_soft && ing_tag_ok && !ing_end_s2;
      ing_job_q  <= rrs_ing_tag_job;
      ing_code_q <= rrs_ing_tag_code;
    end
  end

  // Ask for a slot once the lookup says that an open codeword is hard and
  // none is held or asked for. The request stays up until the grant.
  assign ing_ask = ing_look_s2 && !ing_tag_soft && !ing_end_s2 && !ing_end_in &&
      (ing_beat_q != FIRST_BEAT) && !ing_slot_q && !ing_cbm_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cbm_req <= 1'b0;
    end else if (ing_ask) begin
      ing_cbm_req <= 1'b1;
    end else if (cbm_ing_grant) begin
      ing_cbm_req <= 1'b0;
    end
  end

  // Read the job's row from the registered job
  assign ing_jt_id = ing_job_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s3 <= 1'b0;
      ing_first_s3 <= 1'b0;
      ing_end_s3   <= 1'b0;
      ing_good_s3  <= 1'b0;
      ing_soft_s3  <= 1'b0;
      ing_fwd_s3   <= 1'b0;
      ing_pair_s3  <= {TKN_PAIR_W{1'b0}};
      ing_beat_s3  <= FIRST_BEAT;
    end else begin
      ing_valid_s3 <= ing_valid_s2;
      if (ing_valid_s2) begin
        ing_first_s3 <= ing_first_s2;
        ing_end_s3   <= ing_end_s2;
        ing_good_s3  <= ing_good_s2;
        ing_soft_s3  <= ing_soft_s2;
        ing_fwd_s3   <= ing_fwd_s2;
        ing_beat_s3  <= ing_beat_s2;
      end
      if (ing_look_s2) begin
        ing_pair_s3 <= rrs_ing_tag_pair;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s2) begin
      ing_data_s3 <= ing_data_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s4 <= 1'b0;
      ing_first_s4 <= 1'b0;
      ing_end_s4   <= 1'b0;
      ing_good_s4  <= 1'b0;
      ing_soft_s4  <= 1'b0;
      ing_fwd_s4   <= 1'b0;
      ing_pair_s4  <= {TKN_PAIR_W{1'b0}};
      ing_beat_s4  <= FIRST_BEAT;
    end else begin
      ing_valid_s4 <= ing_valid_s3;
      if (ing_valid_s3) begin
        ing_first_s4 <= ing_first_s3;
        ing_end_s4   <= ing_end_s3;
        ing_good_s4  <= ing_good_s3;
        ing_soft_s4  <= ing_soft_s3;
        ing_fwd_s4   <= ing_fwd_s3;
        ing_beat_s4  <= ing_beat_s3;
      end
      if (ing_valid_s3 && ing_first_s3) begin
        ing_pair_s4 <= ing_pair_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s3) begin
      ing_data_s4 <= ing_data_s3;
    end
  end

  // Descramble, seeding in stage 4. The job table answers the id of stage 3
  // from its own register, so the row is there one cycle after the id.
  tkn_scr_lfsr u_lfsr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (ing_valid_s4 && ing_first_s4),
      .seed_cw  (ing_cw_q),
      .seed_row (jt_ing_row),
      .advance  (ing_valid_s4 && !ing_first_s4),
      .keystream(ing_keystream)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s5 <= 1'b0;
      ing_first_s5 <= 1'b0;
      ing_end_s5   <= 1'b0;
      ing_good_s5  <= 1'b0;
      ing_soft_s5  <= 1'b0;
      ing_fwd_s5   <= 1'b0;
      ing_pair_s5  <= {TKN_PAIR_W{1'b0}};
      ing_beat_s5  <= FIRST_BEAT;
    end else begin
      ing_valid_s5 <= ing_valid_s4;
      if (ing_valid_s4) begin
        ing_first_s5 <= ing_first_s4;
        ing_end_s5   <= ing_end_s4;
        ing_good_s5  <= ing_good_s4;
        ing_soft_s5  <= ing_soft_s4;
        ing_fwd_s5   <= ing_fwd_s4;
        ing_beat_s5  <= ing_beat_s4;
      end
      if (ing_valid_s4 && ing_first_s4) begin
        ing_pair_s5 <= ing_pair_s4;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s4) begin
      ing_data_s5 <= ing_data_s4;
    end
  end

  assign ing_word_clear = ing_data_s5 ^ ing_keystream;

  // Assemble eight words into a column block
  assign ing_word_sel   = ing_beat_s5[WORD_SEL_W-1:0];
  assign ing_col_valid  = ing_valid_s5 && (ing_word_sel == LAST_WORD);
  assign ing_col_index  = ing_beat_s5[BEAT_W-1:WORD_SEL_W];
  assign ing_col_data   = {ing_word_clear, ing_block_q};

  genvar word;
  generate
    for (word = 0; word < TKN_BEATS_PER_COL - 1; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (ing_valid_s5 && ing_word_sel == word) begin
          ing_block_q[word*WORD_W+:WORD_W] <= ing_word_clear;
        end
      end
    end
  endgenerate

  // Forward soft column blocks; the builder takes one every 8 beats
  assign ing_sfb_col_valid = ing_col_valid && ing_fwd_s5;
  assign ing_sfb_col = ing_col_index;
  assign ing_sfb_col_data = ing_col_data;

  // Mark a forwarded codeword's start and end one stage after its column
  // blocks, so that an end always follows its last block and precedes the
  // next codeword's start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sfb_start    <= 1'b0;
      ing_sfb_pair     <= {TKN_PAIR_W{1'b0}};
      ing_sfb_end      <= 1'b0;
      ing_sfb_end_good <= 1'b0;
    end else begin
      ing_sfb_start <= ing_valid_s5 && ing_first_s5 && ing_fwd_s5;
      ing_sfb_end   <= ing_valid_s5 && ing_end_s5 && ing_fwd_s5;
      if (ing_valid_s5 && ing_first_s5) begin
        ing_sfb_pair <= ing_pair_s5;
      end
      if (ing_valid_s5 && ing_end_s5) begin
        ing_sfb_end_good <= ing_good_s5;
      end
    end
  end

  // Syndrome and weight of hard codewords only
  assign ing_hard_col_valid = ing_col_valid && !ing_soft_s5;

  tkn_ing_syn u_syn (
      .clk            (clk),
      .rst_n          (rst_n),
      .ing_col_valid  (ing_hard_col_valid),
      .ing_col_index  (ing_col_index),
      .ing_col_data   (ing_col_data),
      .ing_blk_valid  (ing_blk_valid),
      .ing_blk_col    (ing_blk_col),
      .ing_blk_data   (ing_blk_data),
      .ing_syn        (ing_bfd_syn),
      .ing_weight     (ing_weight),
      .ing_weight_done(ing_weight_done),
      .ing_syn_busy   (ing_syn_busy)
  );

  // Write the block to the slot
  assign ing_cbm_wr_en = ing_blk_valid;
  assign ing_cbm_wr_col = ing_blk_col;
  assign ing_cbm_wr_data = ing_blk_data;

  // Hand the codeword over once the last column is written and counted
  assign ing_done = ing_fin_q && ing_weight_done;
  assign ing_cbm_done_valid = ing_done;
  assign ing_cbm_done_kind = ing_fin_erased_q ? TKN_KIND_ERASED :
      (ing_weight == {TKN_WEIGHT_W{1'b0}}) ? TKN_KIND_CLEAN : TKN_KIND_DECODE;
  assign ing_cbm_done_job = ing_fin_job_q;
  assign ing_cbm_done_cw = ing_fin_cw_q;
  assign ing_cbm_done_tag = ing_fin_tag_q;
  assign ing_cbm_done_code = ing_fin_code_q;
  assign ing_cbm_done_weight = ing_weight;
  assign ing_cbm_done_ones = ing_fin_ones_q;

  // Tell the sequencer while a soft read may still be in ingest. A beat that
  // opens a codeword has no known kind until its lookup, so it counts from the
  // skid buffer on; the beat behind a waiting hard codeword's last beat is one.
  assign ing_head_opens = ing_in_valid && !ing_skip_q && (ing_beat_q == FIRST_BEAT);
  assign ing_next_opens = (ing_skid_count_q == SKID_FULL) && ing_in_last;
  assign ing_fwd_open = ing_fwd_s2 &&
      (ing_in_valid || ing_valid_s1 || ing_valid_s2 || (ing_beat_q != FIRST_BEAT));
  assign ing_fwd_staged = (ing_valid_s3 && ing_fwd_s3) || (ing_valid_s4 && ing_fwd_s4) ||
      (ing_valid_s5 && ing_fwd_s5);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rrs_soft_busy <= 1'b0;
    end else begin
      ing_rrs_soft_busy <= (TKN_SOFT != 0) && (ing_head_opens || ing_next_opens ||
          (ing_valid_s1 && ing_first_s1) || ing_fwd_open || ing_fwd_staged ||
          ing_sfb_start || ing_sfb_end);
    end
  end

  assign ing_reg_busy = ing_in_valid || (ing_beat_q != FIRST_BEAT) || ing_skip_q ||
      ing_valid_s1 || ing_valid_s2 || ing_valid_s3 || ing_valid_s4 || ing_valid_s5 ||
      ing_sfb_start || ing_sfb_end || ing_fin_q || ing_syn_busy;

endmodule
