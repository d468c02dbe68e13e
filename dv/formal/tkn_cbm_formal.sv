// Buffer manager proof harness

module tkn_cbm_formal (
    clk,
    rst_n,
    ing_cbm_req,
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
    bfd_cbm_rx_rd_en,
    bfd_cbm_rx_rd_col,
    bfd_cbm_dec_rd_en,
    bfd_cbm_dec_rd_col,
    bfd_cbm_dec_wr_en,
    bfd_cbm_dec_wr_col,
    bfd_cbm_dec_wr_data,
    bfd_cbm_done,
    bfd_cbm_done_ok,
    bfd_cbm_done_iters,
    bfd_cbm_done_corr,
    rrs_cbm_sws_valid,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    sfb_cbm_conv_done,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    lsd_cbm_rd_sign,
    sfb_cbm_rb_done,
    out_cbm_ready,
    out_cbm_rd_en,
    out_cbm_rd_col,
    out_cbm_free,
    out_cbm_free_rb,
    env_end_good
);

  `include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ing_cbm_req;
  input logic ing_cbm_wr_en;
  input logic [TKN_COL_W-1:0] ing_cbm_wr_col;
  input logic [TKN_Z-1:0] ing_cbm_wr_data;
  input logic ing_cbm_done_valid;
  input logic [TKN_KIND_W-1:0] ing_cbm_done_kind;
  input logic [TKN_JOB_W-1:0] ing_cbm_done_job;
  input logic [TKN_CW_W-1:0] ing_cbm_done_cw;
  input logic [TKN_TAG_W-1:0] ing_cbm_done_tag;
  input logic [TKN_CODE_W-1:0] ing_cbm_done_code;
  input logic [TKN_WEIGHT_W-1:0] ing_cbm_done_weight;
  input logic [TKN_ONES_W-1:0] ing_cbm_done_ones;
  input logic bfd_cbm_rx_rd_en;
  input logic [TKN_COL_W-1:0] bfd_cbm_rx_rd_col;
  input logic bfd_cbm_dec_rd_en;
  input logic [TKN_COL_W-1:0] bfd_cbm_dec_rd_col;
  input logic bfd_cbm_dec_wr_en;
  input logic [TKN_COL_W-1:0] bfd_cbm_dec_wr_col;
  input logic [TKN_Z-1:0] bfd_cbm_dec_wr_data;
  input logic bfd_cbm_done;
  input logic bfd_cbm_done_ok;
  input logic [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  input logic [TKN_CORR_W-1:0] bfd_cbm_done_corr;
  input logic rrs_cbm_sws_valid;
  input logic [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  input logic [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  input logic [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  input logic rrs_cbm_sws_release;
  input logic sfb_cbm_conv_done;
  input logic lsd_cbm_done;
  input logic lsd_cbm_done_ok;
  input logic [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  input logic [TKN_Z-1:0] lsd_cbm_rd_sign;
  input logic sfb_cbm_rb_done;
  input logic out_cbm_ready;
  input logic out_cbm_rd_en;
  input logic [TKN_COL_W-1:0] out_cbm_rd_col;
  input logic out_cbm_free;
  input logic out_cbm_free_rb;

  // Good end of the codeword that ingest is receiving
  input logic env_end_good;

  logic cbm_ing_grant;
  logic cbm_bfd_start;
  logic cbm_bfd_copy;
  logic [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  logic [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  logic [TKN_Z-1:0] cbm_bfd_dec_rd_data;
  logic cbm_rrs_sws_ready;
  logic cbm_lsd_start;
  logic cbm_lsd_rd_en;
  logic [TKN_COL_W-1:0] cbm_lsd_rd_col;
  logic cbm_sfb_rb_start;
  logic [TKN_SWS_W-1:0] cbm_sws_owner;
  logic cbm_out_valid;
  logic cbm_out_soft;
  logic [TKN_KIND_W-1:0] cbm_out_kind;
  logic cbm_out_dec_ok;
  logic [TKN_JOB_W-1:0] cbm_out_job;
  logic [TKN_CW_W-1:0] cbm_out_cw;
  logic [TKN_TAG_W-1:0] cbm_out_tag;
  logic [TKN_CODE_W-1:0] cbm_out_code;
  logic [TKN_ITER_W-1:0] cbm_out_iters;
  logic [TKN_CORR_W-1:0] cbm_out_corr;
  logic [TKN_WEIGHT_W-1:0] cbm_out_weight;
  logic [TKN_ONES_W-1:0] cbm_out_ones;
  logic [TKN_Z-1:0] cbm_out_rd_data;

  tkn_cbm u_cbm (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .cbm_bfd_start      (cbm_bfd_start),
      .cbm_bfd_copy       (cbm_bfd_copy),
      .cbm_bfd_weight     (cbm_bfd_weight),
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
      .bfd_cbm_done_corr  (bfd_cbm_done_corr),
      .rrs_cbm_sws_valid  (rrs_cbm_sws_valid),
      .cbm_rrs_sws_ready  (cbm_rrs_sws_ready),
      .rrs_cbm_sws_job    (rrs_cbm_sws_job),
      .rrs_cbm_sws_cw     (rrs_cbm_sws_cw),
      .rrs_cbm_sws_code   (rrs_cbm_sws_code),
      .rrs_cbm_sws_release(rrs_cbm_sws_release),
      .sfb_cbm_conv_done  (sfb_cbm_conv_done),
      .cbm_lsd_start      (cbm_lsd_start),
      .lsd_cbm_done       (lsd_cbm_done),
      .lsd_cbm_done_ok    (lsd_cbm_done_ok),
      .lsd_cbm_done_iters (lsd_cbm_done_iters),
      .cbm_lsd_rd_en      (cbm_lsd_rd_en),
      .cbm_lsd_rd_col     (cbm_lsd_rd_col),
      .lsd_cbm_rd_sign    (lsd_cbm_rd_sign),
      .cbm_sfb_rb_start   (cbm_sfb_rb_start),
      .sfb_cbm_rb_done    (sfb_cbm_rb_done),
      .cbm_sws_owner      (cbm_sws_owner),
      .cbm_out_valid      (cbm_out_valid),
      .out_cbm_ready      (out_cbm_ready),
      .cbm_out_soft       (cbm_out_soft),
      .cbm_out_kind       (cbm_out_kind),
      .cbm_out_dec_ok     (cbm_out_dec_ok),
      .cbm_out_job        (cbm_out_job),
      .cbm_out_cw         (cbm_out_cw),
      .cbm_out_tag        (cbm_out_tag),
      .cbm_out_code       (cbm_out_code),
      .cbm_out_iters      (cbm_out_iters),
      .cbm_out_corr       (cbm_out_corr),
      .cbm_out_weight     (cbm_out_weight),
      .cbm_out_ones       (cbm_out_ones),
      .out_cbm_rd_en      (out_cbm_rd_en),
      .out_cbm_rd_col     (out_cbm_rd_col),
      .cbm_out_rd_data    (cbm_out_rd_data),
      .out_cbm_free       (out_cbm_free),
      .out_cbm_free_rb    (out_cbm_free_rb)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Ingest holds a receiving slot from its grant to a good end, and a
  // finished codeword from that end to its done. A request stays up until
  // its grant and is made only without a receiving slot.
  logic ing_receiving;
  logic ing_ended;
  logic decoder_running;
  logic output_holding;
  logic ing_asking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_receiving   <= 1'b0;
      ing_asking      <= 1'b0;
      ing_ended       <= 1'b0;
      decoder_running <= 1'b0;
      output_holding  <= 1'b0;
    end else begin
      ing_asking <= ing_cbm_req && !cbm_ing_grant;
      if (cbm_ing_grant) begin
        ing_receiving <= 1'b1;
      end else if (env_end_good) begin
        ing_receiving <= 1'b0;
      end
      if (env_end_good) begin
        ing_ended <= 1'b1;
      end else if (ing_cbm_done_valid) begin
        ing_ended <= 1'b0;
      end
      if (cbm_bfd_start) begin
        decoder_running <= 1'b1;
      end else if (bfd_cbm_done) begin
        decoder_running <= 1'b0;
      end
      if (cbm_out_valid && out_cbm_ready) begin
        output_holding <= 1'b1;
      end else if (out_cbm_free) begin
        output_holding <= 1'b0;
      end
    end
  end

  // Neighbour units follow their interface rules
  always @(*) begin
    if (rst_n) begin
      assume (!ing_cbm_req || !ing_receiving);
      assume (!ing_asking || ing_cbm_req);
      assume (!env_end_good || (ing_receiving && (!ing_ended || ing_cbm_done_valid)));
      assume (!ing_cbm_done_valid || ing_ended);
      assume (!bfd_cbm_done || decoder_running);
      assume (!out_cbm_free || output_holding);
      assume (!out_cbm_free_rb || out_cbm_free);
      assume (!rrs_cbm_sws_release || (cbm_sws_owner == TKN_SWS_BUILD && !sfb_cbm_conv_done));
      assume (!sfb_cbm_conv_done || cbm_sws_owner == TKN_SWS_BUILD);
      assume (!lsd_cbm_done || cbm_sws_owner == TKN_SWS_DECODE);
      assume (!sfb_cbm_rb_done || cbm_sws_owner == TKN_SWS_READBACK);
    end
  end

endmodule
