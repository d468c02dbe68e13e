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
  localparam integer UPD_W = TKN_DIE_W + TKN_ROW_W + TKN_RLT_CODE_W;
  localparam integer UPD_DEPTH = 2;
  localparam integer UPD_CNT_W = 2;
  localparam integer TBL_OP_W = 2;
  localparam integer SET_W = 5;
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
  wire adm_fire;
  wire adm_soft;
  wire adm_queued;
  wire adm_unsupported;
  wire hard_adm_ready;
  wire first_in_ready;
  wire first_out_valid;
  wire first_out_ready;
  wire [FIRST_W-1:0] first_out_data;
  wire [FIRST_CNT_W-1:0] first_count;
  wire head_write;
  wire [TKN_LUT_W-1:0] head_lut;
  wire [TKN_JOB_W-1:0] head_job;
  wire head_hard;
  wire head_auto;
  wire head_soft;
  wire head_ok;

  // Request sources below recovery: hard repeats, then the first queue
  wire rep_valid;
  wire rep_ready;
  wire [TKN_JOB_W-1:0] rep_job;
  wire [TKN_MASK_W-1:0] rep_mask;
  wire base_valid;
  wire base_grant;
  wire base_program;
  wire [OWN_W-1:0] base_owner;
  wire [CTX_W-1:0] base_owner_idx;
  wire [TKN_JOB_W-1:0] base_job;
  wire [TKN_MASK_W-1:0] base_mask;
  wire [TKN_TAG_W-1:0] issue_tag;
  wire [TKN_JOB_W-1:0] req_job;
  wire first_grant;
  wire soft_pop;
  wire [TKN_LEVELS-1:0] head_levels;

  // Free context
  reg ctx_free_found;
  reg [CTX_W-1:0] ctx_free;
  wire [TKN_RCTX-1:0] alloc_valid;
  wire [1:0] alloc_pairs;

  // Responses
  wire rsp_valid_s1;
  wire rsp_stall;
  wire rsp_go;
  wire [TKN_TAG_W-1:0] rsp_tag_s1;
  wire [OWN_W-1:0] rsp_owner_s1;
  wire [CTX_W-1:0] rsp_owner_idx_s1;
  wire [TKN_JOB_W-1:0] rsp_job_s1;
  wire [TKN_MASK_W-1:0] rsp_mask_s1;
  wire rsp_fail_s1;
  wire [TKN_MASK_W-1:0] rsp_dlv_s1;
  wire req_busy;
  wire hard_busy;

  // Context signals, one slice per context
  wire [TKN_RCTX-1:0] ctx_busy;
  wire [TKN_RCTX*TKN_JOB_W-1:0] ctx_job;
  wire [TKN_RCTX*TKN_DIE_W-1:0] ctx_die;
  wire [TKN_RCTX*TKN_ROW_W-1:0] ctx_row;
  wire [TKN_RCTX*TKN_PTYPE_W-1:0] ctx_ptype;
  wire [TKN_RCTX*TKN_LUT_W-1:0] ctx_lut;
  wire [TKN_RCTX*2-1:0] ctx_pairs;
  wire [TKN_RCTX*TKN_LEVELS-1:0] ctx_levels;
  wire [TKN_RCTX-1:0] ctx_req_valid;
  wire [TKN_RCTX-1:0] ctx_req_grant;
  wire [TKN_RCTX*TKN_MASK_W-1:0] ctx_req_mask;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] ctx_cur_offsets;
  wire [TKN_RCTX*TKN_CODE_W-1:0] ctx_cur_code;
  wire [TKN_RCTX-1:0] ctx_first;
  wire [TKN_RCTX-1:0] ctx_rsp_valid;
  wire [TKN_RCTX-1:0] ctx_res_valid;
  wire [TKN_RCTX*TKN_MASK_W-1:0] ctx_fail;
  wire [TKN_RCTX*TKN_CWS*TKN_READS_W-1:0] ctx_reads;
  wire [TKN_RCTX*TKN_MASK_W-1:0] ctx_rfail;
  wire [TKN_RCTX*TKN_MASK_W-1:0] ctx_crcmis;
  wire [TKN_RCTX*TKN_CWS*2-1:0] ctx_last_dec;
  wire [TKN_RCTX*TKN_CWS*TKN_ITER_W-1:0] ctx_last_iters;
  wire [TKN_RCTX*TKN_CODE_W-1:0] ctx_centre_code;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] ctx_centre_offsets;
  wire [TKN_RCTX-1:0] ctx_lu_valid;
  reg [TKN_RCTX-1:0] ctx_lu_grant;
  reg [TKN_RCTX-1:0] ctx_lu_done;
  wire [TKN_RCTX-1:0] ctx_tbl_valid;
  wire [TKN_RCTX-1:0] ctx_tbl_grant;
  wire [TKN_RCTX*TBL_OP_W-1:0] ctx_tbl_op;
  wire [TKN_RCTX*SET_W-1:0] ctx_tbl_code;
  wire [TKN_RCTX-1:0] ctx_tbl_trk;
  wire [TKN_RCTX*TKN_OFFSETS_W-1:0] ctx_tbl_set;
  wire [TKN_RCTX-1:0] ctx_tbl_done;
  wire tbl_found;
  wire [3:0] tbl_index;
  wire [TKN_OFFSETS_W-1:0] tbl_offsets;
  wire tbl_busy;
  wire [TKN_RCTX-1:0] ctx_soft_join;
  reg [TKN_RCTX-1:0] ctx_soft_joined;
  wire [TKN_RCTX-1:0] ctx_soft_cw_valid;
  wire [TKN_RCTX*TKN_CW_W-1:0] ctx_soft_cw;
  wire [TKN_RCTX-1:0] ctx_soft_start;
  wire [TKN_RCTX-1:0] ctx_soft_done;
  wire [TKN_RCTX-1:0] ctx_fin_valid;
  wire [TKN_RCTX*TKN_CW_W-1:0] ctx_fin_cw;
  wire [TKN_RCTX-1:0] ctx_fin_take;

  // Outcome stage
  reg res_v;
  reg [TKN_RES_W-1:0] res_kind;
  reg [TKN_JOB_W-1:0] res_job;
  reg [TKN_CW_W-1:0] res_cw;
  reg [TKN_CODE_W-1:0] res_code;
  reg [TKN_ITER_W-1:0] res_iters;
  reg [TKN_CORR_W-1:0] res_corr;
  reg res_decoded;
  reg res_bus_err;
  reg [TKN_WEIGHT_W-1:0] res_weight;
  reg [TKN_ONES_W-1:0] res_ones;
  reg res_soft;
  reg res_hit;
  reg [CTX_W-1:0] res_idx;
  reg match_found;
  reg [CTX_W-1:0] match_idx;
  wire res_take_in;
  wire res_retire;
  wire res_success;
  wire res_needs;
  wire res_recovered;
  wire [TKN_MASK_W-1:0] res_ctx_fail;
  wire [TKN_READS_W-1:0] res_ctx_reads;
  wire [TKN_CODE_W-1:0] res_ctx_code;
  reg [3:0] res_ctx_status;
  wire [CPL_W-1:0] res_ctx_record;
  wire [CPL_W-1:0] res_hard_record;
  wire [CPL_W-1:0] res_record;

  // Completion sources
  wire [SRC_N-1:0] src_valid;
  wire [SRC_N-1:0] src_take;
  wire [SRC_N*CPL_W-1:0] src_record;
  wire bat_valid;
  wire [CPL_W-1:0] bat_record;
  wire wr_cpl_valid;
  wire [CPL_W-1:0] wr_cpl_record;
  reg fin_found;
  reg [CTX_W-1:0] fin_idx;
  wire [TKN_CW_W-1:0] fin_cw;
  wire [CPL_W-1:0] fin_record;

  // Write jobs
  wire wr_free;
  wire [CTX_W-1:0] wr_slot;
  wire wr_alloc_valid;
  wire wr_busy;

  // Soft sequences: order of contexts, start, end
  wire softq_in_valid;
  wire softq_in_ready;
  reg [CTX_W-1:0] join_idx;
  reg join_found;
  wire softq_out_valid;
  wire softq_out_ready;
  wire [CTX_W-1:0] softq_head;
  wire [SOFTQ_W-1:0] softq_count;
  wire lad_soft_valid;
  wire soft_lad_ready;
  wire [TKN_CW_W-1:0] lad_soft_cw;
  wire [TKN_READS_W-1:0] lad_soft_reads;
  reg [TKN_CODE_W-1:0] soft_tag_code;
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
  reg hold_valid;
  reg [CPL_W-1:0] hold_record;
  reg hold_written;
  reg [CTX_W-1:0] hold_ctx;
  wire hold_retire;
  wire [TKN_READS_W-1:0] done_reads;
  wire done_rfail;
  wire done_crcmis;
  wire [1:0] done_dec;
  wire [TKN_ITER_W-1:0] done_iters;
  reg [3:0] done_status;
  reg [TKN_FL_W-1:0] done_flags;
  reg [1:0] done_decoder;
  reg [TKN_ITER_W-1:0] done_iters_out;
  wire done_ok;

  // Tracking cache lookups and updates
  reg lu_busy;
  reg lu_valid_q;
  reg [CTX_W-1:0] lu_ctx;
  reg [TKN_DIE_W-1:0] lu_die_q;
  reg [TKN_ROW_W-1:0] lu_row_q;
  reg lu_found;
  reg [CTX_W-1:0] lu_pick;
  wire upd_in_valid;
  wire upd_in_ready;
  wire [UPD_W-1:0] upd_in_data;
  wire upd_out_valid;
  wire [UPD_W-1:0] upd_out_data;
  wire [UPD_CNT_W-1:0] upd_count;
  wire upd_room;
  reg [TKN_RCTX-1:0] upd_sent_valid;
  reg [TKN_RCTX*TKN_RLT_CODE_W-1:0] upd_sent_code;
  wire res_upd;
  wire hold_upd;
  wire upd_from_res;
  wire [CTX_W-1:0] upd_ctx;
  wire [TKN_RLT_CODE_W-1:0] upd_code;

  integer index;

  // Admission: hard, auto, write and soft jobs wait in order for their first action
  assign adm_soft = !reg_rrs_job_write && (TKN_SOFT != 0) &&
      ((reg_rrs_job_policy == TKN_POL_SOFT1) || (reg_rrs_job_policy == TKN_POL_SOFT2) ||
       (reg_rrs_job_policy == TKN_POL_SOFT3));
  assign adm_queued = reg_rrs_job_write || adm_soft ||
      (reg_rrs_job_policy == TKN_POL_AUTO) || (reg_rrs_job_policy == TKN_POL_HARD);
  assign adm_unsupported = !adm_queued;
  assign rrs_reg_job_ready = first_in_ready && hard_adm_ready;
  assign adm_fire = reg_rrs_job_valid && rrs_reg_job_ready;

  tkn_fifo #(
      .WIDTH(FIRST_W),
      .DEPTH(FIRST_DEPTH)
  ) u_first_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (adm_fire && adm_queued),
      .in_ready (first_in_ready),
      .in_data  ({reg_rrs_job_write, reg_rrs_job_lut, reg_rrs_job_id}),
      .out_valid(first_out_valid),
      .out_ready(first_out_ready),
      .out_data (first_out_data),
      .count    (first_count)
  );

  tkn_rrs_hard u_hard (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_valid      (reg_rrs_job_valid && first_in_ready),
      .adm_ready      (hard_adm_ready),
      .adm_job        (reg_rrs_job_id),
      .adm_mask       (reg_rrs_job_mask),
      .adm_unsupported(adm_unsupported),
      .rsp_valid_s1   (rsp_valid_s1),
      .rsp_hard_s1    (rsp_owner_s1 == OWN_HARD),
      .rsp_job_s1     (rsp_job_s1),
      .rsp_mask_s1    (rsp_mask_s1),
      .rsp_dlv_s1     (rsp_dlv_s1),
      .rsp_stall      (rsp_stall),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .rep_job        (rep_job),
      .rep_mask       (rep_mask),
      .res_valid      (res_v && !res_soft && !res_hit),
      .res_kind       (res_kind),
      .res_job        (res_job),
      .res_cw         (res_cw),
      .res_code       (res_code),
      .res_iters      (res_iters),
      .res_corr       (res_corr),
      .res_decoded    (res_decoded),
      .res_bus_err    (res_bus_err),
      .res_record     (res_hard_record),
      .bat_valid      (bat_valid),
      .bat_take       (src_take[SRC_BAT]),
      .bat_record     (bat_record),
      .hard_busy      (hard_busy)
  );

  // Head of the first queue; the job table is looked up for the request being chosen
  assign head_write = first_out_data[FIRST_W-1];
  assign head_lut = first_out_data[TKN_JOB_W+:TKN_LUT_W];
  assign head_job = first_out_data[TKN_JOB_W-1:0];
  assign rrs_jt_id = rep_valid ? rep_job : head_job;
  assign head_hard = !head_write && (jt_rrs_policy == TKN_POL_HARD);
  assign head_auto = !head_write && (jt_rrs_policy == TKN_POL_AUTO);
  assign head_soft = !head_write && !head_hard && !head_auto;
  assign head_ok = head_hard || (head_auto && ctx_free_found) || (head_write && wr_free);
  assign head_levels = reg_page_levels[jt_rrs_ptype*8+:TKN_LEVELS];

  always @(*) begin
    ctx_free_found = 1'b0;
    ctx_free = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (!ctx_busy[index]) begin
        ctx_free_found = 1'b1;
        ctx_free = index[CTX_W-1:0];
      end
    end
  end

  assign base_valid = rep_valid || (first_out_valid && head_ok);
  assign base_program = !rep_valid && head_write;
  assign base_owner = rep_valid ? OWN_HARD : head_write ? OWN_WRITE : head_auto ? OWN_CTX :
      OWN_HARD;
  assign base_owner_idx = head_write ? wr_slot : ctx_free;
  assign base_job = rep_valid ? rep_job : head_job;
  assign base_mask = rep_valid ? rep_mask : jt_rrs_mask;
  assign rep_ready = base_grant && rep_valid;
  assign first_grant = base_grant && !rep_valid;
  assign soft_pop = !rep_valid && first_out_valid && head_soft && ctx_free_found;
  assign first_out_ready = first_grant || soft_pop;
  assign wr_alloc_valid = first_grant && head_write;
  assign alloc_valid = ((first_grant && head_auto) || soft_pop) ? (8'd1 << ctx_free) :
      {TKN_RCTX{1'b0}};
  assign alloc_pairs = head_auto ? PAIRS_AUTO : jt_rrs_policy[1:0] + 2'd3;

  // Request port and tags
  tkn_rrs_req u_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_req_valid     (ctx_req_valid),
      .ctx_req_grant     (ctx_req_grant),
      .ctx_req_mask      (ctx_req_mask),
      .ctx_cur_offsets   (ctx_cur_offsets),
      .ctx_cur_code      (ctx_cur_code),
      .ctx_die           (ctx_die),
      .ctx_row           (ctx_row),
      .ctx_ptype         (ctx_ptype),
      .ctx_job           (ctx_job),
      .soft_req_valid    (soft_req_valid),
      .soft_req_ready    (soft_req_ready),
      .soft_req_die      (soft_req_die),
      .soft_req_row      (soft_req_row),
      .soft_req_ptype    (soft_req_ptype),
      .soft_req_mask     (soft_req_mask),
      .soft_req_offsets  (soft_req_offsets),
      .soft_req_pair     (soft_req_pair),
      .soft_req_job      (soft_req_job),
      .soft_tag_code     (soft_tag_code),
      .base_valid        (base_valid),
      .base_grant        (base_grant),
      .base_program      (base_program),
      .base_owner        (base_owner),
      .base_owner_idx    (base_owner_idx),
      .base_job          (base_job),
      .base_mask         (base_mask),
      .base_die          (jt_rrs_die),
      .base_row          (jt_rrs_row),
      .base_ptype        (jt_rrs_ptype),
      .issue_tag         (issue_tag),
      .m_req_valid       (m_req_valid),
      .m_req_ready       (m_req_ready),
      .m_req_tag         (m_req_tag),
      .m_req_op          (m_req_op),
      .m_req_die         (m_req_die),
      .m_req_row         (m_req_row),
      .m_req_ptype       (m_req_ptype),
      .m_req_offsets     (m_req_offsets),
      .m_req_sense       (m_req_sense),
      .m_req_mask        (m_req_mask),
      .req_job           (req_job),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_tag         (s_rsp_tag),
      .s_rsp_fail        (s_rsp_fail),
      .rsp_valid_s1      (rsp_valid_s1),
      .rsp_stall         (rsp_stall),
      .rsp_tag_s1        (rsp_tag_s1),
      .rsp_owner_s1      (rsp_owner_s1),
      .rsp_owner_idx_s1  (rsp_owner_idx_s1),
      .rsp_job_s1        (rsp_job_s1),
      .rsp_mask_s1       (rsp_mask_s1),
      .rsp_fail_s1       (rsp_fail_s1),
      .rsp_dlv_s1        (rsp_dlv_s1),
      .ing_rrs_tag       (ing_rrs_tag),
      .rrs_ing_tag_valid (rrs_ing_tag_valid),
      .rrs_ing_tag_job   (rrs_ing_tag_job),
      .rrs_ing_tag_mask  (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv   (rrs_ing_tag_dlv),
      .rrs_ing_tag_code  (rrs_ing_tag_code),
      .rrs_ing_tag_sense (rrs_ing_tag_sense),
      .rrs_ing_tag_pair  (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid (ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag   (ing_rrs_dlv_tag),
      .ing_rrs_dlv_cw    (ing_rrs_dlv_cw),
      .rrs_read_sent     (rrs_read_sent),
      .rrs_read_fail     (rrs_read_fail),
      .req_busy          (req_busy)
  );

  // Responses go to their tag's owner
  assign rsp_go = rsp_valid_s1 && !rsp_stall;
  assign ctx_rsp_valid = (rsp_go && (rsp_owner_s1 == OWN_CTX)) ? (8'd1 << rsp_owner_idx_s1) :
      {TKN_RCTX{1'b0}};
  assign soft_rsp_valid = rsp_go && (rsp_owner_s1 == OWN_SOFT);
  assign soft_rsp_fail = rsp_fail_s1;
  assign soft_rsp_dlv = |rsp_dlv_s1;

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
          .alloc_valid       (alloc_valid[ctx_index]),
          .alloc_first       (head_auto),
          .alloc_job         (head_job),
          .alloc_die         (jt_rrs_die),
          .alloc_row         (jt_rrs_row),
          .alloc_ptype       (jt_rrs_ptype),
          .alloc_mask        (jt_rrs_mask),
          .alloc_lut         (head_lut),
          .alloc_pairs       (alloc_pairs),
          .alloc_levels      (head_levels),
          .reg_rr_split      (reg_rr_split),
          .ctx_busy          (ctx_busy[ctx_index]),
          .ctx_job           (ctx_job[ctx_index*TKN_JOB_W+:TKN_JOB_W]),
          .ctx_die           (ctx_die[ctx_index*TKN_DIE_W+:TKN_DIE_W]),
          .ctx_row           (ctx_row[ctx_index*TKN_ROW_W+:TKN_ROW_W]),
          .ctx_ptype         (ctx_ptype[ctx_index*TKN_PTYPE_W+:TKN_PTYPE_W]),
          .ctx_lut           (ctx_lut[ctx_index*TKN_LUT_W+:TKN_LUT_W]),
          .ctx_pairs         (ctx_pairs[ctx_index*2+:2]),
          .ctx_levels        (ctx_levels[ctx_index*TKN_LEVELS+:TKN_LEVELS]),
          .ctx_req_valid     (ctx_req_valid[ctx_index]),
          .ctx_req_grant     (ctx_req_grant[ctx_index]),
          .ctx_req_mask      (ctx_req_mask[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_cur_offsets   (ctx_cur_offsets[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_cur_code      (ctx_cur_code[ctx_index*TKN_CODE_W+:TKN_CODE_W]),
          .ctx_first         (ctx_first[ctx_index]),
          .ctx_rsp_valid     (ctx_rsp_valid[ctx_index]),
          .ctx_rsp_fail      (rsp_fail_s1),
          .ctx_rsp_dlv       (rsp_dlv_s1),
          .ctx_res_valid     (ctx_res_valid[ctx_index]),
          .ctx_res_kind      (res_kind),
          .ctx_res_cw        (res_cw),
          .ctx_res_decoded   (res_decoded),
          .ctx_res_iters     (res_iters),
          .ctx_res_weight    (res_weight),
          .ctx_res_ones      (res_ones),
          .ctx_fail          (ctx_fail[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_reads         (ctx_reads[ctx_index*TKN_CWS*TKN_READS_W+:TKN_CWS*TKN_READS_W]),
          .ctx_rfail         (ctx_rfail[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_crcmis        (ctx_crcmis[ctx_index*TKN_MASK_W+:TKN_MASK_W]),
          .ctx_last_dec      (ctx_last_dec[ctx_index*TKN_CWS*2+:TKN_CWS*2]),
          .ctx_last_iters    (ctx_last_iters[ctx_index*TKN_CWS*TKN_ITER_W+:TKN_CWS*TKN_ITER_W]),
          .ctx_centre_code   (ctx_centre_code[ctx_index*TKN_CODE_W+:TKN_CODE_W]),
          .ctx_centre_offsets(ctx_centre_offsets[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_lu_valid      (ctx_lu_valid[ctx_index]),
          .ctx_lu_grant      (ctx_lu_grant[ctx_index]),
          .ctx_lu_done       (ctx_lu_done[ctx_index]),
          .ctx_lu_hit        (rlt_rrs_lu_hit),
          .ctx_lu_code       (rlt_rrs_lu_code),
          .ctx_tbl_valid     (ctx_tbl_valid[ctx_index]),
          .ctx_tbl_grant     (ctx_tbl_grant[ctx_index]),
          .ctx_tbl_op        (ctx_tbl_op[ctx_index*TBL_OP_W+:TBL_OP_W]),
          .ctx_tbl_code      (ctx_tbl_code[ctx_index*SET_W+:SET_W]),
          .ctx_tbl_trk       (ctx_tbl_trk[ctx_index]),
          .ctx_tbl_set       (ctx_tbl_set[ctx_index*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .ctx_tbl_done      (ctx_tbl_done[ctx_index]),
          .tbl_found         (tbl_found),
          .tbl_index         (tbl_index),
          .tbl_offsets       (tbl_offsets),
          .ctx_soft_join     (ctx_soft_join[ctx_index]),
          .ctx_soft_joined   (ctx_soft_joined[ctx_index]),
          .ctx_soft_cw_valid (ctx_soft_cw_valid[ctx_index]),
          .ctx_soft_cw       (ctx_soft_cw[ctx_index*TKN_CW_W+:TKN_CW_W]),
          .ctx_soft_start    (ctx_soft_start[ctx_index]),
          .ctx_soft_done     (ctx_soft_done[ctx_index]),
          .ctx_soft_done_cw  (soft_lad_done_cw),
          .ctx_fin_valid     (ctx_fin_valid[ctx_index]),
          .ctx_fin_cw        (ctx_fin_cw[ctx_index*TKN_CW_W+:TKN_CW_W]),
          .ctx_fin_take      (ctx_fin_take[ctx_index])
      );
    end
  endgenerate

  // Retry table, retry walk and learned sets, shared by the contexts
  tkn_rrs_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_retry_act  (reg_retry_act),
      .reg_retry_max  (reg_rr_split[TKN_RRS_RETRY_MAX_LSB+:4]),
      .ctx_tbl_valid  (ctx_tbl_valid),
      .ctx_tbl_grant  (ctx_tbl_grant),
      .ctx_tbl_op     (ctx_tbl_op),
      .ctx_tbl_code   (ctx_tbl_code),
      .ctx_tbl_trk    (ctx_tbl_trk),
      .ctx_tbl_set    (ctx_tbl_set),
      .ctx_die        (ctx_die),
      .ctx_levels     (ctx_levels),
      .ctx_tbl_done   (ctx_tbl_done),
      .tbl_found      (tbl_found),
      .tbl_index      (tbl_index),
      .tbl_offsets    (tbl_offsets),
      .tbl_busy       (tbl_busy),
      .rrs_reg_learned(rrs_reg_learned)
  );

  // Outcome stage: the job names its context, if any; soft outcomes go to the soft sequence.
  // A context whose codewords have all completed takes no outcome, because its job
  // may already be admitted again while the context waits for its last response.
  always @(*) begin
    match_found = 1'b0;
    match_idx = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_busy[index] && (ctx_fail[index*TKN_MASK_W+:TKN_MASK_W] != 8'd0) &&
          (ctx_job[index*TKN_JOB_W+:TKN_JOB_W] == out_rrs_res_job)) begin
        match_found = 1'b1;
        match_idx = index[CTX_W-1:0];
      end
    end
  end

  assign rrs_out_res_ready = !res_v || res_retire;
  assign res_take_in = out_rrs_res_valid && rrs_out_res_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_v       <= 1'b0;
      res_kind    <= TKN_RES_WRITTEN;
      res_job     <= {TKN_JOB_W{1'b0}};
      res_cw      <= {TKN_CW_W{1'b0}};
      res_code    <= TKN_CODE_NONE;
      res_iters   <= {TKN_ITER_W{1'b0}};
      res_corr    <= {TKN_CORR_W{1'b0}};
      res_decoded <= 1'b0;
      res_bus_err <= 1'b0;
      res_weight  <= {TKN_WEIGHT_W{1'b0}};
      res_ones    <= {TKN_ONES_W{1'b0}};
      res_soft    <= 1'b0;
      res_hit     <= 1'b0;
      res_idx     <= {CTX_W{1'b0}};
    end else begin
      if (res_take_in) begin
        res_v       <= 1'b1;
        res_kind    <= out_rrs_res_kind;
        res_job     <= out_rrs_res_job;
        res_cw      <= out_rrs_res_cw;
        res_code    <= out_rrs_res_code;
        res_iters   <= out_rrs_res_iters;
        res_corr    <= out_rrs_res_corr;
        res_decoded <= out_rrs_res_decoded;
        res_bus_err <= out_rrs_res_bus_err;
        res_weight  <= out_rrs_res_weight;
        res_ones    <= out_rrs_res_ones;
        res_soft    <= out_rrs_res_soft && (TKN_SOFT != 0);
        res_hit     <= match_found;
        res_idx     <= match_idx;
      end else if (res_retire) begin
        res_v <= 1'b0;
      end
    end
  end

  // Completion of an outcome: hard jobs always, contexts on success of a failing codeword
  assign res_success = (res_kind == TKN_RES_WRITTEN) || (res_kind == TKN_RES_ERASED);
  assign res_ctx_fail = ctx_fail[res_idx*TKN_MASK_W+:TKN_MASK_W];
  assign res_needs = !res_soft && (!res_hit || (res_success && res_ctx_fail[res_cw]));
  assign res_recovered = res_hit && res_needs && (res_kind == TKN_RES_WRITTEN) &&
      !ctx_first[res_idx];
  assign res_upd = res_recovered && (TKN_RLT != 0);
  assign res_retire = res_v && (!res_needs || (src_take[SRC_RES] && (!res_upd || upd_room)));
  assign ctx_res_valid = (res_v && res_hit && !res_soft && res_retire) ? (8'd1 << res_idx) :
      {TKN_RCTX{1'b0}};
  assign soft_res_valid = res_v && res_soft;

  assign res_ctx_reads = ctx_reads[{res_idx, res_cw}*TKN_READS_W+:TKN_READS_W];
  assign res_ctx_code = ctx_cur_code[res_idx*TKN_CODE_W+:TKN_CODE_W];

  always @(*) begin
    if (res_kind == TKN_RES_ERASED) begin
      res_ctx_status = TKN_ST_ERASED;
    end else if (!ctx_first[res_idx]) begin
      res_ctx_status = TKN_ST_RECOVERED;
    end else if (res_decoded) begin
      res_ctx_status = TKN_ST_CORRECTED;
    end else begin
      res_ctx_status = TKN_ST_CLEAN;
    end
  end

  assign res_ctx_record = {
    res_job,
    res_cw,
    res_ctx_status,
    {{(TKN_FL_W - 2) {1'b0}}, res_bus_err, 1'b0},
    res_decoded ? TKN_DEC_BF : TKN_DEC_NONE,
    (res_kind == TKN_RES_WRITTEN) ? res_corr : {TKN_CORR_W{1'b0}},
    res_iters,
    res_ctx_reads,
    res_ctx_code,
    ctx_cur_offsets[res_idx*TKN_OFFSETS_W+:TKN_OFFSETS_W]
  };
  assign res_record = res_hit ? res_ctx_record : res_hard_record;

  // Failures at the end of the ladder, one context at a time
  always @(*) begin
    fin_found = 1'b0;
    fin_idx = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_fin_valid[index]) begin
        fin_found = 1'b1;
        fin_idx = index[CTX_W-1:0];
      end
    end
  end

  assign fin_cw = ctx_fin_cw[fin_idx*TKN_CW_W+:TKN_CW_W];
  assign fin_record = {
    ctx_job[fin_idx*TKN_JOB_W+:TKN_JOB_W],
    fin_cw,
    ctx_crcmis[{fin_idx, fin_cw}] ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR,
    {{(TKN_FL_W - 1) {1'b0}}, ctx_rfail[{fin_idx, fin_cw}]},
    ctx_last_dec[{fin_idx, fin_cw}*2+:2],
    {TKN_CORR_W{1'b0}},
    ctx_last_iters[{fin_idx, fin_cw}*TKN_ITER_W+:TKN_ITER_W],
    ctx_reads[{fin_idx, fin_cw}*TKN_READS_W+:TKN_READS_W],
    TKN_CODE_NONE,
    {TKN_OFFSETS_W{1'b0}}
  };
  assign ctx_fin_take = src_take[SRC_FIN] ? (8'd1 << fin_idx) : {TKN_RCTX{1'b0}};

  // Write jobs
  tkn_rrs_wr u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_free           (wr_free),
      .wr_slot           (wr_slot),
      .wr_alloc_valid    (wr_alloc_valid),
      .wr_alloc_job      (head_job),
      .wr_alloc_tag      (issue_tag),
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
      .wr_rsp_valid      (rsp_go && (rsp_owner_s1 == OWN_WRITE)),
      .wr_rsp_idx        (rsp_owner_idx_s1),
      .wr_rsp_fail       (rsp_fail_s1),
      .wr_cpl_valid      (wr_cpl_valid),
      .wr_cpl_take       (src_take[SRC_WR]),
      .wr_cpl_record     (wr_cpl_record),
      .wr_busy           (wr_busy)
  );

  // Soft sequences: contexts queue in the order they reach the soft step
  always @(*) begin
    join_found = 1'b0;
    join_idx = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_soft_join[index]) begin
        join_found = 1'b1;
        join_idx = index[CTX_W-1:0];
      end
    end
    ctx_soft_joined = (join_found && softq_in_ready) ? (8'd1 << join_idx) : {TKN_RCTX{1'b0}};
  end

  assign softq_in_valid = join_found;

  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(TKN_RCTX)
  ) u_soft_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (softq_in_valid),
      .in_ready (softq_in_ready),
      .in_data  (join_idx),
      .out_valid(softq_out_valid),
      .out_ready(softq_out_ready),
      .out_data (softq_head),
      .count    (softq_count)
  );

  // The head context offers its failing codewords one at a time; an ended
  // sequence must leave the hold register before the next one starts
  assign lad_soft_valid = softq_out_valid && ctx_soft_cw_valid[softq_head] && !hold_valid;
  assign softq_out_ready = softq_out_valid && !ctx_soft_cw_valid[softq_head];
  assign lad_soft_cw = ctx_soft_cw[softq_head*TKN_CW_W+:TKN_CW_W];
  assign lad_soft_reads = ctx_reads[{softq_head, lad_soft_cw}*TKN_READS_W+:TKN_READS_W];
  assign ctx_soft_start = (lad_soft_valid && soft_lad_ready) ? (8'd1 << softq_head) :
      {TKN_RCTX{1'b0}};
  assign ctx_soft_done = soft_lad_done_valid ? (8'd1 << soft_lad_done_ctx) : {TKN_RCTX{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_tag_code <= TKN_CODE_DEFAULT;
    end else if (lad_soft_valid && soft_lad_ready) begin
      soft_tag_code <= ctx_centre_code[softq_head*TKN_CODE_W+:TKN_CODE_W];
    end
  end

  generate
    if (TKN_SOFT != 0) begin : g_soft
      tkn_rrs_soft u_soft (
          .clk                  (clk),
          .rst_n                (rst_n),
          .lad_soft_valid       (lad_soft_valid),
          .soft_lad_ready       (soft_lad_ready),
          .lad_soft_ctx         (softq_head),
          .lad_soft_job         (ctx_job[softq_head*TKN_JOB_W+:TKN_JOB_W]),
          .lad_soft_cw          (lad_soft_cw),
          .lad_soft_die         (ctx_die[softq_head*TKN_DIE_W+:TKN_DIE_W]),
          .lad_soft_row         (ctx_row[softq_head*TKN_ROW_W+:TKN_ROW_W]),
          .lad_soft_ptype       (ctx_ptype[softq_head*TKN_PTYPE_W+:TKN_PTYPE_W]),
          .lad_soft_code        (ctx_centre_code[softq_head*TKN_CODE_W+:TKN_CODE_W]),
          .lad_soft_offsets     (ctx_centre_offsets[softq_head*TKN_OFFSETS_W+:TKN_OFFSETS_W]),
          .lad_soft_pairs       (ctx_pairs[softq_head*2+:2]),
          .lad_soft_lut         (ctx_lut[softq_head*TKN_LUT_W+:TKN_LUT_W]),
          .lad_soft_reads       (lad_soft_reads),
          .soft_req_valid       (soft_req_valid),
          .soft_req_ready       (soft_req_ready),
          .soft_req_die         (soft_req_die),
          .soft_req_row         (soft_req_row),
          .soft_req_ptype       (soft_req_ptype),
          .soft_req_mask        (soft_req_mask),
          .soft_req_offsets     (soft_req_offsets),
          .soft_req_pair        (soft_req_pair),
          .soft_req_job         (soft_req_job),
          .soft_rsp_valid       (soft_rsp_valid),
          .soft_rsp_fail        (soft_rsp_fail),
          .soft_rsp_dlv         (soft_rsp_dlv),
          .rrs_cbm_sws_valid    (rrs_cbm_sws_valid),
          .cbm_rrs_sws_ready    (cbm_rrs_sws_ready),
          .rrs_cbm_sws_job      (rrs_cbm_sws_job),
          .rrs_cbm_sws_cw       (rrs_cbm_sws_cw),
          .rrs_cbm_sws_code     (rrs_cbm_sws_code),
          .rrs_cbm_sws_release  (rrs_cbm_sws_release),
          .rrs_sfb_conv_valid   (rrs_sfb_conv_valid),
          .sfb_rrs_conv_ready   (sfb_rrs_conv_ready),
          .rrs_sfb_conv_lut     (rrs_sfb_conv_lut),
          .soft_res_valid       (soft_res_valid),
          .soft_res_kind        (res_kind),
          .soft_res_iters       (res_iters),
          .soft_res_bus_err     (res_bus_err),
          .sfb_rrs_rb_valid     (sfb_rrs_rb_valid),
          .sfb_rrs_rb_corr      (sfb_rrs_rb_corr),
          .sfb_rrs_rb_missing   (sfb_rrs_rb_missing),
          .reg_soft_delta       (reg_soft_delta),
          .reg_page_levels      (reg_page_levels),
          .soft_lad_done_valid  (soft_lad_done_valid),
          .soft_lad_done_ctx    (soft_lad_done_ctx),
          .soft_lad_done_cw     (soft_lad_done_cw),
          .soft_lad_done_kind   (soft_lad_done_kind),
          .soft_lad_done_iters  (soft_lad_done_iters),
          .soft_lad_done_corr   (soft_lad_done_corr),
          .soft_lad_done_missing(soft_lad_done_missing),
          .soft_lad_done_bus_err(soft_lad_done_bus_err),
          .soft_lad_done_reads  (soft_lad_done_reads),
          .soft_lad_done_fail   (soft_lad_done_fail)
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

      wire unused_soft_inputs;
      assign unused_soft_inputs = ^{cbm_rrs_sws_ready, sfb_rrs_conv_ready, sfb_rrs_rb_valid,
                                    sfb_rrs_rb_corr, sfb_rrs_rb_missing, reg_soft_delta,
                                    soft_req_ready, soft_rsp_valid, soft_rsp_fail, soft_rsp_dlv,
                                    soft_res_valid, lad_soft_reads, soft_tag_code, ctx_lut,
                                    ctx_pairs};
    end
  endgenerate

  // Record of an ended soft sequence, built from the context in the cycle it ends
  assign done_reads = ctx_reads[{soft_lad_done_ctx, soft_lad_done_cw}*TKN_READS_W+:TKN_READS_W] +
      soft_lad_done_reads;
  assign done_rfail = ctx_rfail[{soft_lad_done_ctx, soft_lad_done_cw}] ||
      soft_lad_done_fail;
  assign done_crcmis = ctx_crcmis[{soft_lad_done_ctx, soft_lad_done_cw}] ||
      (soft_lad_done_kind == TKN_SOFT_CRC_FAIL);
  assign done_dec = ctx_last_dec[{soft_lad_done_ctx, soft_lad_done_cw}*2+:2];
  assign done_iters = ctx_last_iters[{soft_lad_done_ctx, soft_lad_done_cw}*TKN_ITER_W+:TKN_ITER_W];
  assign done_ok = (soft_lad_done_kind == TKN_SOFT_WRITTEN);

  always @(*) begin
    done_flags = {TKN_FL_W{1'b0}};
    done_flags[TKN_FL_BUS_ERR] = soft_lad_done_bus_err;
    if (done_ok) begin
      done_status = TKN_ST_RECOVERED;
      done_flags[TKN_FL_STATS_MISSING] = soft_lad_done_missing;
    end else begin
      done_status = done_crcmis ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR;
      done_flags[TKN_FL_READ_FAIL] = done_rfail;
    end
    if (soft_lad_done_kind == TKN_SOFT_NO_DECODE) begin
      done_decoder = done_dec;
      done_iters_out = done_iters;
    end else begin
      done_decoder = TKN_DEC_LSD;
      done_iters_out = soft_lad_done_iters;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid   <= 1'b0;
      hold_written <= 1'b0;
      hold_ctx     <= {CTX_W{1'b0}};
      hold_record  <= {CPL_W{1'b0}};
    end else if (soft_lad_done_valid) begin
      hold_valid   <= 1'b1;
      hold_written <= done_ok;
      hold_ctx     <= soft_lad_done_ctx;
      hold_record  <= {
        ctx_job[soft_lad_done_ctx*TKN_JOB_W+:TKN_JOB_W],
        soft_lad_done_cw,
        done_status,
        done_flags,
        done_decoder,
        done_ok ? soft_lad_done_corr : {TKN_CORR_W{1'b0}},
        done_iters_out,
        done_reads,
        done_ok ? ctx_centre_code[soft_lad_done_ctx*TKN_CODE_W+:TKN_CODE_W] : TKN_CODE_NONE,
        done_ok ? ctx_centre_offsets[soft_lad_done_ctx*TKN_OFFSETS_W+:TKN_OFFSETS_W] :
                  {TKN_OFFSETS_W{1'b0}}
      };
    end else if (hold_retire) begin
      hold_valid <= 1'b0;
    end
  end

  assign hold_upd = hold_written && (TKN_RLT != 0);
  assign hold_retire = hold_valid && src_take[SRC_SOFT] && (!hold_upd || upd_room);

  // Completion requests
  assign src_valid = {
    bat_valid,
    wr_cpl_valid,
    fin_found,
    hold_valid && (!hold_upd || upd_room),
    res_v && res_needs && (!res_upd || upd_room)
  };
  assign src_record = {bat_record, wr_cpl_record, fin_record, hold_record, res_record};

  tkn_rrs_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .src_valid          (src_valid),
      .src_take           (src_take),
      .src_record         (src_record),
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
    lu_found = 1'b0;
    lu_pick = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_lu_valid[index]) begin
        lu_found = 1'b1;
        lu_pick = index[CTX_W-1:0];
      end
    end
    ctx_lu_grant = ((TKN_RLT != 0) && !lu_busy && lu_found) ? (8'd1 << lu_pick) :
        {TKN_RCTX{1'b0}};
    ctx_lu_done = (lu_busy && rlt_rrs_lu_resp) ? (8'd1 << lu_ctx) :
        {TKN_RCTX{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lu_busy    <= 1'b0;
      lu_valid_q <= 1'b0;
      lu_ctx     <= {CTX_W{1'b0}};
      lu_die_q   <= {TKN_DIE_W{1'b0}};
      lu_row_q   <= {TKN_ROW_W{1'b0}};
    end else begin
      if (ctx_lu_grant != {TKN_RCTX{1'b0}}) begin
        lu_busy    <= 1'b1;
        lu_valid_q <= 1'b1;
        lu_ctx     <= lu_pick;
        lu_die_q   <= ctx_die[lu_pick*TKN_DIE_W+:TKN_DIE_W];
        lu_row_q   <= ctx_row[lu_pick*TKN_ROW_W+:TKN_ROW_W];
      end
      if (lu_valid_q && rlt_rrs_lu_ready) begin
        lu_valid_q <= 1'b0;
      end
      if (ctx_lu_done != {TKN_RCTX{1'b0}}) begin
        lu_busy <= 1'b0;
      end
    end
  end

  assign rrs_rlt_lu_valid = lu_valid_q;
  assign rrs_rlt_lu_die = lu_die_q;
  assign rrs_rlt_lu_row = lu_row_q;

  // Tracking updates on recovery success, once per context and code
  assign upd_from_res = res_upd && res_retire;
  assign upd_ctx = upd_from_res ? res_idx : hold_ctx;
  assign upd_code = upd_from_res ? res_ctx_code[TKN_RLT_CODE_W-1:0] :
      hold_record[TKN_OFFSETS_W+:TKN_RLT_CODE_W];
  assign upd_room = upd_in_ready;
  assign upd_in_valid = (upd_from_res || (hold_upd && hold_retire)) &&
      !(upd_sent_valid[upd_ctx] && (upd_sent_code[upd_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] == upd_code));
  assign upd_in_data = {
    ctx_die[upd_ctx*TKN_DIE_W+:TKN_DIE_W], ctx_row[upd_ctx*TKN_ROW_W+:TKN_ROW_W], upd_code
  };

  tkn_fifo #(
      .WIDTH(UPD_W),
      .DEPTH(UPD_DEPTH)
  ) u_upd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (upd_in_valid),
      .in_ready (upd_in_ready),
      .in_data  (upd_in_data),
      .out_valid(upd_out_valid),
      .out_ready(rlt_rrs_up_ready),
      .out_data (upd_out_data),
      .count    (upd_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_sent_valid <= {TKN_RCTX{1'b0}};
      upd_sent_code  <= {(TKN_RCTX * TKN_RLT_CODE_W) {1'b0}};
    end else begin
      if (upd_in_valid) begin
        upd_sent_valid[upd_ctx] <= 1'b1;
        upd_sent_code[upd_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] <= upd_code;
      end
      for (index = 0; index < TKN_RCTX; index = index + 1) begin
        if (alloc_valid[index]) begin
          upd_sent_valid[index] <= 1'b0;
        end
      end
    end
  end

  assign rrs_rlt_up_valid = upd_out_valid;
  assign rrs_rlt_up_die = upd_out_data[UPD_W-1-:TKN_DIE_W];
  assign rrs_rlt_up_row = upd_out_data[TKN_RLT_CODE_W+:TKN_ROW_W];
  assign rrs_rlt_up_code = upd_out_data[TKN_RLT_CODE_W-1:0];

  // Activity
  always @(*) begin
    rrs_reg_rctx_busy = 4'd0;
    for (index = 0; index < TKN_RCTX; index = index + 1) begin
      rrs_reg_rctx_busy = rrs_reg_rctx_busy + {3'd0, ctx_busy[index]};
    end
  end

  assign rrs_reg_busy = req_busy || hard_busy || first_out_valid || (|ctx_busy) || wr_busy ||
      res_v || hold_valid || rrs_reg_cpl_valid || lu_busy || tbl_busy || upd_out_valid;

  // Inputs that only the top-level units use, and queue levels
  wire unused_inputs;
  assign unused_inputs = ^{reg_rrs_job_die, reg_rrs_job_row, reg_rrs_job_ptype, out_rrs_res_tag,
                           reg_retry_commit, first_count, softq_count, upd_count, rsp_tag_s1,
                           req_job};

endmodule
