// Recovery ladder: context table, engine and the units it drives
module tkn_rrs_lad (
    clk,
    rst_n,
    alloc_push,
    alloc_first,
    alloc_job,
    alloc_die,
    alloc_row,
    alloc_ptype,
    alloc_mask,
    alloc_lut,
    alloc_pairs,
    alloc_results,
    alloc_set,
    alloc_take,
    alloc_first_q,
    rec_grant,
    look_ctx,
    rsp_valid,
    rsp_ctx,
    rsp_fail,
    rsp_dlv,
    out_rrs_res_valid,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    out_rrs_res_weight,
    out_rrs_res_ones,
    out_rrs_res_soft,
    res_hard_take,
    soft_req_ready,
    soft_rsp_valid,
    soft_rsp_fail,
    soft_rsp_dlv,
    cbm_rrs_sws_ready,
    sfb_rrs_conv_ready,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    ing_sfb_start,
    ing_sfb_end,
    ing_rrs_soft_busy,
    rrs_retry_rd_en,
    rrs_retry_rd_idx,
    reg_retry_rd_data,
    reg_retry_commit_pending,
    rrs_retry_commit_take,
    reg_retry_commit,
    reg_rlt_flush,
    reg_rlt_flush_die,
    reg_rr_split,
    reg_page_levels,
    reg_soft_delta,
    rlt_rrs_lu_ready,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    rlt_rrs_up_ready,
    cpl_take,
    ctx_free_found,
    rec_valid,
    rec_ctx,
    rec_mask,
    rec_offsets,
    rec_die,
    rec_row,
    rec_ptype,
    rec_job,
    look_code,
    rrs_out_res_ready,
    res_hard_valid,
    res_kind,
    res_job,
    res_cw,
    res_code,
    res_iters,
    res_corr,
    res_decoded,
    res_bus_err,
    res_weight,
    res_ones,
    soft_req_valid,
    soft_req_die,
    soft_req_row,
    soft_req_ptype,
    soft_req_mask,
    soft_req_offsets,
    soft_req_pair,
    soft_req_job,
    soft_tag_code,
    rrs_cbm_sws_valid,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    rrs_sfb_conv_valid,
    rrs_sfb_conv_lut,
    rrs_reg_learned,
    rrs_rlt_lu_valid,
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rrs_rlt_up_valid,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    rrs_rlt_up_code,
    cpl_valid,
    cpl_record,
    rctx_busy,
    lad_busy
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam integer QUEUE_CNT_W = $clog2(CONTEXTS + 1);

  input wire clk;
  input wire rst_n;
  input wire alloc_push;
  input wire alloc_first;
  input wire [TKN_JOB_W-1:0] alloc_job;
  input wire [TKN_DIE_W-1:0] alloc_die;
  input wire [TKN_ROW_W-1:0] alloc_row;
  input wire [TKN_PTYPE_W-1:0] alloc_ptype;
  input wire [TKN_MASK_W-1:0] alloc_mask;
  input wire [TKN_LUT_W-1:0] alloc_lut;
  input wire [1:0] alloc_pairs;
  input wire [RF_W-1:0] alloc_results;
  input wire [RS_W-1:0] alloc_set;
  output wire alloc_take;
  output wire alloc_first_q;
  input wire rec_grant;
  input wire [CTX_W-1:0] look_ctx;
  input wire rsp_valid;
  input wire [CTX_W-1:0] rsp_ctx;
  input wire rsp_fail;
  input wire [TKN_MASK_W-1:0] rsp_dlv;
  input wire out_rrs_res_valid;
  input wire [TKN_RES_W-1:0] out_rrs_res_kind;
  input wire [TKN_JOB_W-1:0] out_rrs_res_job;
  input wire [TKN_CW_W-1:0] out_rrs_res_cw;
  input wire [TKN_CODE_W-1:0] out_rrs_res_code;
  input wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  input wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  input wire out_rrs_res_decoded;
  input wire out_rrs_res_bus_err;
  input wire [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  input wire [TKN_ONES_W-1:0] out_rrs_res_ones;
  input wire out_rrs_res_soft;
  input wire res_hard_take;
  input wire soft_req_ready;
  input wire soft_rsp_valid;
  input wire soft_rsp_fail;
  input wire soft_rsp_dlv;
  input wire cbm_rrs_sws_ready;
  input wire sfb_rrs_conv_ready;
  input wire sfb_rrs_rb_valid;
  input wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input wire sfb_rrs_rb_missing;
  input wire ing_sfb_start;
  input wire ing_sfb_end;
  input wire ing_rrs_soft_busy;
  output wire rrs_retry_rd_en;
  output wire [3:0] rrs_retry_rd_idx;
  input wire [TKN_OFFSETS_W-1:0] reg_retry_rd_data;
  input wire reg_retry_commit_pending;
  output wire rrs_retry_commit_take;
  input wire reg_retry_commit;
  input wire reg_rlt_flush;
  input wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  input wire [31:0] reg_rr_split;
  input wire [31:0] reg_page_levels;
  input wire [31:0] reg_soft_delta;
  input wire rlt_rrs_lu_ready;
  input wire rlt_rrs_lu_resp;
  input wire rlt_rrs_lu_hit;
  input wire [TKN_RLT_CODE_W-1:0] rlt_rrs_lu_code;
  input wire rlt_rrs_up_ready;
  input wire cpl_take;
  output wire ctx_free_found;
  output wire rec_valid;
  output wire [CTX_W-1:0] rec_ctx;
  output wire [TKN_MASK_W-1:0] rec_mask;
  output wire [TKN_OFFSETS_W-1:0] rec_offsets;
  output wire [TKN_DIE_W-1:0] rec_die;
  output wire [TKN_ROW_W-1:0] rec_row;
  output wire [TKN_PTYPE_W-1:0] rec_ptype;
  output wire [TKN_JOB_W-1:0] rec_job;
  output wire [TKN_CODE_W-1:0] look_code;
  output wire rrs_out_res_ready;
  output wire res_hard_valid;
  output wire [TKN_RES_W-1:0] res_kind;
  output wire [TKN_JOB_W-1:0] res_job;
  output wire [TKN_CW_W-1:0] res_cw;
  output wire [TKN_CODE_W-1:0] res_code;
  output wire [TKN_ITER_W-1:0] res_iters;
  output wire [TKN_CORR_W-1:0] res_corr;
  output wire res_decoded;
  output wire res_bus_err;
  output wire [TKN_WEIGHT_W-1:0] res_weight;
  output wire [TKN_ONES_W-1:0] res_ones;
  output wire soft_req_valid;
  output wire [TKN_DIE_W-1:0] soft_req_die;
  output wire [TKN_ROW_W-1:0] soft_req_row;
  output wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  output wire [TKN_MASK_W-1:0] soft_req_mask;
  output wire [TKN_OFFSETS_W-1:0] soft_req_offsets;
  output wire [TKN_PAIR_W-1:0] soft_req_pair;
  output wire [TKN_JOB_W-1:0] soft_req_job;
  output wire [TKN_CODE_W-1:0] soft_tag_code;
  output wire rrs_cbm_sws_valid;
  output wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  output wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  output wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  output wire rrs_cbm_sws_release;
  output wire rrs_sfb_conv_valid;
  output wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  output wire [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;
  output wire rrs_rlt_lu_valid;
  output wire [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  output wire [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  output wire rrs_rlt_up_valid;
  output wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  output wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  output wire [TKN_RLT_CODE_W-1:0] rrs_rlt_up_code;
  output wire cpl_valid;
  output wire [RRS_CPL_W-1:0] cpl_record;
  output reg [3:0] rctx_busy;
  output wire lad_busy;

  // Context table, its fields per context and its read ports
  wire [CONTEXTS*RC_W-1:0] rrs_ctx_ctrl_all;
  wire [CONTEXTS*RD_W-1:0] rrs_ctx_data_all;
  wire [CONTEXTS*RS_W-1:0] rrs_ctx_set_all;
  wire [TKN_PTYPE_W-1:0] rrs_rsp_ptype;
  wire [RS_W-1:0] rrs_rsp_set;
  wire [RS_W-1:0] rrs_set_s2;
  wire [CONTEXTS-1:0] rrs_ctx_busy;
  wire [CONTEXTS-1:0] rrs_ctx_open;
  wire [CONTEXTS*TKN_DIE_W-1:0] rrs_ctx_die_all;
  wire [CONTEXTS*TKN_ROW_W-1:0] rrs_ctx_row_all;
  wire [CONTEXTS*TKN_JOB_W-1:0] rrs_ctx_job_all;
  reg rrs_ctx_free_found;
  reg [CTX_W-1:0] rrs_ctx_free;

  // Allocation waiting for the engine
  wire rrs_alloc_take;
  reg rrs_alloc_valid;
  reg [CTX_W-1:0] rrs_alloc_ctx;
  reg rrs_alloc_first;
  reg [TKN_JOB_W-1:0] rrs_alloc_job;
  reg [TKN_DIE_W-1:0] rrs_alloc_die;
  reg [TKN_ROW_W-1:0] rrs_alloc_row;
  reg [TKN_PTYPE_W-1:0] rrs_alloc_ptype;
  reg [TKN_MASK_W-1:0] rrs_alloc_mask;
  reg [TKN_LUT_W-1:0] rrs_alloc_lut;
  reg [1:0] rrs_alloc_pairs;

  // Recovery requests, waiting in context order
  wire rrs_reqq_busy;
  wire [TKN_OFFSETS_W-1:0] rrs_rec_full;
  reg [TKN_OFFSETS_W-1:0] rrs_rec_mask;
  integer level_index;

  // Responses waiting for the engine
  wire rrs_rspq_ready;
  wire rrs_rspq_valid;
  wire [CTX_W-1:0] rrs_rspq_ctx;
  wire rrs_rspq_fail;
  wire [TKN_MASK_W-1:0] rrs_rspq_dlv;
  wire [QUEUE_CNT_W-1:0] rrs_rspq_count;

  // Outcome stage
  reg rrs_res_v;
  reg [TKN_RES_W-1:0] rrs_res_kind;
  reg [TKN_JOB_W-1:0] rrs_res_job;
  reg [TKN_CW_W-1:0] rrs_res_cw;
  reg [TKN_CODE_W-1:0] rrs_res_code;
  reg [TKN_ITER_W-1:0] rrs_res_iters;
  reg [TKN_CORR_W-1:0] rrs_res_corr;
  reg rrs_res_decoded;
  reg rrs_res_bus_err;
  reg [TKN_WEIGHT_W-1:0] rrs_res_weight;
  reg [TKN_ONES_W-1:0] rrs_res_ones;
  reg rrs_res_soft;
  reg rrs_res_hit;
  reg [CTX_W-1:0] rrs_res_idx;
  reg rrs_match_found;
  reg [CTX_W-1:0] rrs_match_idx;
  wire rrs_res_take_in;
  wire rrs_res_retire;

  // Table operations, waiting in context order
  wire rrs_tblq_ready;
  wire rrs_tblq_valid;
  wire rrs_tblq_pop;
  wire [CTX_W-1:0] rrs_tblq_head;
  wire [QUEUE_CNT_W-1:0] rrs_tblq_count;
  wire [RRS_TBL_OP_W-1:0] rrs_tblq_op;
  wire [TKN_OFFSETS_W-1:0] rrs_tblq_set;
  wire [TKN_LEVELS-1:0] rrs_tblq_levels;
  wire rrs_tbl_valid;
  wire [CTX_W-1:0] rrs_tbl_ctx;
  wire rrs_tbl_found;
  wire [3:0] rrs_tbl_index;
  wire [TKN_OFFSETS_W-1:0] rrs_tbl_offsets;
  wire rrs_tbl_done;
  wire rrs_tbl_busy;

  // Tracking lookups and updates
  wire rrs_lu_valid;
  wire [CTX_W-1:0] rrs_lu_ctx;
  wire rrs_lu_hit;
  wire [TKN_RLT_CODE_W-1:0] rrs_lu_code;
  wire [CONTEXTS-1:0] rrs_upd_pending;
  wire rrs_track_busy;

  // Soft step
  wire [CTX_W-1:0] rrs_softq_head;
  wire rrs_soft_start;
  wire rrs_end_valid;
  wire [CTX_W-1:0] rrs_end_ctx;
  wire [TKN_CW_W-1:0] rrs_end_cw;
  wire [TKN_SOFT_RES_W-1:0] rrs_end_kind;
  wire [TKN_ITER_W-1:0] rrs_end_iters;
  wire [TKN_CORR_W-1:0] rrs_end_corr;
  wire rrs_end_missing;
  wire rrs_end_bus_err;
  wire [TKN_READS_W-1:0] rrs_end_reads;
  wire rrs_end_fail;
  wire [TKN_LEVELS-1:0] rrs_end_levels;
  wire rrs_softq_busy;
  wire soft_res_valid;

  // Engine and its rule
  wire [RRS_REQ_END:0] rrs_ev_take;
  wire rrs_wr_valid;
  wire [CTX_W-1:0] rrs_wr_ctx;
  wire [RC_W-1:0] rrs_wr_ctrl;
  wire [RD_W-1:0] rrs_wr_data;
  wire [3:0] rrs_ev_s2;
  wire [CTX_W-1:0] rrs_ctx_s2;
  wire [RC_W-1:0] rrs_ctrl_s2;
  wire [RD_W-1:0] rrs_data_s2;
  wire [RC_W-1:0] rrs_ctrl_n;
  wire [RD_W-1:0] rrs_data_n;
  wire rrs_req_push;
  wire rrs_lu_push;
  wire rrs_tbl_push;
  wire rrs_soft_push;
  wire rrs_cpl_push;
  wire [RRS_CPL_W-1:0] rrs_cpl_record_n;
  wire rrs_upd_push;
  wire [TKN_RLT_CODE_W-1:0] rrs_upd_code;
  wire rrs_upd_soft;
  wire rrs_upd_best;
  wire [TKN_CW_W-1:0] rrs_upd_cw;
  wire rrs_best_push;
  wire rrs_learn_push;
  wire [TKN_OFFSETS_W-1:0] rrs_learn_set;
  wire rrs_eng_busy;


  integer index;
  integer busy_index;
  integer match_index;


  // Fields of every context that other units compare or select
  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < CONTEXTS; ctx_index = ctx_index + 1) begin : g_ctx
      assign rrs_ctx_busy[ctx_index] = rrs_ctx_ctrl_all[ctx_index*RC_W+RC_BUSY];
      assign rrs_ctx_open[ctx_index] = rrs_ctx_busy[ctx_index] &&
          (rrs_ctx_ctrl_all[ctx_index*RC_W+RC_FAIL+:TKN_MASK_W] != 8'd0);
      assign rrs_ctx_die_all[ctx_index*TKN_DIE_W+:TKN_DIE_W] = rrs_ctx_data_all[ctx_index*RD_W+RD_DIE+:TKN_DIE_W];
      assign rrs_ctx_row_all[ctx_index*TKN_ROW_W+:TKN_ROW_W] = rrs_ctx_data_all[ctx_index*RD_W+RD_ROW+:TKN_ROW_W];
      assign rrs_ctx_job_all[ctx_index*TKN_JOB_W+:TKN_JOB_W] = rrs_ctx_data_all[ctx_index*RD_W+RD_JOB+:TKN_JOB_W];
    end
  endgenerate

  // Free context: not in use and no tracking update waiting; one allocation at a time
  always @(*) begin
    rrs_ctx_free_found = 1'b0;
    rrs_ctx_free = {CTX_W{1'b0}};
    for (index = CONTEXTS - 1; index >= 0; index = index - 1) begin
      if (!rrs_ctx_busy[index] && !rrs_upd_pending[index]) begin
        rrs_ctx_free_found = !rrs_alloc_valid;
        rrs_ctx_free = index[CTX_W-1:0];
      end
    end
  end

  // Allocation register, served by the engine ahead of every other event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_alloc_valid <= 1'b0;
    end else if (alloc_push) begin
      rrs_alloc_valid <= 1'b1;
    end else if (rrs_alloc_take) begin
      rrs_alloc_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (alloc_push) begin
      rrs_alloc_ctx   <= rrs_ctx_free;
      rrs_alloc_first <= alloc_first;
      rrs_alloc_job   <= alloc_job;
      rrs_alloc_die   <= alloc_die;
      rrs_alloc_row   <= alloc_row;
      rrs_alloc_ptype <= alloc_ptype;
      rrs_alloc_mask  <= alloc_mask;
      rrs_alloc_lut   <= alloc_lut;
      rrs_alloc_pairs <= alloc_pairs;
    end
  end

  // Settings at a response: the RR_SPLIT fields and the levels of the page type
  assign rrs_rsp_ptype = rrs_ctx_data_all[rsp_ctx*RD_W+RD_PTYPE+:TKN_PTYPE_W];
  assign rrs_rsp_set = {
    reg_page_levels[rrs_rsp_ptype*8+:TKN_LEVELS],
    reg_rr_split[TKN_RRS_TRACK_EN],
    reg_rr_split[TKN_RRS_STEP_LSB+:TKN_OFS_W],
    reg_rr_split[TKN_RRS_PROBES_LSB+:3] == 3'd4,
    reg_rr_split[TKN_RRS_RETRY_MAX_LSB+:4]
  };
  assign rrs_set_s2 = rrs_ctx_set_all[rrs_ctx_s2*RS_W+:RS_W];

  // Context table
  tkn_rrs_ctx #(
      .TKN_SOFT(TKN_SOFT),
      .CONTEXTS(CONTEXTS)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (rrs_wr_valid),
      .wr_ctx      (rrs_wr_ctx),
      .wr_ctrl     (rrs_wr_ctrl),
      .wr_data     (rrs_wr_data),
      .set_valid   (rsp_valid || (alloc_push && alloc_first)),
      .set_ctx     (rsp_valid ? rsp_ctx : rrs_ctx_free),
      .set_value   (rsp_valid ? rrs_rsp_set : alloc_set),
      .ctx_ctrl_all(rrs_ctx_ctrl_all),
      .ctx_data_all(rrs_ctx_data_all),
      .ctx_set_all (rrs_ctx_set_all)
  );

  // Recovery requests, one per context at most
  tkn_rrs_reqq #(
      .CONTEXTS(CONTEXTS)
  ) u_reqq (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_ctrl_all(rrs_ctx_ctrl_all),
      .ctx_data_all(rrs_ctx_data_all),
      .push_valid  (rrs_wr_valid && rrs_req_push),
      .push_ctx    (rrs_ctx_s2),
      .alloc_valid (rrs_alloc_valid),
      .alloc_ctx   (rrs_alloc_ctx),
      .look_ctx    (look_ctx),
      .look_code   (look_code),
      .rec_valid   (rec_valid),
      .rec_grant   (rec_grant),
      .rec_ctx     (rec_ctx),
      .rec_mask    (rec_mask),
      .rec_offsets (rrs_rec_full),
      .rec_die     (rec_die),
      .rec_row     (rec_row),
      .rec_ptype   (rec_ptype),
      .rec_job     (rec_job),
      .reqq_busy   (rrs_reqq_busy)
  );

  // Send a read's kept set on the levels of its step, and 0 on the others
  always @(*) begin
    for (level_index = 0; level_index < TKN_LEVELS; level_index = level_index + 1) begin
      rrs_rec_mask[level_index*TKN_OFS_W+:TKN_OFS_W] =
          {TKN_OFS_W{rrs_ctx_data_all[rec_ctx*RD_W+RD_LEVELS+level_index]}};
    end
  end

  assign rec_offsets = rrs_rec_full & rrs_rec_mask;

  // Responses of the contexts' reads, at most one per context, so the response port
  // never waits for the engine
  tkn_fifo #(
      .WIDTH(CTX_W + 1 + TKN_MASK_W),
      .DEPTH(CONTEXTS)
  ) u_rsp_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid),
      .in_ready (rrs_rspq_ready),
      .in_data  ({rsp_ctx, rsp_fail, rsp_dlv}),
      .out_valid(rrs_rspq_valid),
      .out_ready(rrs_ev_take[RRS_REQ_RSP]),
      .out_data ({rrs_rspq_ctx, rrs_rspq_fail, rrs_rspq_dlv}),
      .count    (rrs_rspq_count)
  );

  // Outcome stage: the job names its context, if any; soft outcomes go to the soft sequence.
  // A context whose codewords have all completed takes no outcome, because its job
  // may already be admitted again while the context waits for its last response.
  always @(*) begin
    rrs_match_found = 1'b0;
    rrs_match_idx   = {CTX_W{1'b0}};
    for (match_index = CONTEXTS - 1; match_index >= 0; match_index = match_index - 1) begin
      if (rrs_ctx_open[match_index] && (rrs_ctx_job_all[match_index*TKN_JOB_W+:TKN_JOB_W] == out_rrs_res_job)) begin
        rrs_match_found = 1'b1;
        rrs_match_idx   = match_index[CTX_W-1:0];
      end
    end
  end

  // The register takes an outcome only when empty, not in the cycle it
  // retires one, because a retirement can hang on the completion port's ready.
  assign rrs_out_res_ready = !rrs_res_v;
  assign rrs_res_take_in   = out_rrs_res_valid && rrs_out_res_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_res_v       <= 1'b0;
      rrs_res_kind    <= TKN_RES_WRITTEN;
      rrs_res_job     <= {TKN_JOB_W{1'b0}};
      rrs_res_cw      <= {TKN_CW_W{1'b0}};
      rrs_res_code    <= TKN_CODE_NONE;
      rrs_res_iters   <= {TKN_ITER_W{1'b0}};
      rrs_res_corr    <= {TKN_CORR_W{1'b0}};
      rrs_res_decoded <= 1'b0;
      rrs_res_bus_err <= 1'b0;
      rrs_res_weight  <= {TKN_WEIGHT_W{1'b0}};
      rrs_res_ones    <= {TKN_ONES_W{1'b0}};
      rrs_res_soft    <= 1'b0;
      rrs_res_hit     <= 1'b0;
      rrs_res_idx     <= {CTX_W{1'b0}};
    end else begin
      if (rrs_res_take_in) begin
        rrs_res_v       <= 1'b1;
        rrs_res_kind    <= out_rrs_res_kind;
        rrs_res_job     <= out_rrs_res_job;
        rrs_res_cw      <= out_rrs_res_cw;
        rrs_res_code    <= out_rrs_res_code;
        rrs_res_iters   <= out_rrs_res_iters;
        rrs_res_corr    <= out_rrs_res_corr;
        rrs_res_decoded <= out_rrs_res_decoded;
        rrs_res_bus_err <= out_rrs_res_bus_err;
        rrs_res_weight  <= out_rrs_res_weight;
        rrs_res_ones    <= out_rrs_res_ones;
        rrs_res_soft    <= out_rrs_res_soft && (TKN_SOFT != 0);
        rrs_res_hit     <= rrs_match_found;
        rrs_res_idx     <= rrs_match_idx;
      end else if (rrs_res_retire) begin
        rrs_res_v <= 1'b0;
      end
    end
  end

  // Hard jobs complete through the hard unit, contexts through the engine
  assign rrs_res_retire = rrs_res_v &&
      (rrs_res_soft || (rrs_res_hit ? rrs_ev_take[RRS_REQ_RES] : res_hard_take));
  assign soft_res_valid = rrs_res_v && rrs_res_soft;

  // Table operations
  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_table_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_wr_valid && rrs_tbl_push),
      .in_ready (rrs_tblq_ready),
      .in_data  (rrs_ctx_s2),
      .out_valid(rrs_tblq_valid),
      .out_ready(rrs_tblq_pop),
      .out_data (rrs_tblq_head),
      .count    (rrs_tblq_count)
  );

  // Levels of the head context's step
  assign rrs_tblq_levels = rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_LEVELS+:TKN_LEVELS];

  // Operands of the head context; a learned-set write takes its valley set
  assign rrs_tblq_op = rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_TBL_OP+:RRS_TBL_OP_W];
  assign rrs_tblq_set = (rrs_tblq_op == RRS_TBL_WRITE) ? rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_ALT+:TKN_OFFSETS_W] :
      rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_WORK+:TKN_OFFSETS_W];

  tkn_rrs_table #(
      .CONTEXTS(CONTEXTS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .rrs_retry_rd_en         (rrs_retry_rd_en),
      .rrs_retry_rd_idx        (rrs_retry_rd_idx),
      .reg_retry_rd_data       (reg_retry_rd_data),
      .reg_retry_commit_pending(reg_retry_commit_pending),
      .rrs_retry_commit_take   (rrs_retry_commit_take),
      .op_valid        (rrs_tblq_valid),
      .op_ready        (rrs_tblq_pop),
      .op_ctx          (rrs_tblq_head),
      .op_kind         (rrs_tblq_op),
      .op_code         (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_TBL_CODE+:RRS_SET_W]),
      .op_tried_count  (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_TRIED_CNT+:4]),
      .op_retry_max    (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_RETRY_MAX+:4]),
      .op_trk          (rrs_ctx_ctrl_all[rrs_tblq_head*RC_W+RC_TRK_MADE]),
      .op_set          (rrs_tblq_set),
      .op_die          (rrs_ctx_die_all[rrs_tblq_head*TKN_DIE_W+:TKN_DIE_W]),
      .op_levels       (rrs_tblq_levels),
      .learn_valid     (rrs_wr_valid && rrs_learn_push),
      .learn_die       (rrs_data_s2[RD_DIE+:TKN_DIE_W]),
      .learn_levels    (rrs_data_s2[RD_LEVELS+:TKN_LEVELS]),
      .learn_set       (rrs_learn_set),
      .tbl_valid       (rrs_tbl_valid),
      .tbl_take        (rrs_ev_take[RRS_REQ_TBL]),
      .tbl_done        (rrs_tbl_done),
      .tbl_ctx         (rrs_tbl_ctx),
      .tbl_found       (rrs_tbl_found),
      .tbl_index       (rrs_tbl_index),
      .tbl_offsets     (rrs_tbl_offsets),
      .tbl_busy        (rrs_tbl_busy),
      .rrs_reg_learned (rrs_reg_learned)
  );

  // Tracking lookups, pending updates and stale reads
  tkn_rrs_track #(
      .TKN_RLT (TKN_RLT),
      .CONTEXTS(CONTEXTS)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_die_all      (rrs_ctx_die_all),
      .ctx_row_all      (rrs_ctx_row_all),
      .lu_push          (rrs_wr_valid && rrs_lu_push),
      .lu_push_ctx      (rrs_ctx_s2),
      .lu_valid         (rrs_lu_valid),
      .lu_ctx           (rrs_lu_ctx),
      .lu_hit           (rrs_lu_hit),
      .lu_code          (rrs_lu_code),
      .lu_take          (rrs_ev_take[RRS_REQ_LU]),
      .rrs_rlt_lu_valid (rrs_rlt_lu_valid),
      .rlt_rrs_lu_ready (rlt_rrs_lu_ready),
      .rrs_rlt_lu_die   (rrs_rlt_lu_die),
      .rrs_rlt_lu_row   (rrs_rlt_lu_row),
      .rlt_rrs_lu_resp  (rlt_rrs_lu_resp),
      .rlt_rrs_lu_hit   (rlt_rrs_lu_hit),
      .rlt_rrs_lu_code  (rlt_rrs_lu_code),
      .upd_push         (rrs_wr_valid && rrs_upd_push),
      .upd_ctx          (rrs_ctx_s2),
      .upd_code         (rrs_upd_code),
      .upd_soft         (rrs_upd_soft),
      .upd_best         (rrs_upd_best),
      .upd_cw           (rrs_upd_cw),
      .best_push        (rrs_wr_valid && rrs_best_push),
      .best_ctx         (rrs_ctx_s2),
      .best_cw          (rrs_res_cw),
      .rd_sent          (rec_grant),
      .rd_sent_ctx      (rec_ctx),
      .rd_sent_repeat   (rrs_ctx_ctrl_all[rec_ctx*RC_W+RC_ATT]),
      .soft_start       (rrs_soft_start),
      .soft_start_ctx   (rrs_softq_head),
      .alloc_push       (alloc_push),
      .alloc_ctx        (rrs_ctx_free),
      .exp_done         (rrs_tbl_done),
      .exp_ctx          (rrs_tbl_ctx),
      .reg_retry_commit (reg_retry_commit),
      .reg_rlt_flush    (reg_rlt_flush),
      .reg_rlt_flush_die(reg_rlt_flush_die),
      .rrs_rlt_up_valid (rrs_rlt_up_valid),
      .rlt_rrs_up_ready (rlt_rrs_up_ready),
      .rrs_rlt_up_die   (rrs_rlt_up_die),
      .rrs_rlt_up_row   (rrs_rlt_up_row),
      .rrs_rlt_up_code  (rrs_rlt_up_code),
      .upd_pending      (rrs_upd_pending),
      .track_busy       (rrs_track_busy)
  );

  // Soft step
  tkn_rrs_softq #(
      .TKN_SOFT(TKN_SOFT),
      .CONTEXTS(CONTEXTS)
  ) u_softq (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid         (rrs_wr_valid && rrs_soft_push),
      .push_ctx           (rrs_ctx_s2),
      .ctx_ctrl_all       (rrs_ctx_ctrl_all),
      .ctx_data_all       (rrs_ctx_data_all),
      .head_ctx           (rrs_softq_head),
      .soft_start         (rrs_soft_start),
      .end_valid          (rrs_end_valid),
      .end_take           (rrs_ev_take[RRS_REQ_END]),
      .end_ctx            (rrs_end_ctx),
      .end_cw             (rrs_end_cw),
      .end_kind           (rrs_end_kind),
      .end_iters          (rrs_end_iters),
      .end_corr           (rrs_end_corr),
      .end_missing        (rrs_end_missing),
      .end_bus_err        (rrs_end_bus_err),
      .end_reads          (rrs_end_reads),
      .end_fail           (rrs_end_fail),
      .end_levels         (rrs_end_levels),
      .soft_tag_code      (soft_tag_code),
      .soft_req_valid     (soft_req_valid),
      .soft_req_ready     (soft_req_ready),
      .soft_req_die       (soft_req_die),
      .soft_req_row       (soft_req_row),
      .soft_req_ptype     (soft_req_ptype),
      .soft_req_mask      (soft_req_mask),
      .soft_req_offsets   (soft_req_offsets),
      .soft_req_pair      (soft_req_pair),
      .soft_req_job       (soft_req_job),
      .soft_rsp_valid     (soft_rsp_valid),
      .soft_rsp_fail      (soft_rsp_fail),
      .soft_rsp_dlv       (soft_rsp_dlv),
      .rrs_cbm_sws_valid  (rrs_cbm_sws_valid),
      .cbm_rrs_sws_ready  (cbm_rrs_sws_ready),
      .rrs_cbm_sws_job    (rrs_cbm_sws_job),
      .rrs_cbm_sws_cw     (rrs_cbm_sws_cw),
      .rrs_cbm_sws_code   (rrs_cbm_sws_code),
      .rrs_cbm_sws_release(rrs_cbm_sws_release),
      .rrs_sfb_conv_valid (rrs_sfb_conv_valid),
      .sfb_rrs_conv_ready (sfb_rrs_conv_ready),
      .rrs_sfb_conv_lut   (rrs_sfb_conv_lut),
      .soft_res_valid     (soft_res_valid),
      .soft_res_kind      (rrs_res_kind),
      .soft_res_iters     (rrs_res_iters),
      .soft_res_bus_err   (rrs_res_bus_err),
      .sfb_rrs_rb_valid   (sfb_rrs_rb_valid),
      .sfb_rrs_rb_corr    (sfb_rrs_rb_corr),
      .sfb_rrs_rb_missing (sfb_rrs_rb_missing),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_end        (ing_sfb_end),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .reg_soft_delta     (reg_soft_delta),
      .reg_page_levels    (reg_page_levels),
      .softq_busy         (rrs_softq_busy)
  );


  // Engine: one event per cycle in s1, read-modify-write of its context in s2
  tkn_rrs_eng #(
      .CONTEXTS(CONTEXTS)
  ) u_eng (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (rrs_alloc_valid),
      .alloc_ctx   (rrs_alloc_ctx),
      .rsp_valid   (rrs_rspq_valid),
      .rsp_ctx     (rrs_rspq_ctx),
      .res_valid   (rrs_res_v && rrs_res_hit && !rrs_res_soft),
      .res_ctx     (rrs_res_idx),
      .res_cpl     ((rrs_res_kind == TKN_RES_WRITTEN) || (rrs_res_kind == TKN_RES_ERASED)),
      .lu_valid    (rrs_lu_valid),
      .lu_ctx      (rrs_lu_ctx),
      .tbl_valid   (rrs_tbl_valid),
      .tbl_ctx     (rrs_tbl_ctx),
      .end_valid   (rrs_end_valid),
      .end_ctx     (rrs_end_ctx),
      .ctx_ctrl_all(rrs_ctx_ctrl_all),
      .ctx_data_all(rrs_ctx_data_all),
      .ev_take     (rrs_ev_take),
      .alloc_take  (rrs_alloc_take),
      .wr_valid    (rrs_wr_valid),
      .wr_ctx      (rrs_wr_ctx),
      .wr_ctrl     (rrs_wr_ctrl),
      .wr_data     (rrs_wr_data),
      .ev_s2       (rrs_ev_s2),
      .ctx_s2      (rrs_ctx_s2),
      .ctrl_s2     (rrs_ctrl_s2),
      .data_s2     (rrs_data_s2),
      .ctrl_n      (rrs_ctrl_n),
      .data_n      (rrs_data_n),
      .cpl_push    (rrs_cpl_push),
      .cpl_record_n(rrs_cpl_record_n),
      .cpl_valid   (cpl_valid),
      .cpl_take    (cpl_take),
      .cpl_record  (cpl_record),
      .eng_busy    (rrs_eng_busy)
  );

  tkn_rrs_rule #(
      .TKN_SOFT(TKN_SOFT),
      .TKN_RLT (TKN_RLT)
  ) u_rule (
      .ev_s2          (rrs_ev_s2),
      .ctrl_s2        (rrs_ctrl_s2),
      .data_s2        (rrs_data_s2),
      .alloc_first    (rrs_alloc_first),
      .alloc_job      (rrs_alloc_job),
      .alloc_die      (rrs_alloc_die),
      .alloc_row      (rrs_alloc_row),
      .alloc_ptype    (rrs_alloc_ptype),
      .alloc_mask     (rrs_alloc_mask),
      .alloc_lut      (rrs_alloc_lut),
      .alloc_pairs    (rrs_alloc_pairs),
      .alloc_results  (alloc_results),
      .rsp_fail       (rrs_rspq_fail),
      .rsp_dlv        (rrs_rspq_dlv),
      .res_kind       (rrs_res_kind),
      .res_cw         (rrs_res_cw),
      .res_decoded    (rrs_res_decoded),
      .res_iters      (rrs_res_iters),
      .res_corr       (rrs_res_corr),
      .res_bus_err    (rrs_res_bus_err),
      .res_weight     (rrs_res_weight),
      .res_ones       (rrs_res_ones),
      .lu_hit         (rrs_lu_hit),
      .lu_code        (rrs_lu_code),
      .tbl_found      (rrs_tbl_found),
      .tbl_index      (rrs_tbl_index),
      .tbl_offsets    (rrs_tbl_offsets),
      .end_cw         (rrs_end_cw),
      .end_kind       (rrs_end_kind),
      .end_iters      (rrs_end_iters),
      .end_corr       (rrs_end_corr),
      .end_missing    (rrs_end_missing),
      .end_bus_err    (rrs_end_bus_err),
      .end_reads      (rrs_end_reads),
      .end_fail       (rrs_end_fail),
      .end_levels     (rrs_end_levels),
      .reg_rr_split   (reg_rr_split),
      .reg_page_levels(reg_page_levels),
      .step_set       (rrs_set_s2),
      .ctrl_n         (rrs_ctrl_n),
      .data_n         (rrs_data_n),
      .req_push       (rrs_req_push),
      .lu_push        (rrs_lu_push),
      .tbl_push       (rrs_tbl_push),
      .soft_push      (rrs_soft_push),
      .cpl_push       (rrs_cpl_push),
      .cpl_record     (rrs_cpl_record_n),
      .upd_push       (rrs_upd_push),
      .upd_code       (rrs_upd_code),
      .upd_soft       (rrs_upd_soft),
      .upd_best       (rrs_upd_best),
      .upd_cw         (rrs_upd_cw),
      .best_push      (rrs_best_push),
      .learn_push     (rrs_learn_push),
      .learn_set      (rrs_learn_set)
  );

  // Activity; a waiting allocation counts as a context in use
  always @(*) begin
    rctx_busy = {3'd0, rrs_alloc_valid};
    for (busy_index = 0; busy_index < CONTEXTS; busy_index = busy_index + 1) begin
      rctx_busy = rctx_busy + {3'd0, rrs_ctx_busy[busy_index]};
    end
  end


  // Ports of the request queue head, the outcome stage and the engine
  assign res_hard_valid = rrs_res_v && !rrs_res_soft && !rrs_res_hit;
  assign res_kind = rrs_res_kind;
  assign res_job = rrs_res_job;
  assign res_cw = rrs_res_cw;
  assign res_code = rrs_res_code;
  assign res_iters = rrs_res_iters;
  assign res_corr = rrs_res_corr;
  assign res_decoded = rrs_res_decoded;
  assign res_bus_err = rrs_res_bus_err;
  assign res_weight = rrs_res_weight;
  assign res_ones = rrs_res_ones;
  assign alloc_take = rrs_alloc_take;
  assign alloc_first_q = rrs_alloc_first;
  assign ctx_free_found = rrs_ctx_free_found;

  assign lad_busy = (|rrs_ctx_busy) || rrs_alloc_valid || rrs_res_v || rrs_eng_busy || rrs_softq_busy ||
      rrs_track_busy || rrs_tbl_busy || rrs_reqq_busy || rrs_tblq_valid || rrs_rspq_valid;

  wire rrs_unused_lad;
  assign rrs_unused_lad = ^{rrs_tblq_ready, rrs_tblq_count, rrs_rspq_ready, rrs_rspq_count, rrs_ev_s2};

endmodule
