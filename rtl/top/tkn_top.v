// Takin-ECC top level
module tkn_top (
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
    s_rd_tvalid,
    s_rd_tready,
    s_rd_tdata,
    s_rd_tlast,
    s_rd_tid,
    s_rd_tuser,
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
    s_host_tvalid,
    s_host_tready,
    s_host_tdata,
    s_host_tlast,
    m_wr_tvalid,
    m_wr_tready,
    m_wr_tdata,
    m_wr_tlast,
    m_wr_tid
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;
  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;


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
  output wire [TKN_AXI_DATA_W-1:0] m_axi_wdata;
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
  input wire [TKN_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Channel read stream
  input wire s_rd_tvalid;
  output wire s_rd_tready;
  input wire [15:0] s_rd_tdata;
  input wire s_rd_tlast;
  input wire [TKN_TAG_W-1:0] s_rd_tid;
  input wire [TKN_CW_W-1:0] s_rd_tuser;

  // Channel request and response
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

  // Host and channel write streams
  input wire s_host_tvalid;
  output wire s_host_tready;
  input wire [63:0] s_host_tdata;
  input wire s_host_tlast;
  output wire m_wr_tvalid;
  input wire m_wr_tready;
  output wire [15:0] m_wr_tdata;
  output wire m_wr_tlast;
  output wire [TKN_TAG_W-1:0] m_wr_tid;

  wire rst_sync_n;

  // Admission from the register unit to the recovery sequencer
  wire reg_rrs_job_valid;
  wire rrs_reg_job_ready;
  wire [TKN_JOB_W-1:0] reg_rrs_job_id;
  wire reg_rrs_job_write;
  wire [TKN_DIE_W-1:0] reg_rrs_job_die;
  wire [TKN_ROW_W-1:0] reg_rrs_job_row;
  wire [TKN_PTYPE_W-1:0] reg_rrs_job_ptype;
  wire [TKN_MASK_W-1:0] reg_rrs_job_mask;
  wire [TKN_POLICY_W-1:0] reg_rrs_job_policy;
  wire [TKN_LUT_W-1:0] reg_rrs_job_lut;

  // Job table lookups
  wire [TKN_JOB_W-1:0] rrs_jt_id;
  wire [TKN_DIE_W-1:0] jt_rrs_die;
  wire [TKN_ROW_W-1:0] jt_rrs_row;
  wire [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  wire [TKN_MASK_W-1:0] jt_rrs_mask;
  wire [TKN_POLICY_W-1:0] jt_rrs_policy;
  wire [TKN_JOB_W-1:0] ing_jt_id;
  wire [TKN_ROW_W-1:0] jt_ing_row;
  wire [TKN_JOB_W-1:0] out_jt_id;
  wire [AW-1:0] jt_out_desc_addr;

  // Completions from the recovery sequencer
  wire rrs_reg_cpl_valid;
  wire reg_rrs_cpl_ready;
  wire [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  wire [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  wire [3:0] rrs_reg_cpl_status;
  wire [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  wire [1:0] rrs_reg_cpl_decoder;
  wire [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  wire [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  wire [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  wire [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  // Output unit AXI client, read side
  wire out_reg_ar_valid;
  wire reg_out_ar_ready;
  wire [AW-1:0] out_reg_ar_addr;
  wire [TKN_AXI_LEN_W-1:0] out_reg_ar_len;
  wire reg_out_r_valid;
  wire out_reg_r_ready;
  wire [TKN_AXI_DATA_W-1:0] reg_out_r_data;
  wire reg_out_r_err;
  wire reg_out_r_last;

  // Output unit AXI client, write side
  wire out_reg_aw_valid;
  wire reg_out_aw_ready;
  wire [AW-1:0] out_reg_aw_addr;
  wire [TKN_AXI_LEN_W-1:0] out_reg_aw_len;
  wire out_reg_w_valid;
  wire reg_out_w_ready;
  wire [TKN_AXI_DATA_W-1:0] out_reg_w_data;
  wire out_reg_w_last;
  wire reg_out_b_valid;
  wire out_reg_b_ready;
  wire reg_out_b_err;

  // Soft-information builder AXI client
  wire sfb_reg_ar_valid;
  wire reg_sfb_ar_ready;
  wire [AW-1:0] sfb_reg_ar_addr;
  wire [TKN_AXI_LEN_W-1:0] sfb_reg_ar_len;
  wire reg_sfb_r_valid;
  wire sfb_reg_r_ready;
  wire [TKN_AXI_DATA_W-1:0] reg_sfb_r_data;
  wire reg_sfb_r_err;
  wire reg_sfb_r_last;
  wire sfb_reg_aw_valid;
  wire reg_sfb_aw_ready;
  wire [AW-1:0] sfb_reg_aw_addr;
  wire [TKN_AXI_LEN_W-1:0] sfb_reg_aw_len;
  wire sfb_reg_w_valid;
  wire reg_sfb_w_ready;
  wire [TKN_AXI_DATA_W-1:0] sfb_reg_w_data;
  wire sfb_reg_w_last;
  wire reg_sfb_b_valid;
  wire sfb_reg_b_ready;
  wire reg_sfb_b_err;

  // Settings and statistics
  wire [TKN_ONES_W-1:0] reg_erase_thr;
  wire reg_bf_thr_wr_en;
  wire [TKN_THR_IDX_W-1:0] reg_bf_thr_wr_idx;
  wire [TKN_THR_ENTRY_W-1:0] reg_bf_thr_wr_data;
  wire reg_out_stats_clear;
  wire [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  wire [31:0] out_reg_cnt_data;
  wire reg_out_cpl_event;
  wire [3:0] reg_out_cpl_status;
  wire [TKN_CORR_W-1:0] reg_out_cpl_corr;

  // Tables and settings of recovery and the soft path
  wire reg_retry_commit;
  wire reg_retry_commit_pending;
  wire rrs_retry_commit_take;
  wire rrs_retry_rd_en;
  wire [TKN_RETRY_IDX_W-1:0] rrs_retry_rd_idx;
  wire [TKN_OFFSETS_W-1:0] reg_retry_rd_data;
  wire [31:0] reg_rr_split;
  wire [31:0] reg_page_levels;
  wire [31:0] reg_soft_delta;
  wire [TKN_LEARNED_IDX_W-1:0] reg_rrs_learned_idx;
  wire [31:0] rrs_reg_learned_data;
  wire sfb_llr_rd_en;
  wire [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  wire [TKN_LLR_TABLE_W-1:0] reg_llr_rd_data;
  wire [AW-1:0] reg_scratch_addr;
  wire reg_sfb_bin_clear;
  wire [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  wire [31:0] sfb_reg_bin_data;

  // Tracking cache control
  wire [TKN_RLT_SHIFT_W-1:0] reg_rlt_shift;
  wire reg_rlt_flush;
  wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  wire [31:0] reg_rlt_age_period;
  wire reg_rlt_age_now;
  wire rlt_reg_busy;

  // Unit activity
  wire rrs_reg_busy;
  wire [3:0] rrs_reg_rctx_busy;
  wire ing_reg_busy;
  wire ing_stream_err;
  wire rrs_read_sent;
  wire rrs_read_fail;

  // Tag lookup and delivery between ingest and the recovery sequencer
  wire [TKN_TAG_W-1:0] ing_rrs_tag;
  wire rrs_ing_tag_valid;
  wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  wire [TKN_CODE_W-1:0] rrs_ing_tag_code;
  wire [1:0] rrs_ing_tag_sense;
  wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  wire ing_rrs_dlv_valid;
  wire [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  // Ingest and buffer manager
  wire ing_cbm_req;
  wire cbm_ing_grant;
  wire ing_cbm_wr_en;
  wire [TKN_COL_W-1:0] ing_cbm_wr_col;
  wire [TKN_Z-1:0] ing_cbm_wr_data;
  wire ing_cbm_done_valid;
  wire [TKN_KIND_W-1:0] ing_cbm_done_kind;
  wire [TKN_JOB_W-1:0] ing_cbm_done_job;
  wire [TKN_CW_W-1:0] ing_cbm_done_cw;
  wire [TKN_TAG_W-1:0] ing_cbm_done_tag;
  wire [TKN_CODE_W-1:0] ing_cbm_done_code;
  wire [TKN_WEIGHT_W-1:0] ing_cbm_done_weight;
  wire [TKN_ONES_W-1:0] ing_cbm_done_ones;

  // Soft reads from ingest to the soft-information builder
  wire ing_sfb_start;
  wire [TKN_PAIR_W-1:0] ing_sfb_pair;
  wire ing_sfb_col_valid;
  wire [TKN_COL_W-1:0] ing_sfb_col;
  wire [TKN_Z-1:0] ing_sfb_col_data;
  wire ing_sfb_end;
  wire ing_sfb_end_good;
  wire ing_rrs_soft_busy;

  // Buffer manager and bit-flipping decoder
  wire cbm_bfd_start;
  wire cbm_bfd_copy;
  wire [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  wire bfd_cbm_rx_rd_en;
  wire [TKN_COL_W-1:0] bfd_cbm_rx_rd_col;
  wire [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  wire bfd_cbm_dec_rd_en;
  wire [TKN_COL_W-1:0] bfd_cbm_dec_rd_col;
  wire [TKN_Z-1:0] cbm_bfd_dec_rd_data;
  wire bfd_cbm_dec_wr_en;
  wire [TKN_COL_W-1:0] bfd_cbm_dec_wr_col;
  wire [TKN_Z-1:0] bfd_cbm_dec_wr_data;
  wire bfd_cbm_done;
  wire bfd_cbm_done_ok;
  wire [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  wire [TKN_CORR_W-1:0] bfd_cbm_done_corr;

  // Buffer manager and output
  wire cbm_out_valid;
  wire out_cbm_ready;
  wire cbm_out_soft;
  wire [TKN_KIND_W-1:0] cbm_out_kind;
  wire cbm_out_dec_ok;
  wire [TKN_JOB_W-1:0] cbm_out_job;
  wire [TKN_CW_W-1:0] cbm_out_cw;
  wire [TKN_TAG_W-1:0] cbm_out_tag;
  wire [TKN_CODE_W-1:0] cbm_out_code;
  wire [TKN_ITER_W-1:0] cbm_out_iters;
  wire [TKN_CORR_W-1:0] cbm_out_corr;
  wire [TKN_WEIGHT_W-1:0] cbm_out_weight;
  wire [TKN_ONES_W-1:0] cbm_out_ones;
  wire out_cbm_rd_en;
  wire [TKN_COL_W-1:0] out_cbm_rd_col;
  wire [TKN_Z-1:0] cbm_out_rd_data;
  wire out_cbm_free;
  wire out_cbm_free_rb;

  // Outcomes from output to the recovery sequencer
  wire out_rrs_res_valid;
  wire rrs_out_res_ready;
  wire [TKN_RES_W-1:0] out_rrs_res_kind;
  wire [TKN_JOB_W-1:0] out_rrs_res_job;
  wire [TKN_CW_W-1:0] out_rrs_res_cw;
  wire [TKN_TAG_W-1:0] out_rrs_res_tag;
  wire [TKN_CODE_W-1:0] out_rrs_res_code;
  wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  wire out_rrs_res_decoded;
  wire out_rrs_res_bus_err;
  wire [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  wire [TKN_ONES_W-1:0] out_rrs_res_ones;
  wire out_rrs_res_soft;

  // Soft working set
  wire [TKN_SWS_W-1:0] cbm_sws_owner;
  wire rrs_cbm_sws_valid;
  wire cbm_rrs_sws_ready;
  wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  wire rrs_cbm_sws_release;
  wire cbm_lsd_start;
  wire lsd_cbm_done;
  wire lsd_cbm_done_ok;
  wire [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  wire cbm_lsd_rd_en;
  wire [TKN_COL_W-1:0] cbm_lsd_rd_col;
  wire [TKN_Z-1:0] lsd_cbm_rd_sign;

  // Soft-information builder: builder port, conversion and read-back
  wire sfb_lsd_app_rd_en;
  wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  wire [TKN_APP_ROW_W-1:0] lsd_sfb_app_rd_data;
  wire sfb_lsd_app_wr_en;
  wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  wire [TKN_APP_ROW_W-1:0] sfb_lsd_app_wr_data;
  wire rrs_sfb_conv_valid;
  wire sfb_rrs_conv_ready;
  wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  wire sfb_cbm_conv_done;
  wire cbm_sfb_rb_start;
  wire sfb_cbm_rb_done;
  wire sfb_rrs_rb_valid;
  wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  wire sfb_rrs_rb_missing;

  // Tracking cache. The cache carries whole offset codes and the sequencer
  // the codes that fit its entries, which name at most the default levels.
  wire rrs_rlt_lu_valid;
  wire rlt_rrs_lu_ready;
  wire [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  wire [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  wire rlt_rrs_lu_resp;
  wire rlt_rrs_lu_hit;
  wire [TKN_CODE_W-1:0] rlt_rrs_lu_code;
  wire rrs_rlt_up_valid;
  wire rlt_rrs_up_ready;
  wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  wire [TKN_RLT_CODE_W-1:0] rrs_rlt_up_code;

  // Write path
  wire rrs_enc_valid;
  wire enc_rrs_ready;
  wire [TKN_JOB_W-1:0] rrs_enc_job;
  wire [TKN_TAG_W-1:0] rrs_enc_tag;
  wire [TKN_ROW_W-1:0] rrs_enc_row;
  wire enc_rrs_done_valid;
  wire [TKN_JOB_W-1:0] enc_rrs_done_job;
  wire [TKN_MASK_W-1:0] enc_rrs_done_bad;
  wire enc_reg_host_err;

  // Reset release
  tkn_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // Registers, rings and AXI
  tkn_reg #(
      .TKN_SOFT  (TKN_SOFT),
      .TKN_RLT   (TKN_RLT),
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_reg (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .reg_rrs_job_valid  (reg_rrs_job_valid),
      .rrs_reg_job_ready  (rrs_reg_job_ready),
      .reg_rrs_job_id     (reg_rrs_job_id),
      .reg_rrs_job_write  (reg_rrs_job_write),
      .reg_rrs_job_die    (reg_rrs_job_die),
      .reg_rrs_job_row    (reg_rrs_job_row),
      .reg_rrs_job_ptype  (reg_rrs_job_ptype),
      .reg_rrs_job_mask   (reg_rrs_job_mask),
      .reg_rrs_job_policy (reg_rrs_job_policy),
      .reg_rrs_job_lut    (reg_rrs_job_lut),
      .rrs_jt_id          (rrs_jt_id),
      .jt_rrs_die         (jt_rrs_die),
      .jt_rrs_row         (jt_rrs_row),
      .jt_rrs_ptype       (jt_rrs_ptype),
      .jt_rrs_mask        (jt_rrs_mask),
      .jt_rrs_policy      (jt_rrs_policy),
      .ing_jt_id          (ing_jt_id),
      .jt_ing_row         (jt_ing_row),
      .out_jt_id          (out_jt_id),
      .jt_out_desc_addr   (jt_out_desc_addr),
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
      .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets),
      .out_reg_ar_valid   (out_reg_ar_valid),
      .reg_out_ar_ready   (reg_out_ar_ready),
      .out_reg_ar_addr    (out_reg_ar_addr),
      .out_reg_ar_len     (out_reg_ar_len),
      .reg_out_r_valid    (reg_out_r_valid),
      .out_reg_r_ready    (out_reg_r_ready),
      .reg_out_r_data     (reg_out_r_data),
      .reg_out_r_err      (reg_out_r_err),
      .reg_out_r_last     (reg_out_r_last),
      .out_reg_aw_valid   (out_reg_aw_valid),
      .reg_out_aw_ready   (reg_out_aw_ready),
      .out_reg_aw_addr    (out_reg_aw_addr),
      .out_reg_aw_len     (out_reg_aw_len),
      .out_reg_w_valid    (out_reg_w_valid),
      .reg_out_w_ready    (reg_out_w_ready),
      .out_reg_w_data     (out_reg_w_data),
      .out_reg_w_last     (out_reg_w_last),
      .reg_out_b_valid    (reg_out_b_valid),
      .out_reg_b_ready    (out_reg_b_ready),
      .reg_out_b_err      (reg_out_b_err),
      .sfb_reg_ar_valid   (sfb_reg_ar_valid),
      .reg_sfb_ar_ready   (reg_sfb_ar_ready),
      .sfb_reg_ar_addr    (sfb_reg_ar_addr),
      .sfb_reg_ar_len     (sfb_reg_ar_len),
      .reg_sfb_r_valid    (reg_sfb_r_valid),
      .sfb_reg_r_ready    (sfb_reg_r_ready),
      .reg_sfb_r_data     (reg_sfb_r_data),
      .reg_sfb_r_err      (reg_sfb_r_err),
      .reg_sfb_r_last     (reg_sfb_r_last),
      .sfb_reg_aw_valid   (sfb_reg_aw_valid),
      .reg_sfb_aw_ready   (reg_sfb_aw_ready),
      .sfb_reg_aw_addr    (sfb_reg_aw_addr),
      .sfb_reg_aw_len     (sfb_reg_aw_len),
      .sfb_reg_w_valid    (sfb_reg_w_valid),
      .reg_sfb_w_ready    (reg_sfb_w_ready),
      .sfb_reg_w_data     (sfb_reg_w_data),
      .sfb_reg_w_last     (sfb_reg_w_last),
      .reg_sfb_b_valid    (reg_sfb_b_valid),
      .sfb_reg_b_ready    (sfb_reg_b_ready),
      .reg_sfb_b_err      (reg_sfb_b_err),
      .reg_erase_thr      (reg_erase_thr),
      .reg_bf_thr_wr_en   (reg_bf_thr_wr_en),
      .reg_bf_thr_wr_idx  (reg_bf_thr_wr_idx),
      .reg_bf_thr_wr_data (reg_bf_thr_wr_data),
      .reg_out_stats_clear(reg_out_stats_clear),
      .reg_out_cnt_idx    (reg_out_cnt_idx),
      .out_reg_cnt_data   (out_reg_cnt_data),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr),
      .rrs_reg_busy       (rrs_reg_busy),
      .rrs_reg_rctx_busy  (rrs_reg_rctx_busy),
      .ing_reg_busy       (ing_reg_busy),
      .ing_stream_err     (ing_stream_err),
      .enc_reg_host_err   (enc_reg_host_err),
      .reg_retry_commit   (reg_retry_commit),
      .reg_retry_commit_pending(reg_retry_commit_pending),
      .rrs_retry_commit_take(rrs_retry_commit_take),
      .rrs_retry_rd_en    (rrs_retry_rd_en),
      .rrs_retry_rd_idx   (rrs_retry_rd_idx),
      .reg_retry_rd_data  (reg_retry_rd_data),
      .reg_rr_split       (reg_rr_split),
      .reg_page_levels    (reg_page_levels),
      .reg_soft_delta     (reg_soft_delta),
      .sfb_llr_rd_en      (sfb_llr_rd_en),
      .sfb_llr_rd_idx     (sfb_llr_rd_idx),
      .reg_llr_rd_data    (reg_llr_rd_data),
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
      .reg_rrs_learned_idx(reg_rrs_learned_idx),
      .rrs_reg_learned_data(rrs_reg_learned_data)
  );

  // Request port, tags, recovery ladder and completion decisions
  tkn_rrs #(
      .TKN_SOFT(TKN_SOFT),
      .TKN_RLT (TKN_RLT)
  ) u_rrs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .reg_rrs_job_valid  (reg_rrs_job_valid),
      .rrs_reg_job_ready  (rrs_reg_job_ready),
      .reg_rrs_job_id     (reg_rrs_job_id),
      .reg_rrs_job_write  (reg_rrs_job_write),
      .reg_rrs_job_die    (reg_rrs_job_die),
      .reg_rrs_job_row    (reg_rrs_job_row),
      .reg_rrs_job_ptype  (reg_rrs_job_ptype),
      .reg_rrs_job_mask   (reg_rrs_job_mask),
      .reg_rrs_job_policy (reg_rrs_job_policy),
      .reg_rrs_job_lut    (reg_rrs_job_lut),
      .rrs_jt_id          (rrs_jt_id),
      .jt_rrs_die         (jt_rrs_die),
      .jt_rrs_row         (jt_rrs_row),
      .jt_rrs_ptype       (jt_rrs_ptype),
      .jt_rrs_mask        (jt_rrs_mask),
      .jt_rrs_policy      (jt_rrs_policy),
      .m_req_valid        (m_req_valid),
      .m_req_ready        (m_req_ready),
      .m_req_tag          (m_req_tag),
      .m_req_op           (m_req_op),
      .m_req_die          (m_req_die),
      .m_req_row          (m_req_row),
      .m_req_ptype        (m_req_ptype),
      .m_req_offsets      (m_req_offsets),
      .m_req_sense        (m_req_sense),
      .m_req_mask         (m_req_mask),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_ready        (s_rsp_ready),
      .s_rsp_tag          (s_rsp_tag),
      .s_rsp_fail         (s_rsp_fail),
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
      .out_rrs_res_valid  (out_rrs_res_valid),
      .rrs_out_res_ready  (rrs_out_res_ready),
      .out_rrs_res_kind   (out_rrs_res_kind),
      .out_rrs_res_job    (out_rrs_res_job),
      .out_rrs_res_cw     (out_rrs_res_cw),
      .out_rrs_res_tag    (out_rrs_res_tag),
      .out_rrs_res_code   (out_rrs_res_code),
      .out_rrs_res_iters  (out_rrs_res_iters),
      .out_rrs_res_corr   (out_rrs_res_corr),
      .out_rrs_res_decoded(out_rrs_res_decoded),
      .out_rrs_res_bus_err(out_rrs_res_bus_err),
      .out_rrs_res_weight (out_rrs_res_weight),
      .out_rrs_res_ones   (out_rrs_res_ones),
      .out_rrs_res_soft   (out_rrs_res_soft),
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
      .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets),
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
      .reg_rrs_learned_idx (reg_rrs_learned_idx),
      .rrs_reg_learned_data(rrs_reg_learned_data),
      .rrs_rlt_lu_valid   (rrs_rlt_lu_valid),
      .rlt_rrs_lu_ready   (rlt_rrs_lu_ready),
      .rrs_rlt_lu_die     (rrs_rlt_lu_die),
      .rrs_rlt_lu_row     (rrs_rlt_lu_row),
      .rlt_rrs_lu_resp    (rlt_rrs_lu_resp),
      .rlt_rrs_lu_hit     (rlt_rrs_lu_hit),
      .rlt_rrs_lu_code    (rlt_rrs_lu_code[TKN_RLT_CODE_W-1:0]),
      .rrs_rlt_up_valid   (rrs_rlt_up_valid),
      .rlt_rrs_up_ready   (rlt_rrs_up_ready),
      .rrs_rlt_up_die     (rrs_rlt_up_die),
      .rrs_rlt_up_row     (rrs_rlt_up_row),
      .rrs_rlt_up_code    (rrs_rlt_up_code),
      .rrs_enc_valid      (rrs_enc_valid),
      .enc_rrs_ready      (enc_rrs_ready),
      .rrs_enc_job        (rrs_enc_job),
      .rrs_enc_tag        (rrs_enc_tag),
      .rrs_enc_row        (rrs_enc_row),
      .enc_rrs_done_valid (enc_rrs_done_valid),
      .enc_rrs_done_job   (enc_rrs_done_job),
      .enc_rrs_done_bad   (enc_rrs_done_bad),
      .rrs_cbm_sws_valid  (rrs_cbm_sws_valid),
      .cbm_rrs_sws_ready  (cbm_rrs_sws_ready),
      .rrs_cbm_sws_job    (rrs_cbm_sws_job),
      .rrs_cbm_sws_cw     (rrs_cbm_sws_cw),
      .rrs_cbm_sws_code   (rrs_cbm_sws_code),
      .rrs_cbm_sws_release(rrs_cbm_sws_release),
      .rrs_sfb_conv_valid (rrs_sfb_conv_valid),
      .sfb_rrs_conv_ready (sfb_rrs_conv_ready),
      .rrs_sfb_conv_lut   (rrs_sfb_conv_lut),
      .sfb_rrs_rb_valid   (sfb_rrs_rb_valid),
      .sfb_rrs_rb_corr    (sfb_rrs_rb_corr),
      .sfb_rrs_rb_missing (sfb_rrs_rb_missing),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_end        (ing_sfb_end),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .rrs_reg_busy       (rrs_reg_busy),
      .rrs_reg_rctx_busy  (rrs_reg_rctx_busy),
      .rrs_read_sent      (rrs_read_sent),
      .rrs_read_fail      (rrs_read_fail)
  );

  // Ingest and bit-flipping decoder, with the syndrome bus inside
  tkn_hdp #(
      .TKN_SOFT(TKN_SOFT)
  ) u_hdp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .reg_bf_thr_wr_en   (reg_bf_thr_wr_en),
      .reg_bf_thr_wr_idx  (reg_bf_thr_wr_idx),
      .reg_bf_thr_wr_data (reg_bf_thr_wr_data),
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
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_pair       (ing_sfb_pair),
      .ing_sfb_col_valid  (ing_sfb_col_valid),
      .ing_sfb_col        (ing_sfb_col),
      .ing_sfb_col_data   (ing_sfb_col_data),
      .ing_sfb_end        (ing_sfb_end),
      .ing_sfb_end_good   (ing_sfb_end_good),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .ing_reg_busy       (ing_reg_busy),
      .ing_stream_err     (ing_stream_err),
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
      .bfd_cbm_done_corr  (bfd_cbm_done_corr)
  );

  // Hard slots, the soft working set and their ownership
  tkn_cbm #(
      .TKN_SOFT(TKN_SOFT)
  ) u_cbm (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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

  // CRC check, buffer writes and statistics
  tkn_out #(
      .TKN_SOFT  (TKN_SOFT),
      .TKN_ADDR_W(TKN_ADDR_W)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .out_cbm_free_rb    (out_cbm_free_rb),
      .out_jt_id          (out_jt_id),
      .jt_out_desc_addr   (jt_out_desc_addr),
      .out_reg_ar_valid   (out_reg_ar_valid),
      .reg_out_ar_ready   (reg_out_ar_ready),
      .out_reg_ar_addr    (out_reg_ar_addr),
      .out_reg_ar_len     (out_reg_ar_len),
      .reg_out_r_valid    (reg_out_r_valid),
      .out_reg_r_ready    (out_reg_r_ready),
      .reg_out_r_data     (reg_out_r_data),
      .reg_out_r_err      (reg_out_r_err),
      .reg_out_r_last     (reg_out_r_last),
      .out_reg_aw_valid   (out_reg_aw_valid),
      .reg_out_aw_ready   (reg_out_aw_ready),
      .out_reg_aw_addr    (out_reg_aw_addr),
      .out_reg_aw_len     (out_reg_aw_len),
      .out_reg_w_valid    (out_reg_w_valid),
      .reg_out_w_ready    (reg_out_w_ready),
      .out_reg_w_data     (out_reg_w_data),
      .out_reg_w_last     (out_reg_w_last),
      .reg_out_b_valid    (reg_out_b_valid),
      .out_reg_b_ready    (out_reg_b_ready),
      .reg_out_b_err      (reg_out_b_err),
      .out_rrs_res_valid  (out_rrs_res_valid),
      .rrs_out_res_ready  (rrs_out_res_ready),
      .out_rrs_res_kind   (out_rrs_res_kind),
      .out_rrs_res_job    (out_rrs_res_job),
      .out_rrs_res_cw     (out_rrs_res_cw),
      .out_rrs_res_tag    (out_rrs_res_tag),
      .out_rrs_res_code   (out_rrs_res_code),
      .out_rrs_res_iters  (out_rrs_res_iters),
      .out_rrs_res_corr   (out_rrs_res_corr),
      .out_rrs_res_decoded(out_rrs_res_decoded),
      .out_rrs_res_bus_err(out_rrs_res_bus_err),
      .out_rrs_res_weight (out_rrs_res_weight),
      .out_rrs_res_ones   (out_rrs_res_ones),
      .out_rrs_res_soft   (out_rrs_res_soft),
      .reg_out_stats_clear(reg_out_stats_clear),
      .reg_out_cnt_idx    (reg_out_cnt_idx),
      .out_reg_cnt_data   (out_reg_cnt_data),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr),
      .ing_stream_err     (ing_stream_err),
      .rrs_read_sent      (rrs_read_sent),
      .rrs_read_fail      (rrs_read_fail),
      .bfd_cbm_done       (bfd_cbm_done),
      .bfd_cbm_done_iters (bfd_cbm_done_iters),
      .lsd_cbm_done       (lsd_cbm_done),
      .lsd_cbm_done_iters (lsd_cbm_done_iters)
  );

  // Soft path: layered decoder with its check lanes, and the builder
  generate
    if (TKN_SOFT != 0) begin : g_soft
      tkn_lsd u_lsd (
          .clk                (clk),
          .rst_n              (rst_sync_n),
          .cbm_sws_owner      (cbm_sws_owner),
          .cbm_lsd_start      (cbm_lsd_start),
          .lsd_cbm_done       (lsd_cbm_done),
          .lsd_cbm_done_ok    (lsd_cbm_done_ok),
          .lsd_cbm_done_iters (lsd_cbm_done_iters),
          .sfb_lsd_app_rd_en  (sfb_lsd_app_rd_en),
          .sfb_lsd_app_rd_col (sfb_lsd_app_rd_col),
          .lsd_sfb_app_rd_data(lsd_sfb_app_rd_data),
          .sfb_lsd_app_wr_en  (sfb_lsd_app_wr_en),
          .sfb_lsd_app_wr_col (sfb_lsd_app_wr_col),
          .sfb_lsd_app_wr_data(sfb_lsd_app_wr_data),
          .cbm_lsd_rd_en      (cbm_lsd_rd_en),
          .cbm_lsd_rd_col     (cbm_lsd_rd_col),
          .lsd_cbm_rd_sign    (lsd_cbm_rd_sign)
      );

      tkn_sfb #(
          .TKN_ADDR_W(TKN_ADDR_W)
      ) u_sfb (
          .clk                (clk),
          .rst_n              (rst_sync_n),
          .cbm_sws_owner      (cbm_sws_owner),
          .ing_sfb_start      (ing_sfb_start),
          .ing_sfb_pair       (ing_sfb_pair),
          .ing_sfb_col_valid  (ing_sfb_col_valid),
          .ing_sfb_col        (ing_sfb_col),
          .ing_sfb_col_data   (ing_sfb_col_data),
          .ing_sfb_end        (ing_sfb_end),
          .ing_sfb_end_good   (ing_sfb_end_good),
          .sfb_lsd_app_rd_en  (sfb_lsd_app_rd_en),
          .sfb_lsd_app_rd_col (sfb_lsd_app_rd_col),
          .lsd_sfb_app_rd_data(lsd_sfb_app_rd_data),
          .sfb_lsd_app_wr_en  (sfb_lsd_app_wr_en),
          .sfb_lsd_app_wr_col (sfb_lsd_app_wr_col),
          .sfb_lsd_app_wr_data(sfb_lsd_app_wr_data),
          .rrs_sfb_conv_valid (rrs_sfb_conv_valid),
          .sfb_rrs_conv_ready (sfb_rrs_conv_ready),
          .rrs_sfb_conv_lut   (rrs_sfb_conv_lut),
          .sfb_cbm_conv_done  (sfb_cbm_conv_done),
          .cbm_sfb_rb_start   (cbm_sfb_rb_start),
          .sfb_cbm_rb_done    (sfb_cbm_rb_done),
          .sfb_rrs_rb_valid   (sfb_rrs_rb_valid),
          .sfb_rrs_rb_corr    (sfb_rrs_rb_corr),
          .sfb_rrs_rb_missing (sfb_rrs_rb_missing),
          .sfb_reg_aw_valid   (sfb_reg_aw_valid),
          .reg_sfb_aw_ready   (reg_sfb_aw_ready),
          .sfb_reg_aw_addr    (sfb_reg_aw_addr),
          .sfb_reg_aw_len     (sfb_reg_aw_len),
          .sfb_reg_w_valid    (sfb_reg_w_valid),
          .reg_sfb_w_ready    (reg_sfb_w_ready),
          .sfb_reg_w_data     (sfb_reg_w_data),
          .sfb_reg_w_last     (sfb_reg_w_last),
          .reg_sfb_b_valid    (reg_sfb_b_valid),
          .sfb_reg_b_ready    (sfb_reg_b_ready),
          .reg_sfb_b_err      (reg_sfb_b_err),
          .sfb_reg_ar_valid   (sfb_reg_ar_valid),
          .reg_sfb_ar_ready   (reg_sfb_ar_ready),
          .sfb_reg_ar_addr    (sfb_reg_ar_addr),
          .sfb_reg_ar_len     (sfb_reg_ar_len),
          .reg_sfb_r_valid    (reg_sfb_r_valid),
          .sfb_reg_r_ready    (sfb_reg_r_ready),
          .reg_sfb_r_data     (reg_sfb_r_data),
          .reg_sfb_r_err      (reg_sfb_r_err),
          .reg_sfb_r_last     (reg_sfb_r_last),
          .reg_scratch_addr   (reg_scratch_addr),
          .sfb_llr_rd_en      (sfb_llr_rd_en),
          .sfb_llr_rd_idx     (sfb_llr_rd_idx),
          .reg_llr_rd_data    (reg_llr_rd_data),
          .reg_sfb_bin_clear  (reg_sfb_bin_clear),
          .reg_sfb_bin_idx    (reg_sfb_bin_idx),
          .sfb_reg_bin_data   (sfb_reg_bin_data)
      );
    end else begin : g_no_soft
      // Hard decoding only: the soft units are idle and never answer
      wire unused_soft;
      assign unused_soft = ^{ing_sfb_start, ing_sfb_pair, ing_sfb_col_valid, ing_sfb_col,
                             ing_sfb_col_data, ing_sfb_end, ing_sfb_end_good, rrs_sfb_conv_valid,
                             rrs_sfb_conv_lut, cbm_sfb_rb_start, cbm_sws_owner, cbm_lsd_start,
                             cbm_lsd_rd_en, cbm_lsd_rd_col, lsd_sfb_app_rd_data,
                             sfb_lsd_app_rd_en, sfb_lsd_app_rd_col, sfb_lsd_app_wr_en,
                             sfb_lsd_app_wr_col, sfb_lsd_app_wr_data, reg_sfb_ar_ready,
                             reg_sfb_r_valid, reg_sfb_r_data, reg_sfb_r_err, reg_sfb_r_last,
                             reg_sfb_aw_ready, reg_sfb_w_ready, reg_sfb_b_valid, reg_sfb_b_err,
                             reg_scratch_addr, reg_llr_rd_data, reg_sfb_bin_clear, reg_sfb_bin_idx};
      assign lsd_cbm_done = 1'b0;
      assign lsd_cbm_done_ok = 1'b0;
      assign lsd_cbm_done_iters = {TKN_ITER_W{1'b0}};
      assign lsd_cbm_rd_sign = {TKN_Z{1'b0}};
      assign lsd_sfb_app_rd_data = {TKN_APP_ROW_W{1'b0}};
      assign sfb_lsd_app_rd_en = 1'b0;
      assign sfb_lsd_app_rd_col = {TKN_COL_W{1'b0}};
      assign sfb_lsd_app_wr_en = 1'b0;
      assign sfb_lsd_app_wr_col = {TKN_COL_W{1'b0}};
      assign sfb_lsd_app_wr_data = {TKN_APP_ROW_W{1'b0}};
      assign sfb_rrs_conv_ready = 1'b0;
      assign sfb_llr_rd_en = 1'b0;
      assign sfb_llr_rd_idx = {TKN_LUT_W{1'b0}};
      assign sfb_cbm_conv_done = 1'b0;
      assign sfb_cbm_rb_done = 1'b0;
      assign sfb_rrs_rb_valid = 1'b0;
      assign sfb_rrs_rb_corr = {TKN_CORR_W{1'b0}};
      assign sfb_rrs_rb_missing = 1'b0;
      assign sfb_reg_ar_valid = 1'b0;
      assign sfb_reg_ar_addr = {AW{1'b0}};
      assign sfb_reg_ar_len = {TKN_AXI_LEN_W{1'b0}};
      assign sfb_reg_r_ready = 1'b1;
      assign sfb_reg_aw_valid = 1'b0;
      assign sfb_reg_aw_addr = {AW{1'b0}};
      assign sfb_reg_aw_len = {TKN_AXI_LEN_W{1'b0}};
      assign sfb_reg_w_valid = 1'b0;
      assign sfb_reg_w_data = {TKN_AXI_DATA_W{1'b0}};
      assign sfb_reg_w_last = 1'b0;
      assign sfb_reg_b_ready = 1'b1;
      assign sfb_reg_bin_data = 32'd0;
    end
  endgenerate

  // Read-level tracking cache
  generate
    if (TKN_RLT != 0) begin : g_rlt
      wire [TKN_CODE_W-1:0] rrs_rlt_up_code_full;

      assign rrs_rlt_up_code_full = {{(TKN_CODE_W - TKN_RLT_CODE_W) {1'b0}}, rrs_rlt_up_code};

      tkn_rlt u_rlt (
          .clk               (clk),
          .rst_n             (rst_sync_n),
          .rrs_rlt_lu_valid  (rrs_rlt_lu_valid),
          .rlt_rrs_lu_ready  (rlt_rrs_lu_ready),
          .rrs_rlt_lu_die    (rrs_rlt_lu_die),
          .rrs_rlt_lu_row    (rrs_rlt_lu_row),
          .rlt_rrs_lu_resp   (rlt_rrs_lu_resp),
          .rlt_rrs_lu_hit    (rlt_rrs_lu_hit),
          .rlt_rrs_lu_code   (rlt_rrs_lu_code),
          .rrs_rlt_up_valid  (rrs_rlt_up_valid),
          .rlt_rrs_up_ready  (rlt_rrs_up_ready),
          .rrs_rlt_up_die    (rrs_rlt_up_die),
          .rrs_rlt_up_row    (rrs_rlt_up_row),
          .rrs_rlt_up_code   (rrs_rlt_up_code_full),
          .reg_rlt_shift     (reg_rlt_shift),
          .reg_rlt_flush     (reg_rlt_flush),
          .reg_rlt_flush_die (reg_rlt_flush_die),
          .reg_rlt_age_period(reg_rlt_age_period),
          .reg_rlt_age_now   (reg_rlt_age_now),
          .reg_retry_commit  (reg_retry_commit),
          .rlt_reg_busy      (rlt_reg_busy)
      );
    end else begin : g_no_rlt
      // Without the cache every lookup misses one cycle after it is taken
      // and every update is dropped
      reg rlt_miss_q;

      always @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          rlt_miss_q <= 1'b0;
        end else begin
          rlt_miss_q <= rrs_rlt_lu_valid;
        end
      end

      wire unused_rlt;
      assign unused_rlt = ^{rrs_rlt_lu_die, rrs_rlt_lu_row, rrs_rlt_up_valid, rrs_rlt_up_die,
                            rrs_rlt_up_row, rrs_rlt_up_code, reg_rlt_shift, reg_rlt_flush,
                            reg_rlt_flush_die, reg_rlt_age_period, reg_rlt_age_now};
      assign rlt_rrs_lu_ready = 1'b1;
      assign rlt_rrs_lu_resp = rlt_miss_q;
      assign rlt_rrs_lu_hit = 1'b0;
      assign rlt_rrs_lu_code = TKN_CODE_NONE;
      assign rlt_rrs_up_ready = 1'b1;
      assign rlt_reg_busy = 1'b0;
    end
  endgenerate

  // Write path encoder
  tkn_enc u_enc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_host_tvalid     (s_host_tvalid),
      .s_host_tready     (s_host_tready),
      .s_host_tdata      (s_host_tdata),
      .s_host_tlast      (s_host_tlast),
      .m_wr_tvalid       (m_wr_tvalid),
      .m_wr_tready       (m_wr_tready),
      .m_wr_tdata        (m_wr_tdata),
      .m_wr_tlast        (m_wr_tlast),
      .m_wr_tid          (m_wr_tid),
      .rrs_enc_valid     (rrs_enc_valid),
      .enc_rrs_ready     (enc_rrs_ready),
      .rrs_enc_job       (rrs_enc_job),
      .rrs_enc_tag       (rrs_enc_tag),
      .rrs_enc_row       (rrs_enc_row),
      .enc_rrs_done_valid(enc_rrs_done_valid),
      .enc_rrs_done_job  (enc_rrs_done_job),
      .enc_rrs_done_bad  (enc_rrs_done_bad),
      .enc_reg_host_err  (enc_reg_host_err)
  );

  // Tracking codes wider than the sequencer's entries
  wire unused_code;
  assign unused_code = ^rlt_rrs_lu_code[TKN_CODE_W-1:TKN_RLT_CODE_W];

endmodule
