// Read request and recovery sequencer
module tkn_rrs (
    clk,
    rst_n,
    reg_rrs_job_valid,
    rrs_reg_job_ready,
    reg_rrs_job_id,
    reg_rrs_job_write,
    reg_rrs_job_die,
    reg_rrs_job_row,
    reg_rrs_job_ptype,
    reg_rrs_job_mask,
    reg_rrs_job_policy,
    reg_rrs_job_lut,
    rrs_jt_id,
    jt_rrs_die,
    jt_rrs_row,
    jt_rrs_ptype,
    jt_rrs_mask,
    jt_rrs_policy,
    m_req_valid,
    m_req_ready,
    m_req_tag,
    m_req_op,
    m_req_die,
    m_req_row,
    m_req_ptype,
    m_req_offsets,
    m_req_sense,
    m_req_mask,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_tag,
    s_rsp_fail,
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
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_tag,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    out_rrs_res_weight,
    out_rrs_res_ones,
    out_rrs_res_soft,
    rrs_reg_cpl_valid,
    reg_rrs_cpl_ready,
    rrs_reg_cpl_job,
    rrs_reg_cpl_cw,
    rrs_reg_cpl_status,
    rrs_reg_cpl_flags,
    rrs_reg_cpl_decoder,
    rrs_reg_cpl_corr,
    rrs_reg_cpl_iters,
    rrs_reg_cpl_reads,
    rrs_reg_cpl_code,
    rrs_reg_cpl_offsets,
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
    reg_rrs_learned_idx,
    rrs_reg_learned_data,
    rrs_rlt_lu_valid,
    rlt_rrs_lu_ready,
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    rrs_rlt_up_valid,
    rlt_rrs_up_ready,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    rrs_rlt_up_code,
    rrs_enc_valid,
    enc_rrs_ready,
    rrs_enc_job,
    rrs_enc_tag,
    rrs_enc_row,
    enc_rrs_done_valid,
    enc_rrs_done_job,
    enc_rrs_done_bad,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    ing_sfb_start,
    ing_sfb_end,
    ing_rrs_soft_busy,
    rrs_reg_busy,
    rrs_reg_rctx_busy,
    rrs_read_sent,
    rrs_read_fail
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts (at least 2), jobs in flight (a power of two above the
  // contexts) and request tags (a power of two), at most the TKN_ counts. Smaller
  // counts are used for layout only. The ports keep the widths of TKN_JOB_W and
  // TKN_TAG_W, and job ids and tags are zero-extended to them.
  parameter integer CONTEXTS = TKN_RCTX;
  parameter integer JOBS = TKN_JOBS;
  parameter integer TAGS = TKN_TAGS;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam integer TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;

  // Completion sources
  localparam integer SRC_N = 4;
  localparam integer SRC_RES = 0;
  localparam integer SRC_ENG = 1;
  localparam integer SRC_WR = 2;
  localparam integer SRC_BAT = 3;

  // Tag owners
  localparam integer OWN_W = 2;
  localparam [1:0] OWN_HARD = 2'd0;
  localparam [1:0] OWN_CTX = 2'd1;
  localparam [1:0] OWN_SOFT = 2'd2;
  localparam [1:0] OWN_WRITE = 2'd3;

  // Owner index of a tag: a context or a write slot
  localparam integer IDX_W = 3;

  // Jobs waiting for their first read, a context or a program request
  localparam integer FIRST_DEPTH = JOBS;
  localparam integer FIRST_W = 1 + TKN_LUT_W + TKN_JOB_W;
  localparam integer FIRST_CNT_W = $clog2(JOBS + 1);
  localparam integer SOFT_W = TKN_LUT_W + TKN_JOB_W;
  localparam [1:0] PAIRS_AUTO = 2'd3;

  // Learned-set word index: die in the upper bits, LEARNED_HI in bit 0
  localparam integer LEARNED_IDX_W = TKN_DIE_W + 1;

  input wire clk;
  input wire rst_n;

  input wire reg_rrs_job_valid;
  output wire rrs_reg_job_ready;
  input wire [TKN_JOB_W-1:0] reg_rrs_job_id;
  input wire reg_rrs_job_write;
  input wire [TKN_DIE_W-1:0] reg_rrs_job_die;
  input wire [TKN_ROW_W-1:0] reg_rrs_job_row;
  input wire [TKN_PTYPE_W-1:0] reg_rrs_job_ptype;
  input wire [TKN_MASK_W-1:0] reg_rrs_job_mask;
  input wire [TKN_POLICY_W-1:0] reg_rrs_job_policy;
  input wire [TKN_LUT_W-1:0] reg_rrs_job_lut;

  output reg [TKN_JOB_W-1:0] rrs_jt_id;
  input wire [TKN_DIE_W-1:0] jt_rrs_die;
  input wire [TKN_ROW_W-1:0] jt_rrs_row;
  input wire [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  input wire [TKN_MASK_W-1:0] jt_rrs_mask;
  input wire [TKN_POLICY_W-1:0] jt_rrs_policy;

  output wire m_req_valid;
  input wire m_req_ready;
  output wire [TKN_TAG_W-1:0] m_req_tag;
  output wire [1:0] m_req_op;
  output wire [TKN_DIE_W-1:0] m_req_die;
  output wire [TKN_ROW_W-1:0] m_req_row;
  output wire [TKN_PTYPE_W-1:0] m_req_ptype;
  output wire [TKN_OFFSETS_W-1:0] m_req_offsets;
  output wire [1:0] m_req_sense;
  output wire [TKN_MASK_W-1:0] m_req_mask;

  input wire s_rsp_valid;
  output wire s_rsp_ready;
  input wire [TKN_TAG_W-1:0] s_rsp_tag;
  input wire s_rsp_fail;

  input wire [TKN_TAG_W-1:0] ing_rrs_tag;
  output wire rrs_ing_tag_valid;
  output wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  output wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  output wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  output wire [TKN_CODE_W-1:0] rrs_ing_tag_code;
  output wire [1:0] rrs_ing_tag_sense;
  output wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  input wire ing_rrs_dlv_valid;
  input wire [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  input wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  input wire out_rrs_res_valid;
  output wire rrs_out_res_ready;
  input wire [TKN_RES_W-1:0] out_rrs_res_kind;
  input wire [TKN_JOB_W-1:0] out_rrs_res_job;
  input wire [TKN_CW_W-1:0] out_rrs_res_cw;
  input wire [TKN_TAG_W-1:0] out_rrs_res_tag;
  input wire [TKN_CODE_W-1:0] out_rrs_res_code;
  input wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  input wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  input wire out_rrs_res_decoded;
  input wire out_rrs_res_bus_err;
  input wire [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  input wire [TKN_ONES_W-1:0] out_rrs_res_ones;
  input wire out_rrs_res_soft;

  output wire rrs_reg_cpl_valid;
  input wire reg_rrs_cpl_ready;
  output wire [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  output wire [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  output wire [3:0] rrs_reg_cpl_status;
  output wire [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  output wire [1:0] rrs_reg_cpl_decoder;
  output wire [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  output wire [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  output wire [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  output wire [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  output wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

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
  input wire [LEARNED_IDX_W-1:0] reg_rrs_learned_idx;
  output reg [31:0] rrs_reg_learned_data;

  output wire rrs_rlt_lu_valid;
  input wire rlt_rrs_lu_ready;
  output wire [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  output wire [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  input wire rlt_rrs_lu_resp;
  input wire rlt_rrs_lu_hit;
  input wire [TKN_RLT_CODE_W-1:0] rlt_rrs_lu_code;
  output wire rrs_rlt_up_valid;
  input wire rlt_rrs_up_ready;
  output wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  output wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  output wire [TKN_RLT_CODE_W-1:0] rrs_rlt_up_code;

  output wire rrs_enc_valid;
  input wire enc_rrs_ready;
  output wire [TKN_JOB_W-1:0] rrs_enc_job;
  output wire [TKN_TAG_W-1:0] rrs_enc_tag;
  output wire [TKN_ROW_W-1:0] rrs_enc_row;
  input wire enc_rrs_done_valid;
  input wire [TKN_JOB_W-1:0] enc_rrs_done_job;
  input wire [TKN_MASK_W-1:0] enc_rrs_done_bad;

  output wire rrs_cbm_sws_valid;
  input wire cbm_rrs_sws_ready;
  output wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  output wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  output wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  output wire rrs_cbm_sws_release;
  output wire rrs_sfb_conv_valid;
  input wire sfb_rrs_conv_ready;
  output wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  input wire sfb_rrs_rb_valid;
  input wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input wire sfb_rrs_rb_missing;
  input wire ing_sfb_start;
  input wire ing_sfb_end;
  input wire ing_rrs_soft_busy;

  output wire rrs_reg_busy;
  output reg [3:0] rrs_reg_rctx_busy;
  output wire rrs_read_sent;
  output wire rrs_read_fail;

  // Job ids and tags of the ports at the counts held here
  wire [TKN_JOB_W-1:0] rrs_adm_job;
  wire [TKN_JOB_W-1:0] rrs_out_job;
  wire [TKN_JOB_W-1:0] rrs_done_job;
  wire [TAG_W-1:0] rrs_rsp_tag;
  wire [TAG_W-1:0] rrs_look_tag;
  wire [TAG_W-1:0] rrs_dlv_tag;
  wire [TAG_W-1:0] rrs_req_tag;
  wire [TAG_W-1:0] rrs_wr_enc_tag;

  // Admission and the first queue
  wire rrs_adm_fire;
  wire rrs_adm_soft;
  wire rrs_adm_queued;
  wire rrs_adm_unsupported;
  wire rrs_hard_adm_ready;
  wire rrs_first_in_ready;
  wire rrs_first_out_valid;
  wire rrs_first_out_ready;
  wire [FIRST_W-1:0] rrs_first_out_data;
  wire [FIRST_CNT_W-1:0] rrs_first_count;
  wire rrs_head_write;
  wire [TKN_LUT_W-1:0] rrs_head_lut;
  wire [TKN_JOB_W-1:0] rrs_head_job;
  wire rrs_head_hard;
  wire rrs_head_auto;
  wire rrs_head_soft;
  wire rrs_head_ok;

  // First-step entries of auto pages, and a page moving from its entry to a context
  wire rrs_first_room;
  wire rrs_first_push;
  wire rrs_mv_valid;
  wire rrs_mv_want;
  wire rrs_mv_push;
  wire [TKN_JOB_W-1:0] rrs_mv_job;
  wire [TKN_LUT_W-1:0] rrs_mv_lut;
  wire [RF_W-1:0] rrs_mv_results;
  wire [RS_W-1:0] rrs_mv_set;
  wire rrs_alloc_take;
  wire rrs_alloc_first_q;

  // Job-table read: the id goes out from a flop and its fields come back a cycle later
  wire rrs_jt_want_valid;
  wire [TKN_JOB_W-1:0] rrs_jt_want;
  reg rrs_jt_id_valid;
  reg rrs_jt_last_valid;
  reg [TKN_JOB_W-1:0] rrs_jt_last;
  wire rrs_jt_match;

  // Request sources below recovery: hard repeats, then the first queue
  wire rrs_rep_valid;
  wire rrs_rep_ready;
  wire [TKN_JOB_W-1:0] rrs_rep_job;
  wire [TKN_MASK_W-1:0] rrs_rep_mask;
  wire rrs_rep_hard;
  wire rrs_base_valid;
  wire rrs_base_grant;
  wire rrs_base_program;
  wire [OWN_W-1:0] rrs_base_owner;
  wire [IDX_W-1:0] rrs_base_owner_idx;
  wire [TKN_JOB_W-1:0] rrs_base_job;
  wire [TKN_MASK_W-1:0] rrs_base_mask;
  wire [TAG_W-1:0] rrs_issue_tag;
  wire [TKN_JOB_W-1:0] rrs_req_job;
  wire rrs_first_grant;
  wire rrs_soft_push;

  // Soft-policy jobs waiting for a context, in job order
  wire rrs_soft_in_ready;
  wire rrs_soft_valid;
  wire [SOFT_W-1:0] rrs_soft_data;
  wire [FIRST_CNT_W-1:0] rrs_soft_count;
  wire [TKN_JOB_W-1:0] rrs_soft_job;
  wire [TKN_LUT_W-1:0] rrs_soft_lut;
  wire rrs_soft_want;
  wire rrs_soft_alloc;

  // Responses
  wire rrs_rsp_valid_s1;
  wire rrs_rsp_stall;
  wire rrs_hard_stall;
  wire rrs_rsp_go;
  wire [TAG_W-1:0] rrs_rsp_tag_s1;
  wire [OWN_W-1:0] rrs_rsp_owner_s1;
  wire [IDX_W-1:0] rrs_rsp_owner_idx_s1;
  wire [TKN_JOB_W-1:0] rrs_rsp_job_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_mask_s1;
  wire rrs_rsp_fail_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_dlv_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_marked_s1;
  wire [TKN_JOB_W-1:0] rrs_rsp_job_next;
  wire [TKN_BATCH_FILL_W-1:0] rrs_bat_fill_next;
  wire rrs_req_busy;
  wire rrs_hard_busy;

  // Recovery ladder
  wire rrs_ctx_free_found;
  wire rrs_alloc_push;
  wire rrs_rec_valid;
  wire rrs_rec_grant;
  wire [CTX_W-1:0] rrs_rec_ctx;
  wire [TKN_MASK_W-1:0] rrs_rec_mask;
  wire [TKN_OFFSETS_W-1:0] rrs_rec_offsets;
  wire [TKN_DIE_W-1:0] rrs_rec_die;
  wire [TKN_ROW_W-1:0] rrs_rec_row;
  wire [TKN_PTYPE_W-1:0] rrs_rec_ptype;
  wire [TKN_JOB_W-1:0] rrs_rec_job;
  wire [CTX_W-1:0] rrs_look_ctx;
  wire [TKN_CODE_W-1:0] rrs_look_code;
  wire rrs_rsp_ctx_s1;
  wire rrs_res_hard_valid;
  wire [TKN_RES_W-1:0] rrs_res_kind;
  wire [TKN_JOB_W-1:0] rrs_res_job;
  wire [TKN_CW_W-1:0] rrs_res_cw;
  wire [TKN_CODE_W-1:0] rrs_res_code;
  wire [TKN_ITER_W-1:0] rrs_res_iters;
  wire [TKN_CORR_W-1:0] rrs_res_corr;
  wire rrs_res_decoded;
  wire rrs_res_bus_err;
  wire [RRS_CPL_W-1:0] rrs_res_hard_record;
  wire rrs_res_cpl_valid;
  wire rrs_res_done;
  wire [TKN_WEIGHT_W-1:0] rrs_res_weight;
  wire [TKN_ONES_W-1:0] rrs_res_ones;
  wire soft_req_valid;
  wire soft_req_ready;
  wire [TKN_DIE_W-1:0] soft_req_die;
  wire [TKN_ROW_W-1:0] soft_req_row;
  wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  wire [TKN_MASK_W-1:0] soft_req_mask;
  wire [TKN_OFFSETS_W-1:0] soft_req_offsets;
  wire [TKN_PAIR_W-1:0] soft_req_pair;
  wire [TKN_JOB_W-1:0] soft_req_job;
  wire [TKN_CODE_W-1:0] rrs_soft_tag_code;
  wire soft_rsp_valid;
  wire soft_rsp_fail;
  wire soft_rsp_dlv;
  wire rrs_eng_cpl_valid;
  wire [RRS_CPL_W-1:0] rrs_eng_cpl_record;
  wire rrs_lad_busy;

  // Completion sources
  wire [SRC_N-1:0] rrs_src_valid;
  wire [SRC_N-1:0] rrs_src_take;
  wire [SRC_N*RRS_CPL_W-1:0] rrs_src_record;
  wire rrs_bat_valid;
  wire [RRS_CPL_W-1:0] rrs_bat_record;
  wire rrs_wr_cpl_valid;
  wire [RRS_CPL_W-1:0] rrs_wr_cpl_record;

  // Learned sets of every die, held in the table unit
  wire [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

  // Write jobs
  wire rrs_wr_free;
  wire [IDX_W-1:0] rrs_wr_slot;
  wire rrs_wr_alloc_valid;
  wire rrs_wr_busy;


  // Narrow the job ids and tags of the ports. Inside, a job id keeps TKN_JOB_W
  // bits with its upper bits zero, and a tag has TAG_W bits.
  assign rrs_rsp_tag = s_rsp_tag[TAG_W-1:0];
  assign rrs_look_tag = ing_rrs_tag[TAG_W-1:0];
  assign rrs_dlv_tag = ing_rrs_dlv_tag[TAG_W-1:0];

  generate
    if (JOB_W < TKN_JOB_W) begin : g_job_narrow
      wire job_high_unused;

      assign rrs_adm_job = {{(TKN_JOB_W - JOB_W) {1'b0}}, reg_rrs_job_id[JOB_W-1:0]};
      assign rrs_out_job = {{(TKN_JOB_W - JOB_W) {1'b0}}, out_rrs_res_job[JOB_W-1:0]};
      assign rrs_done_job = {{(TKN_JOB_W - JOB_W) {1'b0}}, enc_rrs_done_job[JOB_W-1:0]};
      assign job_high_unused = ^{
        reg_rrs_job_id[TKN_JOB_W-1:JOB_W],
        out_rrs_res_job[TKN_JOB_W-1:JOB_W],
        enc_rrs_done_job[TKN_JOB_W-1:JOB_W]
      };
    end else begin : g_job_full
      assign rrs_adm_job = reg_rrs_job_id;
      assign rrs_out_job = out_rrs_res_job;
      assign rrs_done_job = enc_rrs_done_job;
    end

    if (TAG_W < TKN_TAG_W) begin : g_tag_narrow
      wire tag_high_unused;

      assign m_req_tag = {{(TKN_TAG_W - TAG_W) {1'b0}}, rrs_req_tag};
      assign rrs_enc_tag = {{(TKN_TAG_W - TAG_W) {1'b0}}, rrs_wr_enc_tag};
      assign tag_high_unused = ^{
        s_rsp_tag[TKN_TAG_W-1:TAG_W],
        ing_rrs_tag[TKN_TAG_W-1:TAG_W],
        ing_rrs_dlv_tag[TKN_TAG_W-1:TAG_W]
      };
    end else begin : g_tag_full
      assign m_req_tag = rrs_req_tag;
      assign rrs_enc_tag = rrs_wr_enc_tag;
    end
  endgenerate

  // Admission: hard, auto, write and soft jobs wait in order for their first action
  assign rrs_adm_soft = !reg_rrs_job_write && (TKN_SOFT != 0) &&
      ((reg_rrs_job_policy == TKN_POL_SOFT1) || (reg_rrs_job_policy == TKN_POL_SOFT2) ||
       (reg_rrs_job_policy == TKN_POL_SOFT3));
  assign rrs_adm_queued = reg_rrs_job_write || rrs_adm_soft ||
      (reg_rrs_job_policy == TKN_POL_AUTO) || (reg_rrs_job_policy == TKN_POL_HARD);
  assign rrs_adm_unsupported = !rrs_adm_queued;
  assign rrs_reg_job_ready = rrs_first_in_ready && rrs_hard_adm_ready;
  assign rrs_adm_fire = reg_rrs_job_valid && rrs_reg_job_ready;

  tkn_fifo #(
      .WIDTH(FIRST_W),
      .DEPTH(FIRST_DEPTH)
  ) u_first_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_adm_fire && rrs_adm_queued),
      .in_ready (rrs_first_in_ready),
      .in_data  ({reg_rrs_job_write, reg_rrs_job_lut, rrs_adm_job}),
      .out_valid(rrs_first_out_valid),
      .out_ready(rrs_first_out_ready),
      .out_data (rrs_first_out_data),
      .count    (rrs_first_count)
  );

  tkn_rrs_hard #(
      .CONTEXTS(CONTEXTS),
      .JOBS    (JOBS),
      .TAGS    (TAGS)
  ) u_hard (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_valid      (reg_rrs_job_valid && rrs_first_in_ready),
      .adm_ready      (rrs_hard_adm_ready),
      .adm_job        (rrs_adm_job),
      .adm_mask       (reg_rrs_job_mask),
      .adm_unsupported(rrs_adm_unsupported),
      .adm_auto       (!reg_rrs_job_write && (reg_rrs_job_policy == TKN_POL_AUTO)),
      .first_push     (rrs_first_push),
      .first_room     (rrs_first_room),
      .first_job      (rrs_head_job),
      .first_tag      (rrs_issue_tag),
      .first_mask     (jt_rrs_mask),
      .first_ptype    (jt_rrs_ptype),
      .first_lut      (rrs_head_lut),
      .reg_page_levels(reg_page_levels),
      .reg_rr_split   (reg_rr_split),
      .rsp_valid_s1   (rrs_rsp_valid_s1),
      .rsp_hard_s1    (rrs_rsp_owner_s1 == OWN_HARD),
      .rsp_tag_s1     (rrs_rsp_tag_s1),
      .rsp_job_s1     (rrs_rsp_job_s1),
      .rsp_mask_s1    (rrs_rsp_mask_s1),
      .rsp_dlv_s1     (rrs_rsp_dlv_s1),
      .rsp_marked_s1  (rrs_rsp_marked_s1),
      .rsp_job_next   (rrs_rsp_job_next),
      .rsp_stall      (rrs_hard_stall),
      .bat_fill_next  (rrs_bat_fill_next),
      .rep_valid      (rrs_rep_valid),
      .rep_ready      (rrs_rep_ready),
      .rep_job        (rrs_rep_job),
      .rep_mask       (rrs_rep_mask),
      .rep_hard       (rrs_rep_hard),
      .rep_tag        (rrs_issue_tag),
      .res_valid      (rrs_res_hard_valid),
      .res_kind       (rrs_res_kind),
      .res_job        (rrs_res_job),
      .res_cw         (rrs_res_cw),
      .res_code       (rrs_res_code),
      .res_iters      (rrs_res_iters),
      .res_corr       (rrs_res_corr),
      .res_decoded    (rrs_res_decoded),
      .res_bus_err    (rrs_res_bus_err),
      .res_weight     (rrs_res_weight),
      .res_ones       (rrs_res_ones),
      .res_record     (rrs_res_hard_record),
      .res_cpl_valid  (rrs_res_cpl_valid),
      .res_take       (rrs_src_take[SRC_RES]),
      .res_done       (rrs_res_done),
      .mv_valid       (rrs_mv_valid),
      .mv_push        (rrs_mv_push),
      .mv_take        (rrs_alloc_take && rrs_alloc_first_q),
      .mv_job         (rrs_mv_job),
      .mv_lut         (rrs_mv_lut),
      .mv_results     (rrs_mv_results),
      .mv_set         (rrs_mv_set),
      .bat_valid      (rrs_bat_valid),
      .bat_take       (rrs_src_take[SRC_BAT]),
      .bat_record     (rrs_bat_record),
      .hard_busy      (rrs_hard_busy)
  );

  // Head of the first queue; the job table is looked up for the request being chosen
  assign rrs_head_write = rrs_first_out_data[FIRST_W-1];
  assign rrs_head_lut = rrs_first_out_data[TKN_JOB_W+:TKN_LUT_W];
  assign rrs_head_job = rrs_first_out_data[TKN_JOB_W-1:0];
  assign rrs_soft_job = rrs_soft_data[TKN_JOB_W-1:0];
  assign rrs_soft_lut = rrs_soft_data[TKN_JOB_W+:TKN_LUT_W];

  // A free context goes to the oldest page whose first step has ended failing, and to
  // the next soft job only while no such page waits
  assign rrs_mv_want = rrs_mv_valid && rrs_ctx_free_found;
  assign rrs_soft_want = rrs_soft_valid && rrs_ctx_free_found && !rrs_mv_valid;
  assign rrs_jt_want_valid = rrs_mv_want || rrs_soft_want || rrs_rep_valid || rrs_first_out_valid;
  assign rrs_jt_want = rrs_mv_want ? rrs_mv_job : rrs_soft_want ? rrs_soft_job : rrs_rep_valid ? rrs_rep_job :
      rrs_head_job;

  // The fields on jt_rrs_* belong to the id sent two cycles ago. They are used only
  // when that id was already waiting then, so its entry was written before the read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_jt_id         <= {TKN_JOB_W{1'b0}};
      rrs_jt_id_valid   <= 1'b0;
      rrs_jt_last       <= {TKN_JOB_W{1'b0}};
      rrs_jt_last_valid <= 1'b0;
    end else begin
      rrs_jt_id         <= rrs_jt_want;
      rrs_jt_id_valid   <= rrs_jt_want_valid;
      rrs_jt_last       <= rrs_jt_id;
      rrs_jt_last_valid <= rrs_jt_id_valid;
    end
  end

  assign rrs_jt_match = rrs_jt_last_valid && (rrs_jt_last == rrs_jt_want);
  assign rrs_head_hard = !rrs_head_write && (jt_rrs_policy == TKN_POL_HARD);
  assign rrs_head_auto = !rrs_head_write && (jt_rrs_policy == TKN_POL_AUTO);
  assign rrs_head_soft = !rrs_head_write && !rrs_head_hard && !rrs_head_auto;
  assign rrs_head_ok = rrs_jt_match && (rrs_head_hard || (rrs_head_auto && rrs_first_room) ||
      (rrs_head_write && rrs_wr_free));

  // A page moving to a context has the job-table port first. Its settings go into the
  // context table's settings port, so it waits for a cycle without a context's response.
  assign rrs_mv_push = rrs_mv_want && rrs_jt_match && !rrs_rsp_ctx_s1;

  assign rrs_soft_alloc = rrs_soft_want && rrs_jt_match;

  assign rrs_base_valid = !rrs_mv_want && !rrs_soft_want && rrs_jt_match &&
      (rrs_rep_valid || (rrs_first_out_valid && rrs_head_ok));
  assign rrs_base_program = !rrs_rep_valid && rrs_head_write;
  assign rrs_base_owner = (!rrs_rep_valid && rrs_head_write) ? OWN_WRITE : OWN_HARD;
  assign rrs_base_owner_idx = rrs_head_write ? rrs_wr_slot : {IDX_W{1'b0}};
  assign rrs_base_job = rrs_rep_valid ? rrs_rep_job : rrs_head_job;
  assign rrs_base_mask = rrs_rep_valid ? rrs_rep_mask : jt_rrs_mask;
  assign rrs_rep_ready = rrs_base_grant && rrs_rep_valid;
  assign rrs_first_grant = rrs_base_grant && !rrs_rep_valid;
  assign rrs_first_push = rrs_first_grant && rrs_head_auto;
  assign rrs_soft_push = !rrs_mv_want && !rrs_soft_want && rrs_jt_match && !rrs_rep_valid && rrs_first_out_valid &&
      rrs_head_soft;
  assign rrs_first_out_ready = rrs_first_grant || rrs_soft_push;
  assign rrs_wr_alloc_valid = rrs_first_grant && rrs_head_write;
  assign rrs_alloc_push = rrs_mv_push || rrs_soft_alloc;

  // Move a soft job from the head of the first queue into its own queue, where it
  // waits for a context without holding back later first reads and programs. Every
  // job in flight fits, so the push never waits.
  tkn_fifo #(
      .WIDTH(SOFT_W),
      .DEPTH(JOBS)
  ) u_soft_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_soft_push),
      .in_ready (rrs_soft_in_ready),
      .in_data  ({rrs_head_lut, rrs_head_job}),
      .out_valid(rrs_soft_valid),
      .out_ready(rrs_soft_alloc),
      .out_data (rrs_soft_data),
      .count    (rrs_soft_count)
  );

  // Request port and tags
  tkn_rrs_req #(
      .CONTEXTS(CONTEXTS),
      .TAGS    (TAGS)
  ) u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_valid        (rrs_rec_valid),
      .rec_grant        (rrs_rec_grant),
      .rec_ctx          (rrs_rec_ctx),
      .rec_mask         (rrs_rec_mask),
      .rec_offsets      (rrs_rec_offsets),
      .rec_die          (rrs_rec_die),
      .rec_row          (rrs_rec_row),
      .rec_ptype        (rrs_rec_ptype),
      .rec_job          (rrs_rec_job),
      .look_ctx         (rrs_look_ctx),
      .look_code        (rrs_look_code),
      .soft_req_valid   (soft_req_valid),
      .soft_req_ready   (soft_req_ready),
      .soft_req_die     (soft_req_die),
      .soft_req_row     (soft_req_row),
      .soft_req_ptype   (soft_req_ptype),
      .soft_req_mask    (soft_req_mask),
      .soft_req_offsets (soft_req_offsets),
      .soft_req_pair    (soft_req_pair),
      .soft_req_job     (soft_req_job),
      .soft_tag_code    (rrs_soft_tag_code),
      .base_valid       (rrs_base_valid),
      .base_grant       (rrs_base_grant),
      .base_program     (rrs_base_program),
      .base_owner       (rrs_base_owner),
      .base_owner_idx   (rrs_base_owner_idx),
      .base_repeat      (rrs_rep_valid && rrs_rep_hard),
      .base_job         (rrs_base_job),
      .base_mask        (rrs_base_mask),
      .base_die         (jt_rrs_die),
      .base_row         (jt_rrs_row),
      .base_ptype       (jt_rrs_ptype),
      .issue_tag        (rrs_issue_tag),
      .m_req_valid      (m_req_valid),
      .m_req_ready      (m_req_ready),
      .m_req_tag        (rrs_req_tag),
      .m_req_op         (m_req_op),
      .m_req_die        (m_req_die),
      .m_req_row        (m_req_row),
      .m_req_ptype      (m_req_ptype),
      .m_req_offsets    (m_req_offsets),
      .m_req_sense      (m_req_sense),
      .m_req_mask       (m_req_mask),
      .req_job          (rrs_req_job),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_ready      (s_rsp_ready),
      .s_rsp_tag        (rrs_rsp_tag),
      .s_rsp_fail       (s_rsp_fail),
      .rsp_valid_s1     (rrs_rsp_valid_s1),
      .rsp_stall        (rrs_rsp_stall),
      .bat_fill_next    (rrs_bat_fill_next),
      .rsp_tag_s1       (rrs_rsp_tag_s1),
      .rsp_owner_s1     (rrs_rsp_owner_s1),
      .rsp_owner_idx_s1 (rrs_rsp_owner_idx_s1),
      .rsp_job_s1       (rrs_rsp_job_s1),
      .rsp_mask_s1      (rrs_rsp_mask_s1),
      .rsp_fail_s1      (rrs_rsp_fail_s1),
      .rsp_dlv_s1       (rrs_rsp_dlv_s1),
      .rsp_marked_s1    (rrs_rsp_marked_s1),
      .rsp_job_next     (rrs_rsp_job_next),
      .ing_rrs_tag      (rrs_look_tag),
      .rrs_ing_tag_valid(rrs_ing_tag_valid),
      .rrs_ing_tag_job  (rrs_ing_tag_job),
      .rrs_ing_tag_mask (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv  (rrs_ing_tag_dlv),
      .rrs_ing_tag_code (rrs_ing_tag_code),
      .rrs_ing_tag_sense(rrs_ing_tag_sense),
      .rrs_ing_tag_pair (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid(ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag  (rrs_dlv_tag),
      .ing_rrs_dlv_cw   (ing_rrs_dlv_cw),
      .rrs_read_sent    (rrs_read_sent),
      .rrs_read_fail    (rrs_read_fail),
      .req_busy         (rrs_req_busy)
  );

  // Responses go to their tag's owner; only the hard unit can hold one
  assign rrs_rsp_stall = rrs_hard_stall;
  assign rrs_rsp_go = rrs_rsp_valid_s1 && !rrs_rsp_stall;
  assign rrs_rsp_ctx_s1 = rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_CTX);
  assign soft_rsp_valid = rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_SOFT);
  assign soft_rsp_fail = rrs_rsp_fail_s1;
  assign soft_rsp_dlv = |rrs_rsp_dlv_s1;


  // Recovery ladder
  tkn_rrs_lad #(
      .TKN_SOFT(TKN_SOFT),
      .TKN_RLT (TKN_RLT),
      .CONTEXTS(CONTEXTS)
  ) u_lad (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_push         (rrs_alloc_push),
      .alloc_first        (rrs_mv_push),
      .alloc_job          (rrs_mv_push ? rrs_mv_job : rrs_soft_job),
      .alloc_die          (jt_rrs_die),
      .alloc_row          (jt_rrs_row),
      .alloc_ptype        (jt_rrs_ptype),
      .alloc_mask         (jt_rrs_mask),
      .alloc_lut          (rrs_mv_push ? rrs_mv_lut : rrs_soft_lut),
      .alloc_pairs        (rrs_mv_push ? PAIRS_AUTO : jt_rrs_policy[1:0] + 2'd3),
      .alloc_results      (rrs_mv_results),
      .alloc_set          (rrs_mv_set),
      .alloc_take         (rrs_alloc_take),
      .alloc_first_q      (rrs_alloc_first_q),
      .rec_grant          (rrs_rec_grant),
      .look_ctx           (rrs_look_ctx),
      .rsp_valid          (rrs_rsp_ctx_s1),
      .rsp_ctx            (rrs_rsp_owner_idx_s1[CTX_W-1:0]),
      .rsp_fail           (rrs_rsp_fail_s1),
      .rsp_dlv            (rrs_rsp_dlv_s1),
      .out_rrs_res_valid  (out_rrs_res_valid),
      .out_rrs_res_kind   (out_rrs_res_kind),
      .out_rrs_res_job    (rrs_out_job),
      .out_rrs_res_cw     (out_rrs_res_cw),
      .out_rrs_res_code   (out_rrs_res_code),
      .out_rrs_res_iters  (out_rrs_res_iters),
      .out_rrs_res_corr   (out_rrs_res_corr),
      .out_rrs_res_decoded(out_rrs_res_decoded),
      .out_rrs_res_bus_err(out_rrs_res_bus_err),
      .out_rrs_res_weight (out_rrs_res_weight),
      .out_rrs_res_ones   (out_rrs_res_ones),
      .out_rrs_res_soft   (out_rrs_res_soft),
      .res_hard_take      (rrs_res_done),
      .soft_req_ready     (soft_req_ready),
      .soft_rsp_valid     (soft_rsp_valid),
      .soft_rsp_fail      (soft_rsp_fail),
      .soft_rsp_dlv       (soft_rsp_dlv),
      .cbm_rrs_sws_ready  (cbm_rrs_sws_ready),
      .sfb_rrs_conv_ready (sfb_rrs_conv_ready),
      .sfb_rrs_rb_valid   (sfb_rrs_rb_valid),
      .sfb_rrs_rb_corr    (sfb_rrs_rb_corr),
      .sfb_rrs_rb_missing (sfb_rrs_rb_missing),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_end        (ing_sfb_end),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .rrs_retry_rd_en         (rrs_retry_rd_en),
      .rrs_retry_rd_idx        (rrs_retry_rd_idx),
      .reg_retry_rd_data       (reg_retry_rd_data),
      .reg_retry_commit_pending(reg_retry_commit_pending),
      .rrs_retry_commit_take   (rrs_retry_commit_take),
      .reg_retry_commit        (reg_retry_commit),
      .reg_rlt_flush      (reg_rlt_flush),
      .reg_rlt_flush_die  (reg_rlt_flush_die),
      .reg_rr_split       (reg_rr_split),
      .reg_page_levels    (reg_page_levels),
      .reg_soft_delta     (reg_soft_delta),
      .rlt_rrs_lu_ready   (rlt_rrs_lu_ready),
      .rlt_rrs_lu_resp    (rlt_rrs_lu_resp),
      .rlt_rrs_lu_hit     (rlt_rrs_lu_hit),
      .rlt_rrs_lu_code    (rlt_rrs_lu_code),
      .rlt_rrs_up_ready   (rlt_rrs_up_ready),
      .cpl_take           (rrs_src_take[SRC_ENG]),
      .ctx_free_found     (rrs_ctx_free_found),
      .rec_valid          (rrs_rec_valid),
      .rec_ctx            (rrs_rec_ctx),
      .rec_mask           (rrs_rec_mask),
      .rec_offsets        (rrs_rec_offsets),
      .rec_die            (rrs_rec_die),
      .rec_row            (rrs_rec_row),
      .rec_ptype          (rrs_rec_ptype),
      .rec_job            (rrs_rec_job),
      .look_code          (rrs_look_code),
      .rrs_out_res_ready  (rrs_out_res_ready),
      .res_hard_valid     (rrs_res_hard_valid),
      .res_kind           (rrs_res_kind),
      .res_job            (rrs_res_job),
      .res_cw             (rrs_res_cw),
      .res_code           (rrs_res_code),
      .res_iters          (rrs_res_iters),
      .res_corr           (rrs_res_corr),
      .res_decoded        (rrs_res_decoded),
      .res_bus_err        (rrs_res_bus_err),
      .res_weight         (rrs_res_weight),
      .res_ones           (rrs_res_ones),
      .soft_req_valid     (soft_req_valid),
      .soft_req_die       (soft_req_die),
      .soft_req_row       (soft_req_row),
      .soft_req_ptype     (soft_req_ptype),
      .soft_req_mask      (soft_req_mask),
      .soft_req_offsets   (soft_req_offsets),
      .soft_req_pair      (soft_req_pair),
      .soft_req_job       (soft_req_job),
      .soft_tag_code      (rrs_soft_tag_code),
      .rrs_cbm_sws_valid  (rrs_cbm_sws_valid),
      .rrs_cbm_sws_job    (rrs_cbm_sws_job),
      .rrs_cbm_sws_cw     (rrs_cbm_sws_cw),
      .rrs_cbm_sws_code   (rrs_cbm_sws_code),
      .rrs_cbm_sws_release(rrs_cbm_sws_release),
      .rrs_sfb_conv_valid (rrs_sfb_conv_valid),
      .rrs_sfb_conv_lut   (rrs_sfb_conv_lut),
      .rrs_reg_learned    (rrs_reg_learned),
      .rrs_rlt_lu_valid   (rrs_rlt_lu_valid),
      .rrs_rlt_lu_die     (rrs_rlt_lu_die),
      .rrs_rlt_lu_row     (rrs_rlt_lu_row),
      .rrs_rlt_up_valid   (rrs_rlt_up_valid),
      .rrs_rlt_up_die     (rrs_rlt_up_die),
      .rrs_rlt_up_row     (rrs_rlt_up_row),
      .rrs_rlt_up_code    (rrs_rlt_up_code),
      .cpl_valid          (rrs_eng_cpl_valid),
      .cpl_record         (rrs_eng_cpl_record),
      .rctx_busy          (rrs_reg_rctx_busy),
      .lad_busy           (rrs_lad_busy)
  );

  // Completion requests
  assign rrs_src_valid = {rrs_bat_valid, rrs_wr_cpl_valid, rrs_eng_cpl_valid, rrs_res_cpl_valid};
  assign rrs_src_record = {
    rrs_bat_record, rrs_wr_cpl_record, rrs_eng_cpl_record, rrs_res_hard_record
  };

  tkn_rrs_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .src_valid          (rrs_src_valid),
      .src_take           (rrs_src_take),
      .src_record         (rrs_src_record),
      .rrs_reg_cpl_valid  (rrs_reg_cpl_valid),
      .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
      .rrs_reg_cpl_job    (rrs_reg_cpl_job),
      .rrs_reg_cpl_cw     (rrs_reg_cpl_cw),
      .rrs_reg_cpl_status (rrs_reg_cpl_status),
      .rrs_reg_cpl_flags  (rrs_reg_cpl_flags),
      .rrs_reg_cpl_decoder(rrs_reg_cpl_decoder),
      .rrs_reg_cpl_corr   (rrs_reg_cpl_corr),
      .rrs_reg_cpl_iters  (rrs_reg_cpl_iters),
      .rrs_reg_cpl_reads  (rrs_reg_cpl_reads),
      .rrs_reg_cpl_code   (rrs_reg_cpl_code),
      .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets)
  );

  // Write jobs
  tkn_rrs_wr #(
      .TAGS(TAGS)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_free           (rrs_wr_free),
      .wr_slot           (rrs_wr_slot),
      .wr_alloc_valid    (rrs_wr_alloc_valid),
      .wr_alloc_job      (rrs_head_job),
      .wr_alloc_tag      (rrs_issue_tag),
      .wr_alloc_row      (jt_rrs_row),
      .wr_sent_valid     (m_req_valid && m_req_ready && (m_req_op == TKN_REQ_OP_PROGRAM)),
      .wr_sent_tag       (rrs_req_tag),
      .rrs_enc_valid     (rrs_enc_valid),
      .enc_rrs_ready     (enc_rrs_ready),
      .rrs_enc_job       (rrs_enc_job),
      .rrs_enc_tag       (rrs_wr_enc_tag),
      .rrs_enc_row       (rrs_enc_row),
      .enc_rrs_done_valid(enc_rrs_done_valid),
      .enc_rrs_done_job  (rrs_done_job),
      .enc_rrs_done_bad  (enc_rrs_done_bad),
      .wr_rsp_valid      (rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_WRITE)),
      .wr_rsp_idx        (rrs_rsp_owner_idx_s1),
      .wr_rsp_fail       (rrs_rsp_fail_s1),
      .wr_cpl_valid      (rrs_wr_cpl_valid),
      .wr_cpl_take       (rrs_src_take[SRC_WR]),
      .wr_cpl_record     (rrs_wr_cpl_record),
      .wr_busy           (rrs_wr_busy)
  );

  // Learned-set word for APB, registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_reg_learned_data <= 32'd0;
    end else if (reg_rrs_learned_idx[0]) begin
      rrs_reg_learned_data <= {8'd0, rrs_reg_learned[reg_rrs_learned_idx[LEARNED_IDX_W-1:1]*TKN_OFFSETS_W+32+:24]};
    end else begin
      rrs_reg_learned_data <= rrs_reg_learned[reg_rrs_learned_idx[LEARNED_IDX_W-1:1]*TKN_OFFSETS_W+:32];
    end
  end

  assign rrs_reg_busy = rrs_req_busy || rrs_hard_busy || rrs_first_out_valid || rrs_soft_valid || rrs_lad_busy ||
      rrs_wr_busy || rrs_reg_cpl_valid;

  // Inputs that only the top-level units use, and queue levels
  wire rrs_unused_inputs;
  assign rrs_unused_inputs = ^{reg_rrs_job_die, reg_rrs_job_row, reg_rrs_job_ptype, out_rrs_res_tag,
                           rrs_first_count, rrs_soft_count, rrs_soft_in_ready, rrs_req_job};

endmodule
