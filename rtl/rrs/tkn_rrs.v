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
  `include "tkn_rrs_ctx.vh"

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

  // Jobs waiting for their first read, a context or a program request
  localparam integer CTX_W = RRS_CTX_W;
  localparam integer FIRST_DEPTH = TKN_JOBS;
  localparam integer FIRST_W = 1 + TKN_LUT_W + TKN_JOB_W;
  localparam integer FIRST_CNT_W = 6;
  localparam integer QUEUE_CNT_W = 4;
  localparam [1:0] PAIRS_AUTO = 2'd3;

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

  // Context table, its fields per context and its read ports
  wire [TKN_RCTX*RC_W-1:0] rrs_ctx_ctrl_all;
  wire [TKN_RCTX*RD_W-1:0] rrs_ctx_data_all;
  wire [TKN_RCTX-1:0] rrs_ctx_busy;
  wire [TKN_RCTX-1:0] rrs_ctx_open;
  wire [TKN_RCTX*TKN_DIE_W-1:0] rrs_ctx_die_all;
  wire [TKN_RCTX*TKN_ROW_W-1:0] rrs_ctx_row_all;
  wire [TKN_RCTX*TKN_JOB_W-1:0] rrs_ctx_job_all;
  reg rrs_ctx_free_found;
  reg [CTX_W-1:0] rrs_ctx_free;

  // Allocation waiting for the engine
  wire rrs_alloc_push;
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
  wire rrs_reqq_ready;
  wire rrs_reqq_valid;
  wire rrs_reqq_grant;
  wire [CTX_W-1:0] rrs_reqq_head;
  wire [QUEUE_CNT_W-1:0] rrs_reqq_count;
  wire [TKN_MASK_W-1:0] rrs_reqq_mask;
  wire [TKN_OFFSETS_W-1:0] rrs_reqq_offsets;
  wire [TKN_DIE_W-1:0] rrs_reqq_die;
  wire [TKN_ROW_W-1:0] rrs_reqq_row;
  wire [TKN_PTYPE_W-1:0] rrs_reqq_ptype;
  wire [TKN_JOB_W-1:0] rrs_reqq_job;
  wire [CTX_W-1:0] rrs_look_ctx;
  wire [TKN_CODE_W-1:0] rrs_look_code;
  wire [RRS_KIND_W-1:0] rrs_reqq_kind;
  wire [TKN_RCTX-1:0] rrs_exp_commit;
  wire rrs_reqq_stale;
  wire rrs_reqq_pop;
  reg rrs_ref_valid;
  reg [CTX_W-1:0] rrs_ref_ctx;

  // Responses
  wire rrs_rsp_valid_s1;
  wire rrs_rsp_stall;
  wire rrs_hard_stall;
  wire rrs_rsp_go;
  wire rrs_rsp_ctx_s1;
  wire [TKN_TAG_W-1:0] rrs_rsp_tag_s1;
  wire [OWN_W-1:0] rrs_rsp_owner_s1;
  wire [CTX_W-1:0] rrs_rsp_owner_idx_s1;
  wire [TKN_JOB_W-1:0] rrs_rsp_job_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_mask_s1;
  wire rrs_rsp_fail_s1;
  wire [TKN_MASK_W-1:0] rrs_rsp_dlv_s1;
  wire rrs_req_busy;
  wire rrs_hard_busy;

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
  wire [RRS_CPL_W-1:0] rrs_res_hard_record;

  // Table operations, waiting in context order
  wire rrs_tblq_ready;
  wire rrs_tblq_valid;
  wire rrs_tblq_pop;
  wire [CTX_W-1:0] rrs_tblq_head;
  wire [QUEUE_CNT_W-1:0] rrs_tblq_count;
  wire [RRS_TBL_OP_W-1:0] rrs_tblq_op;
  wire [TKN_OFFSETS_W-1:0] rrs_tblq_set;
  wire rrs_tbl_valid;
  wire [CTX_W-1:0] rrs_tbl_ctx;
  wire rrs_tbl_found;
  wire [3:0] rrs_tbl_index;
  wire [TKN_OFFSETS_W-1:0] rrs_tbl_offsets;
  wire rrs_tbl_busy;

  // Tracking lookups and updates
  wire rrs_lu_valid;
  wire [CTX_W-1:0] rrs_lu_ctx;
  wire rrs_lu_hit;
  wire [TKN_RLT_CODE_W-1:0] rrs_lu_code;
  wire [TKN_RCTX-1:0] rrs_upd_pending;
  wire rrs_track_busy;

  // Soft step
  wire rrs_softq_valid;
  wire [CTX_W-1:0] rrs_softq_head;
  wire [RRS_STATE_W-1:0] rrs_softq_state;
  wire [RRS_SET_W-1:0] rrs_softq_code;
  wire rrs_softq_offer;
  wire rrs_softq_more;
  wire rrs_soft_start;
  wire rrs_hold_valid;
  wire [CTX_W-1:0] rrs_end_ctx;
  wire [TKN_CW_W-1:0] rrs_end_cw;
  wire [TKN_SOFT_RES_W-1:0] rrs_end_kind;
  wire [TKN_ITER_W-1:0] rrs_end_iters;
  wire [TKN_CORR_W-1:0] rrs_end_corr;
  wire rrs_end_missing;
  wire rrs_end_bus_err;
  wire [TKN_READS_W-1:0] rrs_end_reads;
  wire rrs_end_fail;
  wire [TKN_CODE_W-1:0] rrs_soft_tag_code;
  wire rrs_softq_busy;
  wire lad_soft_valid;
  wire soft_lad_ready;
  wire [TKN_CW_W-1:0] lad_soft_cw;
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

  // Engine and its rule
  wire [RRS_REQ_REF:0] rrs_ev_take;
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
  wire rrs_eng_cpl_valid;
  wire [RRS_CPL_W-1:0] rrs_eng_cpl_record;
  wire rrs_upd_push;
  wire [TKN_RLT_CODE_W-1:0] rrs_upd_code;
  wire rrs_upd_soft;
  wire rrs_eng_busy;

  // Completion sources
  wire [SRC_N-1:0] rrs_src_valid;
  wire [SRC_N-1:0] rrs_src_take;
  wire [SRC_N*RRS_CPL_W-1:0] rrs_src_record;
  wire rrs_bat_valid;
  wire [RRS_CPL_W-1:0] rrs_bat_record;
  wire rrs_wr_cpl_valid;
  wire [RRS_CPL_W-1:0] rrs_wr_cpl_record;

  // Write jobs
  wire rrs_wr_free;
  wire [CTX_W-1:0] rrs_wr_slot;
  wire rrs_wr_alloc_valid;
  wire rrs_wr_busy;

  integer index;
  integer busy_index;
  integer match_index;

  // Offsets and code of a context's read in flight
  function [TKN_OFFSETS_W-1:0] read_offsets;
    input [RRS_KIND_W-1:0] kind;
    input [TKN_OFFSETS_W-1:0] work;
    input [TKN_OFFSETS_W-1:0] alt;
    input [RRS_LVL_W-1:0] level;
    input [TKN_OFS_W-1:0] probe;
    begin
      case (kind)
        RRS_KIND_TRACK: read_offsets = work;
        RRS_KIND_RETRY, RRS_KIND_FINAL: read_offsets = alt;
        RRS_KIND_PROBE: begin
          read_offsets = work;
          read_offsets[level*TKN_OFS_W+:TKN_OFS_W] = probe;
        end
        default: read_offsets = {TKN_OFFSETS_W{1'b0}};
      endcase
    end
  endfunction

  function [TKN_CODE_W-1:0] read_code;
    input [RRS_KIND_W-1:0] kind;
    input [RRS_SET_W-1:0] trk_code;
    input [RRS_SET_W-1:0] retry_e;
    begin
      case (kind)
        RRS_KIND_TRACK: read_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, trk_code};
        RRS_KIND_RETRY: read_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, retry_e};
        RRS_KIND_PROBE, RRS_KIND_FINAL: read_code = TKN_CODE_LEARNED;
        default: read_code = TKN_CODE_DEFAULT;
      endcase
    end
  endfunction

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
      .rsp_stall      (rrs_hard_stall),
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

  // Fields of every context that other units compare or select
  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < TKN_RCTX; ctx_index = ctx_index + 1) begin : g_ctx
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
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (!rrs_ctx_busy[index] && !rrs_upd_pending[index]) begin
        rrs_ctx_free_found = !rrs_alloc_valid;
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
  assign rrs_alloc_push = (rrs_first_grant && rrs_head_auto) || rrs_soft_pop;

  // Allocation register, served by the engine ahead of every other event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_alloc_valid <= 1'b0;
    end else if (rrs_alloc_push) begin
      rrs_alloc_valid <= 1'b1;
    end else if (rrs_alloc_take) begin
      rrs_alloc_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rrs_alloc_push) begin
      rrs_alloc_ctx   <= rrs_ctx_free;
      rrs_alloc_first <= rrs_head_auto;
      rrs_alloc_job   <= rrs_head_job;
      rrs_alloc_die   <= jt_rrs_die;
      rrs_alloc_row   <= jt_rrs_row;
      rrs_alloc_ptype <= jt_rrs_ptype;
      rrs_alloc_mask  <= jt_rrs_mask;
      rrs_alloc_lut   <= rrs_head_lut;
      rrs_alloc_pairs <= rrs_head_auto ? PAIRS_AUTO : jt_rrs_policy[1:0] + 2'd3;
    end
  end

  // Context table
  tkn_rrs_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (rrs_wr_valid),
      .wr_ctx      (rrs_wr_ctx),
      .wr_ctrl     (rrs_wr_ctrl),
      .wr_data     (rrs_wr_data),
      .ctx_ctrl_all(rrs_ctx_ctrl_all),
      .ctx_data_all(rrs_ctx_data_all)
  );

  // Recovery requests, one per context at most
  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(TKN_RCTX)
  ) u_req_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_wr_valid && rrs_req_push),
      .in_ready (rrs_reqq_ready),
      .in_data  (rrs_ctx_s2),
      .out_valid(rrs_reqq_valid),
      .out_ready(rrs_reqq_pop),
      .out_data (rrs_reqq_head),
      .count    (rrs_reqq_count)
  );

  // A read at a retry entry expanded before a commit goes back to the engine to be
  // expanded again, so that every request sent after a commit uses the new table
  assign rrs_reqq_kind = rrs_ctx_ctrl_all[rrs_reqq_head*RC_W+RC_KIND+:RRS_KIND_W];
  assign rrs_reqq_stale = rrs_exp_commit[rrs_reqq_head] && ((rrs_reqq_kind == RRS_KIND_RETRY) ||
      ((rrs_reqq_kind == RRS_KIND_TRACK) && !rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_TRK_CODE+RRS_SET_W-1]));
  assign rrs_reqq_pop = rrs_reqq_grant || (rrs_reqq_valid && rrs_reqq_stale && !rrs_ref_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_ref_valid <= 1'b0;
      rrs_ref_ctx   <= {CTX_W{1'b0}};
    end else if (rrs_reqq_valid && rrs_reqq_stale && !rrs_ref_valid) begin
      rrs_ref_valid <= 1'b1;
      rrs_ref_ctx   <= rrs_reqq_head;
    end else if (rrs_ev_take[RRS_REQ_REF]) begin
      rrs_ref_valid <= 1'b0;
    end
  end

  // Fields of the context at the head, and of the context a delivered tag names
  assign rrs_reqq_mask = rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_RD_MASK+:TKN_MASK_W];
  assign rrs_reqq_offsets = read_offsets(
      rrs_reqq_kind,
      rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_WORK+:TKN_OFFSETS_W],
      rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_ALT+:TKN_OFFSETS_W],
      rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_LEVEL+:RRS_LVL_W],
      rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_VOFFSET+:TKN_OFS_W]
  );
  assign rrs_reqq_die = rrs_ctx_die_all[rrs_reqq_head*TKN_DIE_W+:TKN_DIE_W];
  assign rrs_reqq_row = rrs_ctx_row_all[rrs_reqq_head*TKN_ROW_W+:TKN_ROW_W];
  assign rrs_reqq_ptype = rrs_ctx_data_all[rrs_reqq_head*RD_W+RD_PTYPE+:TKN_PTYPE_W];
  assign rrs_reqq_job = rrs_ctx_job_all[rrs_reqq_head*TKN_JOB_W+:TKN_JOB_W];
  // A context still waiting for its allocation has only its first read out
  assign rrs_look_code = (rrs_alloc_valid && (rrs_look_ctx == rrs_alloc_ctx)) ? TKN_CODE_DEFAULT : read_code(
      rrs_ctx_ctrl_all[rrs_look_ctx*RC_W+RC_KIND+:RRS_KIND_W],
      rrs_ctx_data_all[rrs_look_ctx*RD_W+RD_TRK_CODE+:RRS_SET_W],
      rrs_ctx_data_all[rrs_look_ctx*RD_W+RD_RETRY_E+:RRS_SET_W]
  );

  // Request port and tags
  tkn_rrs_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_valid        (rrs_reqq_valid && !rrs_reqq_stale),
      .rec_grant        (rrs_reqq_grant),
      .rec_ctx          (rrs_reqq_head),
      .rec_mask         (rrs_reqq_mask),
      .rec_offsets      (rrs_reqq_offsets),
      .rec_die          (rrs_reqq_die),
      .rec_row          (rrs_reqq_row),
      .rec_ptype        (rrs_reqq_ptype),
      .rec_job          (rrs_reqq_job),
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

  // Responses go to their tag's owner; a context's response waits for the engine
  assign rrs_rsp_ctx_s1 = rrs_rsp_valid_s1 && (rrs_rsp_owner_s1 == OWN_CTX);
  assign rrs_rsp_stall = rrs_hard_stall || (rrs_rsp_ctx_s1 && !rrs_ev_take[RRS_REQ_RSP]);
  assign rrs_rsp_go = rrs_rsp_valid_s1 && !rrs_rsp_stall;
  assign soft_rsp_valid = rrs_rsp_go && (rrs_rsp_owner_s1 == OWN_SOFT);
  assign soft_rsp_fail = rrs_rsp_fail_s1;
  assign soft_rsp_dlv = |rrs_rsp_dlv_s1;

  // Outcome stage: the job names its context, if any; soft outcomes go to the soft sequence.
  // A context whose codewords have all completed takes no outcome, because its job
  // may already be admitted again while the context waits for its last response.
  always @(*) begin
    rrs_match_found = 1'b0;
    rrs_match_idx   = {CTX_W{1'b0}};
    for (match_index = TKN_RCTX - 1; match_index >= 0; match_index = match_index - 1) begin
      if (rrs_ctx_open[match_index] && (rrs_ctx_job_all[match_index*TKN_JOB_W+:TKN_JOB_W] == out_rrs_res_job)) begin
        rrs_match_found = 1'b1;
        rrs_match_idx   = match_index[CTX_W-1:0];
      end
    end
  end

  // No outcome is taken while an allocation waits, so the new context is matched
  assign rrs_out_res_ready = (!rrs_res_v || rrs_res_retire) && !rrs_alloc_valid;
  assign rrs_res_take_in = out_rrs_res_valid && rrs_out_res_ready;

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
      (rrs_res_soft || (rrs_res_hit ? rrs_ev_take[RRS_REQ_RES] : rrs_src_take[SRC_RES]));
  assign soft_res_valid = rrs_res_v && rrs_res_soft;

  // Table operations
  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(TKN_RCTX)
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

  // Operands of the head context; a learned-set write takes its valley set
  assign rrs_tblq_op = rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_TBL_OP+:RRS_TBL_OP_W];
  assign rrs_tblq_set = (rrs_tblq_op == RRS_TBL_WRITE) ? rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_ALT+:TKN_OFFSETS_W] :
      rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_WORK+:TKN_OFFSETS_W];

  tkn_rrs_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_retry_act  (reg_retry_act),
      .op_valid       (rrs_tblq_valid),
      .op_ready       (rrs_tblq_pop),
      .op_ctx         (rrs_tblq_head),
      .op_kind        (rrs_tblq_op),
      .op_code        (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_TBL_CODE+:RRS_SET_W]),
      .op_retry_max   (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_RETRY_MAX+:4]),
      .op_trk         (rrs_ctx_ctrl_all[rrs_tblq_head*RC_W+RC_TRK_MADE]),
      .op_set         (rrs_tblq_set),
      .op_die         (rrs_ctx_die_all[rrs_tblq_head*TKN_DIE_W+:TKN_DIE_W]),
      .op_levels      (rrs_ctx_data_all[rrs_tblq_head*RD_W+RD_LEVELS+:TKN_LEVELS]),
      .tbl_valid      (rrs_tbl_valid),
      .tbl_take       (rrs_ev_take[RRS_REQ_TBL]),
      .tbl_ctx        (rrs_tbl_ctx),
      .tbl_found      (rrs_tbl_found),
      .tbl_index      (rrs_tbl_index),
      .tbl_offsets    (rrs_tbl_offsets),
      .tbl_busy       (rrs_tbl_busy),
      .rrs_reg_learned(rrs_reg_learned)
  );

  // Tracking lookups, pending updates and stale reads
  tkn_rrs_track #(
      .TKN_RLT(TKN_RLT)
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
      .rd_sent          (rrs_reqq_grant),
      .rd_sent_ctx      (rrs_reqq_head),
      .soft_start       (rrs_soft_start),
      .soft_start_ctx   (rrs_softq_head),
      .alloc_push       (rrs_alloc_push),
      .alloc_ctx        (rrs_ctx_free),
      .exp_take         (rrs_ev_take[RRS_REQ_TBL]),
      .exp_ctx          (rrs_tbl_ctx),
      .exp_commit       (rrs_exp_commit),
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

  // Soft step: the head context offers its prepared codeword. A context in the
  // queue is in the soft step, or expanding its next centre, until its last
  // failing codeword has ended.
  assign rrs_softq_state = rrs_ctx_ctrl_all[rrs_softq_head*RC_W+RC_STATE+:RRS_STATE_W];
  assign rrs_softq_code = rrs_ctx_data_all[rrs_softq_head*RD_W+RD_CENTRE_CODE+:RRS_SET_W];
  assign rrs_softq_offer = rrs_softq_valid && (rrs_softq_state == RRS_ST_SOFT) &&
      rrs_ctx_ctrl_all[rrs_softq_head*RC_W+RC_PREP];
  assign rrs_softq_more = rrs_ctx_open[rrs_softq_head] &&
      ((rrs_softq_state == RRS_ST_SOFT) || (rrs_softq_state == RRS_ST_TABLE));
  assign lad_soft_cw = rrs_ctx_data_all[rrs_softq_head*RD_W+RD_SOFT_CW+:TKN_CW_W];

  tkn_rrs_softq u_softq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .push_valid           (rrs_wr_valid && rrs_soft_push),
      .push_ctx             (rrs_ctx_s2),
      .head_valid           (rrs_softq_valid),
      .head_ctx             (rrs_softq_head),
      .head_offer           (rrs_softq_offer),
      .head_more            (rrs_softq_more),
      .head_code            ({{(TKN_CODE_W - RRS_SET_W) {1'b0}}, rrs_softq_code}),
      .lad_soft_valid       (lad_soft_valid),
      .soft_lad_ready       (soft_lad_ready),
      .soft_start           (rrs_soft_start),
      .soft_lad_done_valid  (soft_lad_done_valid),
      .soft_lad_done_ctx    (soft_lad_done_ctx),
      .soft_lad_done_cw     (soft_lad_done_cw),
      .soft_lad_done_kind   (soft_lad_done_kind),
      .soft_lad_done_iters  (soft_lad_done_iters),
      .soft_lad_done_corr   (soft_lad_done_corr),
      .soft_lad_done_missing(soft_lad_done_missing),
      .soft_lad_done_bus_err(soft_lad_done_bus_err),
      .soft_lad_done_reads  (soft_lad_done_reads),
      .soft_lad_done_fail   (soft_lad_done_fail),
      .end_valid            (rrs_hold_valid),
      .end_take             (rrs_ev_take[RRS_REQ_END]),
      .end_ctx              (rrs_end_ctx),
      .end_cw               (rrs_end_cw),
      .end_kind             (rrs_end_kind),
      .end_iters            (rrs_end_iters),
      .end_corr             (rrs_end_corr),
      .end_missing          (rrs_end_missing),
      .end_bus_err          (rrs_end_bus_err),
      .end_reads            (rrs_end_reads),
      .end_fail             (rrs_end_fail),
      .soft_tag_code        (rrs_soft_tag_code),
      .softq_busy           (rrs_softq_busy)
  );

  generate
    if (TKN_SOFT != 0) begin : g_soft
      tkn_rrs_soft u_soft (
          .clk(clk),
          .rst_n(rst_n),
          .lad_soft_valid(lad_soft_valid),
          .soft_lad_ready(soft_lad_ready),
          .lad_soft_ctx(rrs_softq_head),
          .lad_soft_job(rrs_ctx_job_all[rrs_softq_head*TKN_JOB_W+:TKN_JOB_W]),
          .lad_soft_cw(lad_soft_cw),
          .lad_soft_die(rrs_ctx_die_all[rrs_softq_head*TKN_DIE_W+:TKN_DIE_W]),
          .lad_soft_row(rrs_ctx_row_all[rrs_softq_head*TKN_ROW_W+:TKN_ROW_W]),
          .lad_soft_ptype(rrs_ctx_data_all[rrs_softq_head*RD_W+RD_PTYPE+:TKN_PTYPE_W]),
          .lad_soft_code({{(TKN_CODE_W - RRS_SET_W) {1'b0}}, rrs_softq_code}),
          .lad_soft_offsets(rrs_ctx_data_all[rrs_softq_head*RD_W+RD_WORK+:TKN_OFFSETS_W]),
          .lad_soft_pairs(rrs_ctx_data_all[rrs_softq_head*RD_W+RD_PAIRS+:2]),
          .lad_soft_lut(rrs_ctx_data_all[rrs_softq_head*RD_W+RD_LUT+:TKN_LUT_W]),
          .lad_soft_reads(rrs_ctx_ctrl_all[rrs_softq_head*RC_W+RC_READS+lad_soft_cw*TKN_READS_W+:TKN_READS_W]),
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
                                    soft_res_valid, rrs_soft_tag_code, lad_soft_valid, lad_soft_cw};
    end
  endgenerate

  // Engine: one event per cycle in s1, read-modify-write of its context in s2
  tkn_rrs_eng u_eng (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (rrs_alloc_valid),
      .alloc_ctx   (rrs_alloc_ctx),
      .rsp_valid   (rrs_rsp_ctx_s1),
      .rsp_ctx     (rrs_rsp_owner_idx_s1),
      .res_valid   (rrs_res_v && rrs_res_hit && !rrs_res_soft),
      .res_ctx     (rrs_res_idx),
      .res_cpl     ((rrs_res_kind == TKN_RES_WRITTEN) || (rrs_res_kind == TKN_RES_ERASED)),
      .lu_valid    (rrs_lu_valid),
      .lu_ctx      (rrs_lu_ctx),
      .tbl_valid   (rrs_tbl_valid),
      .tbl_ctx     (rrs_tbl_ctx),
      .end_valid   (rrs_hold_valid),
      .end_ctx     (rrs_end_ctx),
      .ref_valid   (rrs_ref_valid),
      .ref_ctx     (rrs_ref_ctx),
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
      .cpl_valid   (rrs_eng_cpl_valid),
      .cpl_take    (rrs_src_take[SRC_ENG]),
      .cpl_record  (rrs_eng_cpl_record),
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
      .rsp_fail       (rrs_rsp_fail_s1),
      .rsp_dlv        (rrs_rsp_dlv_s1),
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
      .reg_rr_split   (reg_rr_split),
      .reg_page_levels(reg_page_levels),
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
      .upd_soft       (rrs_upd_soft)
  );

  // Completion requests
  assign rrs_src_valid = {rrs_bat_valid, rrs_wr_cpl_valid, rrs_eng_cpl_valid, rrs_res_v && !rrs_res_soft && !rrs_res_hit};
  assign rrs_src_record = {rrs_bat_record, rrs_wr_cpl_record, rrs_eng_cpl_record, rrs_res_hard_record};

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

  // Activity; a waiting allocation counts as a context in use
  always @(*) begin
    rrs_reg_rctx_busy = {3'd0, rrs_alloc_valid};
    for (busy_index = 0; busy_index < TKN_RCTX; busy_index = busy_index + 1) begin
      rrs_reg_rctx_busy = rrs_reg_rctx_busy + {3'd0, rrs_ctx_busy[busy_index]};
    end
  end

  assign rrs_reg_busy = rrs_req_busy || rrs_hard_busy || rrs_first_out_valid || (|rrs_ctx_busy) ||
      rrs_alloc_valid || rrs_wr_busy || rrs_res_v || rrs_eng_busy || rrs_softq_busy || rrs_reg_cpl_valid ||
      rrs_track_busy || rrs_tbl_busy || rrs_reqq_valid || rrs_tblq_valid || rrs_ref_valid;

  // Inputs that only the top-level units use, and queue levels
  wire rrs_unused_inputs;
  assign rrs_unused_inputs = ^{reg_rrs_job_die, reg_rrs_job_row, reg_rrs_job_ptype, out_rrs_res_tag,
                           rrs_first_count, rrs_rsp_tag_s1, rrs_req_job, rrs_reqq_ready, rrs_reqq_count,
                           rrs_tblq_ready, rrs_tblq_count, soft_lad_done_ctx, rrs_ev_s2};

endmodule
