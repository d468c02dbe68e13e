// Hard datapath: ingest and bit-flipping decoder
module tkn_hdp (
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
    reg_bf_thr_wr_en,
    reg_bf_thr_wr_idx,
    reg_bf_thr_wr_data,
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
    ing_sfb_start,
    ing_sfb_pair,
    ing_sfb_col_valid,
    ing_sfb_col,
    ing_sfb_col_data,
    ing_sfb_end,
    ing_sfb_end_good,
    ing_rrs_soft_busy,
    ing_reg_busy,
    ing_stream_err,
    cbm_bfd_start,
    cbm_bfd_copy,
    cbm_bfd_weight,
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

  parameter integer TKN_SOFT = 1;

  `include "tkn_defs.vh"

  localparam integer WORD_W = 16;
  localparam integer THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;

  input wire clk;
  input wire rst_n;

  // Channel read stream
  input wire s_rd_tvalid;
  output wire s_rd_tready;
  input wire [WORD_W-1:0] s_rd_tdata;
  input wire s_rd_tlast;
  input wire [TKN_TAG_W-1:0] s_rd_tid;
  input wire [TKN_CW_W-1:0] s_rd_tuser;

  // Read tags and deliveries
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
  input wire reg_bf_thr_wr_en;
  input wire [TKN_THR_IDX_W-1:0] reg_bf_thr_wr_idx;
  input wire [TKN_THR_ENTRY_W-1:0] reg_bf_thr_wr_data;

  // Hard slot writes
  output wire ing_cbm_req;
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

  // Soft reads
  output wire ing_sfb_start;
  output wire [TKN_PAIR_W-1:0] ing_sfb_pair;
  output wire ing_sfb_col_valid;
  output wire [TKN_COL_W-1:0] ing_sfb_col;
  output wire [TKN_Z-1:0] ing_sfb_col_data;
  output wire ing_sfb_end;
  output wire ing_sfb_end_good;
  output wire ing_rrs_soft_busy;

  // Status
  output wire ing_reg_busy;
  output wire ing_stream_err;

  // Decoder start and slot access
  input wire cbm_bfd_start;
  input wire cbm_bfd_copy;
  input wire [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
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

  // The syndrome of a whole codeword passes from ingest to the decoder in
  // one cycle, so both units are placed as one block to keep it off pins.
  wire [TKN_SYN_BITS-1:0] ing_bfd_syn;

  // The decoder's own copy of the threshold table
  wire [THR_TABLE_W-1:0] bfd_thr_table;

  // The buffer manager tracks decoder occupancy itself, so the decoder's busy
  // flag stays inside the block
  wire bfd_busy_unused;

  // Channel read stream ingest
  tkn_ing #(
      .TKN_SOFT(TKN_SOFT)
  ) u_ing (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rd_tvalid        (s_rd_tvalid),
      .s_rd_tready        (s_rd_tready),
      .s_rd_tdata         (s_rd_tdata),
      .s_rd_tlast         (s_rd_tlast),
      .s_rd_tid           (s_rd_tid),
      .s_rd_tuser         (s_rd_tuser),
      .ing_rrs_tag        (ing_rrs_tag),
      .rrs_ing_tag_valid  (rrs_ing_tag_valid),
      .rrs_ing_tag_job    (rrs_ing_tag_job),
      .rrs_ing_tag_mask   (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv    (rrs_ing_tag_dlv),
      .rrs_ing_tag_code   (rrs_ing_tag_code),
      .rrs_ing_tag_sense  (rrs_ing_tag_sense),
      .rrs_ing_tag_pair   (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid  (ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag    (ing_rrs_dlv_tag),
      .ing_rrs_dlv_cw     (ing_rrs_dlv_cw),
      .ing_jt_id          (ing_jt_id),
      .jt_ing_row         (jt_ing_row),
      .reg_erase_thr      (reg_erase_thr),
      .ing_cbm_req        (ing_cbm_req),
      .cbm_ing_grant      (cbm_ing_grant),
      .ing_cbm_wr_en      (ing_cbm_wr_en),
      .ing_cbm_wr_col     (ing_cbm_wr_col),
      .ing_cbm_wr_data    (ing_cbm_wr_data),
      .ing_cbm_done_valid (ing_cbm_done_valid),
      .ing_cbm_done_kind  (ing_cbm_done_kind),
      .ing_cbm_done_job   (ing_cbm_done_job),
      .ing_cbm_done_cw    (ing_cbm_done_cw),
      .ing_cbm_done_tag   (ing_cbm_done_tag),
      .ing_cbm_done_code  (ing_cbm_done_code),
      .ing_cbm_done_weight(ing_cbm_done_weight),
      .ing_cbm_done_ones  (ing_cbm_done_ones),
      .ing_bfd_syn        (ing_bfd_syn),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_pair       (ing_sfb_pair),
      .ing_sfb_col_valid  (ing_sfb_col_valid),
      .ing_sfb_col        (ing_sfb_col),
      .ing_sfb_col_data   (ing_sfb_col_data),
      .ing_sfb_end        (ing_sfb_end),
      .ing_sfb_end_good   (ing_sfb_end_good),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .ing_reg_busy       (ing_reg_busy),
      .ing_stream_err     (ing_stream_err)
  );

  // Threshold table, written as tkn_reg passes each APB write on
  tkn_bfd_thr u_bfd_thr (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_bf_thr_wr_en  (reg_bf_thr_wr_en),
      .reg_bf_thr_wr_idx (reg_bf_thr_wr_idx),
      .reg_bf_thr_wr_data(reg_bf_thr_wr_data),
      .bfd_thr_table     (bfd_thr_table)
  );

  // Bit-flipping decoder
  tkn_bfd u_bfd (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_bfd_start      (cbm_bfd_start),
      .cbm_bfd_copy       (cbm_bfd_copy),
      .cbm_bfd_weight     (cbm_bfd_weight),
      .ing_bfd_syn        (ing_bfd_syn),
      .reg_bf_thr         (bfd_thr_table),
      .bfd_busy           (bfd_busy_unused),
      .bfd_cbm_rx_rd_en   (bfd_cbm_rx_rd_en),
      .bfd_cbm_rx_rd_col  (bfd_cbm_rx_rd_col),
      .cbm_bfd_rx_rd_data (cbm_bfd_rx_rd_data),
      .bfd_cbm_dec_rd_en  (bfd_cbm_dec_rd_en),
      .bfd_cbm_dec_rd_col (bfd_cbm_dec_rd_col),
      .cbm_bfd_dec_rd_data(cbm_bfd_dec_rd_data),
      .bfd_cbm_dec_wr_en  (bfd_cbm_dec_wr_en),
      .bfd_cbm_dec_wr_col (bfd_cbm_dec_wr_col),
      .bfd_cbm_dec_wr_data(bfd_cbm_dec_wr_data),
      .bfd_cbm_done       (bfd_cbm_done),
      .bfd_cbm_done_ok    (bfd_cbm_done_ok),
      .bfd_cbm_done_iters (bfd_cbm_done_iters),
      .bfd_cbm_done_corr  (bfd_cbm_done_corr)
  );

endmodule
