// Registers, rings and AXI master

module tkn_reg (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awlock,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arlock,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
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
    ing_jt_id,
    jt_ing_row,
    out_jt_id,
    jt_out_desc_addr,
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
    out_reg_ar_valid,
    reg_out_ar_ready,
    out_reg_ar_addr,
    out_reg_ar_len,
    reg_out_r_valid,
    out_reg_r_ready,
    reg_out_r_data,
    reg_out_r_err,
    reg_out_r_last,
    out_reg_aw_valid,
    reg_out_aw_ready,
    out_reg_aw_addr,
    out_reg_aw_len,
    out_reg_w_valid,
    reg_out_w_ready,
    out_reg_w_data,
    out_reg_w_last,
    reg_out_b_valid,
    out_reg_b_ready,
    reg_out_b_err,
    sfb_reg_ar_valid,
    reg_sfb_ar_ready,
    sfb_reg_ar_addr,
    sfb_reg_ar_len,
    reg_sfb_r_valid,
    sfb_reg_r_ready,
    reg_sfb_r_data,
    reg_sfb_r_err,
    reg_sfb_r_last,
    sfb_reg_aw_valid,
    reg_sfb_aw_ready,
    sfb_reg_aw_addr,
    sfb_reg_aw_len,
    sfb_reg_w_valid,
    reg_sfb_w_ready,
    sfb_reg_w_data,
    sfb_reg_w_last,
    reg_sfb_b_valid,
    sfb_reg_b_ready,
    reg_sfb_b_err,
    reg_erase_thr,
    reg_bf_thr_wr_en,
    reg_bf_thr_wr_idx,
    reg_bf_thr_wr_data,
    reg_out_stats_clear,
    reg_out_cnt_idx,
    out_reg_cnt_data,
    reg_out_cpl_event,
    reg_out_cpl_status,
    reg_out_cpl_corr,
    rrs_reg_busy,
    rrs_reg_rctx_busy,
    ing_reg_busy,
    ing_stream_err,
    enc_reg_host_err,
    reg_retry_commit,
    reg_retry_commit_pending,
    rrs_retry_commit_take,
    rrs_retry_rd_en,
    rrs_retry_rd_idx,
    reg_retry_rd_data,
    reg_rr_split,
    reg_page_levels,
    reg_soft_delta,
    sfb_llr_rd_en,
    sfb_llr_rd_idx,
    reg_llr_rd_data,
    reg_scratch_addr,
    reg_sfb_bin_clear,
    reg_sfb_bin_idx,
    sfb_reg_bin_data,
    reg_rlt_shift,
    reg_rlt_flush,
    reg_rlt_flush_die,
    reg_rlt_age_period,
    reg_rlt_age_now,
    rlt_reg_busy,
    reg_rrs_learned_idx,
    rrs_reg_learned_data
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;
  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  // Jobs in flight, a power of two from 2 to TKN_JOBS. A smaller count is
  // used for layout only. Ports and register fields keep the widths of
  // TKN_JOBS, and a job id is zero-extended to them.
  parameter integer JOBS = TKN_JOBS;

  localparam integer JOB_W = $clog2(JOBS);
  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer LENW = TKN_AXI_LEN_W;
  localparam integer JOBS_W = JOB_W + 1;
  localparam integer RECORDS_W = 4;
  localparam integer FIRST_W = JOB_W + TKN_CW_W;
  localparam integer CLIENTS = 3;
  localparam integer CLIENT_OWN = 0;
  localparam integer CLIENT_OUT = 1;
  localparam integer CLIENT_SOFT = 2;
  localparam integer BIN_IDX_W = 4;
  localparam integer RLT_SHIFT_W = 5;

  input wire clk;
  input wire rst_n;

  // APB4
  input wire [11:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // AXI4 master
  output wire [TKN_AXI_ID_W-1:0] m_axi_awid;
  output wire [AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DW-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [TKN_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [TKN_AXI_ID_W-1:0] m_axi_arid;
  output wire [AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [TKN_AXI_ID_W-1:0] m_axi_rid;
  input wire [DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Admission
  output wire reg_rrs_job_valid;
  input wire rrs_reg_job_ready;
  output wire [TKN_JOB_W-1:0] reg_rrs_job_id;
  output wire reg_rrs_job_write;
  output wire [TKN_DIE_W-1:0] reg_rrs_job_die;
  output wire [TKN_ROW_W-1:0] reg_rrs_job_row;
  output wire [TKN_PTYPE_W-1:0] reg_rrs_job_ptype;
  output wire [TKN_MASK_W-1:0] reg_rrs_job_mask;
  output wire [TKN_POLICY_W-1:0] reg_rrs_job_policy;
  output wire [TKN_LUT_W-1:0] reg_rrs_job_lut;

  // Job table lookups
  input wire [TKN_JOB_W-1:0] rrs_jt_id;
  output wire [TKN_DIE_W-1:0] jt_rrs_die;
  output wire [TKN_ROW_W-1:0] jt_rrs_row;
  output wire [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  output wire [TKN_MASK_W-1:0] jt_rrs_mask;
  output wire [TKN_POLICY_W-1:0] jt_rrs_policy;
  input wire [TKN_JOB_W-1:0] ing_jt_id;
  output wire [TKN_ROW_W-1:0] jt_ing_row;
  input wire [TKN_JOB_W-1:0] out_jt_id;
  output wire [AW-1:0] jt_out_desc_addr;

  // Completion requests
  input wire rrs_reg_cpl_valid;
  output wire reg_rrs_cpl_ready;
  input wire [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  input wire [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  input wire [3:0] rrs_reg_cpl_status;
  input wire [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  input wire [1:0] rrs_reg_cpl_decoder;
  input wire [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  input wire [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  input wire [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  input wire [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  input wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  // Output unit AXI clients
  input wire out_reg_ar_valid;
  output wire reg_out_ar_ready;
  input wire [AW-1:0] out_reg_ar_addr;
  input wire [LENW-1:0] out_reg_ar_len;
  output wire reg_out_r_valid;
  input wire out_reg_r_ready;
  output wire [DW-1:0] reg_out_r_data;
  output wire reg_out_r_err;
  output wire reg_out_r_last;
  input wire out_reg_aw_valid;
  output wire reg_out_aw_ready;
  input wire [AW-1:0] out_reg_aw_addr;
  input wire [LENW-1:0] out_reg_aw_len;
  input wire out_reg_w_valid;
  output wire reg_out_w_ready;
  input wire [DW-1:0] out_reg_w_data;
  input wire out_reg_w_last;
  output wire reg_out_b_valid;
  input wire out_reg_b_ready;
  output wire reg_out_b_err;

  // Soft-information builder AXI client
  input wire sfb_reg_ar_valid;
  output wire reg_sfb_ar_ready;
  input wire [AW-1:0] sfb_reg_ar_addr;
  input wire [LENW-1:0] sfb_reg_ar_len;
  output wire reg_sfb_r_valid;
  input wire sfb_reg_r_ready;
  output wire [DW-1:0] reg_sfb_r_data;
  output wire reg_sfb_r_err;
  output wire reg_sfb_r_last;
  input wire sfb_reg_aw_valid;
  output wire reg_sfb_aw_ready;
  input wire [AW-1:0] sfb_reg_aw_addr;
  input wire [LENW-1:0] sfb_reg_aw_len;
  input wire sfb_reg_w_valid;
  output wire reg_sfb_w_ready;
  input wire [DW-1:0] sfb_reg_w_data;
  input wire sfb_reg_w_last;
  output wire reg_sfb_b_valid;
  input wire sfb_reg_b_ready;
  output wire reg_sfb_b_err;

  // Settings, statistics and activity
  output wire [TKN_ONES_W-1:0] reg_erase_thr;
  output wire reg_bf_thr_wr_en;
  output wire [TKN_THR_IDX_W-1:0] reg_bf_thr_wr_idx;
  output wire [TKN_THR_ENTRY_W-1:0] reg_bf_thr_wr_data;
  output wire reg_out_stats_clear;
  output wire [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  input wire [31:0] out_reg_cnt_data;
  output wire reg_out_cpl_event;
  output wire [3:0] reg_out_cpl_status;
  output wire [TKN_CORR_W-1:0] reg_out_cpl_corr;
  input wire rrs_reg_busy;
  input wire [3:0] rrs_reg_rctx_busy;
  input wire ing_reg_busy;
  input wire ing_stream_err;
  input wire enc_reg_host_err;

  // Soft path, recovery and tracking settings
  output wire reg_retry_commit;
  output wire reg_retry_commit_pending;
  input wire rrs_retry_commit_take;
  input wire rrs_retry_rd_en;
  input wire [TKN_RETRY_IDX_W-1:0] rrs_retry_rd_idx;
  output wire [TKN_OFFSETS_W-1:0] reg_retry_rd_data;
  output wire [31:0] reg_rr_split;
  output wire [31:0] reg_page_levels;
  output wire [31:0] reg_soft_delta;
  input wire sfb_llr_rd_en;
  input wire [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  output wire [TKN_LLR_TABLE_W-1:0] reg_llr_rd_data;
  output wire [AW-1:0] reg_scratch_addr;
  output wire reg_sfb_bin_clear;
  output wire [BIN_IDX_W-1:0] reg_sfb_bin_idx;
  input wire [31:0] sfb_reg_bin_data;
  output wire [RLT_SHIFT_W-1:0] reg_rlt_shift;
  output wire reg_rlt_flush;
  output wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  output wire [31:0] reg_rlt_age_period;
  output wire reg_rlt_age_now;
  input wire rlt_reg_busy;
  output wire [TKN_LEARNED_IDX_W-1:0] reg_rrs_learned_idx;
  input wire [31:0] rrs_reg_learned_data;

  // Register file
  wire reg_apb_wr_en;
  wire [31:0] reg_table_rd_data;
  wire reg_table_hit;
  wire reg_table_wait;
  wire reg_ctrl_enable;
  wire reg_ctrl_drain;
  wire jq_resume;
  wire cq_resume;
  wire [AW-1:0] jq_base;
  wire [IDX_W-1:0] jq_mask;
  wire [IDX_W-1:0] jq_tail;
  wire jq_clear;
  wire [AW-1:0] cq_base;
  wire [IDX_W-1:0] cq_mask;
  wire [IDX_W-1:0] cq_head;
  wire cq_clear;

  // Job ring
  wire [IDX_W-1:0] jq_head;
  wire [IDX_W-1:0] jq_fetch;
  wire jq_halted;
  wire jq_err_event;
  wire jq_busy;
  wire jq_ar_valid;
  wire jq_ar_ready;
  wire [AW-1:0] jq_ar_addr;
  wire [LENW-1:0] jq_ar_len;
  wire jq_r_valid;
  wire jq_r_ready;

  // Job table
  wire jt_admit;
  wire [RECORDS_W-1:0] jt_admit_records;
  wire [TKN_DIE_W-1:0] jt_admit_die;
  wire [TKN_ROW_W-1:0] jt_admit_row;
  wire [TKN_PTYPE_W-1:0] jt_admit_ptype;
  wire [TKN_MASK_W-1:0] jt_admit_mask;
  wire [TKN_POLICY_W-1:0] jt_admit_policy;
  wire [TKN_JOBTAG_W-1:0] jt_admit_tag;
  wire jt_release;
  wire [JOB_W-1:0] jt_alloc_id;
  wire [JOB_W-1:0] jt_head_id;
  wire [JOBS_W-1:0] jt_jobs;
  wire jt_full;
  wire [TKN_MASK_W-1:0] jt_head_mask;
  wire [JOB_W-1:0] cq_jt_id;
  wire [FIRST_W-1:0] jt_cq_first;
  wire [TKN_MASK_W-1:0] jt_cq_mask;
  wire [TKN_JOBTAG_W-1:0] jt_cq_tag;

  // Invalid-descriptor records
  wire reg_inv_valid;
  wire reg_inv_ready;
  wire [JOB_W-1:0] reg_inv_job;
  wire [TKN_CW_W-1:0] reg_inv_cw;

  // Completion ring
  wire [IDX_W-1:0] cq_tail;
  wire [IDX_W-1:0] cq_resv;
  wire [IDX_W-1:0] cq_free;
  wire cq_halted;
  wire cq_err_event;
  wire cq_post_event;
  wire cq_busy;
  wire cq_aw_valid;
  wire cq_aw_ready;
  wire [AW-1:0] cq_aw_addr;
  wire [LENW-1:0] cq_aw_len;
  wire cq_w_valid;
  wire cq_w_ready;
  wire [DW-1:0] cq_w_data;
  wire cq_w_last;
  wire cq_b_valid;
  wire cq_b_ready;

  // Arbiter clients
  wire [CLIENTS-1:0] reg_client_ar_valid;
  wire [CLIENTS-1:0] reg_client_ar_ready;
  wire [CLIENTS*AW-1:0] reg_client_ar_addr;
  wire [CLIENTS*LENW-1:0] reg_client_ar_len;
  wire [CLIENTS-1:0] reg_client_r_valid;
  wire [CLIENTS-1:0] reg_client_r_ready;
  wire [DW-1:0] reg_client_r_data;
  wire reg_client_r_err;
  wire reg_client_r_last;
  wire [CLIENTS-1:0] reg_client_aw_valid;
  wire [CLIENTS-1:0] reg_client_aw_ready;
  wire [CLIENTS*AW-1:0] reg_client_aw_addr;
  wire [CLIENTS*LENW-1:0] reg_client_aw_len;
  wire [CLIENTS-1:0] reg_client_w_valid;
  wire [CLIENTS-1:0] reg_client_w_ready;
  wire [CLIENTS*DW-1:0] reg_client_w_data;
  wire [CLIENTS-1:0] reg_client_w_last;
  wire [CLIENTS-1:0] reg_client_b_valid;
  wire [CLIENTS-1:0] reg_client_b_ready;
  wire reg_client_b_err;
  wire reg_axi_busy;

  // Register file
  tkn_reg_apb #(
      .TKN_SOFT  (TKN_SOFT),
      .TKN_RLT   (TKN_RLT),
      .TKN_ADDR_W(TKN_ADDR_W),
      .JOBS      (JOBS)
  ) u_apb (
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .reg_apb_wr_en      (reg_apb_wr_en),
      .reg_table_rd_data  (reg_table_rd_data),
      .reg_table_hit      (reg_table_hit),
      .reg_table_wait     (reg_table_wait),
      .reg_ctrl_enable    (reg_ctrl_enable),
      .reg_ctrl_drain     (reg_ctrl_drain),
      .jq_resume          (jq_resume),
      .cq_resume          (cq_resume),
      .jq_base            (jq_base),
      .jq_mask            (jq_mask),
      .jq_tail            (jq_tail),
      .jq_clear           (jq_clear),
      .cq_base            (cq_base),
      .cq_mask            (cq_mask),
      .cq_head            (cq_head),
      .cq_clear           (cq_clear),
      .jq_head            (jq_head),
      .jq_fetch           (jq_fetch),
      .jq_halted          (jq_halted),
      .jq_busy            (jq_busy),
      .cq_tail            (cq_tail),
      .cq_resv            (cq_resv),
      .cq_halted          (cq_halted),
      .cq_busy            (cq_busy),
      .jt_jobs            (jt_jobs),
      .reg_axi_busy       (reg_axi_busy),
      .rrs_reg_busy       (rrs_reg_busy),
      .rrs_reg_rctx_busy  (rrs_reg_rctx_busy),
      .ing_reg_busy       (ing_reg_busy),
      .jq_err_event       (jq_err_event),
      .cq_err_event       (cq_err_event),
      .cq_post_event      (cq_post_event),
      .ing_stream_err     (ing_stream_err),
      .enc_reg_host_err   (enc_reg_host_err),
      .reg_erase_thr      (reg_erase_thr),
      .reg_out_stats_clear(reg_out_stats_clear),
      .reg_out_cnt_idx    (reg_out_cnt_idx),
      .out_reg_cnt_data   (out_reg_cnt_data),
      .reg_rr_split       (reg_rr_split),
      .reg_page_levels    (reg_page_levels),
      .reg_soft_delta     (reg_soft_delta),
      .reg_scratch_addr   (reg_scratch_addr),
      .reg_sfb_bin_clear  (reg_sfb_bin_clear),
      .reg_sfb_bin_idx    (reg_sfb_bin_idx),
      .sfb_reg_bin_data   (sfb_reg_bin_data),
      .reg_rlt_shift      (reg_rlt_shift),
      .reg_rlt_flush      (reg_rlt_flush),
      .reg_rlt_flush_die  (reg_rlt_flush_die),
      .reg_rlt_age_period (reg_rlt_age_period),
      .reg_rlt_age_now    (reg_rlt_age_now),
      .rlt_reg_busy       (rlt_reg_busy),
      .reg_retry_commit   (reg_retry_commit),
      .reg_retry_commit_pending(reg_retry_commit_pending),
      .reg_rrs_learned_idx(reg_rrs_learned_idx),
      .rrs_reg_learned_data(rrs_reg_learned_data)
  );

  // Shadowed tables and thresholds
  tkn_reg_tables u_tables (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reg_apb_wr_en           (reg_apb_wr_en),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .reg_table_rd_data       (reg_table_rd_data),
      .reg_table_hit           (reg_table_hit),
      .reg_table_wait          (reg_table_wait),
      .reg_bf_thr_wr_en        (reg_bf_thr_wr_en),
      .reg_bf_thr_wr_idx       (reg_bf_thr_wr_idx),
      .reg_bf_thr_wr_data      (reg_bf_thr_wr_data),
      .reg_retry_commit_pending(reg_retry_commit_pending),
      .rrs_retry_commit_take   (rrs_retry_commit_take),
      .reg_retry_commit        (reg_retry_commit),
      .rrs_retry_rd_en         (rrs_retry_rd_en),
      .rrs_retry_rd_idx        (rrs_retry_rd_idx),
      .reg_retry_rd_data       (reg_retry_rd_data),
      .sfb_llr_rd_en           (sfb_llr_rd_en),
      .sfb_llr_rd_idx          (sfb_llr_rd_idx),
      .reg_llr_rd_data         (reg_llr_rd_data)
  );

  // Descriptor fetch and admission
  tkn_reg_jq #(
      .TKN_ADDR_W(TKN_ADDR_W),
      .JOBS      (JOBS)
  ) u_jq (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_ctrl_enable  (reg_ctrl_enable),
      .reg_ctrl_drain   (reg_ctrl_drain),
      .jq_resume        (jq_resume),
      .jq_clear         (jq_clear),
      .jq_base          (jq_base),
      .jq_mask          (jq_mask),
      .jq_tail          (jq_tail),
      .jq_fetch         (jq_fetch),
      .jq_head          (jq_head),
      .jq_halted        (jq_halted),
      .jq_err_event     (jq_err_event),
      .jq_busy          (jq_busy),
      .jq_ar_valid      (jq_ar_valid),
      .jq_ar_ready      (jq_ar_ready),
      .jq_ar_addr       (jq_ar_addr),
      .jq_ar_len        (jq_ar_len),
      .jq_r_valid       (jq_r_valid),
      .jq_r_ready       (jq_r_ready),
      .jq_r_data        (reg_client_r_data),
      .jq_r_err         (reg_client_r_err),
      .jq_r_last        (reg_client_r_last),
      .jt_alloc_id      (jt_alloc_id),
      .jt_full          (jt_full),
      .jt_release       (jt_release),
      .cq_mask          (cq_mask),
      .cq_free          (cq_free),
      .jt_admit         (jt_admit),
      .jt_admit_records (jt_admit_records),
      .jt_admit_die     (jt_admit_die),
      .jt_admit_row     (jt_admit_row),
      .jt_admit_ptype   (jt_admit_ptype),
      .jt_admit_mask    (jt_admit_mask),
      .jt_admit_policy  (jt_admit_policy),
      .jt_admit_tag     (jt_admit_tag),
      .reg_rrs_job_valid(reg_rrs_job_valid),
      .rrs_reg_job_ready(rrs_reg_job_ready),
      .reg_rrs_job_write(reg_rrs_job_write),
      .reg_rrs_job_lut  (reg_rrs_job_lut),
      .reg_inv_valid    (reg_inv_valid),
      .reg_inv_ready    (reg_inv_ready),
      .reg_inv_job      (reg_inv_job),
      .reg_inv_cw       (reg_inv_cw)
  );

  // Narrow the job ids of the other units to the table
  wire [JOB_W-1:0] reg_rrs_jt_id;
  wire [JOB_W-1:0] reg_ing_jt_id;
  wire [JOB_W-1:0] reg_out_jt_id;
  wire [JOB_W-1:0] reg_cpl_job;

  assign reg_rrs_jt_id = rrs_jt_id[JOB_W-1:0];
  assign reg_ing_jt_id = ing_jt_id[JOB_W-1:0];
  assign reg_out_jt_id = out_jt_id[JOB_W-1:0];
  assign reg_cpl_job   = rrs_reg_cpl_job[JOB_W-1:0];

  generate
    if (JOB_W < TKN_JOB_W) begin : g_job_narrow
      wire job_high_unused;

      assign reg_rrs_job_id = {{(TKN_JOB_W - JOB_W) {1'b0}}, jt_alloc_id};
      assign job_high_unused = ^{
        rrs_jt_id[TKN_JOB_W-1:JOB_W],
        ing_jt_id[TKN_JOB_W-1:JOB_W],
        out_jt_id[TKN_JOB_W-1:JOB_W],
        rrs_reg_cpl_job[TKN_JOB_W-1:JOB_W]
      };
    end else begin : g_job_full
      assign reg_rrs_job_id = jt_alloc_id;
    end
  endgenerate

  assign reg_rrs_job_die = jt_admit_die;
  assign reg_rrs_job_row = jt_admit_row;
  assign reg_rrs_job_ptype = jt_admit_ptype;
  assign reg_rrs_job_mask = jt_admit_mask;
  assign reg_rrs_job_policy = jt_admit_policy;

  // Job table
  tkn_reg_jt #(
      .TKN_ADDR_W(TKN_ADDR_W),
      .JOBS      (JOBS)
  ) u_jt (
      .clk             (clk),
      .rst_n           (rst_n),
      .jt_admit        (jt_admit),
      .jt_admit_die    (jt_admit_die),
      .jt_admit_row    (jt_admit_row),
      .jt_admit_ptype  (jt_admit_ptype),
      .jt_admit_mask   (jt_admit_mask),
      .jt_admit_policy (jt_admit_policy),
      .jt_admit_tag    (jt_admit_tag),
      .jt_admit_first  (cq_resv[FIRST_W-1:0]),
      .jt_release      (jt_release),
      .jt_alloc_id     (jt_alloc_id),
      .jt_head_id      (jt_head_id),
      .jt_jobs         (jt_jobs),
      .jt_full         (jt_full),
      .jt_head_mask    (jt_head_mask),
      .rrs_jt_id       (reg_rrs_jt_id),
      .jt_rrs_die      (jt_rrs_die),
      .jt_rrs_row      (jt_rrs_row),
      .jt_rrs_ptype    (jt_rrs_ptype),
      .jt_rrs_mask     (jt_rrs_mask),
      .jt_rrs_policy   (jt_rrs_policy),
      .ing_jt_id       (reg_ing_jt_id),
      .jt_ing_row      (jt_ing_row),
      .out_jt_id       (reg_out_jt_id),
      .jt_out_desc_addr(jt_out_desc_addr),
      .cq_jt_id        (cq_jt_id),
      .jt_cq_first     (jt_cq_first),
      .jt_cq_mask      (jt_cq_mask),
      .jt_cq_tag       (jt_cq_tag),
      .jq_base         (jq_base),
      .jq_mask         (jq_mask),
      .jq_head         (jq_head)
  );

  // Completion records
  tkn_reg_cq #(
      .TKN_ADDR_W(TKN_ADDR_W),
      .JOBS      (JOBS)
  ) u_cq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cq_base            (cq_base),
      .cq_mask            (cq_mask),
      .cq_head            (cq_head),
      .cq_clear           (cq_clear),
      .cq_resume          (cq_resume),
      .cq_tail            (cq_tail),
      .cq_resv            (cq_resv),
      .cq_free            (cq_free),
      .cq_halted          (cq_halted),
      .cq_err_event       (cq_err_event),
      .cq_post_event      (cq_post_event),
      .cq_busy            (cq_busy),
      .jt_admit           (jt_admit),
      .jt_admit_records   (jt_admit_records),
      .jt_head_id         (jt_head_id),
      .jt_head_mask       (jt_head_mask),
      .jt_release         (jt_release),
      .cq_jt_id           (cq_jt_id),
      .jt_cq_first        (jt_cq_first),
      .jt_cq_mask         (jt_cq_mask),
      .jt_cq_tag          (jt_cq_tag),
      .rrs_reg_cpl_valid  (rrs_reg_cpl_valid),
      .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
      .rrs_reg_cpl_job    (reg_cpl_job),
      .rrs_reg_cpl_cw     (rrs_reg_cpl_cw),
      .rrs_reg_cpl_status (rrs_reg_cpl_status),
      .rrs_reg_cpl_flags  (rrs_reg_cpl_flags),
      .rrs_reg_cpl_decoder(rrs_reg_cpl_decoder),
      .rrs_reg_cpl_corr   (rrs_reg_cpl_corr),
      .rrs_reg_cpl_iters  (rrs_reg_cpl_iters),
      .rrs_reg_cpl_reads  (rrs_reg_cpl_reads),
      .rrs_reg_cpl_code   (rrs_reg_cpl_code),
      .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets),
      .reg_inv_valid      (reg_inv_valid),
      .reg_inv_ready      (reg_inv_ready),
      .reg_inv_job        (reg_inv_job),
      .reg_inv_cw         (reg_inv_cw),
      .cq_aw_valid        (cq_aw_valid),
      .cq_aw_ready        (cq_aw_ready),
      .cq_aw_addr         (cq_aw_addr),
      .cq_aw_len          (cq_aw_len),
      .cq_w_valid         (cq_w_valid),
      .cq_w_ready         (cq_w_ready),
      .cq_w_data          (cq_w_data),
      .cq_w_last          (cq_w_last),
      .cq_b_valid         (cq_b_valid),
      .cq_b_ready         (cq_b_ready),
      .cq_b_err           (reg_client_b_err),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr)
  );

  // Connect the arbiter clients
  assign reg_client_ar_valid = {sfb_reg_ar_valid, out_reg_ar_valid, jq_ar_valid};
  assign reg_client_ar_addr = {sfb_reg_ar_addr, out_reg_ar_addr, jq_ar_addr};
  assign reg_client_ar_len = {sfb_reg_ar_len, out_reg_ar_len, jq_ar_len};
  assign reg_client_r_ready = {sfb_reg_r_ready, out_reg_r_ready, jq_r_ready};
  assign reg_client_aw_valid = {sfb_reg_aw_valid, out_reg_aw_valid, cq_aw_valid};
  assign reg_client_aw_addr = {sfb_reg_aw_addr, out_reg_aw_addr, cq_aw_addr};
  assign reg_client_aw_len = {sfb_reg_aw_len, out_reg_aw_len, cq_aw_len};
  assign reg_client_w_valid = {sfb_reg_w_valid, out_reg_w_valid, cq_w_valid};
  assign reg_client_w_data = {sfb_reg_w_data, out_reg_w_data, cq_w_data};
  assign reg_client_w_last = {sfb_reg_w_last, out_reg_w_last, cq_w_last};
  assign reg_client_b_ready = {sfb_reg_b_ready, out_reg_b_ready, cq_b_ready};

  assign jq_ar_ready = reg_client_ar_ready[CLIENT_OWN];
  assign jq_r_valid = reg_client_r_valid[CLIENT_OWN];
  assign cq_aw_ready = reg_client_aw_ready[CLIENT_OWN];
  assign cq_w_ready = reg_client_w_ready[CLIENT_OWN];
  assign cq_b_valid = reg_client_b_valid[CLIENT_OWN];

  assign reg_out_ar_ready = reg_client_ar_ready[CLIENT_OUT];
  assign reg_out_r_valid = reg_client_r_valid[CLIENT_OUT];
  assign reg_out_r_data = reg_client_r_data;
  assign reg_out_r_err = reg_client_r_err;
  assign reg_out_r_last = reg_client_r_last;
  assign reg_out_aw_ready = reg_client_aw_ready[CLIENT_OUT];
  assign reg_out_w_ready = reg_client_w_ready[CLIENT_OUT];
  assign reg_out_b_valid = reg_client_b_valid[CLIENT_OUT];
  assign reg_out_b_err = reg_client_b_err;

  assign reg_sfb_ar_ready = reg_client_ar_ready[CLIENT_SOFT];
  assign reg_sfb_r_valid = reg_client_r_valid[CLIENT_SOFT];
  assign reg_sfb_r_data = reg_client_r_data;
  assign reg_sfb_r_err = reg_client_r_err;
  assign reg_sfb_r_last = reg_client_r_last;
  assign reg_sfb_aw_ready = reg_client_aw_ready[CLIENT_SOFT];
  assign reg_sfb_w_ready = reg_client_w_ready[CLIENT_SOFT];
  assign reg_sfb_b_valid = reg_client_b_valid[CLIENT_SOFT];
  assign reg_sfb_b_err = reg_client_b_err;

  // AXI master and arbiter
  tkn_reg_axi #(
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_axi (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .reg_client_ar_valid(reg_client_ar_valid),
      .reg_client_ar_ready(reg_client_ar_ready),
      .reg_client_ar_addr (reg_client_ar_addr),
      .reg_client_ar_len  (reg_client_ar_len),
      .reg_client_r_valid (reg_client_r_valid),
      .reg_client_r_ready (reg_client_r_ready),
      .reg_client_r_data  (reg_client_r_data),
      .reg_client_r_err   (reg_client_r_err),
      .reg_client_r_last  (reg_client_r_last),
      .reg_client_aw_valid(reg_client_aw_valid),
      .reg_client_aw_ready(reg_client_aw_ready),
      .reg_client_aw_addr (reg_client_aw_addr),
      .reg_client_aw_len  (reg_client_aw_len),
      .reg_client_w_valid (reg_client_w_valid),
      .reg_client_w_ready (reg_client_w_ready),
      .reg_client_w_data  (reg_client_w_data),
      .reg_client_w_last  (reg_client_w_last),
      .reg_client_b_valid (reg_client_b_valid),
      .reg_client_b_ready (reg_client_b_ready),
      .reg_client_b_err   (reg_client_b_err),
      .reg_axi_busy       (reg_axi_busy)
  );

endmodule
