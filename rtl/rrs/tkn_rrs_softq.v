// Soft step queue and the soft sequence
module tkn_rrs_softq (
    clk,
    rst_n,
    push_valid,
    push_ctx,
    ctx_ctrl_all,
    ctx_data_all,
    head_ctx,
    soft_start,
    end_valid,
    end_take,
    end_ctx,
    end_cw,
    end_kind,
    end_iters,
    end_corr,
    end_missing,
    end_bus_err,
    end_reads,
    end_fail,
    end_levels,
    soft_tag_code,
    soft_req_valid,
    soft_req_ready,
    soft_req_die,
    soft_req_row,
    soft_req_ptype,
    soft_req_mask,
    soft_req_offsets,
    soft_req_pair,
    soft_req_job,
    soft_rsp_valid,
    soft_rsp_fail,
    soft_rsp_dlv,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut,
    soft_res_valid,
    soft_res_kind,
    soft_res_iters,
    soft_res_bus_err,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    ing_sfb_start,
    ing_sfb_end,
    ing_rrs_soft_busy,
    reg_soft_delta,
    reg_page_levels,
    softq_busy
);

  parameter integer TKN_SOFT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer QUEUE_CNT_W = $clog2(CONTEXTS + 1);

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [CTX_W-1:0] push_ctx;
  input wire [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input wire [CONTEXTS*RD_W-1:0] ctx_data_all;
  output wire [CTX_W-1:0] head_ctx;
  output wire soft_start;
  output reg end_valid;
  input wire end_take;
  output reg [CTX_W-1:0] end_ctx;
  output reg [TKN_CW_W-1:0] end_cw;
  output reg [TKN_SOFT_RES_W-1:0] end_kind;
  output reg [TKN_ITER_W-1:0] end_iters;
  output reg [TKN_CORR_W-1:0] end_corr;
  output reg end_missing;
  output reg end_bus_err;
  output reg [TKN_READS_W-1:0] end_reads;
  output reg end_fail;
  output reg [TKN_LEVELS-1:0] end_levels;
  output reg [TKN_CODE_W-1:0] soft_tag_code;
  output wire soft_req_valid;
  input wire soft_req_ready;
  output wire [TKN_DIE_W-1:0] soft_req_die;
  output wire [TKN_ROW_W-1:0] soft_req_row;
  output wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  output wire [TKN_MASK_W-1:0] soft_req_mask;
  output wire [TKN_OFFSETS_W-1:0] soft_req_offsets;
  output wire [TKN_PAIR_W-1:0] soft_req_pair;
  output wire [TKN_JOB_W-1:0] soft_req_job;
  input wire soft_rsp_valid;
  input wire soft_rsp_fail;
  input wire soft_rsp_dlv;
  output wire rrs_cbm_sws_valid;
  input wire cbm_rrs_sws_ready;
  output wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  output wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  output wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  output wire rrs_cbm_sws_release;
  output wire rrs_sfb_conv_valid;
  input wire sfb_rrs_conv_ready;
  output wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  input wire soft_res_valid;
  input wire [TKN_RES_W-1:0] soft_res_kind;
  input wire [TKN_ITER_W-1:0] soft_res_iters;
  input wire soft_res_bus_err;
  input wire sfb_rrs_rb_valid;
  input wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input wire sfb_rrs_rb_missing;
  input wire ing_sfb_start;
  input wire ing_sfb_end;
  input wire ing_rrs_soft_busy;
  input wire [31:0] reg_soft_delta;
  input wire [31:0] reg_page_levels;
  output wire softq_busy;

  wire rrs_in_ready;
  wire [QUEUE_CNT_W-1:0] rrs_count;
  wire head_valid;
  wire [RRS_STATE_W-1:0] rrs_head_state;
  wire rrs_head_offer;
  wire rrs_head_more;
  wire [TKN_CW_W-1:0] rrs_head_cw;
  wire [TKN_CODE_W-1:0] rrs_head_code;
  reg rrs_running;
  wire lad_soft_valid;
  wire soft_lad_ready;
  wire soft_lad_done_valid;
  wire [CTX_W-1:0] soft_lad_done_ctx;
  wire [TKN_CW_W-1:0] soft_lad_done_cw;
  wire [TKN_SOFT_RES_W-1:0] soft_lad_done_kind;
  wire [TKN_ITER_W-1:0] soft_lad_done_iters;
  wire [TKN_CORR_W-1:0] soft_lad_done_corr;
  wire soft_lad_done_missing;
  wire soft_lad_done_bus_err;
  wire [TKN_READS_W-1:0] soft_lad_done_reads;
  wire soft_lad_done_fail;
  wire [TKN_LEVELS-1:0] soft_lad_done_levels;

  // Contexts queue in the order they reach the soft step
  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_soft_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (rrs_in_ready),
      .in_data  (push_ctx),
      .out_valid(head_valid),
      .out_ready(head_valid && !rrs_head_more),
      .out_data (head_ctx),
      .count    (rrs_count)
  );

  // The head context offers its prepared codeword. A context in the queue is in the
  // soft step until its last failing codeword has ended.
  assign rrs_head_state = ctx_ctrl_all[head_ctx*RC_W+RC_STATE+:RRS_STATE_W];
  assign rrs_head_offer = (rrs_head_state == RRS_ST_SOFT) && ctx_ctrl_all[head_ctx*RC_W+RC_PREP];
  assign rrs_head_more = ctx_ctrl_all[head_ctx*RC_W+RC_BUSY] &&
      (ctx_ctrl_all[head_ctx*RC_W+RC_FAIL+:TKN_MASK_W] != 8'd0) && (rrs_head_state == RRS_ST_SOFT);
  assign rrs_head_cw = ctx_data_all[head_ctx*RD_W+RD_SOFT_CW+:TKN_CW_W];
  assign rrs_head_code = {
    {(TKN_CODE_W - RRS_SET_W) {1'b0}}, ctx_data_all[head_ctx*RD_W+RD_CENTRE_CODE+:RRS_SET_W]
  };

  // A start is offered only while no sequence runs and no end waits, so an end can
  // never withdraw an offered start
  assign lad_soft_valid = head_valid && rrs_head_offer && !rrs_running && !end_valid;
  assign soft_start = lad_soft_valid && soft_lad_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_running   <= 1'b0;
      soft_tag_code <= TKN_CODE_DEFAULT;
      end_valid     <= 1'b0;
      end_ctx       <= {CTX_W{1'b0}};
      end_cw        <= {TKN_CW_W{1'b0}};
      end_kind      <= TKN_SOFT_NO_DECODE;
      end_iters     <= {TKN_ITER_W{1'b0}};
      end_corr      <= {TKN_CORR_W{1'b0}};
      end_missing   <= 1'b0;
      end_bus_err   <= 1'b0;
      end_reads     <= {TKN_READS_W{1'b0}};
      end_fail      <= 1'b0;
      end_levels    <= {TKN_LEVELS{1'b0}};
    end else begin
      if (soft_start) begin
        rrs_running   <= 1'b1;
        soft_tag_code <= rrs_head_code;
      end
      if (soft_lad_done_valid) begin
        rrs_running <= 1'b0;
        end_valid   <= 1'b1;
        end_ctx     <= soft_lad_done_ctx;
        end_cw      <= soft_lad_done_cw;
        end_kind    <= soft_lad_done_kind;
        end_iters   <= soft_lad_done_iters;
        end_corr    <= soft_lad_done_corr;
        end_missing <= soft_lad_done_missing;
        end_bus_err <= soft_lad_done_bus_err;
        end_reads   <= soft_lad_done_reads;
        end_fail    <= soft_lad_done_fail;
        end_levels  <= soft_lad_done_levels;
      end else if (end_take) begin
        end_valid <= 1'b0;
      end
    end
  end

  assign softq_busy = head_valid || rrs_running || end_valid;

  // Soft sequence, or nothing in the build without the soft decoder
  generate
    if (TKN_SOFT != 0) begin : g_soft
      tkn_rrs_soft #(
          .CONTEXTS(CONTEXTS)
      ) u_soft (
          .clk(clk),
          .rst_n(rst_n),
          .lad_soft_valid(lad_soft_valid),
          .soft_lad_ready(soft_lad_ready),
          .lad_soft_ctx(head_ctx),
          .lad_soft_job(ctx_data_all[head_ctx*RD_W+RD_JOB+:TKN_JOB_W]),
          .lad_soft_cw(rrs_head_cw),
          .lad_soft_die(ctx_data_all[head_ctx*RD_W+RD_DIE+:TKN_DIE_W]),
          .lad_soft_row(ctx_data_all[head_ctx*RD_W+RD_ROW+:TKN_ROW_W]),
          .lad_soft_ptype(ctx_data_all[head_ctx*RD_W+RD_PTYPE+:TKN_PTYPE_W]),
          .lad_soft_code(rrs_head_code),
          .lad_soft_offsets(ctx_data_all[head_ctx*RD_W+RD_WORK+:TKN_OFFSETS_W]),
          .lad_soft_pairs(ctx_data_all[head_ctx*RD_W+RD_PAIRS+:2]),
          .lad_soft_lut(ctx_data_all[head_ctx*RD_W+RD_LUT+:TKN_LUT_W]),
          .lad_soft_reads       (ctx_ctrl_all[head_ctx*RC_W+RC_READS+rrs_head_cw*TKN_READS_W+:TKN_READS_W]),
          .soft_req_valid(soft_req_valid),
          .soft_req_ready(soft_req_ready),
          .soft_req_die(soft_req_die),
          .soft_req_row(soft_req_row),
          .soft_req_ptype(soft_req_ptype),
          .soft_req_mask(soft_req_mask),
          .soft_req_offsets(soft_req_offsets),
          .soft_req_pair(soft_req_pair),
          .soft_req_job(soft_req_job),
          .soft_rsp_valid(soft_rsp_valid),
          .soft_rsp_fail(soft_rsp_fail),
          .soft_rsp_dlv(soft_rsp_dlv),
          .rrs_cbm_sws_valid(rrs_cbm_sws_valid),
          .cbm_rrs_sws_ready(cbm_rrs_sws_ready),
          .rrs_cbm_sws_job(rrs_cbm_sws_job),
          .rrs_cbm_sws_cw(rrs_cbm_sws_cw),
          .rrs_cbm_sws_code(rrs_cbm_sws_code),
          .rrs_cbm_sws_release(rrs_cbm_sws_release),
          .rrs_sfb_conv_valid(rrs_sfb_conv_valid),
          .sfb_rrs_conv_ready(sfb_rrs_conv_ready),
          .rrs_sfb_conv_lut(rrs_sfb_conv_lut),
          .soft_res_valid(soft_res_valid),
          .soft_res_kind(soft_res_kind),
          .soft_res_iters(soft_res_iters),
          .soft_res_bus_err(soft_res_bus_err),
          .sfb_rrs_rb_valid(sfb_rrs_rb_valid),
          .sfb_rrs_rb_corr(sfb_rrs_rb_corr),
          .sfb_rrs_rb_missing(sfb_rrs_rb_missing),
          .ing_sfb_start(ing_sfb_start),
          .ing_sfb_end(ing_sfb_end),
          .ing_rrs_soft_busy(ing_rrs_soft_busy),
          .reg_soft_delta(reg_soft_delta),
          .reg_page_levels(reg_page_levels),
          .soft_lad_done_valid(soft_lad_done_valid),
          .soft_lad_done_ctx(soft_lad_done_ctx),
          .soft_lad_done_cw(soft_lad_done_cw),
          .soft_lad_done_kind(soft_lad_done_kind),
          .soft_lad_done_iters(soft_lad_done_iters),
          .soft_lad_done_corr(soft_lad_done_corr),
          .soft_lad_done_missing(soft_lad_done_missing),
          .soft_lad_done_bus_err(soft_lad_done_bus_err),
          .soft_lad_done_reads(soft_lad_done_reads),
          .soft_lad_done_fail(soft_lad_done_fail),
          .soft_lad_done_levels(soft_lad_done_levels)
      );
    end else begin : g_no_soft
      assign soft_lad_ready        = 1'b0;
      assign soft_req_valid        = 1'b0;
      assign soft_req_die          = {TKN_DIE_W{1'b0}};
      assign soft_req_row          = {TKN_ROW_W{1'b0}};
      assign soft_req_ptype        = {TKN_PTYPE_W{1'b0}};
      assign soft_req_mask         = {TKN_MASK_W{1'b0}};
      assign soft_req_offsets      = {TKN_OFFSETS_W{1'b0}};
      assign soft_req_pair         = {TKN_PAIR_W{1'b0}};
      assign soft_req_job          = {TKN_JOB_W{1'b0}};
      assign rrs_cbm_sws_valid     = 1'b0;
      assign rrs_cbm_sws_job       = {TKN_JOB_W{1'b0}};
      assign rrs_cbm_sws_cw        = {TKN_CW_W{1'b0}};
      assign rrs_cbm_sws_code      = TKN_CODE_NONE;
      assign rrs_cbm_sws_release   = 1'b0;
      assign rrs_sfb_conv_valid    = 1'b0;
      assign rrs_sfb_conv_lut      = {TKN_LUT_W{1'b0}};
      assign soft_lad_done_valid   = 1'b0;
      assign soft_lad_done_ctx     = 3'd0;
      assign soft_lad_done_cw      = {TKN_CW_W{1'b0}};
      assign soft_lad_done_kind    = TKN_SOFT_NO_DECODE;
      assign soft_lad_done_iters   = {TKN_ITER_W{1'b0}};
      assign soft_lad_done_corr    = {TKN_CORR_W{1'b0}};
      assign soft_lad_done_missing = 1'b0;
      assign soft_lad_done_bus_err = 1'b0;
      assign soft_lad_done_reads   = {TKN_READS_W{1'b0}};
      assign soft_lad_done_fail    = 1'b0;
      assign soft_lad_done_levels  = {TKN_LEVELS{1'b0}};

      wire rrs_unused_soft_inputs;
      assign rrs_unused_soft_inputs = ^{cbm_rrs_sws_ready, sfb_rrs_conv_ready, sfb_rrs_rb_valid,
                                    sfb_rrs_rb_corr, sfb_rrs_rb_missing, ing_sfb_start, ing_sfb_end, ing_rrs_soft_busy, reg_soft_delta, reg_page_levels,
                                    soft_req_ready, soft_rsp_valid, soft_rsp_fail, soft_rsp_dlv,
                                    soft_res_valid, soft_res_kind, soft_res_iters, soft_res_bus_err,
                                    lad_soft_valid, rrs_head_cw};
    end
  endgenerate

  wire rrs_unused_softq;
  assign rrs_unused_softq = ^{rrs_in_ready, rrs_count};

endmodule
