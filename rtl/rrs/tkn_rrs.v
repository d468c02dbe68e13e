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
    reg_retry_act,
    reg_retry_commit,
    reg_rlt_flush,
    reg_rlt_flush_die,
    reg_rr_split,
    reg_page_levels,
    reg_soft_delta,
    rrs_reg_learned,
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
    rrs_reg_busy,
    rrs_reg_rctx_busy,
    rrs_read_sent,
    rrs_read_fail
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"

  // Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer SRC_N = 5;
  localparam integer SRC_RES = 0;
  localparam integer SRC_SOFT = 1;
  localparam integer SRC_FIN = 2;
  localparam integer SRC_WR = 3;
  localparam integer SRC_BAT = 4;

  // Tag owners
  localparam integer OWN_W = 2;
  localparam [1:0] OWN_HARD = 2'd0;
  localparam [1:0] OWN_CTX = 2'd1;
  localparam [1:0] OWN_SOFT = 2'd2;
  localparam [1:0] OWN_WRITE = 2'd3;

  // Jobs waiting for their first read, a context or a program request
  localparam integer CTX_W = 3;
  localparam integer FIRST_DEPTH = TKN_JOBS;
  localparam integer FIRST_W = 1 + TKN_LUT_W + TKN_JOB_W;
  localparam integer FIRST_CNT_W = 6;
  localparam integer SOFTQ_W = 4;
  localparam integer TBL_OP_W = 2;
  localparam integer SET_W = 5;
  localparam [1:0] PAIRS_AUTO = 2'd3;
  localparam [TKN_RLT_CODE_W-1:0] RETRY_CODES = 6'd16;
  localparam integer POINT_W = 3;
  localparam integer DIFF_W = TKN_ONES_W + 1;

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

  output wire [TKN_JOB_W-1:0] rrs_jt_id;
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

  input wire [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  input wire reg_retry_commit;
  input wire reg_rlt_flush;
  input wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  input wire [31:0] reg_rr_split;
  input wire [31:0] reg_page_levels;
  input wire [31:0] reg_soft_delta;
  output wire [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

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

  output wire rrs_reg_busy;
  output reg [3:0] rrs_reg_rctx_busy;
  output wire rrs_read_sent;
  output wire rrs_read_fail;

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

  // Request sources below recovery: hard repeats, then the first queue
  wire rrs_rep_valid;
  wire rrs_rep_ready;
  wire [TKN_JOB_W-1:0] rrs_rep_job;
  wire [TKN_MASK_W-1:0] rrs_rep_mask;
  wire rrs_base_valid;
  wire rrs_base_grant;
  wire rrs_base_program;
  wire [OWN_W-1:0] rrs_base_owner;
  wire [CTX_W-1:0] rrs_base_owner_idx;
  wire [TKN_JOB_W-1:0] rrs_base_job;
  wire [TKN_MASK_W-1:0] rrs_base_mask;
  wire [TKN_TAG_W-1:0] rrs_issue_tag;
  wire [TKN_JOB_W-1:0] rrs_req_job;
  wire rrs_first_grant;
  wire rrs_soft_pop;

  // Free context
  reg rrs_ctx_free_found;
  reg [CTX_W-1:0] rrs_ctx_free;
  wire [TKN_RCTX-1:0] rrs_alloc_valid;
  wire [1:0] rrs_alloc_pairs;

  // Responses
  wire rrs_rsp_valid_s1;
  wire rrs_rsp_stall;
  wire rrs_rsp_go;
  wire [TKN_TAG_W-1:0] rrs_rsp_tag_s1;
  wire [OWN_W-1:0] rrs_rsp_owner_s1;
  wire [CTX_W-1:0] rrs_rsp_owner_idx_s1;
  wire [TKN_JOB_W-1:0] rrs_rsp_job_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_mask_s1;
  wire rrs_rsp_fail_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_dlv_s1;
  wire rrs_req_busy;
  wire rrs_hard_busy;

  // Context signals, one slice per context
  wire [TKN_RCTX-1:0] rrs_ctx_busy;
  wire [TKN_RCTX*TKN_JOB_W-1:0] rrs_ctx_job;
  wire [TKN_RCTX*TKN_DIE_W-1:0] rrs_ctx_die;
  wire [TKN_RCTX*TKN_ROW_W-1:0] rrs_ctx_row;
  wire [TKN_RCTX*TKN_PTYPE_W-1:0] rrs_ctx_ptype;
  wire [TKN_RCTX*TKN_LUT_W-1:0] rrs_ctx_lut;
  wire [TKN_RCTX*2-1:0] rrs_ctx_pairs;
  wire [TKN_RCTX*TKN_LEVELS-1:0] rrs_ctx_levels;
  wire [TKN_RCTX*4-1:0] rrs_ctx_retry_max;
  wire [TKN_RCTX-1:0] rrs_ctx_req_valid;
  wire [TKN_RCTX-1:0] rrs_ctx_req_grant;
  wire [TKN_RCTX*TKN_MASK_W-1:0] rrs_ctx_req_mask;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] rrs_ctx_cur_offsets;
  wire [TKN_RCTX*TKN_CODE_W-1:0] rrs_ctx_cur_code;
  wire [TKN_RCTX-1:0] rrs_ctx_first;
  wire [TKN_RCTX-1:0] rrs_ctx_rsp_valid;
  wire [TKN_RCTX-1:0] rrs_ctx_res_valid;
  wire [TKN_RCTX*TKN_MASK_W-1:0] rrs_ctx_fail;
  wire [TKN_RCTX*TKN_CWS*TKN_READS_W-1:0] rrs_ctx_reads;
  wire [TKN_RCTX*TKN_MASK_W-1:0] rrs_ctx_rfail;
  wire [TKN_RCTX*TKN_MASK_W-1:0] rrs_ctx_crcmis;
  wire [TKN_RCTX*TKN_MASK_W-1:0] rrs_ctx_last_bf;
  wire [TKN_RCTX*TKN_CWS*TKN_ITER_W-1:0] rrs_ctx_last_iters;
  wire [TKN_RCTX*TKN_CODE_W-1:0] rrs_ctx_centre_code;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] rrs_ctx_centre_offsets;
  wire [TKN_RCTX-1:0] rrs_ctx_lu_valid;
  reg [TKN_RCTX-1:0] rrs_ctx_lu_grant;
  reg [TKN_RCTX-1:0] rrs_ctx_lu_done;
  wire [TKN_RCTX-1:0] rrs_ctx_tbl_valid;
  wire [TKN_RCTX-1:0] rrs_ctx_tbl_grant;
  wire [TKN_RCTX*TBL_OP_W-1:0] rrs_ctx_tbl_op;
  wire [TKN_RCTX*SET_W-1:0] rrs_ctx_tbl_code;
  wire [TKN_RCTX-1:0] rrs_ctx_tbl_trk;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] rrs_ctx_tbl_set;
  wire [TKN_RCTX-1:0] rrs_ctx_tbl_done;
  wire rrs_tbl_found;
  wire [3:0] rrs_tbl_index;
  wire [TKN_OFFSETS_W-1:0] rrs_tbl_offsets;
  wire rrs_tbl_busy;
  wire [TKN_RCTX-1:0] rrs_ctx_soft_join;
  reg [TKN_RCTX-1:0] rrs_ctx_soft_joined;
  wire [TKN_RCTX-1:0] rrs_ctx_soft_more;
  wire [TKN_RCTX-1:0] rrs_ctx_soft_cw_valid;
  wire [TKN_RCTX*TKN_CW_W-1:0] rrs_ctx_soft_cw;
  wire [TKN_RCTX-1:0] rrs_ctx_soft_start;
  wire [TKN_RCTX-1:0] rrs_ctx_soft_done;
  wire [TKN_RCTX-1:0] rrs_ctx_fin_valid;
  wire [TKN_RCTX*TKN_CW_W-1:0] rrs_ctx_fin_cw;
  wire [TKN_RCTX-1:0] rrs_ctx_fin_take;

  // Valley-search arithmetic, one context per cycle
  wire [TKN_RCTX-1:0] rrs_ctx_val_req;
  wire [TKN_RCTX-1:0] rrs_ctx_val_grant;
  wire [TKN_RCTX-1:0] rrs_ctx_val_begin;
  wire [TKN_RCTX-1:0] rrs_ctx_val_p4;
  wire [TKN_RCTX*TKN_OFS_W-1:0] rrs_ctx_val_step;
  wire [TKN_RCTX*TKN_OFS_W-1:0] rrs_ctx_val_base;
  wire [TKN_RCTX*POINT_W-1:0] rrs_ctx_val_point;
  wire [TKN_RCTX*TKN_ONES_W-1:0] rrs_ctx_val_prev_ones;
  wire [TKN_RCTX-1:0] rrs_ctx_val_prev_known;
  wire [TKN_RCTX*DIFF_W-1:0] rrs_ctx_val_best_diff;
  wire [TKN_RCTX*POINT_W-1:0] rrs_ctx_val_best_point;
  wire [TKN_RCTX-1:0] rrs_ctx_val_measured;
  wire [TKN_RCTX*TKN_ONES_W-1:0] rrs_ctx_val_cur_ones;
  wire [TKN_RCTX-1:0] rrs_ctx_val_cur_known;
  reg rrs_val_found;
  reg [CTX_W-1:0] rrs_val_pick;
  reg rrs_val_busy_q;
  reg [CTX_W-1:0] rrs_val_sel_q;
  wire [TKN_RCTX-1:0] rrs_val_cand;
  wire [POINT_W-1:0] rrs_val_next_point;
  wire [DIFF_W-1:0] rrs_val_next_best_diff;
  wire [POINT_W-1:0] rrs_val_next_best_point;
  wire rrs_val_next_measured;
  wire [TKN_OFS_W-1:0] rrs_val_next_offset;
  wire [TKN_OFS_W-1:0] rrs_val_result;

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
  wire rrs_res_success;
  wire rrs_res_needs;
  wire rrs_res_recovered;
  wire [TKN_MASK_W-1:0] rrs_res_ctx_fail;
  wire [TKN_READS_W-1:0] rrs_res_ctx_reads;
  wire [TKN_CODE_W-1:0] rrs_res_ctx_code;
  reg [3:0] rrs_res_ctx_status;
  wire [CPL_W-1:0] rrs_res_ctx_record;
  wire [CPL_W-1:0] rrs_res_hard_record;
  wire [CPL_W-1:0] rrs_res_record;

  // Completion sources
  wire [SRC_N-1:0] rrs_src_valid;
  wire [SRC_N-1:0] rrs_src_take;
  wire [SRC_N*CPL_W-1:0] rrs_src_record;
  wire rrs_bat_valid;
  wire [CPL_W-1:0] rrs_bat_record;
  wire rrs_wr_cpl_valid;
  wire [CPL_W-1:0] rrs_wr_cpl_record;
  reg rrs_fin_found;
  reg [CTX_W-1:0] rrs_fin_idx;
  wire [TKN_CW_W-1:0] rrs_fin_cw;
  wire [CPL_W-1:0] rrs_fin_record;

  // Write jobs
  wire rrs_wr_free;
  wire [CTX_W-1:0] rrs_wr_slot;
  wire rrs_wr_alloc_valid;
  wire rrs_wr_busy;

  // Soft sequences: order of contexts, start, end
  wire rrs_softq_in_valid;
  wire rrs_softq_in_ready;
  reg [CTX_W-1:0] rrs_join_idx;
  reg rrs_join_found;
  wire rrs_softq_out_valid;
  wire rrs_softq_out_ready;
  wire [CTX_W-1:0] rrs_softq_head;
  wire [SOFTQ_W-1:0] rrs_softq_count;
  wire lad_soft_valid;
  wire soft_lad_ready;
  wire [TKN_CW_W-1:0] lad_soft_cw;
  wire [TKN_READS_W-1:0] lad_soft_reads;
  reg [TKN_CODE_W-1:0] rrs_soft_tag_code;
  reg rrs_soft_running;
  wire soft_req_valid;
  wire soft_req_ready;
  wire [TKN_DIE_W-1:0] soft_req_die;
  wire [TKN_ROW_W-1:0] soft_req_row;
  wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  wire [TKN_MASK_W-1:0] soft_req_mask;
  wire [TKN_OFFSETS_W-1:0] soft_req_offsets;
  wire [TKN_PAIR_W-1:0] soft_req_pair;
  wire [TKN_JOB_W-1:0] soft_req_job;
  wire soft_rsp_valid;
  wire soft_rsp_fail;
  wire soft_rsp_dlv;
  wire soft_res_valid;
  wire soft_lad_done_valid;
  wire [2:0] soft_lad_done_ctx;
  wire [TKN_CW_W-1:0] soft_lad_done_cw;
  wire [TKN_SOFT_RES_W-1:0] soft_lad_done_kind;
  wire [TKN_ITER_W-1:0] soft_lad_done_iters;
  wire [TKN_CORR_W-1:0] soft_lad_done_corr;
  wire soft_lad_done_missing;
  wire soft_lad_done_bus_err;
  wire [TKN_READS_W-1:0] soft_lad_done_reads;
  wire soft_lad_done_fail;
  reg rrs_hold_valid;
  reg [CPL_W-1:0] rrs_hold_record;
  reg rrs_hold_written;
  reg [CTX_W-1:0] rrs_hold_ctx;
  wire rrs_hold_retire;
  wire [TKN_READS_W-1:0] rrs_done_reads;
  wire rrs_done_rfail;
  wire rrs_done_crcmis;
  wire [1:0] rrs_done_dec;
  wire [TKN_ITER_W-1:0] rrs_done_iters;
  reg [3:0] rrs_done_status;
  reg [TKN_FL_W-1:0] rrs_done_flags;
  reg [1:0] rrs_done_decoder;
  reg [TKN_ITER_W-1:0] rrs_done_iters_out;
  wire rrs_done_ok;

  // Tracking cache lookups and updates
  reg rrs_lu_busy;
  reg rrs_lu_valid_q;
  reg [CTX_W-1:0] rrs_lu_ctx;
  reg [TKN_DIE_W-1:0] rrs_lu_die_q;
  reg [TKN_ROW_W-1:0] rrs_lu_row_q;
  reg rrs_lu_found;
  reg [CTX_W-1:0] rrs_lu_pick;

  // Tracking updates: one pending per context, offered until taken
  reg [TKN_RCTX-1:0] rrs_upd_valid;
  reg [TKN_RCTX*TKN_RLT_CODE_W-1:0] rrs_upd_code;
  reg [TKN_RCTX-1:0] rrs_upd_sent;
  reg [CTX_W-1:0] rrs_upd_last;
  reg rrs_upd_found;
  reg [CTX_W-1:0] rrs_upd_pick;
  wire rrs_upd_take;
  wire rrs_res_upd;
  wire rrs_hold_upd;
  wire rrs_upd_new;
  wire [CTX_W-1:0] rrs_upd_new_ctx;
  wire [TKN_RLT_CODE_W-1:0] rrs_upd_new_code;
  wire rrs_upd_new_stale;
  wire rrs_upd_new_same;

  // Table commits and flushes since a context's read or the soft centre was sent
  reg [TKN_RCTX-1:0] rrs_rd_commit;
  reg [TKN_RCTX-1:0] rrs_rd_flush;
  reg rrs_soft_commit;
  reg rrs_soft_flush;
  reg [CTX_W-1:0] rrs_soft_ctx;
  reg [TKN_RCTX-1:0] rrs_flush_hit;

  integer index;
  integer busy_index;
  integer update_index;
  integer flush_index;
  integer offer_index;
  integer valley_index;
  integer lookup_index;
  integer join_index;
  integer fin_index;
  integer match_index;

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
      .in_data  ({reg_rrs_job_write, reg_rrs_job_lut, reg_rrs_job_id}),
      .out_valid(rrs_first_out_valid),
      .out_ready(rrs_first_out_ready),
      .out_data (rrs_first_out_data),
      .count    (rrs_first_count)
  );

  tkn_rrs_hard u_hard (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_valid      (reg_rrs_job_valid && rrs_first_in_ready),
      .adm_ready      (rrs_hard_adm_ready),
      .adm_job        (reg_rrs_job_id),
      .adm_mask       (reg_rrs_job_mask),
      .adm_unsupported(rrs_adm_unsupported),
      .rsp_valid_s1   (rrs_rsp_valid_s1),
      .rsp_hard_s1    (rrs_rsp_owner_s1 == OWN_HARD),
      .rsp_job_s1     (rrs_rsp_job_s1),
      .rsp_mask_s1    (rrs_rsp_mask_s1),
      .rsp_dlv_s1     (rrs_rsp_dlv_s1),
      .rsp_stall      (rrs_rsp_stall),
      .rep_valid      (rrs_rep_valid),
      .rep_ready      (rrs_rep_ready),
      .rep_job        (rrs_rep_job),
      .rep_mask       (rrs_rep_mask),
      .res_valid      (rrs_res_v && !rrs_res_soft && !rrs_res_hit),
      .res_kind       (rrs_res_kind),
      .res_job        (rrs_res_job),
      .res_cw         (rrs_res_cw),
      .res_code       (rrs_res_code),
      .res_iters      (rrs_res_iters),
      .res_corr       (rrs_res_corr),
      .res_decoded    (rrs_res_decoded),
      .res_bus_err    (rrs_res_bus_err),
      .res_record     (rrs_res_hard_record),
      .bat_valid      (rrs_bat_valid),
      .bat_take       (rrs_src_take[SRC_BAT]),
      .bat_record     (rrs_bat_record),
      .hard_busy      (rrs_hard_busy)
  );

  // Head of the first queue; the job table is looked up for the request being chosen
  assign rrs_head_write = rrs_first_out_data[FIRST_W-1];
  assign rrs_head_lut = rrs_first_out_data[TKN_JOB_W+:TKN_LUT_W];
  assign rrs_head_job = rrs_first_out_data[TKN_JOB_W-1:0];
  assign rrs_jt_id = rrs_rep_valid ? rrs_rep_job : rrs_head_job;
  assign rrs_head_hard = !rrs_head_write && (jt_rrs_policy == TKN_POL_HARD);
  assign rrs_head_auto = !rrs_head_write && (jt_rrs_policy == TKN_POL_AUTO);
  assign rrs_head_soft = !rrs_head_write && !rrs_head_hard && !rrs_head_auto;
  assign rrs_head_ok = rrs_head_hard || (rrs_head_auto && rrs_ctx_free_found) || (rrs_head_write && rrs_wr_free);

  always @(*) begin
    rrs_ctx_free_found = 1'b0;
    rrs_ctx_free = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (!rrs_ctx_busy[index] && !rrs_upd_valid[index]) begin
        rrs_ctx_free_found = 1'b1;
        rrs_ctx_free = index[CTX_W-1:0];
      end
    end
  end

  assign rrs_base_valid = rrs_rep_valid || (rrs_first_out_valid && rrs_head_ok);
  assign rrs_base_program = !rrs_rep_valid && rrs_head_write;
  assign rrs_base_owner = rrs_rep_valid ? OWN_HARD : rrs_head_write ? OWN_WRITE : rrs_head_auto ? OWN_CTX :
      OWN_HARD;
  assign rrs_base_owner_idx = rrs_head_write ? rrs_wr_slot : rrs_ctx_free;
  assign rrs_base_job = rrs_rep_valid ? rrs_rep_job : rrs_head_job;
  assign rrs_base_mask = rrs_rep_valid ? rrs_rep_mask : jt_rrs_mask;
  assign rrs_rep_ready = rrs_base_grant && rrs_rep_valid;
  assign rrs_first_grant = rrs_base_grant && !rrs_rep_valid;
  assign rrs_soft_pop = !rrs_rep_valid && rrs_first_out_valid && rrs_head_soft && rrs_ctx_free_found;
  assign rrs_first_out_ready = rrs_first_grant || rrs_soft_pop;
  assign rrs_wr_alloc_valid = rrs_first_grant && rrs_head_write;
  assign rrs_alloc_valid = ((rrs_first_grant && rrs_head_auto) || rrs_soft_pop) ? (8'd1 << rrs_ctx_free) :
      {TKN_RCTX{1'b0}};
  assign rrs_alloc_pairs = rrs_head_auto ? PAIRS_AUTO : jt_rrs_policy[1:0] + 2'd3;

  // Request port and tags
  tkn_rrs_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_req_valid    (rrs_ctx_req_valid),
      .ctx_req_grant    (rrs_ctx_req_grant),
      .ctx_req_mask     (rrs_ctx_req_mask),
      .ctx_cur_offsets  (rrs_ctx_cur_offsets),
      .ctx_cur_code     (rrs_ctx_cur_code),
      .ctx_die          (rrs_ctx_die),
      .ctx_row          (rrs_ctx_row),
      .ctx_ptype        (rrs_ctx_ptype),
      .ctx_job          (rrs_ctx_job),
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
      .base_job         (rrs_base_job),
      .base_mask        (rrs_base_mask),
      .base_die         (jt_rrs_die),
      .base_row         (jt_rrs_row),
      .base_ptype       (jt_rrs_ptype),
      .issue_tag        (rrs_issue_tag),
      .m_req_valid      (m_req_valid),
      .m_req_ready      (m_req_ready),
      .m_req_tag        (m_req_tag),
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
      .s_rsp_tag        (s_rsp_tag),
      .s_rsp_fail       (s_rsp_fail),
      .rsp_valid_s1     (rrs_rsp_valid_s1),
      .rsp_stall        (rrs_rsp_stall),
      .rsp_tag_s1       (rrs_rsp_tag_s1),
      .rsp_owner_s1     (rrs_rsp_owner_s1),
      .rsp_owner_idx_s1 (rrs_rsp_owner_idx_s1),
      .rsp_job_s1       (rrs_rsp_job_s1),
      .rsp_mask_s1      (rrs_rsp_mask_s1),
      .rsp_fail_s1      (rrs_rsp_fail_s1),
      .rsp_dlv_s1       (rrs_rsp_dlv_s1),
      .ing_rrs_tag      (ing_rrs_tag),
      .rrs_ing_tag_valid(rrs_ing_tag_valid),
      .rrs_ing_tag_job  (rrs_ing_tag_job),
      .rrs_ing_tag_mask (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv  (rrs_ing_tag_dlv),
      .rrs_ing_tag_code (rrs_ing_tag_code),
      .rrs_ing_tag_sense(rrs_ing_tag_sense),
      .rrs_ing_tag_pair (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid(ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag  (ing_rrs_dlv_tag),
      .ing_rrs_dlv_cw   (ing_rrs_dlv_cw),
      .rrs_read_sent    (rrs_read_sent),
      .rrs_read_fail    (rrs_read_fail),
      .req_busy         (rrs_req_busy)
  );

  // Responses go to their tag's owner
  assign rrs_rsp_go = rrs_rsp_valid_s1 && !rrs_rsp_stall;
  assign rrs_ctx_rsp_valid = (rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_CTX)) ? (8'd1 << rrs_rsp_owner_idx_s1) :
      {TKN_RCTX{1'b0}};
  assign soft_rsp_valid = rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_SOFT);
  assign soft_rsp_fail = rrs_rsp_fail_s1;
  assign soft_rsp_dlv = |rrs_rsp_dlv_s1;

  // Recovery contexts
  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < TKN_RCTX; ctx_index = ctx_index + 1) begin : g_ctx
      tkn_rrs_ctx #(
          .TKN_SOFT(TKN_SOFT),
          .TKN_RLT (TKN_RLT)
      ) u_ctx (
          .clk               (clk),
          .rst_n             (rst_n),
          .alloc_valid       (rrs_alloc_valid[ctx_index]),
          .alloc_first       (rrs_head_auto),
          .alloc_job         (rrs_head_job),
          .alloc_die         (jt_rrs_die),
          .alloc_row         (jt_rrs_row),
          .alloc_ptype       (jt_rrs_ptype),
          .alloc_mask        (jt_rrs_mask),
          .alloc_lut         (rrs_head_lut),
          .alloc_pairs       (rrs_alloc_pairs),
          .reg_rr_split      (reg_rr_split),
          .reg_page_levels   (reg_page_levels),
          .ctx_busy          (rrs_ctx_busy[ctx_index]),
          .ctx_job           (rrs_ctx_job[ctx_index*TKN_JOB_W+:TKN_JOB_W]),
          .ctx_die           (rrs_ctx_die[ctx_index*TKN_DIE_W+:TKN_DIE_W]),
          .ctx_row           (rrs_ctx_row[ctx_index*TKN_ROW_W+:TKN_ROW_W]),
          .ctx_ptype         (rrs_ctx_ptype[ctx_index*TKN_PTYPE_W+:TKN_PTYPE_W]),
          .ctx_lut           (rrs_ctx_lut[ctx_index*TKN_LUT_W+:TKN_LUT_W]),
          .ctx_pairs         (rrs_ctx_pairs[ctx_index*2+:2]),
          .ctx_levels        (rrs_ctx_levels[ctx_index*TKN_LEVELS+:TKN_LEVELS]),
          .ctx_retry_max     (rrs_ctx_retry_max[ctx_index*4+:4]),
          .ctx_req_valid     (rrs_ctx_req_valid[ctx_index]),
          .ctx_req_grant     (rrs_ctx_req_grant[ctx_index]),
          .ctx_req_mask      (rrs_ctx_req_mask[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_cur_offsets   (rrs_ctx_cur_offsets[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_cur_code      (rrs_ctx_cur_code[ctx_index*TKN_CODE_W+:TKN_CODE_W]),
          .ctx_first         (rrs_ctx_first[ctx_index]),
          .ctx_rsp_valid     (rrs_ctx_rsp_valid[ctx_index]),
          .ctx_rsp_fail      (rrs_rsp_fail_s1),
          .ctx_rsp_dlv       (rrs_rsp_dlv_s1),
          .ctx_res_valid     (rrs_ctx_res_valid[ctx_index]),
          .ctx_res_kind      (rrs_res_kind),
          .ctx_res_cw        (rrs_res_cw),
          .ctx_res_decoded   (rrs_res_decoded),
          .ctx_res_iters     (rrs_res_iters),
          .ctx_res_weight    (rrs_res_weight),
          .ctx_res_ones      (rrs_res_ones),
          .ctx_fail          (rrs_ctx_fail[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_reads         (rrs_ctx_reads[ctx_index*TKN_CWS*TKN_READS_W+:TKN_CWS*TKN_READS_W]),
          .ctx_rfail         (rrs_ctx_rfail[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_crcmis        (rrs_ctx_crcmis[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_last_bf       (rrs_ctx_last_bf[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_last_iters    (rrs_ctx_last_iters[ctx_index*TKN_CWS*TKN_ITER_W+:TKN_CWS*TKN_ITER_W]),
          .ctx_centre_code   (rrs_ctx_centre_code[ctx_index*TKN_CODE_W+:TKN_CODE_W]),
          .ctx_centre_offsets(rrs_ctx_centre_offsets[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_lu_valid      (rrs_ctx_lu_valid[ctx_index]),
          .ctx_lu_grant      (rrs_ctx_lu_grant[ctx_index]),
          .ctx_lu_done       (rrs_ctx_lu_done[ctx_index]),
          .ctx_lu_hit        (rlt_rrs_lu_hit),
          .ctx_lu_code       (rlt_rrs_lu_code),
          .ctx_tbl_valid     (rrs_ctx_tbl_valid[ctx_index]),
          .ctx_tbl_grant     (rrs_ctx_tbl_grant[ctx_index]),
          .ctx_tbl_op        (rrs_ctx_tbl_op[ctx_index*TBL_OP_W+:TBL_OP_W]),
          .ctx_tbl_code      (rrs_ctx_tbl_code[ctx_index*SET_W+:SET_W]),
          .ctx_tbl_trk       (rrs_ctx_tbl_trk[ctx_index]),
          .ctx_tbl_set       (rrs_ctx_tbl_set[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_tbl_done      (rrs_ctx_tbl_done[ctx_index]),
          .tbl_found         (rrs_tbl_found),
          .tbl_index         (rrs_tbl_index),
          .tbl_offsets       (rrs_tbl_offsets),
          .ctx_soft_join     (rrs_ctx_soft_join[ctx_index]),
          .ctx_soft_joined   (rrs_ctx_soft_joined[ctx_index]),
          .ctx_soft_more     (rrs_ctx_soft_more[ctx_index]),
          .ctx_soft_cw_valid (rrs_ctx_soft_cw_valid[ctx_index]),
          .ctx_soft_cw       (rrs_ctx_soft_cw[ctx_index*TKN_CW_W+:TKN_CW_W]),
          .ctx_soft_start    (rrs_ctx_soft_start[ctx_index]),
          .ctx_soft_done     (rrs_ctx_soft_done[ctx_index]),
          .ctx_soft_done_cw  (soft_lad_done_cw),
          .ctx_fin_valid     (rrs_ctx_fin_valid[ctx_index]),
          .ctx_fin_cw        (rrs_ctx_fin_cw[ctx_index*TKN_CW_W+:TKN_CW_W]),
          .ctx_fin_take      (rrs_ctx_fin_take[ctx_index]),
          .ctx_val_req       (rrs_ctx_val_req[ctx_index]),
          .ctx_val_grant     (rrs_ctx_val_grant[ctx_index]),
          .ctx_val_begin     (rrs_ctx_val_begin[ctx_index]),
          .ctx_val_p4        (rrs_ctx_val_p4[ctx_index]),
          .ctx_val_step      (rrs_ctx_val_step[ctx_index*TKN_OFS_W+:TKN_OFS_W]),
          .ctx_val_base      (rrs_ctx_val_base[ctx_index*TKN_OFS_W+:TKN_OFS_W]),
          .ctx_val_point     (rrs_ctx_val_point[ctx_index*POINT_W+:POINT_W]),
          .ctx_val_prev_ones (rrs_ctx_val_prev_ones[ctx_index*TKN_ONES_W+:TKN_ONES_W]),
          .ctx_val_prev_known(rrs_ctx_val_prev_known[ctx_index]),
          .ctx_val_best_diff (rrs_ctx_val_best_diff[ctx_index*DIFF_W+:DIFF_W]),
          .ctx_val_best_point(rrs_ctx_val_best_point[ctx_index*POINT_W+:POINT_W]),
          .ctx_val_measured  (rrs_ctx_val_measured[ctx_index]),
          .ctx_val_cur_ones  (rrs_ctx_val_cur_ones[ctx_index*TKN_ONES_W+:TKN_ONES_W]),
          .ctx_val_cur_known (rrs_ctx_val_cur_known[ctx_index]),
          .val_next_point    (rrs_val_next_point),
          .val_next_best_diff(rrs_val_next_best_diff),
          .val_next_best_point(rrs_val_next_best_point),
          .val_next_measured (rrs_val_next_measured),
          .val_next_offset   (rrs_val_next_offset),
          .val_result        (rrs_val_result)
      );
    end
  endgenerate

  // Valley-search arithmetic: the lowest requesting context is chosen in one
  // cycle and served in the next, so that no arbitration sits in front of the
  // arithmetic. A context asks once per point and waits in its decide state.
  assign rrs_val_cand = rrs_ctx_val_req & ~rrs_ctx_val_grant;

  always @(*) begin
    rrs_val_found = 1'b0;
    rrs_val_pick  = {CTX_W{1'b0}};
    for (valley_index = TKN_RCTX - 1; valley_index >= 0; valley_index = valley_index - 1) begin
      if (rrs_val_cand[valley_index]) begin
        rrs_val_found = 1'b1;
        rrs_val_pick  = valley_index[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_val_busy_q <= 1'b0;
      rrs_val_sel_q  <= {CTX_W{1'b0}};
    end else begin
      rrs_val_busy_q <= rrs_val_found;
      rrs_val_sel_q  <= rrs_val_pick;
    end
  end

  assign rrs_ctx_val_grant = (rrs_val_busy_q && rrs_ctx_val_req[rrs_val_sel_q]) ? (8'd1 << rrs_val_sel_q) :
      {TKN_RCTX{1'b0}};

  tkn_rrs_valley u_valley (
      .val_begin          (rrs_ctx_val_begin[rrs_val_sel_q]),
      .val_p4             (rrs_ctx_val_p4[rrs_val_sel_q]),
      .val_step           (rrs_ctx_val_step[rrs_val_sel_q*TKN_OFS_W+:TKN_OFS_W]),
      .val_base           (rrs_ctx_val_base[rrs_val_sel_q*TKN_OFS_W+:TKN_OFS_W]),
      .val_point          (rrs_ctx_val_point[rrs_val_sel_q*POINT_W+:POINT_W]),
      .val_prev_ones      (rrs_ctx_val_prev_ones[rrs_val_sel_q*TKN_ONES_W+:TKN_ONES_W]),
      .val_prev_known     (rrs_ctx_val_prev_known[rrs_val_sel_q]),
      .val_best_diff      (rrs_ctx_val_best_diff[rrs_val_sel_q*DIFF_W+:DIFF_W]),
      .val_best_point     (rrs_ctx_val_best_point[rrs_val_sel_q*POINT_W+:POINT_W]),
      .val_measured       (rrs_ctx_val_measured[rrs_val_sel_q]),
      .val_cur_ones       (rrs_ctx_val_cur_ones[rrs_val_sel_q*TKN_ONES_W+:TKN_ONES_W]),
      .val_cur_known      (rrs_ctx_val_cur_known[rrs_val_sel_q]),
      .val_next_point     (rrs_val_next_point),
      .val_next_best_diff (rrs_val_next_best_diff),
      .val_next_best_point(rrs_val_next_best_point),
      .val_next_measured  (rrs_val_next_measured),
      .val_next_offset    (rrs_val_next_offset),
      .val_result         (rrs_val_result)
  );

  // Retry table, retry walk and learned sets, shared by the contexts
  tkn_rrs_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_retry_act  (reg_retry_act),
      .ctx_retry_max  (rrs_ctx_retry_max),
      .ctx_tbl_valid  (rrs_ctx_tbl_valid),
      .ctx_tbl_grant  (rrs_ctx_tbl_grant),
      .ctx_tbl_op     (rrs_ctx_tbl_op),
      .ctx_tbl_code   (rrs_ctx_tbl_code),
      .ctx_tbl_trk    (rrs_ctx_tbl_trk),
      .ctx_tbl_set    (rrs_ctx_tbl_set),
      .ctx_die        (rrs_ctx_die),
      .ctx_levels     (rrs_ctx_levels),
      .ctx_tbl_done   (rrs_ctx_tbl_done),
      .tbl_found      (rrs_tbl_found),
      .tbl_index      (rrs_tbl_index),
      .tbl_offsets    (rrs_tbl_offsets),
      .tbl_busy       (rrs_tbl_busy),
      .rrs_reg_learned(rrs_reg_learned)
  );

  // Outcome stage: the job names its context, if any; soft outcomes go to the soft sequence.
  // A context whose codewords have all completed takes no outcome, because its job
  // may already be admitted again while the context waits for its last response.
  always @(*) begin
    rrs_match_found = 1'b0;
    rrs_match_idx   = {CTX_W{1'b0}};
    for (match_index = TKN_RCTX - 1; match_index >= 0; match_index = match_index - 1) begin
      if (rrs_ctx_busy[match_index] && (rrs_ctx_fail[match_index*TKN_MASK_W+:TKN_MASK_W] != 8'd0) &&
          (rrs_ctx_job[match_index*TKN_JOB_W+:TKN_JOB_W] == out_rrs_res_job)) begin
        rrs_match_found = 1'b1;
        rrs_match_idx   = match_index[CTX_W-1:0];
      end
    end
  end

  assign rrs_out_res_ready = !rrs_res_v || rrs_res_retire;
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

  // Completion of an outcome: hard jobs always, contexts on success of a failing codeword
  assign rrs_res_success = (rrs_res_kind == TKN_RES_WRITTEN) || (rrs_res_kind == TKN_RES_ERASED);
  assign rrs_res_ctx_fail = rrs_ctx_fail[rrs_res_idx*TKN_MASK_W+:TKN_MASK_W];
  assign rrs_res_needs = !rrs_res_soft && (!rrs_res_hit || (rrs_res_success && rrs_res_ctx_fail[rrs_res_cw]));
  assign rrs_res_recovered = rrs_res_hit && rrs_res_needs && (rrs_res_kind == TKN_RES_WRITTEN) &&
      !rrs_ctx_first[rrs_res_idx];
  assign rrs_res_upd = rrs_res_recovered && (TKN_RLT != 0);
  assign rrs_res_retire = rrs_res_v && (!rrs_res_needs || rrs_src_take[SRC_RES]);
  assign rrs_ctx_res_valid = (rrs_res_v && rrs_res_hit && !rrs_res_soft && rrs_res_retire) ? (8'd1 << rrs_res_idx) :
      {TKN_RCTX{1'b0}};
  assign soft_res_valid = rrs_res_v && rrs_res_soft;

  assign rrs_res_ctx_reads = rrs_ctx_reads[{rrs_res_idx, rrs_res_cw}*TKN_READS_W+:TKN_READS_W];
  assign rrs_res_ctx_code = rrs_ctx_cur_code[rrs_res_idx*TKN_CODE_W+:TKN_CODE_W];

  always @(*) begin
    if (rrs_res_kind == TKN_RES_ERASED) begin
      rrs_res_ctx_status = TKN_ST_ERASED;
    end else if (!rrs_ctx_first[rrs_res_idx]) begin
      rrs_res_ctx_status = TKN_ST_RECOVERED;
    end else if (rrs_res_decoded) begin
      rrs_res_ctx_status = TKN_ST_CORRECTED;
    end else begin
      rrs_res_ctx_status = TKN_ST_CLEAN;
    end
  end

  assign rrs_res_ctx_record = {
    rrs_res_job,
    rrs_res_cw,
    rrs_res_ctx_status,
    {{(TKN_FL_W - 2) {1'b0}}, rrs_res_bus_err, 1'b0},
    rrs_res_decoded ? TKN_DEC_BF : TKN_DEC_NONE,
    (rrs_res_kind == TKN_RES_WRITTEN) ? rrs_res_corr : {TKN_CORR_W{1'b0}},
    rrs_res_iters,
    rrs_res_ctx_reads,
    rrs_res_ctx_code,
    rrs_ctx_cur_offsets[rrs_res_idx*TKN_OFFSETS_W+:TKN_OFFSETS_W]
  };
  assign rrs_res_record = rrs_res_hit ? rrs_res_ctx_record : rrs_res_hard_record;

  // Failures at the end of the ladder, one context at a time
  always @(*) begin
    rrs_fin_found = 1'b0;
    rrs_fin_idx   = {CTX_W{1'b0}};
    for (fin_index = TKN_RCTX - 1; fin_index >= 0; fin_index = fin_index - 1) begin
      if (rrs_ctx_fin_valid[fin_index]) begin
        rrs_fin_found = 1'b1;
        rrs_fin_idx   = fin_index[CTX_W-1:0];
      end
    end
  end

  assign rrs_fin_cw = rrs_ctx_fin_cw[rrs_fin_idx*TKN_CW_W+:TKN_CW_W];
  assign rrs_fin_record = {
    rrs_ctx_job[rrs_fin_idx*TKN_JOB_W+:TKN_JOB_W],
    rrs_fin_cw,
    rrs_ctx_crcmis[{rrs_fin_idx, rrs_fin_cw}] ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR,
    {{(TKN_FL_W - 1) {1'b0}}, rrs_ctx_rfail[{rrs_fin_idx, rrs_fin_cw}]},
    rrs_ctx_last_bf[{rrs_fin_idx, rrs_fin_cw}] ? TKN_DEC_BF : TKN_DEC_NONE,
    {TKN_CORR_W{1'b0}},
    rrs_ctx_last_iters[{rrs_fin_idx, rrs_fin_cw}*TKN_ITER_W+:TKN_ITER_W],
    rrs_ctx_reads[{rrs_fin_idx, rrs_fin_cw}*TKN_READS_W+:TKN_READS_W],
    TKN_CODE_NONE,
    {TKN_OFFSETS_W{1'b0}}
  };
  assign rrs_ctx_fin_take = rrs_src_take[SRC_FIN] ? (8'd1 << rrs_fin_idx) : {TKN_RCTX{1'b0}};

  // Write jobs
  tkn_rrs_wr u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_free           (rrs_wr_free),
      .wr_slot           (rrs_wr_slot),
      .wr_alloc_valid    (rrs_wr_alloc_valid),
      .wr_alloc_job      (rrs_head_job),
      .wr_alloc_tag      (rrs_issue_tag),
      .wr_alloc_row      (jt_rrs_row),
      .wr_sent_valid     (m_req_valid && m_req_ready && (m_req_op == TKN_REQ_OP_PROGRAM)),
      .wr_sent_tag       (m_req_tag),
      .rrs_enc_valid     (rrs_enc_valid),
      .enc_rrs_ready     (enc_rrs_ready),
      .rrs_enc_job       (rrs_enc_job),
      .rrs_enc_tag       (rrs_enc_tag),
      .rrs_enc_row       (rrs_enc_row),
      .enc_rrs_done_valid(enc_rrs_done_valid),
      .enc_rrs_done_job  (enc_rrs_done_job),
      .enc_rrs_done_bad  (enc_rrs_done_bad),
      .wr_rsp_valid      (rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_WRITE)),
      .wr_rsp_idx        (rrs_rsp_owner_idx_s1),
      .wr_rsp_fail       (rrs_rsp_fail_s1),
      .wr_cpl_valid      (rrs_wr_cpl_valid),
      .wr_cpl_take       (rrs_src_take[SRC_WR]),
      .wr_cpl_record     (rrs_wr_cpl_record),
      .wr_busy           (rrs_wr_busy)
  );

  // Soft sequences: contexts queue in the order they reach the soft step
  always @(*) begin
    rrs_join_found = 1'b0;
    rrs_join_idx   = {CTX_W{1'b0}};
    for (join_index = TKN_RCTX - 1; join_index >= 0; join_index = join_index - 1) begin
      if (rrs_ctx_soft_join[join_index]) begin
        rrs_join_found = 1'b1;
        rrs_join_idx   = join_index[CTX_W-1:0];
      end
    end
    rrs_ctx_soft_joined = (rrs_join_found && rrs_softq_in_ready) ? (8'd1 << rrs_join_idx) : {TKN_RCTX{1'b0}};
  end

  assign rrs_softq_in_valid = rrs_join_found;

  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(TKN_RCTX)
  ) u_soft_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_softq_in_valid),
      .in_ready (rrs_softq_in_ready),
      .in_data  (rrs_join_idx),
      .out_valid(rrs_softq_out_valid),
      .out_ready(rrs_softq_out_ready),
      .out_data (rrs_softq_head),
      .count    (rrs_softq_count)
  );

  // The head context offers its failing codewords one at a time. A start is
  // offered only while no sequence runs and the hold register is empty, so the
  // end of a sequence can never withdraw an offered start.
  assign lad_soft_valid = rrs_softq_out_valid && rrs_ctx_soft_cw_valid[rrs_softq_head] && !rrs_hold_valid &&
      !rrs_soft_running;
  assign rrs_softq_out_ready = rrs_softq_out_valid && !rrs_ctx_soft_more[rrs_softq_head];
  assign lad_soft_cw = rrs_ctx_soft_cw[rrs_softq_head*TKN_CW_W+:TKN_CW_W];
  assign lad_soft_reads = rrs_ctx_reads[{rrs_softq_head, lad_soft_cw}*TKN_READS_W+:TKN_READS_W];
  assign rrs_ctx_soft_start = (lad_soft_valid && soft_lad_ready) ? (8'd1 << rrs_softq_head) :
      {TKN_RCTX{1'b0}};
  assign rrs_ctx_soft_done = soft_lad_done_valid ? (8'd1 << soft_lad_done_ctx) : {TKN_RCTX{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_soft_tag_code <= TKN_CODE_DEFAULT;
      rrs_soft_running  <= 1'b0;
    end else begin
      if (lad_soft_valid && soft_lad_ready) begin
        rrs_soft_tag_code <= rrs_ctx_centre_code[rrs_softq_head*TKN_CODE_W+:TKN_CODE_W];
        rrs_soft_running  <= 1'b1;
      end
      if (soft_lad_done_valid) begin
        rrs_soft_running <= 1'b0;
      end
    end
  end

  generate
    if (TKN_SOFT != 0) begin : g_soft
      tkn_rrs_soft u_soft (
          .clk(clk),
          .rst_n(rst_n),
          .lad_soft_valid(lad_soft_valid),
          .soft_lad_ready(soft_lad_ready),
          .lad_soft_ctx(rrs_softq_head),
          .lad_soft_job(rrs_ctx_job[rrs_softq_head*TKN_JOB_W+:TKN_JOB_W]),
          .lad_soft_cw(lad_soft_cw),
          .lad_soft_die(rrs_ctx_die[rrs_softq_head*TKN_DIE_W+:TKN_DIE_W]),
          .lad_soft_row(rrs_ctx_row[rrs_softq_head*TKN_ROW_W+:TKN_ROW_W]),
          .lad_soft_ptype(rrs_ctx_ptype[rrs_softq_head*TKN_PTYPE_W+:TKN_PTYPE_W]),
          .lad_soft_code(rrs_ctx_centre_code[rrs_softq_head*TKN_CODE_W+:TKN_CODE_W]),
          .lad_soft_offsets(rrs_ctx_centre_offsets[rrs_softq_head*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .lad_soft_pairs(rrs_ctx_pairs[rrs_softq_head*2+:2]),
          .lad_soft_lut(rrs_ctx_lut[rrs_softq_head*TKN_LUT_W+:TKN_LUT_W]),
          .lad_soft_reads(lad_soft_reads),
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
          .soft_res_kind(rrs_res_kind),
          .soft_res_iters(rrs_res_iters),
          .soft_res_bus_err(rrs_res_bus_err),
          .sfb_rrs_rb_valid(sfb_rrs_rb_valid),
          .sfb_rrs_rb_corr(sfb_rrs_rb_corr),
          .sfb_rrs_rb_missing(sfb_rrs_rb_missing),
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
          .soft_lad_done_fail(soft_lad_done_fail)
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

      wire rrs_unused_soft_inputs;
      assign rrs_unused_soft_inputs = ^{cbm_rrs_sws_ready, sfb_rrs_conv_ready, sfb_rrs_rb_valid,
                                    sfb_rrs_rb_corr, sfb_rrs_rb_missing, reg_soft_delta,
                                    soft_req_ready, soft_rsp_valid, soft_rsp_fail, soft_rsp_dlv,
                                    soft_res_valid, lad_soft_reads, rrs_soft_tag_code, rrs_ctx_lut,
                                    rrs_ctx_pairs};
    end
  endgenerate

  // Record of an ended soft sequence, built from the context in the cycle it ends
  assign rrs_done_reads = rrs_ctx_reads[{soft_lad_done_ctx, soft_lad_done_cw}*TKN_READS_W+:TKN_READS_W] +
      soft_lad_done_reads;
  assign rrs_done_rfail = rrs_ctx_rfail[{soft_lad_done_ctx, soft_lad_done_cw}] ||
      soft_lad_done_fail;
  assign rrs_done_crcmis = rrs_ctx_crcmis[{soft_lad_done_ctx, soft_lad_done_cw}] ||
      (soft_lad_done_kind == TKN_SOFT_CRC_FAIL);
  assign rrs_done_dec = rrs_ctx_last_bf[{soft_lad_done_ctx, soft_lad_done_cw}] ? TKN_DEC_BF :
      TKN_DEC_NONE;
  assign rrs_done_iters = rrs_ctx_last_iters[{soft_lad_done_ctx, soft_lad_done_cw}*TKN_ITER_W+:TKN_ITER_W];
  assign rrs_done_ok = (soft_lad_done_kind == TKN_SOFT_WRITTEN);

  always @(*) begin
    rrs_done_flags = {TKN_FL_W{1'b0}};
    rrs_done_flags[TKN_FL_BUS_ERR] = soft_lad_done_bus_err;
    if (rrs_done_ok) begin
      rrs_done_status = TKN_ST_RECOVERED;
      rrs_done_flags[TKN_FL_STATS_MISSING] = soft_lad_done_missing;
    end else begin
      rrs_done_status = rrs_done_crcmis ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR;
      rrs_done_flags[TKN_FL_READ_FAIL] = rrs_done_rfail;
    end
    if (soft_lad_done_kind == TKN_SOFT_NO_DECODE) begin
      rrs_done_decoder   = rrs_done_dec;
      rrs_done_iters_out = rrs_done_iters;
    end else begin
      rrs_done_decoder   = TKN_DEC_LSD;
      rrs_done_iters_out = soft_lad_done_iters;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_hold_valid   <= 1'b0;
      rrs_hold_written <= 1'b0;
      rrs_hold_ctx     <= {CTX_W{1'b0}};
      rrs_hold_record  <= {CPL_W{1'b0}};
    end else if (soft_lad_done_valid) begin
      rrs_hold_valid <= 1'b1;
      rrs_hold_written <= rrs_done_ok;
      rrs_hold_ctx <= soft_lad_done_ctx;
      rrs_hold_record <= {
        rrs_ctx_job[soft_lad_done_ctx*TKN_JOB_W+:TKN_JOB_W],
        soft_lad_done_cw,
        rrs_done_status,
        rrs_done_flags,
        rrs_done_decoder,
        rrs_done_ok ? soft_lad_done_corr : {TKN_CORR_W{1'b0}},
        rrs_done_iters_out,
        rrs_done_reads,
        rrs_done_ok ? rrs_ctx_centre_code[soft_lad_done_ctx*TKN_CODE_W+:TKN_CODE_W] : TKN_CODE_NONE,
        rrs_done_ok ? rrs_ctx_centre_offsets[soft_lad_done_ctx*TKN_OFFSETS_W+:TKN_OFFSETS_W] :
                  {TKN_OFFSETS_W{1'b0}}
      };
    end else if (rrs_hold_retire) begin
      rrs_hold_valid <= 1'b0;
    end
  end

  assign rrs_hold_upd = rrs_hold_written && (TKN_RLT != 0);
  assign rrs_hold_retire = rrs_hold_valid && rrs_src_take[SRC_SOFT];

  // Completion requests
  assign rrs_src_valid = {
    rrs_bat_valid,
    rrs_wr_cpl_valid,
    rrs_fin_found,
    rrs_hold_valid,
    rrs_res_v && rrs_res_needs
  };
  assign rrs_src_record = {
    rrs_bat_record, rrs_wr_cpl_record, rrs_fin_record, rrs_hold_record, rrs_res_record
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

  // Tracking lookups, one at a time
  always @(*) begin
    rrs_lu_found = 1'b0;
    rrs_lu_pick  = {CTX_W{1'b0}};
    for (lookup_index = TKN_RCTX - 1; lookup_index >= 0; lookup_index = lookup_index - 1) begin
      if (rrs_ctx_lu_valid[lookup_index]) begin
        rrs_lu_found = 1'b1;
        rrs_lu_pick  = lookup_index[CTX_W-1:0];
      end
    end
    rrs_ctx_lu_grant = ((TKN_RLT != 0) && !rrs_lu_busy && rrs_lu_found) ? (8'd1 << rrs_lu_pick) :
        {TKN_RCTX{1'b0}};
    rrs_ctx_lu_done = (rrs_lu_busy && rlt_rrs_lu_resp) ? (8'd1 << rrs_lu_ctx) : {TKN_RCTX{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_lu_busy    <= 1'b0;
      rrs_lu_valid_q <= 1'b0;
      rrs_lu_ctx     <= {CTX_W{1'b0}};
      rrs_lu_die_q   <= {TKN_DIE_W{1'b0}};
      rrs_lu_row_q   <= {TKN_ROW_W{1'b0}};
    end else begin
      if (rrs_ctx_lu_grant != {TKN_RCTX{1'b0}}) begin
        rrs_lu_busy    <= 1'b1;
        rrs_lu_valid_q <= 1'b1;
        rrs_lu_ctx     <= rrs_lu_pick;
        rrs_lu_die_q   <= rrs_ctx_die[rrs_lu_pick*TKN_DIE_W+:TKN_DIE_W];
        rrs_lu_row_q   <= rrs_ctx_row[rrs_lu_pick*TKN_ROW_W+:TKN_ROW_W];
      end
      if (rrs_lu_valid_q && rlt_rrs_lu_ready) begin
        rrs_lu_valid_q <= 1'b0;
      end
      if (rrs_ctx_lu_done != {TKN_RCTX{1'b0}}) begin
        rrs_lu_busy <= 1'b0;
      end
    end
  end

  // Without the tracking cache the lookup is tied off and the top feeds misses
  assign rrs_rlt_lu_valid = (TKN_RLT != 0) && rrs_lu_valid_q;
  assign rrs_rlt_lu_die = rrs_lu_die_q;
  assign rrs_rlt_lu_row = rrs_lu_row_q;

  // Stale reads: a commit, or a flush of the page's die, after the read or the
  // soft centre was sent. An event in the cycle of the outcome counts too.
  always @(*) begin
    for (flush_index = 0; flush_index < TKN_RCTX; flush_index = flush_index + 1) begin
      rrs_flush_hit[flush_index] = reg_rlt_flush &&
          (rrs_ctx_die[flush_index*TKN_DIE_W+:TKN_DIE_W] == reg_rlt_flush_die);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_rd_commit   <= {TKN_RCTX{1'b0}};
      rrs_rd_flush    <= {TKN_RCTX{1'b0}};
      rrs_soft_commit <= 1'b0;
      rrs_soft_flush  <= 1'b0;
      rrs_soft_ctx    <= {CTX_W{1'b0}};
    end else begin
      rrs_rd_commit <= (rrs_rd_commit & ~rrs_ctx_req_grant) | {TKN_RCTX{reg_retry_commit}};
      rrs_rd_flush  <= (rrs_rd_flush & ~rrs_ctx_req_grant) | rrs_flush_hit;
      if (lad_soft_valid && soft_lad_ready) begin
        rrs_soft_ctx    <= rrs_softq_head;
        rrs_soft_commit <= reg_retry_commit;
        rrs_soft_flush  <= rrs_flush_hit[rrs_softq_head];
      end else begin
        rrs_soft_commit <= rrs_soft_commit || reg_retry_commit;
        rrs_soft_flush  <= rrs_soft_flush || rrs_flush_hit[rrs_soft_ctx];
      end
    end
  end

  // New update of a success in recovery; a retry code needs no commit since its read
  assign rrs_upd_new = (rrs_res_upd && rrs_res_retire) || (rrs_hold_upd && rrs_hold_retire);
  assign rrs_upd_new_ctx = (rrs_res_upd && rrs_res_retire) ? rrs_res_idx : rrs_hold_ctx;
  assign rrs_upd_new_code = (rrs_res_upd && rrs_res_retire) ? rrs_res_ctx_code[TKN_RLT_CODE_W-1:0] :
      rrs_hold_record[TKN_OFFSETS_W+:TKN_RLT_CODE_W];
  assign rrs_upd_new_stale = (rrs_res_upd && rrs_res_retire) ?
      (rrs_rd_flush[rrs_res_idx] || rrs_flush_hit[rrs_res_idx] ||
       ((rrs_rd_commit[rrs_res_idx] || reg_retry_commit) && (rrs_upd_new_code < RETRY_CODES))) :
      (rrs_soft_flush || rrs_flush_hit[rrs_soft_ctx] ||
       ((rrs_soft_commit || reg_retry_commit) && (rrs_upd_new_code < RETRY_CODES)));

  // A context sends a code once, until a commit or a flush of its die
  assign rrs_upd_new_same = rrs_upd_sent[rrs_upd_new_ctx] &&
      (rrs_upd_code[rrs_upd_new_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] == rrs_upd_new_code);

  // Offer the pending updates in rotating order
  always @(*) begin
    rrs_upd_found = 1'b0;
    rrs_upd_pick  = {CTX_W{1'b0}};
    for (offer_index = TKN_RCTX - 1; offer_index >= 0; offer_index = offer_index - 1) begin
      if (rrs_upd_valid[offer_index]) begin
        rrs_upd_found = 1'b1;
        rrs_upd_pick  = offer_index[CTX_W-1:0];
      end
    end
    for (offer_index = TKN_RCTX - 1; offer_index >= 0; offer_index = offer_index - 1) begin
      if (rrs_upd_valid[offer_index] && (offer_index[CTX_W-1:0] > rrs_upd_last)) begin
        rrs_upd_pick = offer_index[CTX_W-1:0];
      end
    end
  end

  assign rrs_upd_take = rrs_rlt_up_valid && rlt_rrs_up_ready;

  // A pending update is replaced by a newer one of its context and dropped when it turns stale
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_upd_valid <= {TKN_RCTX{1'b0}};
      rrs_upd_sent  <= {TKN_RCTX{1'b0}};
      rrs_upd_code  <= {(TKN_RCTX * TKN_RLT_CODE_W) {1'b0}};
      rrs_upd_last  <= {CTX_W{1'b0}};
    end else begin
      rrs_upd_sent <= rrs_upd_sent & ~rrs_alloc_valid & ~rrs_flush_hit & ~{TKN_RCTX{reg_retry_commit}};
      if (rrs_upd_take) begin
        rrs_upd_valid[rrs_upd_pick] <= 1'b0;
        rrs_upd_last <= rrs_upd_pick;
      end
      for (update_index = 0; update_index < TKN_RCTX; update_index = update_index + 1) begin
        if (rrs_flush_hit[update_index] || (reg_retry_commit &&
            (rrs_upd_code[update_index*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] < RETRY_CODES))) begin
          rrs_upd_valid[update_index] <= 1'b0;
        end
      end
      if (rrs_upd_new && !rrs_upd_new_stale && !rrs_upd_new_same) begin
        rrs_upd_valid[rrs_upd_new_ctx] <= 1'b1;
        rrs_upd_sent[rrs_upd_new_ctx]  <= 1'b1;
        rrs_upd_code[rrs_upd_new_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] <= rrs_upd_new_code;
      end
    end
  end

  assign rrs_rlt_up_valid = (TKN_RLT != 0) && rrs_upd_found;
  assign rrs_rlt_up_die   = rrs_ctx_die[rrs_upd_pick*TKN_DIE_W+:TKN_DIE_W];
  assign rrs_rlt_up_row   = rrs_ctx_row[rrs_upd_pick*TKN_ROW_W+:TKN_ROW_W];
  assign rrs_rlt_up_code  = rrs_upd_code[rrs_upd_pick*TKN_RLT_CODE_W+:TKN_RLT_CODE_W];

  // Activity
  always @(*) begin
    rrs_reg_rctx_busy = 4'd0;
    for (busy_index = 0; busy_index < TKN_RCTX; busy_index = busy_index + 1) begin
      rrs_reg_rctx_busy = rrs_reg_rctx_busy + {3'd0, rrs_ctx_busy[busy_index]};
    end
  end

  assign rrs_reg_busy = rrs_req_busy || rrs_hard_busy || rrs_first_out_valid || (|rrs_ctx_busy) || rrs_wr_busy ||
      rrs_res_v || rrs_hold_valid || rrs_soft_running || rrs_reg_cpl_valid || rrs_lu_busy || rrs_tbl_busy ||
      (|rrs_upd_valid);

  // Inputs that only the top-level units use, and queue levels
  wire rrs_unused_inputs;
  assign rrs_unused_inputs = ^{reg_rrs_job_die, reg_rrs_job_row, reg_rrs_job_ptype, out_rrs_res_tag,
                           rrs_first_count, rrs_softq_count, rrs_rsp_tag_s1, rrs_req_job};

endmodule
