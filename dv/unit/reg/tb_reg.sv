// Register unit testbench

module tb_reg;

  localparam int AW = 40;
  localparam int CLK_HALF = 5;

  // Register offsets, typed from the register map
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_BUILD = 12'h004;
  localparam logic [11:0] R_CTRL = 12'h008;
  localparam logic [11:0] R_STATUS = 12'h00C;
  localparam logic [11:0] R_IRQ_STATUS = 12'h010;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] R_JQ_BASE_LO = 12'h020;
  localparam logic [11:0] R_JQ_BASE_HI = 12'h024;
  localparam logic [11:0] R_JQ_SIZE = 12'h028;
  localparam logic [11:0] R_JQ_HEAD = 12'h02C;
  localparam logic [11:0] R_JQ_TAIL = 12'h030;
  localparam logic [11:0] R_JQ_FETCH = 12'h034;
  localparam logic [11:0] R_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] R_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] R_CQ_SIZE = 12'h048;
  localparam logic [11:0] R_CQ_TAIL = 12'h04C;
  localparam logic [11:0] R_CQ_HEAD = 12'h050;
  localparam logic [11:0] R_CQ_RESV = 12'h054;
  localparam logic [11:0] R_SCRATCH_LO = 12'h060;
  localparam logic [11:0] R_SCRATCH_HI = 12'h064;
  localparam logic [11:0] R_ERASE_THR = 12'h070;
  localparam logic [11:0] R_RLT_CFG = 12'h074;
  localparam logic [11:0] R_RLT_FLUSH = 12'h078;
  localparam logic [11:0] R_RLT_AGE = 12'h07C;
  localparam logic [11:0] R_RLT_AGE_NOW = 12'h080;
  localparam logic [11:0] R_SOFT_DELTA = 12'h084;
  localparam logic [11:0] R_RR_SPLIT = 12'h088;
  localparam logic [11:0] R_PAGE_LEVELS = 12'h08C;
  localparam logic [11:0] R_BF_THR = 12'h090;
  localparam logic [11:0] R_RETRY = 12'h100;
  localparam logic [11:0] R_LLR = 12'h180;
  localparam logic [11:0] R_TABLE_COMMIT = 12'h1A0;
  localparam logic [11:0] R_RETRY_ACT = 12'h200;
  localparam logic [11:0] R_LLR_ACT = 12'h280;
  localparam logic [11:0] R_LEARNED = 12'h2C0;
  localparam logic [11:0] R_CNT = 12'h300;
  localparam logic [11:0] R_STATS_CLEAR = 12'h340;
  localparam logic [11:0] R_BIN = 12'h380;
  localparam logic [11:0] R_BIN_FLIPS = 12'h3A0;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_DRAIN = 32'h2;
  localparam logic [31:0] CTRL_JQ_RESUME = 32'h100;
  localparam logic [31:0] CTRL_CQ_RESUME = 32'h200;
  localparam int IRQ_CQ_POST = 0;
  localparam int IRQ_JQ_ERR = 1;
  localparam int IRQ_CQ_ERR = 2;
  localparam int IRQ_STREAM_ERR = 3;
  localparam int IRQ_DRAINED = 4;
  localparam int IRQ_HOST_ERR = 5;

  localparam logic [AW-1:0] JQ_BASE_ADDR = 40'hA5_0123_4560;
  localparam logic [AW-1:0] CQ_BASE_ADDR = 40'h7F_0010_0FF0;
  localparam logic [AW-1:0] DATA_REGION = 40'h20_0000_0000;
  localparam logic [AW-1:0] META_REGION = 40'h30_0000_0000;
  localparam logic [AW-1:0] SCRATCH_REGION = 40'h40_0000_0000;
  localparam int CODEWORD_BITS = 18560;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #CLK_HALF clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic [11:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  wire [3:0] m_axi_awid;
  wire [AW-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awlock;
  wire [3:0] m_axi_awqos;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [AW-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arlock;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [3:0] m_axi_rid = '0;
  logic [63:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;

  wire reg_rrs_job_valid;
  logic rrs_reg_job_ready = 1'b0;
  wire [4:0] reg_rrs_job_id;
  wire reg_rrs_job_write;
  wire [2:0] reg_rrs_job_die;
  wire [23:0] reg_rrs_job_row;
  wire [1:0] reg_rrs_job_ptype;
  wire [7:0] reg_rrs_job_mask;
  wire [3:0] reg_rrs_job_policy;
  wire [2:0] reg_rrs_job_lut;
  logic [4:0] rrs_jt_id = '0;
  wire [2:0] jt_rrs_die;
  wire [23:0] jt_rrs_row;
  wire [1:0] jt_rrs_ptype;
  wire [7:0] jt_rrs_mask;
  wire [3:0] jt_rrs_policy;
  logic [4:0] ing_jt_id = '0;
  wire [23:0] jt_ing_row;
  logic [4:0] out_jt_id = '0;
  wire [AW-1:0] jt_out_desc_addr;

  logic rrs_reg_cpl_valid = 1'b0;
  wire reg_rrs_cpl_ready;
  logic [4:0] rrs_reg_cpl_job = '0;
  logic [2:0] rrs_reg_cpl_cw = '0;
  logic [3:0] rrs_reg_cpl_status = '0;
  logic [4:0] rrs_reg_cpl_flags = '0;
  logic [1:0] rrs_reg_cpl_decoder = '0;
  logic [14:0] rrs_reg_cpl_corr = '0;
  logic [4:0] rrs_reg_cpl_iters = '0;
  logic [4:0] rrs_reg_cpl_reads = '0;
  logic [7:0] rrs_reg_cpl_code = '0;
  logic [55:0] rrs_reg_cpl_offsets = '0;

  logic out_reg_ar_valid = 1'b0;
  wire reg_out_ar_ready;
  logic [AW-1:0] out_reg_ar_addr = '0;
  logic [3:0] out_reg_ar_len = '0;
  wire reg_out_r_valid;
  logic out_reg_r_ready = 1'b0;
  wire [63:0] reg_out_r_data;
  wire reg_out_r_err;
  wire reg_out_r_last;
  logic out_reg_aw_valid = 1'b0;
  wire reg_out_aw_ready;
  logic [AW-1:0] out_reg_aw_addr = '0;
  logic [3:0] out_reg_aw_len = '0;
  logic out_reg_w_valid = 1'b0;
  wire reg_out_w_ready;
  logic [63:0] out_reg_w_data = '0;
  logic out_reg_w_last = 1'b0;
  wire reg_out_b_valid;
  logic out_reg_b_ready = 1'b0;
  wire reg_out_b_err;

  wire [14:0] reg_erase_thr;
  wire reg_out_stats_clear;
  wire [3:0] reg_out_cnt_idx;
  logic [31:0] out_reg_cnt_data;
  wire reg_out_cpl_event;
  wire [3:0] reg_out_cpl_status;
  wire [14:0] reg_out_cpl_corr;
  logic rrs_reg_busy = 1'b0;
  logic [3:0] rrs_reg_rctx_busy = '0;
  logic ing_reg_busy = 1'b0;
  logic ing_stream_err = 1'b0;
  logic enc_reg_host_err = 1'b0;

  logic sfb_reg_ar_valid = 1'b0;
  wire reg_sfb_ar_ready;
  logic [AW-1:0] sfb_reg_ar_addr = '0;
  logic [3:0] sfb_reg_ar_len = '0;
  wire reg_sfb_r_valid;
  logic sfb_reg_r_ready = 1'b0;
  wire [63:0] reg_sfb_r_data;
  wire reg_sfb_r_err;
  wire reg_sfb_r_last;
  logic sfb_reg_aw_valid = 1'b0;
  wire reg_sfb_aw_ready;
  logic [AW-1:0] sfb_reg_aw_addr = '0;
  logic [3:0] sfb_reg_aw_len = '0;
  logic sfb_reg_w_valid = 1'b0;
  wire reg_sfb_w_ready;
  logic [63:0] sfb_reg_w_data = '0;
  logic sfb_reg_w_last = 1'b0;
  wire reg_sfb_b_valid;
  logic sfb_reg_b_ready = 1'b0;
  wire reg_sfb_b_err;

  wire reg_retry_commit;
  wire reg_retry_commit_pending;
  logic rrs_retry_commit_take = 1'b0;
  logic rrs_retry_rd_en = 1'b0;
  logic [3:0] rrs_retry_rd_idx = '0;
  wire [55:0] reg_retry_rd_data;
  logic sfb_llr_rd_en = 1'b0;
  logic [2:0] sfb_llr_rd_idx = '0;
  wire [31:0] reg_llr_rd_data;
  wire reg_bf_thr_wr_en;
  wire [2:0] reg_bf_thr_wr_idx;
  wire [14:0] reg_bf_thr_wr_data;
  wire [31:0] reg_rr_split;
  wire [31:0] reg_page_levels;
  wire [31:0] reg_soft_delta;
  wire [AW-1:0] reg_scratch_addr;
  wire reg_sfb_bin_clear;
  wire [3:0] reg_sfb_bin_idx;
  logic [31:0] sfb_reg_bin_data;
  wire [4:0] reg_rlt_shift;
  wire reg_rlt_flush;
  wire [2:0] reg_rlt_flush_die;
  wire [31:0] reg_rlt_age_period;
  wire reg_rlt_age_now;
  logic rlt_reg_busy = 1'b0;
  logic [447:0] rrs_reg_learned = '0;
  wire [3:0] reg_rrs_learned_idx;
  logic [31:0] rrs_reg_learned_data;

  // Read port stand-ins of the units, each answering from its own register a
  // cycle after the index: a recognizable value per index, zero after a clear.
  // The bin counters read zero while bin_data_on is clear.
  bit bin_data_on = 1'b0;
  bit counters_cleared = 1'b0;
  bit bins_cleared = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      counters_cleared <= 1'b0;
      bins_cleared <= 1'b0;
    end else begin
      if (reg_out_stats_clear) counters_cleared <= 1'b1;
      if (reg_sfb_bin_clear) bins_cleared <= 1'b1;
    end
    out_reg_cnt_data <= counters_cleared ? 32'd0 : {16'hC0DE, 12'd0, reg_out_cnt_idx};
    sfb_reg_bin_data <= (bin_data_on && !bins_cleared) ? {16'hB1B0, 12'd0, reg_sfb_bin_idx} :
        32'd0;
    rrs_reg_learned_data <= reg_rrs_learned_idx[0] ?
        {8'd0, rrs_reg_learned[56*reg_rrs_learned_idx[3:1]+32+:24]} :
        rrs_reg_learned[56*reg_rrs_learned_idx[3:1]+:32];
  end

  tkn_reg #(
      .TKN_SOFT  (1),
      .TKN_RLT   (1),
      .TKN_ADDR_W(AW)
  ) dut (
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

  // A build without the soft units, on the APB pins while soft0_on is set
  bit soft0_on = 1'b0;
  wire psel_soft0 = psel && soft0_on;
  wire [31:0] prdata_soft0;
  wire pready_soft0;
  wire pslverr_soft0;

  tkn_reg #(
      .TKN_SOFT  (0),
      .TKN_RLT   (1),
      .TKN_ADDR_W(AW)
  ) dut_soft0 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel_soft0),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata_soft0),
      .pready              (pready_soft0),
      .pslverr             (pslverr_soft0),
      .m_axi_awready       (1'b0),
      .m_axi_wready        (1'b0),
      .m_axi_bid           (4'd0),
      .m_axi_bresp         (2'd0),
      .m_axi_bvalid        (1'b0),
      .m_axi_arready       (1'b0),
      .m_axi_rid           (4'd0),
      .m_axi_rdata         (64'd0),
      .m_axi_rresp         (2'd0),
      .m_axi_rlast         (1'b0),
      .m_axi_rvalid        (1'b0),
      .rrs_reg_job_ready   (1'b0),
      .rrs_jt_id           (5'd0),
      .ing_jt_id           (5'd0),
      .out_jt_id           (5'd0),
      .rrs_reg_cpl_valid   (1'b0),
      .rrs_reg_cpl_job     (5'd0),
      .rrs_reg_cpl_cw      (3'd0),
      .rrs_reg_cpl_status  (4'd0),
      .rrs_reg_cpl_flags   (5'd0),
      .rrs_reg_cpl_decoder (2'd0),
      .rrs_reg_cpl_corr    (15'd0),
      .rrs_reg_cpl_iters   (5'd0),
      .rrs_reg_cpl_reads   (5'd0),
      .rrs_reg_cpl_code    (8'd0),
      .rrs_reg_cpl_offsets (56'd0),
      .out_reg_ar_valid    (1'b0),
      .out_reg_ar_addr     ({AW{1'b0}}),
      .out_reg_ar_len      (4'd0),
      .out_reg_r_ready     (1'b1),
      .out_reg_aw_valid    (1'b0),
      .out_reg_aw_addr     ({AW{1'b0}}),
      .out_reg_aw_len      (4'd0),
      .out_reg_w_valid     (1'b0),
      .out_reg_w_data      (64'd0),
      .out_reg_w_last      (1'b0),
      .out_reg_b_ready     (1'b1),
      .sfb_reg_ar_valid    (1'b0),
      .sfb_reg_ar_addr     ({AW{1'b0}}),
      .sfb_reg_ar_len      (4'd0),
      .sfb_reg_r_ready     (1'b1),
      .sfb_reg_aw_valid    (1'b0),
      .sfb_reg_aw_addr     ({AW{1'b0}}),
      .sfb_reg_aw_len      (4'd0),
      .sfb_reg_w_valid     (1'b0),
      .sfb_reg_w_data      (64'd0),
      .sfb_reg_w_last      (1'b0),
      .sfb_reg_b_ready     (1'b1),
      .out_reg_cnt_data    (out_reg_cnt_data),
      .rrs_reg_busy        (1'b0),
      .rrs_reg_rctx_busy   (4'd0),
      .ing_reg_busy        (1'b0),
      .ing_stream_err      (1'b0),
      .enc_reg_host_err    (1'b0),
      .rrs_retry_commit_take(1'b0),
      .rrs_retry_rd_en     (1'b0),
      .rrs_retry_rd_idx    (4'd0),
      .sfb_llr_rd_en       (1'b0),
      .sfb_llr_rd_idx      (3'd0),
      .sfb_reg_bin_data    (32'hB1B0_FFFF),
      .rlt_reg_busy        (1'b0),
      .rrs_reg_learned_data(rrs_reg_learned_data)
  );

  // Results

  int errors = 0;
  string test_name;

  function automatic void fail(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
  endfunction

  function automatic void expect_eq(string what, longint unsigned seen, longint unsigned wanted);
    if (seen != wanted) begin
      fail($sformatf("%s: read 0x%0h, expected 0x%0h", what, seen, wanted));
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // APB master, one engine serving every process in request order

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
  } apb_request_t;

  apb_request_t apb_requests[$];
  logic [31:0] apb_read_data[int];
  bit apb_error[int];
  int apb_next_ticket = 0;
  int apb_done_ticket = -1;
  bit apb_stop = 1'b0;

  initial begin
    int ticket = 0;
    forever begin
      @(posedge clk);
      if (apb_requests.size() > 0 && !apb_stop) begin
        automatic apb_request_t request = apb_requests.pop_front();
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= request.write;
        paddr <= request.addr;
        pwdata <= request.data;
        pstrb <= request.write ? request.strobe : 4'd0;
        @(posedge clk);
        penable <= 1'b1;
        do @(posedge clk); while (!pready);
        apb_read_data[ticket] = prdata;
        apb_error[ticket] = pslverr;
        apb_done_ticket = ticket;
        ticket++;
        psel <= 1'b0;
        penable <= 1'b0;
        pwrite <= 1'b0;
      end
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    apb_request_t request;
    int ticket = apb_next_ticket;
    apb_next_ticket++;
    request.write  = write;
    request.addr   = address;
    request.data   = data;
    request.strobe = strobe;
    apb_requests.push_back(request);
    while (apb_done_ticket < ticket) @(posedge clk);
    read_data = apb_read_data[ticket];
    error = apb_error[ticket];
    apb_read_data.delete(ticket);
    apb_error.delete(ticket);
  endtask

  task automatic wr(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic error;
    apb_access(1'b1, address, data, 4'hF, unused_data, error);
    if (error) fail($sformatf("write to 0x%03h got PSLVERR", address));
  endtask

  task automatic rd(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, 32'd0, 4'd0, data, error);
    if (error) fail($sformatf("read of 0x%03h got PSLVERR", address));
  endtask

  // Register steps that write, read and compare, or expect PSLVERR
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit unmapped;
  } step_t;

  step_t steps[$];

  function automatic void step_wr(logic [11:0] address, logic [31:0] data,
                                  logic [3:0] strobe = 4'hF);
    step_t step;
    step.write = 1'b1;
    step.addr = address;
    step.data = data;
    step.strobe = strobe;
    step.unmapped = 1'b0;
    steps.push_back(step);
  endfunction

  function automatic void step_rd(logic [11:0] address, logic [31:0] wanted);
    step_t step;
    step.write = 1'b0;
    step.addr = address;
    step.data = wanted;
    step.strobe = 4'd0;
    step.unmapped = 1'b0;
    steps.push_back(step);
  endfunction

  // Pack a step as kind (0 read and compare, 1 write, 2 unmapped), offset, data and
  // strobes
  localparam logic [1:0] STEP_READ = 2'd0;
  localparam logic [1:0] STEP_WRITE = 2'd1;
  localparam logic [1:0] STEP_UNMAPPED = 2'd2;

  function automatic logic [49:0] read_entry(logic [11:0] address, logic [31:0] wanted);
    return {STEP_READ, address, wanted, 4'h0};
  endfunction

  function automatic logic [49:0] write_entry(logic [11:0] address, logic [31:0] data,
                                              logic [3:0] strobe = 4'hF);
    return {STEP_WRITE, address, data, strobe};
  endfunction

  function automatic void step_unmapped(logic [11:0] address);
    step_t step;
    step.write = 1'b1;
    step.addr = address;
    step.data = 32'hFFFFFFFF;
    step.strobe = 4'hF;
    step.unmapped = 1'b1;
    steps.push_back(step);
    step.write = 1'b0;
    step.data  = 32'd0;
    steps.push_back(step);
  endfunction

  function automatic void add_steps(logic [49:0] list[]);
    foreach (list[index]) begin
      logic [49:0] packed_step = list[index];
      case (packed_step[49:48])
        STEP_READ: step_rd(packed_step[47:36], packed_step[35:4]);
        STEP_WRITE: step_wr(packed_step[47:36], packed_step[35:4], packed_step[3:0]);
        default: step_unmapped(packed_step[47:36]);
      endcase
    end
  endfunction

  task automatic run_steps();
    while (steps.size() > 0) begin
      step_t step = steps.pop_front();
      logic [31:0] data;
      logic error;
      apb_access(step.write, step.addr, step.data, step.strobe, data, error);
      expect_eq($sformatf("PSLVERR of %s 0x%03h", step.write ? "write to" : "read of", step.addr),
                error, step.unmapped);
      if (!step.write) begin
        expect_eq($sformatf("register 0x%03h", step.addr), data, step.data);
      end
    end
  endtask

  // AXI memory slave

  logic [63:0] mem[logic [AW-1:0]];

  int ar_ready_pct = 70;
  int r_valid_pct = 70;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_delay_max = 8;
  logic [AW-1:0] rd_err_addr = '1;
  bit rd_err_on = 1'b0;
  logic [AW-1:0] wr_err_addr = '1;
  int wr_err_count = 0;
  int wr_err_hits = 0;

  function automatic logic [63:0] mem_read(logic [AW-1:0] address);
    return mem.exists(address) ? mem[address] : 64'd0;
  endfunction

  typedef struct {
    logic [3:0] id;
    logic [AW-1:0] addr;
    int beats;
    bit err;
  } burst_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint due;
  } bresp_t;

  burst_t ar_q[16][$];
  burst_t r_cur;
  bit r_active;
  int r_beat;
  burst_t aw_q[$];
  logic [63:0] w_beats[$];
  int w_bursts[$];
  logic [63:0] w_data[$];
  bresp_t b_q[16][$];
  bit b_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ar_q[id]) ar_q[id].delete();
      r_active = 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      // Accept read addresses
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        burst.id = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.beats = int'(m_axi_arlen) + 1;
        burst.err = rd_err_on && (m_axi_araddr == rd_err_addr);
        ar_q[m_axi_arid].push_back(burst);
      end
      m_axi_arready <= ($urandom_range(99) < ar_ready_pct);

      // Return read data, whole bursts, reordered across IDs
      if (m_axi_rvalid && m_axi_rready) begin
        r_beat++;
        if (r_beat == r_cur.beats) r_active = 1'b0;
        m_axi_rvalid <= 1'b0;
      end
      if (!r_active) begin
        automatic int choices[$];
        foreach (ar_q[id]) if (ar_q[id].size() > 0) choices.push_back(id);
        if (choices.size() > 0) begin
          automatic int pick = choices[$urandom_range(choices.size()-1)];
          r_cur = ar_q[pick].pop_front();
          r_active = 1'b1;
          r_beat = 0;
        end
      end
      if (r_active && !(m_axi_rvalid && !m_axi_rready) && ($urandom_range(99) < r_valid_pct)) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= r_cur.id;
        m_axi_rdata <= mem_read(r_cur.addr + AW'(8 * r_beat));
        m_axi_rresp <= r_cur.err ? 2'b10 : 2'b00;
        m_axi_rlast <= (r_beat == r_cur.beats - 1);
      end else if (r_active && m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_beats.delete();
      w_bursts.delete();
      w_data.delete();
      foreach (b_q[id]) b_q[id].delete();
      b_active = 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Accept write addresses and data
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.id = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        burst.err = 1'b0;
        aw_q.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats.push_back(m_axi_wdata);
        if (m_axi_wlast) begin
          w_bursts.push_back(w_beats.size());
          foreach (w_beats[beat]) w_data.push_back(w_beats[beat]);
          w_beats.delete();
        end
      end
      m_axi_awready <= ($urandom_range(99) < aw_ready_pct);
      m_axi_wready  <= ($urandom_range(99) < w_ready_pct);

      // Commit a burst once its address and all its data are here
      while (aw_q.size() > 0 && w_bursts.size() > 0) begin
        automatic burst_t burst = aw_q.pop_front();
        automatic int beats = w_bursts.pop_front();
        bresp_t response;
        automatic bit err = 1'b0;
        if (beats != burst.beats) begin
          fail($sformatf(
               "write burst to 0x%0h has %0d beats for AWLEN+1 %0d", burst.addr, beats, burst.beats
               ));
        end
        if (burst.addr == wr_err_addr && wr_err_count > 0) begin
          wr_err_count--;
          wr_err_hits++;
          err = 1'b1;
        end
        for (int beat = 0; beat < beats; beat++) begin
          automatic logic [63:0] data = w_data.pop_front();
          if (!err) mem[burst.addr+AW'(8*beat)] = data;
        end
        response.id   = burst.id;
        response.resp = err ? 2'b10 : 2'b00;
        response.due  = cycle + longint'($urandom_range(b_delay_max));
        b_q[burst.id].push_back(response);
      end

      // Return responses in order per ID, reordered across IDs
      if (m_axi_bvalid && m_axi_bready) begin
        b_active = 1'b0;
        m_axi_bvalid <= 1'b0;
      end
      if (!b_active) begin
        automatic int choices[$];
        foreach (b_q[id]) if (b_q[id].size() > 0 && b_q[id][0].due <= cycle) choices.push_back(id);
        if (choices.size() > 0) begin
          automatic int pick = choices[$urandom_range(choices.size()-1)];
          automatic bresp_t response = b_q[pick].pop_front();
          b_active = 1'b1;
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= response.id;
          m_axi_bresp <= response.resp;
        end
      end
    end
  end

  // Descriptors and expected records, from the specification's rules

  typedef struct {
    logic [63:0] word[4];
    bit valid;
    int index;
    logic [7:0] cws;
  } desc_t;

  desc_t descs[$];
  logic [127:0] rrs_records[longint];
  int job_seq[32];
  bit job_busy[32];
  int rrs_expect[$];

  function automatic bit address_ok(logic [63:0] address);
    return (address[2:0] == 3'd0) && (address[63:AW] == '0);
  endfunction

  function automatic bit desc_is_valid(logic [63:0] word0, logic [63:0] word2, logic [63:0] word3);
    logic [7:0] op = word0[7:0];
    logic [7:0] mask = word0[55:48];
    logic [3:0] policy = word0[59:56];
    if (mask == 8'd0) return 1'b0;
    if (op == 8'd1) return (policy <= 4'd4) && address_ok(word2) && address_ok(word3);
    if (op == 8'd2) return mask == 8'hFF;
    return 1'b0;
  endfunction

  // Build a descriptor of a kind (0 valid read, 1 valid write, 2 to 9 invalid variants)
  function automatic desc_t make_desc(int seq, int kind, logic [7:0] mask_in);
    desc_t desc;
    logic [7:0] op = 8'd1;
    logic [7:0] mask = mask_in;
    logic [3:0] policy = 4'($urandom_range(4));
    logic [63:0] data = 64'(DATA_REGION) + 64'(seq) * 64'h4000;
    logic [63:0] meta = 64'(META_REGION) + 64'(seq) * 64'h100;
    case (kind)
      1: begin
        op = 8'd2;
        mask = 8'hFF;
        policy = 4'($urandom_range(15));
        data = {$urandom, $urandom};
        meta = {$urandom, $urandom};
      end
      2: op = ($urandom_range(1) == 0) ? 8'd0 : 8'($urandom_range(255, 3));
      3: policy = $urandom_range(1) ? 4'd5 : 4'($urandom_range(15, 5));
      4: mask = 8'd0;
      5: begin
        op   = 8'd2;
        mask = (mask_in == 8'hFF) ? 8'h7F : mask_in;
      end
      6: data[2:0] = $urandom_range(1) ? 3'd4 : 3'($urandom_range(7, 1));
      7: meta[2:0] = $urandom_range(1) ? 3'd4 : 3'($urandom_range(7, 1));
      8: data[AW+($urandom_range(1)?0 : $urandom_range(63-AW))] = 1'b1;
      9: meta[AW+($urandom_range(1)?0 : $urandom_range(63-AW))] = 1'b1;
      default: ;
    endcase
    desc.word[0] = {
      1'($urandom),
      3'($urandom),
      policy,
      mask,
      6'($urandom),
      2'($urandom),
      24'($urandom),
      5'($urandom),
      3'($urandom),
      op
    };
    desc.word[1] = {$urandom, 16'($urandom), 16'($urandom)};
    desc.word[2] = data;
    desc.word[3] = meta;
    desc.valid = desc_is_valid(desc.word[0], desc.word[2], desc.word[3]);
    desc.cws = (desc.word[0][55:48] == 8'd0) ? 8'd1 : desc.word[0][55:48];
    if ((kind <= 1) != desc.valid) fail($sformatf("descriptor kind %0d built wrong", kind));
    return desc;
  endfunction

  function automatic logic [7:0] random_mask(int max_ones);
    logic [7:0] mask;
    do mask = 8'($urandom_range(255, 1)); while ($countones(mask) > max_ones);
    return mask;
  endfunction

  function automatic logic [127:0] invalid_record(desc_t desc, int cw);
    logic [63:0] word0 = '0;
    word0[15:0]  = desc.word[1][15:0];
    word0[18:16] = 3'(cw);
    word0[23:20] = 4'd4;
    word0[28:24] = 5'b00100;
    return {64'h0000_0000_0000_00FF, word0};
  endfunction

  // Recovery sequencer stand-in, one completion per codeword in random order

  typedef struct {
    int job;
    int seq;
    int cw;
    longint due;
    bit via_out;
  } work_t;

  work_t pending[$];
  work_t out_q[$];
  work_t cpl_q[$];
  int job_ready_pct = 60;
  int cpl_valid_pct = 70;
  int delay_max = 400;
  int out_share_pct = 50;
  bit hold = 1'b0;
  bit reverse_release = 1'b0;
  int jobs_accepted = 0;
  bit cpl_active = 1'b0;

  function automatic logic [127:0] make_record(
      logic [15:0] tag, int cw, output logic [3:0] status, output logic [4:0] flags,
      output logic [1:0] decoder, output logic [14:0] corr, output logic [4:0] iters,
      output logic [4:0] reads, output logic [7:0] code, output logic [55:0] offsets);
    logic [63:0] word0 = '0;
    status = 4'($urandom_range(5));
    flags = 5'($urandom);
    decoder = 2'($urandom_range(2));
    corr = 15'(0);
    if (status == 4'd1 || status == 4'd2) begin
      case ($urandom_range(
          7
      ))
        0: corr = 15'(CODEWORD_BITS);
        1: corr = 15'(status == 4'd2 ? 0 : 1);
        2: corr = 15'($urandom_range(CODEWORD_BITS));
        default: corr = 15'($urandom_range(300, 1));
      endcase
    end
    iters = 5'($urandom);
    reads = 5'($urandom);
    code = 8'($urandom);
    offsets = {$urandom, 24'($urandom)};
    word0[15:0] = tag;
    word0[18:16] = 3'(cw);
    word0[23:20] = status;
    word0[28:24] = flags;
    word0[30:29] = decoder;
    word0[46:32] = corr;
    word0[52:48] = iters;
    word0[60:56] = reads;
    return {offsets, code, word0};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rrs_reg_job_ready <= 1'b0;
      lookup_pending = '{default: 2'b00};
      foreach (job_busy[job]) job_busy[job] = 1'b0;
    end else begin
      // Accept jobs and check them against the next valid descriptor
      if (reg_rrs_job_valid && rrs_reg_job_ready) begin
        automatic int job = int'(reg_rrs_job_id);
        if (rrs_expect.size() == 0) begin
          fail("job admitted with no valid descriptor outstanding");
        end else begin
          automatic int seq = rrs_expect.pop_front();
          automatic desc_t desc = descs[seq];
          automatic logic [63:0] word0 = desc.word[0];
          if (job_busy[job]) fail($sformatf("job id %0d admitted while in use", job));
          expect_eq("job write", reg_rrs_job_write, word0[7:0] == 8'd2);
          expect_eq("job die", reg_rrs_job_die, word0[10:8]);
          expect_eq("job row", reg_rrs_job_row, word0[39:16]);
          expect_eq("job ptype", reg_rrs_job_ptype, word0[41:40]);
          expect_eq("job mask", reg_rrs_job_mask, word0[55:48]);
          expect_eq("job policy", reg_rrs_job_policy, word0[59:56]);
          expect_eq("job lut", reg_rrs_job_lut, word0[62:60]);
          job_busy[job] = 1'b1;
          job_seq[job]  = seq;
          jobs_accepted++;
          for (int cw = 0; cw < 8; cw++) begin
            if (word0[48+cw]) begin
              work_t item;
              item.job = job;
              item.seq = seq;
              item.cw = cw;
              item.due = cycle + longint'($urandom_range(delay_max));
              item.via_out = (word0[7:0] == 8'd1) && ($urandom_range(99) < out_share_pct);
              pending.push_back(item);
            end
          end
        end
      end
      rrs_reg_job_ready <= ($urandom_range(99) < job_ready_pct);

      // Release due work, all at once in reverse when asked
      if (!hold) begin
        if (reverse_release) begin
          while (pending.size() > 0) begin
            automatic work_t item = pending.pop_back();
            if (item.via_out) out_q.push_back(item);
            else cpl_q.push_back(item);
          end
          reverse_release = 1'b0;
        end
        for (int index = pending.size() - 1; index >= 0; index--) begin
          if (pending[index].due <= cycle) begin
            automatic work_t item = pending[index];
            pending.delete(index);
            if (item.via_out) out_q.push_back(item);
            else cpl_q.push_back(item);
          end
        end
      end

      // Check the lookups presented two edges ago, whose fields the job table
      // holds in its register for the cycle after the id
      for (int port = 0; port < 2; port++) begin
        if (lookup_pending[1][port] && job_busy[lookup_job[1][port]] &&
            job_seq[lookup_job[1][port]] == lookup_seq[1][port]) begin
          automatic logic [63:0] word0 = descs[lookup_seq[1][port]].word[0];
          if (port == 0) begin
            expect_eq("lookup die", jt_rrs_die, word0[10:8]);
            expect_eq("lookup row", jt_rrs_row, word0[39:16]);
            expect_eq("lookup ptype", jt_rrs_ptype, word0[41:40]);
            expect_eq("lookup mask", jt_rrs_mask, word0[55:48]);
            expect_eq("lookup policy", jt_rrs_policy, word0[59:56]);
          end else begin
            expect_eq("ingest row lookup", jt_ing_row, word0[39:16]);
          end
          lookups_checked++;
        end
      end

      // Present another job in flight on each port, chosen apart
      lookup_pending[1] = lookup_pending[0];
      lookup_job[1] = lookup_job[0];
      lookup_seq[1] = lookup_seq[0];
      lookup_pending[0] = 2'b00;
      if (jobs_in_use() > 0) begin
        for (int port = 0; port < 2; port++) begin
          int job;
          do job = $urandom_range(31); while (!job_busy[job]);
          if (port == 0) rrs_jt_id <= 5'(job);
          else ing_jt_id <= 5'(job);
          lookup_job[0][port] = job;
          lookup_seq[0][port] = job_seq[job];
          lookup_pending[0][port] = 1'b1;
        end
      end
    end
  end

  bit [1:0] lookup_pending[2] = '{default: 2'b00};
  int lookup_job[2][2];
  int lookup_seq[2][2];
  int lookups_checked = 0;

  function automatic int jobs_in_use();
    int count = 0;
    foreach (job_busy[job]) count += job_busy[job];
    return count;
  endfunction

  // Completion port driver
  always @(posedge clk) begin
    if (!rst_n) begin
      rrs_reg_cpl_valid <= reset_probe;
      cpl_active = 1'b0;
    end else begin
      if (rrs_reg_cpl_valid && reg_rrs_cpl_ready) begin
        cpl_active = 1'b0;
        rrs_reg_cpl_valid <= 1'b0;
      end
      if (!cpl_active && cpl_q.size() > 0 && ($urandom_range(99) < cpl_valid_pct)) begin
        automatic work_t item = cpl_q.pop_front();
        logic [3:0] status;
        logic [4:0] flags;
        logic [1:0] decoder;
        logic [14:0] corr;
        logic [4:0] iters;
        logic [4:0] reads;
        logic [7:0] code;
        logic [55:0] offsets;
        automatic
        logic [127:0]
        record = make_record(
            descs[item.seq].word[1][15:0],
            item.cw,
            status,
            flags,
            decoder,
            corr,
            iters,
            reads,
            code,
            offsets
        );
        rrs_records[longint'(item.seq)*8+item.cw] = record;
        cpl_active = 1'b1;
        rrs_reg_cpl_valid <= 1'b1;
        rrs_reg_cpl_job <= 5'(item.job);
        rrs_reg_cpl_cw <= 3'(item.cw);
        rrs_reg_cpl_status <= status;
        rrs_reg_cpl_flags <= flags;
        rrs_reg_cpl_decoder <= decoder;
        rrs_reg_cpl_corr <= corr;
        rrs_reg_cpl_iters <= iters;
        rrs_reg_cpl_reads <= reads;
        rrs_reg_cpl_code <= code;
        rrs_reg_cpl_offsets <= offsets;
        if (is_last_work(item)) job_busy[item.job] = 1'b0;
      end
    end
  end

  // The job leaves the stand-in with its last completion
  function automatic bit is_last_work(work_t item);
    foreach (pending[index]) if (pending[index].job == item.job) return 1'b0;
    foreach (out_q[index]) if (out_q[index].job == item.job) return 1'b0;
    foreach (cpl_q[index]) if (cpl_q[index].job == item.job) return 1'b0;
    if (out_busy && out_item.job == item.job) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    rrs_reg_busy <= rst_n && (pending.size() > 0 || out_q.size() > 0 || cpl_q.size() > 0 ||
                              cpl_active || out_busy);
  end

  // Output unit stand-in, a descriptor re-read and then a data write burst

  typedef enum int {
    OUT_IDLE,
    OUT_WAIT,
    OUT_LOOKUP,
    OUT_AR,
    OUT_R,
    OUT_AW,
    OUT_W,
    OUT_B
  } out_state_t;

  out_state_t out_state = OUT_IDLE;
  work_t out_item;
  bit out_busy = 1'b0;
  int out_beat;
  int out_beats;
  logic [63:0] out_written[logic [AW-1:0]];
  int out_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_state = OUT_IDLE;
      out_busy  = 1'b0;
      out_reg_ar_valid <= reset_probe;
      out_reg_aw_valid <= reset_probe;
      out_reg_w_valid  <= reset_probe;
      out_reg_r_ready  <= reset_probe;
      out_reg_b_ready  <= reset_probe;
    end else begin
      case (out_state)
        OUT_IDLE: begin
          if (out_q.size() > 0) begin
            out_item = out_q.pop_front();
            out_busy = 1'b1;
            out_jt_id <= 5'(out_item.job);
            out_state = OUT_WAIT;
          end
        end
        // The job table answers a cycle after the job is presented
        OUT_WAIT: out_state = OUT_LOOKUP;
        OUT_LOOKUP: begin
          automatic logic [AW-1:0] wanted = JQ_BASE_ADDR + AW'(32 * descs[out_item.seq].index + 16);
          expect_eq("descriptor address lookup", jt_out_desc_addr, wanted);
          out_reg_ar_valid <= 1'b1;
          out_reg_ar_addr  <= jt_out_desc_addr;
          out_reg_ar_len   <= 4'd1;
          out_state = OUT_AR;
        end
        OUT_AR: begin
          if (reg_out_ar_ready) begin
            out_reg_ar_valid <= 1'b0;
            out_beat  = 0;
            out_state = OUT_R;
          end
        end
        OUT_R: begin
          if (reg_out_r_valid && out_reg_r_ready) begin
            expect_eq("descriptor re-read", reg_out_r_data, descs[out_item.seq].word[2+out_beat]);
            expect_eq("descriptor re-read error", reg_out_r_err, 0);
            expect_eq("descriptor re-read last", reg_out_r_last, out_beat == 1);
            out_beat++;
            if (out_beat == 2) begin
              out_beats = $urandom_range(16, 1);
              out_reg_r_ready  <= 1'b0;
              out_reg_aw_valid <= 1'b1;
              out_reg_aw_addr  <= AW'(descs[out_item.seq].word[2]) + AW'(2048 * out_item.cw);
              out_reg_aw_len   <= 4'(out_beats - 1);
              out_state = OUT_AW;
            end
          end
          if (out_state == OUT_R) out_reg_r_ready <= ($urandom_range(99) < 70);
        end
        OUT_AW: begin
          if (reg_out_aw_ready) begin
            out_reg_aw_valid <= 1'b0;
            out_beat  = 0;
            out_state = OUT_W;
          end
        end
        OUT_W: begin
          if (out_reg_w_valid && reg_out_w_ready) begin
            out_beat++;
            out_reg_w_valid <= 1'b0;
          end
          if (out_beat == out_beats) begin
            out_reg_w_valid <= 1'b0;
            out_state = OUT_B;
          end else if (!(out_reg_w_valid && !reg_out_w_ready) && ($urandom_range(99) < 75)) begin
            automatic logic [AW-1:0] address = out_reg_aw_addr + AW'(8 * out_beat);
            automatic logic [  63:0] data = {32'(out_item.seq), 24'(out_item.cw), 8'(out_beat)};
            out_written[address] = data;
            out_reg_w_valid <= 1'b1;
            out_reg_w_data  <= data;
            out_reg_w_last  <= (out_beat == out_beats - 1);
          end
        end
        OUT_B: begin
          if (reg_out_b_valid && out_reg_b_ready) begin
            expect_eq("data write response", reg_out_b_err, 0);
            cpl_q.push_back(out_item);
            out_done++;
            out_busy  = 1'b0;
            out_state = OUT_IDLE;
          end
          out_reg_b_ready <= ($urandom_range(99) < 70);
        end
        default: out_state = OUT_IDLE;
      endcase
    end
  end

  // Stand-ins offer every request while this is set in reset
  bit reset_probe = 1'b0;

  // Soft-information builder stand-in: spill bursts to the scratch area, then
  // read them back, with several bursts in flight on each channel

  typedef struct {
    logic [AW-1:0] addr;
    int beats;
    bit err;
  } sfb_burst_t;

  sfb_burst_t sfb_aw_todo[$];
  sfb_burst_t sfb_w_todo[$];
  sfb_burst_t sfb_b_todo[$];
  sfb_burst_t sfb_ar_todo[$];
  sfb_burst_t sfb_r_todo[$];
  logic [63:0] sfb_image[logic [AW-1:0]];
  logic [AW-1:0] sfb_next_addr = SCRATCH_REGION;
  int sfb_valid_pct = 70;
  int sfb_ready_pct = 70;
  int sfb_w_beat = 0;
  int sfb_r_beat = 0;
  int sfb_writes_done = 0;
  int sfb_reads_done = 0;
  int sfb_write_errors = 0;
  int sfb_read_errors = 0;

  function automatic logic [63:0] sfb_pattern(logic [AW-1:0] address);
    return {8'h5F, 16'(address >> 3) ^ 16'hA55A, address};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sfb_aw_todo.delete();
      sfb_w_todo.delete();
      sfb_b_todo.delete();
      sfb_ar_todo.delete();
      sfb_r_todo.delete();
      sfb_w_beat = 0;
      sfb_r_beat = 0;
      sfb_reg_aw_valid <= reset_probe;
      sfb_reg_w_valid  <= reset_probe;
      sfb_reg_b_ready  <= reset_probe;
      sfb_reg_ar_valid <= reset_probe;
      sfb_reg_r_ready  <= reset_probe;
    end else begin
      // Write addresses
      if (sfb_reg_aw_valid && reg_sfb_aw_ready) begin
        sfb_w_todo.push_back(sfb_aw_todo.pop_front());
        sfb_reg_aw_valid <= 1'b0;
      end
      if (!(sfb_reg_aw_valid && !reg_sfb_aw_ready) && sfb_aw_todo.size() > 0 && $urandom_range(
              99
          ) < sfb_valid_pct) begin
        sfb_reg_aw_valid <= 1'b1;
        sfb_reg_aw_addr  <= sfb_aw_todo[0].addr;
        sfb_reg_aw_len   <= 4'(sfb_aw_todo[0].beats - 1);
      end

      // Write data of the bursts whose address was taken
      if (sfb_reg_w_valid && reg_sfb_w_ready) begin
        sfb_w_beat++;
        sfb_reg_w_valid <= 1'b0;
        if (sfb_w_beat == sfb_w_todo[0].beats) begin
          sfb_b_todo.push_back(sfb_w_todo.pop_front());
          sfb_w_beat = 0;
        end
      end
      if (!(sfb_reg_w_valid && !reg_sfb_w_ready) && sfb_w_todo.size() > 0 && $urandom_range(
              99
          ) < sfb_valid_pct) begin
        automatic logic [AW-1:0] address = sfb_w_todo[0].addr + AW'(8 * sfb_w_beat);
        sfb_reg_w_valid <= 1'b1;
        sfb_reg_w_data  <= sfb_pattern(address);
        sfb_reg_w_last  <= (sfb_w_beat == sfb_w_todo[0].beats - 1);
      end

      // Write responses, in order for the one ID
      if (reg_sfb_b_valid && sfb_reg_b_ready) begin
        if (sfb_b_todo.size() == 0) begin
          fail("write response for the soft builder with no burst outstanding");
        end else begin
          automatic sfb_burst_t burst = sfb_b_todo.pop_front();
          expect_eq($sformatf("soft builder write response error at 0x%0h", burst.addr),
                    reg_sfb_b_err, burst.err);
          if (reg_sfb_b_err) sfb_write_errors++;
          for (int beat = 0; beat < burst.beats; beat++) begin
            automatic logic [AW-1:0] address = burst.addr + AW'(8 * beat);
            if (!burst.err) sfb_image[address] = sfb_pattern(address);
          end
          sfb_writes_done++;
        end
      end
      sfb_reg_b_ready <= ($urandom_range(99) < sfb_ready_pct);

      // Read addresses
      if (sfb_reg_ar_valid && reg_sfb_ar_ready) begin
        sfb_r_todo.push_back(sfb_ar_todo.pop_front());
        sfb_reg_ar_valid <= 1'b0;
      end
      if (!(sfb_reg_ar_valid && !reg_sfb_ar_ready) && sfb_ar_todo.size() > 0 && $urandom_range(
              99
          ) < sfb_valid_pct) begin
        sfb_reg_ar_valid <= 1'b1;
        sfb_reg_ar_addr  <= sfb_ar_todo[0].addr;
        sfb_reg_ar_len   <= 4'(sfb_ar_todo[0].beats - 1);
      end

      // Read data, checked against what the spill left in memory
      if (reg_sfb_r_valid && sfb_reg_r_ready) begin
        if (sfb_r_todo.size() == 0) begin
          fail("read data for the soft builder with no burst outstanding");
        end else begin
          automatic sfb_burst_t burst = sfb_r_todo[0];
          automatic logic [AW-1:0] address = burst.addr + AW'(8 * sfb_r_beat);
          expect_eq($sformatf("soft builder read error at 0x%0h", address), reg_sfb_r_err,
                    burst.err);
          expect_eq($sformatf("soft builder read last at 0x%0h", address), reg_sfb_r_last,
                    sfb_r_beat == burst.beats - 1);
          if (!burst.err) begin
            expect_eq($sformatf("soft builder read data at 0x%0h", address), reg_sfb_r_data,
                      sfb_image.exists(address) ? sfb_image[address] : 64'd0);
          end else if (sfb_r_beat == 0) begin
            sfb_read_errors++;
          end
          sfb_r_beat++;
          if (sfb_r_beat == burst.beats) begin
            void'(sfb_r_todo.pop_front());
            sfb_r_beat = 0;
            sfb_reads_done++;
          end
        end
      end
      sfb_reg_r_ready <= ($urandom_range(99) < sfb_ready_pct);
    end
  end

  // Cut a scratch area of a number of beats into bursts of at most 16 beats
  // that never cross 4 KB
  function automatic void sfb_plan(int beats, ref sfb_burst_t bursts[$]);
    logic [AW-1:0] address = sfb_next_addr;
    bursts.delete();
    while (beats > 0) begin
      sfb_burst_t burst;
      int room = int'((13'h1000 - {1'b0, address[11:0]}) >> 3);
      burst.addr  = address;
      burst.beats = $urandom_range(16, 1);
      if (burst.beats > beats) burst.beats = beats;
      if (burst.beats > room) burst.beats = room;
      burst.err = 1'b0;
      bursts.push_back(burst);
      address += AW'(8 * burst.beats);
      beats -= burst.beats;
    end
    sfb_next_addr = address + AW'(8 * $urandom_range(64));
  endfunction

  // Spill an area and read it back. A write error leaves its beats at zero.
  task automatic sfb_spill(int beats, int write_err_burst, int read_err_burst);
    sfb_burst_t bursts[$];
    int writes_before = sfb_writes_done;
    int reads_before = sfb_reads_done;
    longint deadline;
    sfb_plan(beats, bursts);
    foreach (bursts[index]) begin
      automatic sfb_burst_t burst = bursts[index];
      if (index == write_err_burst) begin
        burst.err = 1'b1;
        wr_err_addr = burst.addr;
        wr_err_count = 1;
      end
      sfb_aw_todo.push_back(burst);
    end
    deadline = cycle + 200000;
    while (sfb_writes_done - writes_before < bursts.size() && cycle < deadline) @(posedge clk);
    expect_eq("soft builder write bursts answered", sfb_writes_done - writes_before, bursts.size());
    foreach (bursts[index]) begin
      automatic sfb_burst_t burst = bursts[index];
      burst.err = (index == read_err_burst);
      if (burst.err) begin
        rd_err_addr = burst.addr;
        rd_err_on   = 1'b1;
      end
      sfb_ar_todo.push_back(burst);
    end
    while (sfb_reads_done - reads_before < bursts.size() && cycle < deadline) @(posedge clk);
    expect_eq("soft builder read bursts returned", sfb_reads_done - reads_before, bursts.size());
    rd_err_on = 1'b0;
  endtask

  // Table model, from the register map and the port timing: APB writes take
  // effect at the edge that ends their access phase, a take copies the shadow
  // as it was before that edge, and a read port returns the table of its cycle

  logic [31:0] bf_model[8];
  logic [55:0] model_retry[16];
  logic [55:0] model_retry_act[16];
  logic [31:0] model_llr[8];
  logic [31:0] model_llr_act[8];
  bit model_pending = 1'b0;
  bit take_auto = 1'b1;
  int take_pct = 100;
  bit retry_read_due = 1'b0;
  logic [55:0] retry_read_wanted;
  bit llr_read_due = 1'b0;
  logic [31:0] llr_read_wanted;
  bit thr_write_due = 1'b0;
  logic [2:0] thr_write_index;
  logic [14:0] thr_write_entry;
  bit commit_due = 1'b0;
  int takes_seen = 0;
  int retry_reads_checked = 0;
  int llr_reads_checked = 0;
  int thr_writes_checked = 0;

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] new_value,
                                               logic [3:0] strobe);
    logic [31:0] value = old_value;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) value[8*lane+:8] = new_value[8*lane+:8];
    return value;
  endfunction

  function automatic void model_tables_reset();
    for (int entry = 0; entry < 16; entry++) begin
      logic [7:0] offset = retry_reset_offset(entry);
      model_retry[entry] = {7{offset}};
      model_retry_act[entry] = {7{offset}};
    end
    for (int index = 0; index < 8; index++) begin
      model_llr[index] = 32'hFDB97531;
      model_llr_act[index] = 32'hFDB97531;
      bf_model[index] = bf_thr_reset(index);
    end
    model_pending = 1'b0;
    retry_read_due = 1'b0;
    llr_read_due = 1'b0;
    thr_write_due = 1'b0;
    commit_due = 1'b0;
  endfunction

  function automatic bit in_window(logic [11:0] address, logic [11:0] base, int bytes);
    return ({address[11:2], 2'b00} >= base) && ({address[11:2], 2'b00} < base + 12'(bytes));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_tables_reset();
      rrs_retry_commit_take <= 1'b0;
    end else begin
      automatic bit access_done = psel && penable && pready;
      automatic bit take = rrs_retry_commit_take && model_pending;

      // Compare the ports with the model of the cycle that ends here
      expect_eq("retry commit pending", reg_retry_commit_pending, model_pending);
      expect_eq("retry commit pulse", reg_retry_commit, commit_due);
      if (retry_read_due) begin
        expect_eq($sformatf("retry read port at cycle %0d", cycle), reg_retry_rd_data,
                  retry_read_wanted);
        retry_reads_checked++;
      end
      if (llr_read_due) begin
        expect_eq($sformatf("LLR read port at cycle %0d", cycle), reg_llr_rd_data, llr_read_wanted);
        llr_reads_checked++;
      end
      expect_eq("threshold write forward", reg_bf_thr_wr_en, thr_write_due);
      if (thr_write_due) begin
        expect_eq("threshold write index", reg_bf_thr_wr_idx, thr_write_index);
        expect_eq("threshold write entry", reg_bf_thr_wr_data, thr_write_entry);
        thr_writes_checked++;
      end

      // Reads of this cycle see the tables before this edge
      retry_read_due = rrs_retry_rd_en;
      if (rrs_retry_rd_en) begin
        retry_read_wanted = model_retry_act[rrs_retry_rd_idx];
      end
      llr_read_due = sfb_llr_rd_en;
      if (sfb_llr_rd_en) llr_read_wanted = model_llr_act[sfb_llr_rd_idx];

      // Take a pending commit, then apply the write that ends here
      commit_due = take;
      if (take) begin
        model_retry_act = model_retry;
        model_pending = 1'b0;
        takes_seen++;
      end
      thr_write_due = 1'b0;
      if (access_done && pwrite) begin
        automatic logic [3:0] entry = paddr[6:3];
        if (in_window(paddr, R_RETRY, 128) && !paddr[2]) begin
          model_retry[entry][31:0] = strobe_merge(model_retry[entry][31:0], pwdata, pstrb);
        end
        if (in_window(paddr, R_RETRY, 128) && paddr[2]) begin
          automatic logic [31:0] value = strobe_merge({8'd0, model_retry[entry][55:32]}, pwdata,
                                                      pstrb);
          model_retry[entry][55:32] = value[23:0];
        end
        if (in_window(paddr, R_LLR, 32)) begin
          model_llr[paddr[4:2]] = strobe_merge(model_llr[paddr[4:2]], pwdata, pstrb);
        end
        if (in_window(paddr, R_BF_THR, 32)) begin
          automatic logic [31:0] value = strobe_merge(bf_model[3'(paddr[4:2] - 3'd4)], pwdata,
                                                      pstrb);
          value = value & 32'h0017_07FF;
          bf_model[3'(paddr[4:2]-3'd4)] = value;
          thr_write_due = 1'b1;
          thr_write_index = 3'(paddr[4:2] - 3'd4);
          thr_write_entry = {value[20], value[18:16], value[10:0]};
        end
        if ({paddr[11:2], 2'b00} == R_TABLE_COMMIT && pstrb[0]) begin
          if (pwdata[0] && !take) model_pending = 1'b1;
          if (pwdata[1]) model_llr_act = model_llr;
        end
      end

      // Take a pending commit in the cycle after it shows, or at random
      if (take_auto) begin
        rrs_retry_commit_take <= (reg_retry_commit_pending || take_pct < 100) &&
            ($urandom_range(99) < take_pct);
      end
    end
  end

  // Settings pulse monitors
  int retry_commit_pulses = 0;
  int rlt_flush_pulses = 0;
  logic [2:0] rlt_flush_die_seen;
  int rlt_age_now_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && reg_retry_commit) begin
      retry_commit_pulses++;
    end
    if (rst_n && reg_rlt_flush) begin
      rlt_flush_pulses++;
      rlt_flush_die_seen = reg_rlt_flush_die;
    end
    if (rst_n && reg_rlt_age_now) rlt_age_now_pulses++;
  end

  // Event monitors

  int stats_clear_pulses = 0;
  int bin_clear_pulses = 0;
  int cpl_events[16];
  longint cpl_corr_sum = 0;
  int events_seen = 0;
  int posts_seen = 0;

  int record_writes = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awaddr >= CQ_BASE_ADDR &&
        m_axi_awaddr < CQ_BASE_ADDR + AW'(16 << cq_size)) begin
      record_writes++;
    end
    if (rst_n && reg_out_stats_clear) stats_clear_pulses++;
    if (rst_n && reg_sfb_bin_clear) bin_clear_pulses++;

    // Count every record as CQ_TAIL publishes it, in ring order
    if (rst_n && reg_out_cpl_event) begin
      logic [127:0] wanted;
      cpl_events[reg_out_cpl_status]++;
      cpl_corr_sum += longint'(reg_out_cpl_corr);
      if (events_seen >= posts_seen) begin
        fail($sformatf("completion event %0d before CQ_TAIL published it", events_seen));
      end else if (events_seen < exp_seq.size()) begin
        wanted = record_at(events_seen);
        if (reg_out_cpl_status !== wanted[23:20] || reg_out_cpl_corr !== wanted[46:32]) begin
          fail($sformatf(
               "completion event %0d: status %0d corr %0d, record holds status %0d corr %0d",
               events_seen,
               reg_out_cpl_status,
               reg_out_cpl_corr,
               wanted[23:20],
               wanted[46:32]
               ));
        end
      end
      events_seen++;
    end
    if (rst_n && dut.cq_post_event) posts_seen++;
  end

  // Host that posts descriptors and consumes records through the rings

  int jq_size = 4;
  int cq_size = 6;
  int posted = 0;
  int consumed = 0;
  int expected_records = 0;
  int jq_tail_index = 0;
  int cq_head_index = 0;
  int consume_gap = 0;
  int post_burst = 4;
  bit host_abort = 1'b0;
  bit host_running = 1'b0;
  longint host_deadline = 0;
  int exp_seq[$];
  int exp_cw[$];
  longint cq_resv_unwrapped = 0;
  int cq_resv_last = 0;


  function automatic void ring_steps(int jq_log, int cq_log);
    jq_size = jq_log;
    cq_size = cq_log;
    step_wr(R_JQ_BASE_LO, JQ_BASE_ADDR[31:0]);
    step_wr(R_JQ_BASE_HI, 32'(JQ_BASE_ADDR >> 32));
    step_wr(R_JQ_SIZE, 32'(jq_log));
    step_wr(R_CQ_BASE_LO, CQ_BASE_ADDR[31:0]);
    step_wr(R_CQ_BASE_HI, 32'(CQ_BASE_ADDR >> 32));
    step_wr(R_CQ_SIZE, 32'(cq_log));
    step_rd(R_JQ_BASE_LO, JQ_BASE_ADDR[31:0]);
    step_rd(R_CQ_BASE_HI, 32'(CQ_BASE_ADDR >> 32));
    step_rd(R_JQ_SIZE, 32'(jq_log));
    step_rd(R_CQ_SIZE, 32'(cq_log));
    jq_tail_index = 0;
    cq_head_index = 0;
    cq_resv_unwrapped = 0;
    cq_resv_last = 0;
  endfunction

  // Queue descriptors for posting. The ring index is filled in at posting time.
  function automatic void add_desc(int kind, logic [7:0] mask);
    int seq = descs.size();
    desc_t desc = make_desc(seq, kind, mask);
    descs.push_back(desc);
    if (desc.valid) rrs_expect.push_back(seq);
    for (int cw = 0; cw < 8; cw++) begin
      if (desc.cws[cw]) begin
        exp_seq.push_back(seq);
        exp_cw.push_back(cw);
        expected_records++;
      end
    end
  endfunction

  function automatic void add_descs(int count, int invalid_pct, int write_pct, int max_ones);
    for (int number = 0; number < count; number++) begin
      int kind = 0;
      if ($urandom_range(99) < invalid_pct) kind = $urandom_range(9, 2);
      else if ($urandom_range(99) < write_pct && max_ones == 8) kind = 1;
      add_desc(kind, random_mask(max_ones));
    end
  endfunction

  // The record expected at a position of the completion order
  function automatic logic [127:0] record_at(int position);
    int seq = exp_seq[position];
    int cw = exp_cw[position];
    if (!descs[seq].valid) return invalid_record(descs[seq], cw);
    if (rrs_records.exists(longint'(seq) * 8 + cw)) return rrs_records[longint'(seq)*8+cw];
    return 'x;
  endfunction

  function automatic void host_check_record(int entry);
    logic [AW-1:0] address = CQ_BASE_ADDR + AW'(16 * entry);
    logic [127:0] seen = {mem_read(address + 8), mem_read(address)};
    logic [127:0] wanted;
    int seq;
    int cw;
    if (consumed >= exp_seq.size()) begin
      fail($sformatf("record published at entry %0d beyond the expected %0d", entry, exp_seq.size()
           ));
      return;
    end
    seq = exp_seq[consumed];
    cw  = exp_cw[consumed];
    if (!descs[seq].valid) begin
      wanted = invalid_record(descs[seq], cw);
    end else if (rrs_records.exists(longint'(seq) * 8 + cw)) begin
      wanted = rrs_records[longint'(seq)*8+cw];
    end else begin
      fail($sformatf("record for descriptor %0d codeword %0d published before its request", seq, cw
           ));
      wanted = '0;
    end
    if (seen !== wanted) begin
      fail($sformatf(
           "record %0d (descriptor %0d cw %0d): 0x%032h, expected 0x%032h",
           consumed,
           seq,
           cw,
           seen,
           wanted
           ));
    end
    consumed++;
  endfunction

  // Post what fits behind JQ_HEAD, returns the count posted
  function automatic int host_post(int head);
    int jq_n = 1 << jq_size;
    int space = jq_n - 1 - ((jq_tail_index - head + jq_n) % jq_n);
    int count = space;
    if (count > descs.size() - posted) count = descs.size() - posted;
    if (count > post_burst) count = post_burst;
    for (int number = 0; number < count; number++) begin
      logic [AW-1:0] address = JQ_BASE_ADDR + AW'(32 * jq_tail_index);
      descs[posted].index = jq_tail_index;
      for (int word = 0; word < 4; word++) mem[address+AW'(8*word)] = descs[posted].word[word];
      posted++;
      jq_tail_index = (jq_tail_index + 1) % jq_n;
    end
    return count;
  endfunction

  // Track CQ_RESV against what firmware has not consumed yet
  function automatic void host_check_resv(int resv);
    int cq_n = 1 << cq_size;
    cq_resv_unwrapped += (resv - cq_resv_last + cq_n) % cq_n;
    cq_resv_last = resv;
    if (cq_resv_unwrapped - longint'(consumed) > longint'(cq_n - 1)) begin
      fail($sformatf(
           "%0d records reserved beyond the %0d consumed in a ring of %0d",
           cq_resv_unwrapped,
           consumed,
           cq_n
           ));
    end
  endfunction

  function automatic void host_consume(int tail);
    int cq_n = 1 << cq_size;
    while (cq_head_index != tail) begin
      host_check_record(cq_head_index);
      cq_head_index = (cq_head_index + 1) % cq_n;
    end
  endfunction

  // The host runs in one process and is started by the tests
  bit host_start = 1'b0;
  longint host_limit = 0;
  int gen_count;
  int gen_invalid_pct;
  int gen_write_pct;
  int gen_max_ones;

  initial begin
    forever begin
      logic [31:0] data;
      longint last_consume;
      @(posedge clk);
      if (host_start) begin
        add_descs(gen_count, gen_invalid_pct, gen_write_pct, gen_max_ones);
        host_start = 1'b0;
        host_running = 1'b1;
        host_deadline = cycle + host_limit;
        last_consume = cycle;
        while (consumed < expected_records && !host_abort) begin
          if (cycle > host_deadline) begin
            fail($sformatf(
                 "host timed out with %0d of %0d records consumed", consumed, expected_records));
            break;
          end
          if (posted < descs.size()) begin
            rd(R_JQ_HEAD, data);
            if (host_post(int'(data)) > 0) wr(R_JQ_TAIL, 32'(jq_tail_index));
          end
          rd(R_CQ_RESV, data);
          host_check_resv(int'(data));
          rd(R_CQ_TAIL, data);
          if (cycle - last_consume >= longint'(consume_gap)) begin
            host_consume(int'(data));
            wr(R_CQ_HEAD, 32'(cq_head_index));
            last_consume = cycle;
          end
          wait_cycles($urandom_range(8));
        end
        host_running = 1'b0;
      end
    end
  end

  // Generate descriptors, post them and consume every record
  task automatic host_run(longint limit, int count, int invalid_pct, int write_pct, int max_ones);
    gen_count = count;
    gen_invalid_pct = invalid_pct;
    gen_write_pct = write_pct;
    gen_max_ones = max_ones;
    host_limit = limit;
    host_start = 1'b1;
    @(posedge clk);
    while (host_start || host_running) @(posedge clk);
  endtask

  // Check memory the output stand-in wrote
  function automatic void check_data_writes();
    foreach (out_written[address]) begin
      if (mem_read(address) !== out_written[address]) begin
        fail($sformatf(
             "data at 0x%0h is 0x%0h, expected 0x%0h",
             address,
             mem_read(
                 address
             ),
             out_written[address]
             ));
      end
    end
  endfunction

  // Check the statistics events against the consumed records
  function automatic void check_events();
    int status_count[16];
    longint corr_sum = 0;
    foreach (status_count[status]) status_count[status] = 0;
    for (int record = 0; record < consumed; record++) begin
      int seq = exp_seq[record];
      logic [127:0] wanted = descs[seq].valid ? rrs_records[longint'(seq)*8+exp_cw[record]] :
          invalid_record(
          descs[seq], exp_cw[record]
      );
      status_count[wanted[23:20]]++;
      corr_sum += longint'(wanted[46:32]);
    end
    foreach (status_count[status]) begin
      expect_eq($sformatf("completion events with status %0d", status), cpl_events[status],
                status_count[status]);
    end
    expect_eq("corrected bits in completion events", cpl_corr_sum, corr_sum);
  endfunction

  function automatic int count_valid();
    int count = 0;
    foreach (descs[seq]) count += descs[seq].valid;
    return count;
  endfunction

  task automatic wait_status(int bit_index, int limit);
    logic [31:0] data;
    longint deadline = cycle + limit;
    do begin
      wait_cycles(8);
      rd(R_STATUS, data);
    end while (!data[bit_index] && cycle < deadline);
    if (!data[bit_index]) fail($sformatf("STATUS bit %0d never set", bit_index));
  endtask

  task automatic finish_traffic();
    logic [31:0] data;
    wait_status(0, 2000);
    rd(R_STATUS, data);
    expect_eq("jobs in flight at the end", data[13:8], 0);
    step_rd(R_JQ_HEAD, 32'(jq_tail_index));
    step_rd(R_JQ_FETCH, 32'(jq_tail_index));
    step_rd(R_CQ_TAIL, 32'(cq_head_index));
    step_rd(R_CQ_RESV, 32'(cq_head_index));
    run_steps();
    $display(
        "cycle %0d: %0d descriptors, %0d records checked, %0d jobs to recovery, %0d data bursts",
        cycle, descs.size(), consumed, jobs_accepted, out_done);
    expect_eq("records consumed", consumed, expected_records);
    expect_eq("jobs seen by the recovery stand-in", jobs_accepted, count_valid());
    if (jobs_accepted > 0 && lookups_checked == 0) fail("no job-table lookup was checked");
    check_data_writes();
    check_events();
  endtask

  function automatic void reset_model();
    descs.delete();
    rrs_records.delete();
    rrs_expect.delete();
    pending.delete();
    out_q.delete();
    cpl_q.delete();
    exp_seq.delete();
    exp_cw.delete();
    out_written.delete();
    foreach (cpl_events[status]) cpl_events[status] = 0;
    cpl_corr_sum = 0;
    events_seen = 0;
    posts_seen = 0;
    posted = 0;
    consumed = 0;
    expected_records = 0;
    jobs_accepted = 0;
    lookups_checked = 0;
    hold = 1'b0;
    host_abort = 1'b0;
  endfunction

  // Tests

  function automatic logic [31:0] bf_thr_reset(int entry);
    return (entry == 0) ? 32'h00130004 : (entry == 1) ? 32'h00030060 : 32'h000407FF;
  endfunction

  function automatic logic [7:0] retry_reset_offset(int entry);
    int magnitude = 2 * (entry / 2 + 1);
    return (entry % 2 == 1) ? 8'(magnitude) : 8'(-magnitude);
  endfunction

  function automatic void reset_value_steps();
    add_steps('{read_entry(R_ID, 32'h544B4E31), read_entry(R_BUILD, 32'h20200803),
              read_entry(R_CTRL, 0), read_entry(R_STATUS, 32'h1), read_entry(R_IRQ_STATUS, 0),
              read_entry(R_IRQ_ENABLE, 0), read_entry(R_SCRATCH_LO, 0), read_entry(R_SCRATCH_HI, 0),
              read_entry(R_ERASE_THR, 128), read_entry(R_RLT_CFG, 16), read_entry(R_RLT_FLUSH, 0),
              read_entry(R_RLT_AGE, 0), read_entry(R_RLT_AGE_NOW, 0),
              read_entry(R_SOFT_DELTA, 32'h00080402), read_entry(R_RR_SPLIT, 32'h01040208),
              read_entry(R_PAGE_LEVELS, 32'h08442A11), read_entry(R_TABLE_COMMIT, 0),
              read_entry(R_STATS_CLEAR, 0)});
    for (logic [11:0] address = R_JQ_BASE_LO; address <= R_JQ_FETCH; address += 4) begin
      step_rd(address, 0);
    end
    for (logic [11:0] address = R_CQ_BASE_LO; address <= R_CQ_RESV; address += 4) begin
      step_rd(address, 0);
    end
    for (int entry = 0; entry < 8; entry++) begin
      step_rd(R_BF_THR + 12'(4 * entry), bf_thr_reset(entry));
    end
    for (int entry = 0; entry < 16; entry++) begin
      logic [7:0] offset = retry_reset_offset(entry);
      step_rd(R_RETRY + 12'(8 * entry), {4{offset}});
      step_rd(R_RETRY + 12'(8 * entry + 4), {8'd0, {3{offset}}});
      step_rd(R_RETRY_ACT + 12'(8 * entry), {4{offset}});
      step_rd(R_RETRY_ACT + 12'(8 * entry + 4), {8'd0, {3{offset}}});
    end
    for (int table_index = 0; table_index < 8; table_index++) begin
      step_rd(R_LLR + 12'(4 * table_index), 32'hFDB97531);
      step_rd(R_LLR_ACT + 12'(4 * table_index), 32'hFDB97531);
    end
    for (int word = 0; word < 16; word++) step_rd(R_LEARNED + 12'(4 * word), 0);
    for (int index = 0; index < 14; index++) begin
      step_rd(R_CNT + 12'(4 * index), {16'hC0DE, 12'd0, 4'(index)});
    end
    for (int word = 0; word < 16; word++) step_rd(R_BIN + 12'(4 * word), 0);
  endfunction

  function automatic void access_rule_steps();
    add_steps(
        '{write_entry(R_JQ_BASE_LO, 32'hFFFFFFFF), read_entry(R_JQ_BASE_LO, 32'hFFFFFFE0),
        write_entry(R_JQ_BASE_HI, 32'hFFFFFFFF), read_entry(R_JQ_BASE_HI, 32'hFFFFFFFF),
        write_entry(R_CQ_BASE_LO, 32'hFFFFFFFF), read_entry(R_CQ_BASE_LO, 32'hFFFFFFF0),
        write_entry(R_CQ_BASE_HI, 32'h12345678), read_entry(R_CQ_BASE_HI, 32'h12345678),
        write_entry(R_JQ_SIZE, 32'hFFFFFFF4), read_entry(R_JQ_SIZE, 32'h4),
        write_entry(R_CQ_SIZE, 32'h3), read_entry(R_CQ_SIZE, 32'h3),
        write_entry(R_JQ_TAIL, 32'h1234), read_entry(R_JQ_TAIL, 32'h4),
        write_entry(R_CQ_HEAD, 32'h0000000D), read_entry(R_CQ_HEAD, 32'h5),
        write_entry(R_JQ_HEAD, 32'h7), write_entry(R_JQ_FETCH, 32'h7),
        write_entry(R_CQ_TAIL, 32'h7), write_entry(R_CQ_RESV, 32'h7), read_entry(R_JQ_HEAD, 0),
        read_entry(R_JQ_FETCH, 0), read_entry(R_CQ_TAIL, 0), read_entry(R_CQ_RESV, 0),
        write_entry(R_SCRATCH_LO, 32'hFFFFFFFF), read_entry(R_SCRATCH_LO, 32'hFFFFFFF8),
        write_entry(R_SCRATCH_HI, 32'hA5A5A5A5), read_entry(R_SCRATCH_HI, 32'hA5A5A5A5),
        write_entry(R_ERASE_THR, 32'hFFFFFFFF), read_entry(R_ERASE_THR, 32'h7FFF),
        write_entry(R_ERASE_THR, 32'h00001234, 4'b0001), read_entry(R_ERASE_THR, 32'h7F34),
        write_entry(R_RLT_CFG, 32'hFFFFFFFF), read_entry(R_RLT_CFG, 32'h1F),
        write_entry(R_RLT_FLUSH, 32'h7), read_entry(R_RLT_FLUSH, 0),
        write_entry(R_RLT_AGE, 32'hDEADBEEF), read_entry(R_RLT_AGE, 32'hDEADBEEF),
        write_entry(R_RLT_AGE_NOW, 32'h1), read_entry(R_RLT_AGE_NOW, 0),
        write_entry(R_SOFT_DELTA, 32'hFFFFFFFF), read_entry(R_SOFT_DELTA, 32'h00FFFFFF),
        write_entry(R_RR_SPLIT, 32'hFFFFFFFF), read_entry(R_RR_SPLIT, 32'h01FF070F),
        write_entry(R_PAGE_LEVELS, 32'hFFFFFFFF), read_entry(R_PAGE_LEVELS, 32'h7F7F7F7F),
        write_entry(R_PAGE_LEVELS, 32'h00000000, 4'b0100), read_entry(R_PAGE_LEVELS, 32'h7F007F7F),
        write_entry(R_IRQ_ENABLE, 32'hFFFFFFFF), read_entry(R_IRQ_ENABLE, 32'h3F),
        write_entry(R_IRQ_ENABLE, 0), write_entry(R_CTRL, 32'hFFFFFFFC), read_entry(R_CTRL, 0),
        write_entry(R_STATUS, 32'hFFFFFFFF), read_entry(R_STATUS, 32'h1), write_entry(R_ID, 0),
        read_entry(R_ID, 32'h544B4E31), write_entry(R_BUILD, 0), read_entry(R_BUILD, 32'h20200803),
        write_entry(R_LEARNED, 32'hFFFFFFFF), read_entry(R_LEARNED, 0),
        write_entry(R_BIN, 32'hFFFFFFFF), read_entry(R_BIN, 0)});
    for (int entry = 0; entry < 8; entry++) begin
      step_wr(R_BF_THR + 12'(4 * entry),
              32'hFFE00000 | 32'((entry[0] << 20) | (entry << 16) | (100 * entry + 5)));
      step_rd(R_BF_THR + 12'(4 * entry), 32'((entry[0] << 20) | (entry << 16) | (100 * entry + 5)));
    end

    // Shadow tables, commits and read-only active copies
    add_steps(
        '{write_entry(R_RETRY + 12'h018, 32'h11223344),
        write_entry(R_RETRY + 12'h01C, 32'hFF556677), write_entry(R_LLR + 12'h008, 32'h89ABCDEF),
        write_entry(R_LLR + 12'h014, 32'h12345678, 4'b1001),
        read_entry(R_RETRY + 12'h018, 32'h11223344), read_entry(R_RETRY + 12'h01C, 32'h00556677),
        read_entry(R_LLR + 12'h014, 32'h12B97578), read_entry(R_RETRY_ACT + 12'h018, 32'h04040404),
        write_entry(R_RETRY_ACT + 12'h018, 32'h0), write_entry(R_LLR_ACT + 12'h008, 32'h0),
        read_entry(R_RETRY_ACT + 12'h018, 32'h04040404),
        read_entry(R_LLR_ACT + 12'h008, 32'hFDB97531), write_entry(R_TABLE_COMMIT, 32'h1)});
  endfunction

  // The active retry table changes once the sequencer has taken the commit
  function automatic void commit_rule_steps();
    add_steps(
        '{read_entry(R_TABLE_COMMIT, 0), read_entry(R_RETRY_ACT + 12'h018, 32'h11223344),
        read_entry(R_RETRY_ACT + 12'h01C, 32'h00556677),
        read_entry(R_RETRY_ACT + 12'h020, 32'hFAFAFAFA),
        read_entry(R_LLR_ACT + 12'h008, 32'hFDB97531), write_entry(R_TABLE_COMMIT, 32'h2),
        read_entry(R_LLR_ACT + 12'h008, 32'h89ABCDEF),
        read_entry(R_LLR_ACT + 12'h014, 32'h12B97578),
        read_entry(R_LLR_ACT + 12'h004, 32'hFDB97531), read_entry(R_TABLE_COMMIT, 0)});
  endfunction

  function automatic void unmapped_steps();
    logic [11:0] unmapped[$] = '{
        12'h018,
        12'h01C,
        12'h038,
        12'h03C,
        12'h058,
        12'h05C,
        12'h068,
        12'h06C,
        12'h0B0,
        12'h0FC,
        12'h1A4,
        12'h1FC,
        12'h2A0,
        12'h2BC,
        12'h338,
        12'h33C,
        12'h344,
        12'h37C,
        12'h3C0,
        12'h400,
        12'hFFC
    };
    foreach (unmapped[index]) step_unmapped(unmapped[index]);
    step_rd(R_IRQ_ENABLE, 0);
    step_rd(R_CTRL, 0);
  endfunction

  function automatic void ring_lock_steps();
    add_steps('{write_entry(R_JQ_SIZE, 32'h0), write_entry(R_CQ_SIZE, 32'h0),
              write_entry(R_CTRL, CTRL_ENABLE), read_entry(R_CTRL, CTRL_ENABLE),
              write_entry(R_JQ_BASE_LO, 32'h00001000), write_entry(R_JQ_SIZE, 32'h5),
              write_entry(R_CQ_BASE_HI, 32'h0), write_entry(R_CQ_SIZE, 32'h5),
              read_entry(R_JQ_BASE_LO, 32'hFFFFFFE0), read_entry(R_JQ_SIZE, 32'h0),
              read_entry(R_CQ_BASE_HI, 32'h12345678), read_entry(R_CQ_SIZE, 32'h0),
              write_entry(R_CTRL, 0), write_entry(R_JQ_SIZE, 32'h5), read_entry(R_JQ_SIZE, 32'h5),
              write_entry(R_JQ_TAIL, 32'h3), read_entry(R_JQ_TAIL, 32'h3),
              write_entry(R_JQ_SIZE, 32'h5), read_entry(R_JQ_TAIL, 32'h0)});
  endfunction

  task automatic wait_commit_taken();
    longint deadline = cycle + 1000;
    while (reg_retry_commit_pending && cycle < deadline) @(posedge clk);
    if (reg_retry_commit_pending) fail("retry commit never taken");
    @(posedge clk);
  endtask

  task automatic pulse_stream_err();
    @(posedge clk);
    ing_stream_err <= 1'b1;
    @(posedge clk);
    ing_stream_err <= 1'b0;
  endtask

  task automatic test_regs();
    logic [31:0] data;

    $display("[%0t] reset values", $time);
    reset_value_steps();
    run_steps();
    expect_eq("erase threshold output", reg_erase_thr, 128);

    $display("[%0t] access rules and table commits", $time);
    access_rule_steps();
    run_steps();
    wait_commit_taken();
    commit_rule_steps();
    run_steps();
    expect_eq("erase threshold output", reg_erase_thr, 15'h7F34);

    $display("[%0t] statistics clear", $time);
    stats_clear_pulses = 0;
    wr(R_STATS_CLEAR, 32'h2);
    wait_cycles(2);
    expect_eq("clear pulses for the bin counters", stats_clear_pulses, 0);
    wr(R_STATS_CLEAR, 32'h1);
    wait_cycles(2);
    expect_eq("clear pulses for the counters", stats_clear_pulses, 1);

    $display("[%0t] unmapped addresses", $time);
    unmapped_steps();
    run_steps();

    // Set the interrupt status by an event and clear it by writing one, the event winning
    $display("[%0t] interrupts", $time);
    pulse_stream_err();
    wait_cycles(2);
    step_rd(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR);
    step_wr(R_IRQ_ENABLE, 32'h1 << IRQ_STREAM_ERR);
    run_steps();
    wait_cycles(1);
    expect_eq("irq while enabled", irq, 1);
    step_wr(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR, 4'b0010);
    step_rd(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR);
    step_wr(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR);
    step_rd(R_IRQ_STATUS, 0);
    run_steps();
    expect_eq("irq after clear", irq, 0);
    wait_cycles(1);
    apb_stop = 1'b1;
    step_wr(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR);
    fork
      run_steps();
      begin
        apb_stop = 1'b0;
        @(posedge clk);
        pulse_stream_err();
      end
    join
    step_rd(R_IRQ_STATUS, 32'h1 << IRQ_STREAM_ERR);
    step_wr(R_IRQ_STATUS, 32'hFFFFFFFF);
    step_rd(R_IRQ_STATUS, 0);
    run_steps();

    $display("[%0t] ring configuration lock", $time);
    ring_lock_steps();
    run_steps();
    rd(R_STATUS, data);
    expect_eq("STATUS at the end", data, 32'h1);
  endtask

  // Release reset at a clock edge. Every ready stays low in the first cycle
  // after the release, and PREADY rises only to end an access.
  task automatic release_reset();
    rst_n <= 1'b1;
    #1;
    expect_eq("pready in the first cycle after reset", pready, 0);
    expect_eq("completion ready in the first cycle after reset", reg_rrs_cpl_ready, 0);
    expect_eq("AXI read ready in the first cycle after reset", m_axi_rready, 0);
    expect_eq("AXI write response ready in the first cycle after reset", m_axi_bready, 0);
    @(posedge clk);
    #1;
    expect_eq("pready without an access", pready, 0);
  endtask

  // Offer every request in reset and check that none is taken
  task automatic probe_reset();
    reset_probe = 1'b1;
    wait_cycles(3);
    expect_eq("pready in reset", pready, 0);
    expect_eq("completion ready in reset", reg_rrs_cpl_ready, 0);
    expect_eq("output read address ready in reset", reg_out_ar_ready, 0);
    expect_eq("output write address ready in reset", reg_out_aw_ready, 0);
    expect_eq("output write data ready in reset", reg_out_w_ready, 0);
    expect_eq("builder read address ready in reset", reg_sfb_ar_ready, 0);
    expect_eq("builder write address ready in reset", reg_sfb_aw_ready, 0);
    expect_eq("builder write data ready in reset", reg_sfb_w_ready, 0);
    expect_eq("AXI read ready in reset", m_axi_rready, 0);
    expect_eq("AXI write response ready in reset", m_axi_bready, 0);
    expect_eq("AXI address valids in reset", {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid}, 0);
    reset_probe = 1'b0;
    wait_cycles(2);
  endtask

  task automatic start_traffic(int jq_log, int cq_log);
    ring_steps(jq_log, cq_log);
    step_wr(R_IRQ_ENABLE, 32'h1 << IRQ_CQ_POST);
    step_wr(R_CTRL, CTRL_ENABLE);
    run_steps();
  endtask

  task automatic test_basic();
    logic [31:0] data;
    start_traffic(4, 6);
    host_run(200000, 12, 0, 20, 8);
    finish_traffic();
    rd(R_IRQ_STATUS, data);
    expect_eq("CQ_POST set", data[IRQ_CQ_POST], 1);
    expect_eq("irq with CQ_POST enabled", irq, 1);
    wr(R_IRQ_STATUS, 32'h1);
    rd(R_IRQ_STATUS, data);
    expect_eq("IRQ_STATUS after clearing CQ_POST", data, 0);
    expect_eq("irq after clearing CQ_POST", irq, 0);
  endtask

  task automatic test_ring_wrap();
    start_traffic(2, 4);
    post_burst = 3;
    host_run(600000, 60, 10, 10, 8);
    finish_traffic();
  endtask

  task automatic test_cq_full();
    start_traffic(5, 3);
    consume_gap = 1500;
    delay_max   = 50;
    host_run(1000000, 40, 10, 0, 7);
    finish_traffic();
  endtask

  task automatic test_jobs32();
    logic [31:0] data;
    logic [31:0] head;
    longint deadline;
    start_traffic(6, 9);
    hold = 1'b1;
    post_burst = 63;
    fork
      host_run(400000, 40, 0, 10, 8);
      begin
        deadline = cycle + 20000;
        do begin
          wait_cycles(16);
          rd(R_STATUS, data);
        end while (data[13:8] != 6'd32 && cycle < deadline);
        expect_eq("jobs in flight", data[13:8], 32);
        wait_cycles(500);
        rd(R_STATUS, data);
        expect_eq("jobs in flight while held", data[13:8], 32);
        rd(R_JQ_HEAD, head);
        rd(R_JQ_FETCH, data);
        expect_eq("fetch index with a full job table", data, (head + 32) % 64);
        expect_eq("records published while held", consumed, 0);
        reverse_release = 1'b1;
        hold = 1'b0;
      end
    join
    finish_traffic();
  endtask

  task automatic test_invalid();
    start_traffic(4, 6);
    host_run(400000, 40, 50, 10, 8);
    finish_traffic();
  endtask

  task automatic test_fetch_err();
    logic [31:0] data;
    start_traffic(4, 6);
    wr(R_IRQ_ENABLE, 32'h1 << IRQ_JQ_ERR);
    rd_err_addr = JQ_BASE_ADDR + AW'(32 * 4);
    rd_err_on   = 1'b1;
    fork
      host_run(300000, 10, 0, 0, 8);
      begin
        wait_status(1, 50000);
        wait_status(0, 50000);
        rd(R_IRQ_STATUS, data);
        expect_eq("JQ_ERR", data[IRQ_JQ_ERR], 1);
        expect_eq("irq on JQ_ERR", irq, 1);
        step_rd(R_JQ_FETCH, 4);
        step_rd(R_JQ_HEAD, 4);
        run_steps();
        wait_cycles(2000);
        expect_eq("jobs admitted before the halted descriptor", jobs_accepted, 4);
        rd_err_on = 1'b0;
        step_wr(R_IRQ_STATUS, 32'h1 << IRQ_JQ_ERR);
        step_wr(R_CTRL, CTRL_ENABLE | CTRL_JQ_RESUME);
        step_rd(R_CTRL, CTRL_ENABLE);
        run_steps();
      end
    join
    finish_traffic();
    rd(R_STATUS, data);
    expect_eq("JQ_HALTED after resume", data[1], 0);
  endtask

  // Consume records as firmware does until a count is reached
  task automatic consume_until(int count, int limit);
    logic [31:0] data;
    longint deadline = cycle + limit;
    while (consumed < count && cycle < deadline) begin
      rd(R_CQ_TAIL, data);
      host_consume(int'(data));
      wr(R_CQ_HEAD, 32'(cq_head_index));
      wait_cycles(8);
    end
    if (consumed < count) fail($sformatf("%0d of %0d records consumed", consumed, count));
  endtask

  // A write job needs eight records, which a completion ring of two entries
  // never holds: the job ring halts at it, the block goes idle, and after the
  // ring is enlarged JQ_RESUME fetches it again
  task automatic test_oversize();
    logic [31:0] data;
    start_traffic(4, 1);
    wr(R_IRQ_ENABLE, 32'h1 << IRQ_JQ_ERR);
    add_desc(0, 8'h04);
    add_desc(1, 8'hFF);
    add_desc(0, 8'h81);
    void'(host_post(0));
    wr(R_JQ_TAIL, 32'(jq_tail_index));

    // Halt at the write job once the read job before it has finished
    wait_status(1, 20000);
    rd(R_IRQ_STATUS, data);
    expect_eq("JQ_ERR", data[IRQ_JQ_ERR], 1);
    expect_eq("irq on JQ_ERR", irq, 1);
    consume_until(1, 20000);
    step_rd(R_JQ_FETCH, 1);
    step_rd(R_JQ_HEAD, 1);
    run_steps();
    wait_cycles(2000);
    expect_eq("jobs admitted before the halted descriptor", jobs_accepted, 1);

    // Stop and find the block idle with the ring registers open
    wr(R_CTRL, 32'd0);
    wait_status(0, 2000);
    rd(R_STATUS, data);
    expect_eq("STATUS.IDLE while halted", data[0], 1);
    expect_eq("STATUS.JQ_HALTED while halted", data[1], 1);
    expect_eq("jobs in flight while halted", data[13:8], 0);
    wr(R_CQ_SIZE, 32'd4);
    rd(R_CQ_SIZE, data);
    expect_eq("CQ_SIZE after the resize", data, 4);
    cq_size = 4;
    cq_head_index = 0;
    cq_resv_last = 0;

    // Resume and run the rest
    wr(R_IRQ_STATUS, 32'h1 << IRQ_JQ_ERR);
    wr(R_CTRL, CTRL_ENABLE | CTRL_JQ_RESUME);
    consume_until(expected_records, 50000);
    finish_traffic();
    rd(R_STATUS, data);
    expect_eq("JQ_HALTED after resume", data[1], 0);
  endtask

  task automatic test_cq_err();
    logic [31:0] data;
    int writes;
    start_traffic(4, 6);
    wr(R_IRQ_ENABLE, 32'h1 << IRQ_CQ_ERR);
    wr_err_addr  = CQ_BASE_ADDR + AW'(16 * 5);
    wr_err_count = 1;
    fork
      host_run(300000, 10, 20, 0, 8);
      begin
        wait_status(2, 50000);
        rd(R_IRQ_STATUS, data);
        expect_eq("CQ_ERR", data[IRQ_CQ_ERR], 1);
        expect_eq("irq on CQ_ERR", irq, 1);
        wait_cycles(100);
        writes = record_writes;
        wait_cycles(3000);
        expect_eq("record writes while halted", record_writes, writes);
        rd(R_CQ_TAIL, data);
        if (data > 5) fail($sformatf("CQ_TAIL %0d passed the failed record", data));
        expect_eq("failed record writes", wr_err_hits, 1);
        step_wr(R_IRQ_STATUS, 32'h1 << IRQ_CQ_ERR);
        step_wr(R_CTRL, CTRL_ENABLE | CTRL_CQ_RESUME);
        run_steps();
      end
    join
    finish_traffic();
    rd(R_STATUS, data);
    expect_eq("CQ_HALTED after resume", data[2], 0);
  endtask

  // Fail record writes a few entries ahead of the tail while write jobs put
  // out eight records at a time, with the address and data readies at random
  // and short response delays, and resume after each halt
  task automatic test_cq_err_burst(int seed);
    logic [31:0] data;
    int halts = 0;
    aw_ready_pct = $urandom_range(100, 30);
    w_ready_pct = $urandom_range(100, 30);
    b_delay_max = $urandom_range(3);
    cpl_valid_pct = 100;
    $display("[%0t] seed %0d: AWREADY %0d%%, WREADY %0d%%, response delay up to %0d", $time, seed,
             aw_ready_pct, w_ready_pct, b_delay_max);
    start_traffic(4, 6);
    fork
      host_run(3000000, 40, 0, 50, 8);
      begin
        wait_cycles(10);
        while (host_running) begin
          rd(R_CQ_TAIL, data);
          wr_err_addr  = CQ_BASE_ADDR + AW'(16 * ((int'(data) + $urandom_range(6, 1)) % 64));
          wr_err_count = 1;
          do begin
            wait_cycles(8);
            rd(R_STATUS, data);
          end while (!data[2] && host_running);
          if (data[2]) begin
            halts++;
            wait_cycles($urandom_range(200));
            wr(R_CTRL, CTRL_ENABLE | CTRL_CQ_RESUME);
          end
        end
      end
    join
    wr_err_count = 0;
    finish_traffic();
    $display("[%0t] %0d halts resumed", $time, halts);
    if (halts == 0) fail("no record write failed");
  endtask

  task automatic test_drain();
    logic [31:0] data;
    logic [31:0] fetch;
    longint deadline;
    start_traffic(6, 8);
    wr(R_IRQ_ENABLE, 32'h1 << IRQ_DRAINED);
    post_burst = 63;
    fork
      host_run(600000, 30, 10, 10, 8);
      begin
        deadline = cycle + 50000;
        do begin
          wait_cycles(8);
          rd(R_JQ_FETCH, data);
        end while (data < 8 && cycle < deadline);
        wr(R_CTRL, CTRL_ENABLE | CTRL_DRAIN);
        deadline = cycle + 100000;
        do begin
          wait_cycles(16);
          rd(R_IRQ_STATUS, data);
        end while (!data[IRQ_DRAINED] && cycle < deadline);
        expect_eq("DRAINED", data[IRQ_DRAINED], 1);
        expect_eq("irq on DRAINED", irq, 1);
        rd(R_STATUS, data);
        expect_eq("IDLE when drained", data[0], 1);
        expect_eq("jobs in flight when drained", data[13:8], 0);
        rd(R_JQ_FETCH, fetch);
        if (fetch >= 30) fail("drain did not stop the fetch");
        step_rd(R_JQ_HEAD, fetch);
        run_steps();
        wait_cycles(2000);
        step_rd(R_JQ_FETCH, fetch);
        step_wr(R_IRQ_STATUS, 32'h1 << IRQ_DRAINED);
        step_wr(R_CTRL, CTRL_ENABLE);
        run_steps();
      end
    join
    finish_traffic();
  endtask

  task automatic test_reset();
    logic [31:0] data;
    start_traffic(4, 6);
    fork
      host_run(600000, 30, 10, 10, 8);
      begin
        while (consumed < 10) wait_cycles(1);
        host_abort = 1'b1;
      end
    join
    wait_cycles(20);

    // Reset in mid-traffic, peers with it
    $display("[%0t] reset in mid-traffic", $time);
    apb_stop = 1'b1;
    rst_n <= 1'b0;
    wait_cycles(1);
    reset_model();
    wait_cycles(2);
    probe_reset();
    expect_eq("pready in reset", pready, 0);
    expect_eq("job valid in reset", reg_rrs_job_valid, 0);
    expect_eq("irq in reset", irq, 0);

    // Access in the first cycle after reset, setup phase as reset ends
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= R_ID;
    rst_n <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    expect_eq("pready in the first access after reset", pready, 1);
    expect_eq("ID in the first access after reset", prdata, 32'h544B4E31);
    psel <= 1'b0;
    penable <= 1'b0;

    // Again with the setup phase inside reset and the access phase in the
    // first cycle after it, which completes at once
    rst_n <= 1'b0;
    wait_cycles(3);
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= R_ERASE_THR;
    @(posedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b1;
    @(posedge clk);
    expect_eq("pready in the first cycle after reset", pready, 0);
    @(posedge clk);
    expect_eq("pready in the second cycle after reset", pready, 1);
    expect_eq("ERASE_THR right after reset", prdata, 128);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_stop = 1'b0;
    @(posedge clk);

    step_rd(R_CTRL, 0);
    step_rd(R_JQ_SIZE, 0);
    step_rd(R_JQ_HEAD, 0);
    step_rd(R_CQ_TAIL, 0);
    step_rd(R_CQ_RESV, 0);
    step_rd(R_IRQ_STATUS, 0);
    step_rd(R_STATUS, 32'h1);
    step_unmapped(12'h018);
    run_steps();

    // Fresh traffic after reset
    start_traffic(4, 6);
    host_run(300000, 12, 10, 10, 8);
    finish_traffic();
  endtask



  task automatic test_soft_regs();
    logic [31:0] low[16];
    logic [31:0] high[16];
    logic [31:0] llr_value[8];
    logic [31:0] data;

    $display("[%0t] active tables at reset", $time);
    for (int entry = 0; entry < 16; entry++) begin
      logic [7:0] offset = retry_reset_offset(entry);
      low[entry]  = {4{offset}};
      high[entry] = {8'd0, {3{offset}}};
    end
    port_read_all();
    expect_eq("split output at reset", reg_rr_split, 32'h01040208);
    expect_eq("page levels output at reset", reg_page_levels, 32'h08442A11);
    expect_eq("soft deltas output at reset", reg_soft_delta, 32'h00080402);
    expect_eq("scratch output at reset", reg_scratch_addr, 0);
    expect_eq("tracking shift output at reset", reg_rlt_shift, 16);
    expect_eq("aging period output at reset", reg_rlt_age_period, 0);

    // Shadow writes leave the active table alone until the commit
    $display("[%0t] retry table commit", $time);
    for (int entry = 0; entry < 16; entry++) begin
      low[entry]  = $urandom;
      high[entry] = {8'd0, 24'($urandom)};
      step_wr(R_RETRY + 12'(8 * entry), low[entry]);
      step_wr(R_RETRY + 12'(8 * entry + 4), high[entry] | 32'hAB000000);
    end
    run_steps();
    port_read_all();
    expect_eq("commit pulses before the commit", retry_commit_pulses, 0);
    wr(R_TABLE_COMMIT, 32'h2);
    wait_cycles(4);
    expect_eq("retry commit pulses on an LLR commit", retry_commit_pulses, 0);
    wr(R_TABLE_COMMIT, 32'h1);
    wait_cycles(4);
    expect_eq("retry commit pulses", retry_commit_pulses, 1);
    port_read_all();
    for (int entry = 0; entry < 16; entry++) begin
      step_rd(R_RETRY_ACT + 12'(8 * entry), low[entry]);
      step_rd(R_RETRY_ACT + 12'(8 * entry + 4), high[entry]);
    end
    run_steps();
    wr(R_TABLE_COMMIT, 32'h3);
    wait_cycles(4);
    expect_eq("retry commit pulses after a second commit", retry_commit_pulses, 2);

    $display("[%0t] LLR table commit", $time);
    for (int table_index = 0; table_index < 8; table_index++) begin
      llr_value[table_index] = $urandom;
      step_wr(R_LLR + 12'(4 * table_index), llr_value[table_index]);
    end
    run_steps();
    port_read_all();
    wr(R_TABLE_COMMIT, 32'h2);
    wait_cycles(2);
    for (int table_index = 0; table_index < 8; table_index++) begin
      step_rd(R_LLR_ACT + 12'(4 * table_index), llr_value[table_index]);
    end
    run_steps();

    $display("[%0t] recovery and soft settings", $time);
    wr(R_RR_SPLIT, 32'hFFFFFFFF);
    wr(R_PAGE_LEVELS, 32'h12345678);
    wr(R_SOFT_DELTA, 32'hA1B2C3D4);
    wr(R_SCRATCH_LO, 32'h89ABCDEF);
    wr(R_SCRATCH_HI, 32'hFFFFFF5A);
    wait_cycles(1);
    expect_eq("split output", reg_rr_split, 32'h01FF070F);
    expect_eq("page levels output", reg_page_levels, 32'h12345678 & 32'h7F7F7F7F);
    expect_eq("soft deltas output", reg_soft_delta, 32'h00B2C3D4);
    expect_eq("scratch output", reg_scratch_addr, 40'h5A_89AB_CDE8);

    $display("[%0t] bin counters and clears", $time);
    bin_data_on = 1'b1;
    for (int bin = 0; bin < 8; bin++) begin
      step_rd(R_BIN + 12'(4 * bin), {16'hB1B0, 12'd0, 4'(bin)});
      step_rd(R_BIN_FLIPS + 12'(4 * bin), {16'hB1B0, 12'd0, 4'(8 + bin)});
    end
    run_steps();
    stats_clear_pulses = 0;
    bin_clear_pulses   = 0;
    wr(R_STATS_CLEAR, 32'h2);
    wait_cycles(2);
    expect_eq("bin clear pulses", bin_clear_pulses, 1);
    expect_eq("counter clear pulses on a bin clear", stats_clear_pulses, 0);
    wr(R_STATS_CLEAR, 32'h1);
    wait_cycles(2);
    expect_eq("bin clear pulses on a counter clear", bin_clear_pulses, 1);
    expect_eq("counter clear pulses", stats_clear_pulses, 1);
    wr(R_STATS_CLEAR, 32'h3);
    wait_cycles(2);
    expect_eq("bin clear pulses on both", bin_clear_pulses, 2);
    expect_eq("counter clear pulses on both", stats_clear_pulses, 2);
    step_wr(R_STATS_CLEAR, 32'h2, 4'b0010);
    run_steps();
    wait_cycles(2);
    expect_eq("bin clear pulses without the byte strobe", bin_clear_pulses, 2);

    $display("[%0t] learned sets", $time);
    rrs_reg_learned = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    for (int die = 0; die < 8; die++) begin
      logic [55:0] learned = rrs_reg_learned[56*die+:56];
      step_rd(R_LEARNED + 12'(8 * die), learned[31:0]);
      step_rd(R_LEARNED + 12'(8 * die + 4), {8'd0, learned[55:32]});
    end
    step_wr(R_LEARNED + 12'h00C, 32'hFFFFFFFF);
    step_rd(R_LEARNED + 12'h00C, {8'd0, rrs_reg_learned[56+32+:24]});
    run_steps();

    $display("[%0t] tracking cache controls", $time);
    wr(R_RLT_CFG, 32'h0000000B);
    wait_cycles(1);
    expect_eq("tracking shift output", reg_rlt_shift, 5'h0B);
    wr(R_RLT_AGE, 32'h00123456);
    wait_cycles(1);
    expect_eq("aging period output", reg_rlt_age_period, 32'h00123456);
    wr(R_RLT_FLUSH, 32'hFFFFFFF5);
    wait_cycles(2);
    expect_eq("flush pulses", rlt_flush_pulses, 1);
    expect_eq("flush die", rlt_flush_die_seen, 5);
    wr(R_RLT_FLUSH, 32'h2);
    wait_cycles(2);
    expect_eq("flush pulses after a second flush", rlt_flush_pulses, 2);
    expect_eq("second flush die", rlt_flush_die_seen, 2);
    rlt_reg_busy = 1'b1;
    rd(R_RLT_FLUSH, data);
    expect_eq("RLT_FLUSH while a sweep runs", data, 32'h80000000);
    rlt_reg_busy = 1'b0;
    rd(R_RLT_FLUSH, data);
    expect_eq("RLT_FLUSH without a sweep", data, 0);
    wr(R_RLT_AGE_NOW, 32'h0);
    wr(R_RLT_AGE_NOW, 32'h1);
    wait_cycles(2);
    expect_eq("aging ticks", rlt_age_now_pulses, 2);
    expect_eq("flush pulses after the aging ticks", rlt_flush_pulses, 2);

    $display("[%0t] host error interrupt", $time);
    wr(R_IRQ_ENABLE, 32'h1 << IRQ_HOST_ERR);
    rd(R_IRQ_STATUS, data);
    expect_eq("IRQ_STATUS before a host error", data, 0);
    @(posedge clk);
    enc_reg_host_err <= 1'b1;
    @(posedge clk);
    enc_reg_host_err <= 1'b0;
    wait_cycles(2);
    rd(R_IRQ_STATUS, data);
    expect_eq("HOST_ERR", data, 32'h1 << IRQ_HOST_ERR);
    expect_eq("irq on HOST_ERR", irq, 1);
    wr(R_IRQ_STATUS, 32'h1 << IRQ_HOST_ERR);
    rd(R_IRQ_STATUS, data);
    expect_eq("IRQ_STATUS after clearing HOST_ERR", data, 0);
    expect_eq("irq after clearing HOST_ERR", irq, 0);
  endtask

  // Spill and read back through the soft builder's client while jobs run
  task automatic test_sfb();
    start_traffic(4, 6);
    fork
      host_run(600000, 24, 10, 10, 8);
      begin
        $display("[%0t] clean spill and read-back", $time);
        sfb_spill(870, -1, -1);
        $display("[%0t] spill with a write error", $time);
        sfb_spill(200, 3, -1);
        expect_eq("soft builder write errors", sfb_write_errors, 1);
        $display("[%0t] read-back with a read error", $time);
        sfb_spill(200, -1, 5);
        expect_eq("soft builder read errors", sfb_read_errors, 1);
        sfb_valid_pct = 100;
        sfb_ready_pct = 100;
        $display("[%0t] spill at full rate", $time);
        sfb_spill(870, -1, -1);
      end
    join
    finish_traffic();
  endtask

  // Records written behind a failed one are counted only when CQ_TAIL passes them
  task automatic test_cq_halt();
    logic [31:0] data;
    int done_behind;
    start_traffic(4, 6);
    out_share_pct = 0;
    hold = 1'b1;
    wr_err_addr = CQ_BASE_ADDR + AW'(16 * 2);
    wr_err_count = 1;
    fork
      host_run(300000, 6, 0, 0, 8);
      begin
        while (jobs_accepted < 6) wait_cycles(1);
        wait_cycles(20);
        reverse_release = 1'b1;
        hold = 1'b0;
        wait_status(2, 50000);
        wait_cycles(2000);
        rd(R_CQ_TAIL, data);
        done_behind = $countones(dut.u_cq.reg_done_q);
        $display("[%0t] halted with CQ_TAIL %0d, %0d records written behind the failed one", $time,
                 data, done_behind);
        if (data > 2) fail($sformatf("CQ_TAIL %0d passed the failed record", data));
        if (done_behind == 0) fail("no record was written behind the failed one");
        expect_eq("completion events while halted", events_seen, data);
        expect_eq("publications while halted", posts_seen, data);
        wait_cycles(3000);
        expect_eq("completion events still held", events_seen, data);
        step_wr(R_IRQ_STATUS, 32'h1 << IRQ_CQ_ERR);
        step_wr(R_CTRL, CTRL_ENABLE | CTRL_CQ_RESUME);
        run_steps();
      end
    join
    finish_traffic();
    expect_eq("completion events after resume", events_seen, expected_records);
  endtask

  task automatic test_random(int seed);
    int jq_log = $urandom_range(6, 2);
    int cq_log = $urandom_range(8, 4);
    ar_ready_pct = $urandom_range(90, 20);
    r_valid_pct = $urandom_range(90, 20);
    aw_ready_pct = $urandom_range(90, 20);
    w_ready_pct = $urandom_range(90, 20);
    b_delay_max = $urandom_range(40);
    job_ready_pct = $urandom_range(90, 10);
    cpl_valid_pct = $urandom_range(90, 10);
    delay_max = $urandom_range(2000, 10);
    out_share_pct = $urandom_range(100);
    consume_gap = $urandom_range(1) ? 0 : $urandom_range(2000);
    post_burst = $urandom_range(8, 1);
    $display("[%0t] seed %0d: rings %0d/%0d, consume gap %0d", $time, seed, jq_log, cq_log,
             consume_gap);
    start_traffic(jq_log, cq_log);
    sfb_valid_pct = $urandom_range(100, 20);
    sfb_ready_pct = $urandom_range(100, 20);
    fork
      host_run(3000000, 80, 15, 15, 8);
      begin
        wait_cycles(10);
        while (host_running) begin
          wait_cycles($urandom_range(500));
          ing_stream_err <= 1'b1;
          ing_reg_busy   <= 1'b1;
          @(posedge clk);
          ing_stream_err <= 1'b0;
          ing_reg_busy   <= 1'b0;
        end
      end
      begin
        wait_cycles(10);
        while (host_running) begin
          sfb_spill($urandom_range(870, 1), -1, -1);
          wait_cycles($urandom_range(2000));
        end
      end
    join
    finish_traffic();
  endtask

  // APB phases driven on the pins, every transfer right behind the previous one

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] read_data;
    bit error;
    int waits;
  } pin_transfer_t;

  // Wait states by address range, as the register map gives them
  function automatic int wait_states(logic [11:0] address);
    logic [11:0] offset = {address[11:2], 2'b00};
    if (offset >= R_LEARNED && offset < R_LEARNED + 12'h040) return 2;
    if (offset >= R_CNT && offset < R_CNT + 12'h038) return 2;
    if (offset >= R_BIN && offset < R_BIN + 12'h040) return 2;
    return 0;
  endfunction

  task automatic pin_transfers(ref pin_transfer_t transfers[$]);
    foreach (transfers[index]) begin
      int waits = 0;
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= transfers[index].write;
      paddr <= transfers[index].addr;
      pwdata <= transfers[index].data;
      pstrb <= transfers[index].write ? 4'hF : 4'h0;
      @(posedge clk);
      expect_eq("prdata in a setup phase", prdata, 0);
      expect_eq("pslverr in a setup phase", pslverr, 0);
      penable <= 1'b1;
      @(posedge clk);
      while (!pready && waits < 16) begin
        expect_eq("prdata in a wait state", prdata, 0);
        expect_eq("pslverr in a wait state", pslverr, 0);
        waits++;
        @(posedge clk);
      end
      expect_eq($sformatf("wait states of 0x%03h", transfers[index].addr), waits,
                wait_states(transfers[index].addr));
      transfers[index].read_data = prdata;
      transfers[index].error = pslverr;
      transfers[index].waits = waits;
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    @(posedge clk);
    expect_eq("prdata after the last access", prdata, 0);
    expect_eq("pslverr after the last access", pslverr, 0);
  endtask

  function automatic pin_transfer_t pin_read(logic [11:0] address);
    pin_transfer_t transfer;
    transfer.write = 1'b0;
    transfer.addr  = address;
    transfer.data  = 32'd0;
    return transfer;
  endfunction

  function automatic pin_transfer_t pin_write(logic [11:0] address, logic [31:0] data);
    pin_transfer_t transfer;
    transfer.write = 1'b1;
    transfer.addr  = address;
    transfer.data  = data;
    return transfer;
  endfunction

  // Tracking cache stand-in: a sweep runs from the cycle after its request
  bit sweep_model_on = 1'b0;

  always @(posedge clk) begin
    if (sweep_model_on && (reg_rlt_flush || reg_rlt_age_now || reg_retry_commit)) begin
      rlt_reg_busy <= 1'b1;
      fork
        begin
          wait_cycles(20);
          rlt_reg_busy <= 1'b0;
        end
      join_none
    end
  end

  task automatic test_apb_phases();
    pin_transfer_t transfers[$];

    $display("[%0t] read data and errors only in the access phase", $time);
    apb_stop = 1'b1;
    wait_cycles(3);
    expect_eq("prdata while idle", prdata, 0);
    expect_eq("pslverr while idle", pslverr, 0);
    transfers = {pin_read(R_ID), pin_read(12'h018), pin_write(12'h01C, 32'h1234), pin_read(R_ID)};
    pin_transfers(transfers);
    expect_eq("ID read", transfers[0].read_data, 32'h544B4E31);
    expect_eq("ID read error", transfers[0].error, 0);
    expect_eq("unmapped read data", transfers[1].read_data, 0);
    expect_eq("unmapped read error", transfers[1].error, 1);
    expect_eq("unmapped write error", transfers[2].error, 1);
    expect_eq("ID read after an unmapped write", transfers[3].read_data, 32'h544B4E31);
    expect_eq("ID read error after an unmapped write", transfers[3].error, 0);

    $display("[%0t] a read returns the value of its setup cycle", $time);
    transfers = {pin_write(R_IRQ_STATUS, 32'hFFFFFFFF)};
    pin_transfers(transfers);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= R_IRQ_STATUS;
    enc_reg_host_err <= 1'b1;
    @(posedge clk);
    enc_reg_host_err <= 1'b0;
    penable <= 1'b1;
    @(posedge clk);
    expect_eq("IRQ_STATUS with HOST_ERR raised in the setup cycle", prdata, 0);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    transfers = {
      pin_read(R_IRQ_STATUS), pin_write(R_IRQ_STATUS, 32'h1 << IRQ_HOST_ERR), pin_read(R_IRQ_STATUS)
    };
    pin_transfers(transfers);
    expect_eq("IRQ_STATUS at the next read", transfers[0].read_data, 32'h1 << IRQ_HOST_ERR);
    expect_eq("IRQ_STATUS right after the clear", transfers[2].read_data, 0);

    $display("[%0t] a read right behind a write sees it", $time);
    sweep_model_on = 1'b1;
    transfers = {pin_write(R_RLT_FLUSH, 32'h3), pin_read(R_RLT_FLUSH), pin_read(R_RLT_FLUSH)};
    pin_transfers(transfers);
    expect_eq("RLT_FLUSH right after a flush", transfers[1].read_data, 32'h80000000);
    expect_eq("RLT_FLUSH during the flush", transfers[2].read_data, 32'h80000000);
    wait_cycles(30);
    transfers = {pin_write(R_RLT_AGE_NOW, 32'h1), pin_read(R_RLT_FLUSH)};
    pin_transfers(transfers);
    expect_eq("RLT_FLUSH right after an aging tick", transfers[1].read_data, 32'h80000000);
    wait_cycles(30);
    transfers = {pin_write(R_TABLE_COMMIT, 32'h1), pin_read(R_RLT_FLUSH)};
    pin_transfers(transfers);
    expect_eq("RLT_FLUSH right after a retry-table commit", transfers[1].read_data, 32'h80000000);
    wait_cycles(30);
    transfers = {pin_read(R_RLT_FLUSH)};
    pin_transfers(transfers);
    expect_eq("RLT_FLUSH after the sweeps", transfers[0].read_data, 0);
    sweep_model_on = 1'b0;

    // The stand-in counters never clear, so only the read right behind the
    // clear is checked
    bin_data_on = 1'b1;
    transfers = {pin_write(R_STATS_CLEAR, 32'h1), pin_read(R_CNT + 12'h008)};
    pin_transfers(transfers);
    expect_eq("counter right after STATS_CLEAR", transfers[1].read_data, 0);
    transfers = {pin_write(R_STATS_CLEAR, 32'h2), pin_read(R_BIN + 12'h004)};
    pin_transfers(transfers);
    expect_eq("bin counter right after STATS_CLEAR", transfers[1].read_data, 0);
    bin_data_on = 1'b0;
    apb_stop = 1'b0;
  endtask


  // Table read ports, the pending retry commit and the threshold forward

  task automatic port_read_all();
    for (int entry = 0; entry < 16; entry++) begin
      @(posedge clk);
      rrs_retry_rd_en <= 1'b1;
      rrs_retry_rd_idx <= 4'(entry);
      sfb_llr_rd_en <= 1'b1;
      sfb_llr_rd_idx <= 3'(entry);
    end
    @(posedge clk);
    rrs_retry_rd_en <= 1'b0;
    sfb_llr_rd_en   <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_take();
    @(posedge clk);
    rrs_retry_commit_take <= 1'b1;
    @(posedge clk);
    rrs_retry_commit_take <= 1'b0;
    @(posedge clk);
  endtask

  bit port_traffic_on = 1'b0;

  always @(posedge clk) begin
    if (port_traffic_on) begin
      rrs_retry_rd_en <= ($urandom_range(99) < 70);
      rrs_retry_rd_idx <= 4'($urandom);
      sfb_llr_rd_en <= ($urandom_range(99) < 70);
      sfb_llr_rd_idx <= 3'($urandom);
    end
  end

  task automatic test_table_ports();
    logic [31:0] data;
    int pulses_before;
    int takes_before;

    $display("[%0t] both retry copies and the LLR tables at reset", $time);
    port_read_all();

    $display("[%0t] commit held pending until the take, a second commit merged", $time);
    take_auto = 1'b0;
    for (int entry = 0; entry < 16; entry++) begin
      step_wr(R_RETRY + 12'(8 * entry), $urandom);
      step_wr(R_RETRY + 12'(8 * entry + 4), $urandom);
    end
    for (int index = 0; index < 8; index++) step_wr(R_LLR + 12'(4 * index), $urandom);
    run_steps();
    pulses_before = retry_commit_pulses;
    wr(R_TABLE_COMMIT, 32'h1);
    rd(R_TABLE_COMMIT, data);
    expect_eq("TABLE_COMMIT while the retry commit is pending", data, 32'h1);
    rd(R_RETRY_ACT + 12'h008, data);
    expect_eq("active retry entry before the take", data, model_retry_act[1][31:0]);
    port_read_all();
    wr(R_TABLE_COMMIT, 32'h1);
    wait_cycles(20);
    expect_eq("commit pulses before the take", retry_commit_pulses, pulses_before);
    pulse_take();
    wait_cycles(2);
    expect_eq("commit pulses after the take", retry_commit_pulses, pulses_before + 1);
    rd(R_TABLE_COMMIT, data);
    expect_eq("TABLE_COMMIT after the take", data, 0);
    for (int entry = 0; entry < 16; entry++) begin
      step_rd(R_RETRY_ACT + 12'(8 * entry), model_retry[entry][31:0]);
      step_rd(R_RETRY_ACT + 12'(8 * entry + 4), {8'd0, model_retry[entry][55:32]});
    end
    run_steps();
    port_read_all();

    $display("[%0t] a take with nothing pending", $time);
    pulse_take();
    wait_cycles(2);
    expect_eq("commit pulses after a take with nothing pending", retry_commit_pulses,
              pulses_before + 1);

    $display("[%0t] LLR commit right before and after table reads", $time);
    wr(R_TABLE_COMMIT, 32'h2);
    port_read_all();

    $display("[%0t] random table writes, commits, takes and port reads", $time);
    take_auto = 1'b1;
    take_pct = 15;
    takes_before = takes_seen;
    port_traffic_on = 1'b1;
    for (int step = 0; step < 400; step++) begin
      case ($urandom_range(9))
        0, 1, 2: wr(R_RETRY + 12'($urandom_range(31) * 4), $urandom);
        3, 4: wr(R_LLR + 12'($urandom_range(7) * 4), $urandom);
        5: wr(R_BF_THR + 12'($urandom_range(7) * 4), $urandom);
        6, 7: wr(R_TABLE_COMMIT, 32'($urandom_range(3)));
        8: rd(R_TABLE_COMMIT, data);
        default: wait_cycles($urandom_range(6));
      endcase
    end
    port_traffic_on = 1'b0;
    take_pct = 100;
    wait_commit_taken();
    $display("[%0t] %0d takes, %0d retry reads, %0d LLR reads, %0d threshold writes checked",
             $time, takes_seen - takes_before, retry_reads_checked, llr_reads_checked,
             thr_writes_checked);
    if (takes_seen - takes_before < 10) fail("too few commits taken");
    if (thr_writes_checked == 0) fail("no threshold write forward checked");
  endtask

  // Remote ranges: wait states, a reset inside an access, an absent unit and
  // the retry shadow held while a commit is pending

  function automatic logic [31:0] remote_value(logic [11:0] address);
    logic [11:0] offset = {address[11:2], 2'b00};
    logic [3:0] index = offset[5:2];
    if (offset >= R_CNT && offset < R_CNT + 12'h038) return {16'hC0DE, 12'd0, index};
    if (offset >= R_BIN && offset < R_BIN + 12'h040) return {16'hB1B0, 12'd0, index};
    if (index[0]) return {8'd0, rrs_reg_learned[56*index[3:1]+32+:24]};
    return rrs_reg_learned[56*index[3:1]+:32];
  endfunction

  // Drive one read, with a reset over two cycles from the given cycle of the
  // access (0 setup, 1 and 2 the wait states), and count the cycles from the
  // release to PREADY
  task automatic read_across_reset(logic [11:0] address, int reset_at, output logic [31:0] data,
                                   output int cycles);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    pstrb <= 4'h0;
    if (reset_at == 0) rst_n <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    if (reset_at == 1) rst_n <= 1'b0;
    @(posedge clk);
    if (reset_at == 2) rst_n <= 1'b0;
    @(posedge clk);
    expect_eq("pready in reset", pready, 0);
    @(posedge clk);
    rst_n  <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!pready && cycles < 16);
    data = prdata;
    expect_eq($sformatf("pslverr of 0x%03h across a reset", address), pslverr, 0);
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_remote();
    pin_transfer_t transfers[$];
    logic [11:0] remote[$];
    logic [31:0] data;
    int cycles;
    int waits;
    longint take_cycle;
    longint write_cycle;

    apb_stop = 1'b1;
    bin_data_on = 1'b1;
    for (int word = 0; word < 14; word++) rrs_reg_learned[32*word+:32] = $urandom;
    for (int index = 0; index < 14; index++) remote.push_back(R_CNT + 12'(4 * index));
    for (int word = 0; word < 16; word++) remote.push_back(R_LEARNED + 12'(4 * word));
    for (int word = 0; word < 16; word++) remote.push_back(R_BIN + 12'(4 * word));

    $display("[%0t] every remote register back to back, two wait states each", $time);
    transfers.delete();
    foreach (remote[index]) transfers.push_back(pin_read(remote[index]));
    pin_transfers(transfers);
    foreach (transfers[index]) begin
      expect_eq($sformatf("remote read of 0x%03h", transfers[index].addr),
                transfers[index].read_data, remote_value(transfers[index].addr));
      expect_eq($sformatf("remote read error of 0x%03h", transfers[index].addr),
                transfers[index].error, 0);
    end

    $display("[%0t] remote and local accesses interleaved, writes to remote ranges", $time);
    transfers = {pin_read(R_CNT + 12'h00C), pin_read(R_ID), pin_write(R_CNT + 12'h004, 32'hFFFF),
                 pin_read(R_LEARNED + 12'h014), pin_write(R_BIN + 12'h020, 32'h1234),
                 pin_read(12'h338), pin_read(R_BIN + 12'h03C), pin_read(R_ERASE_THR)};
    pin_transfers(transfers);
    expect_eq("counter 3", transfers[0].read_data, remote_value(R_CNT + 12'h00C));
    expect_eq("ID between remote reads", transfers[1].read_data, 32'h544B4E31);
    expect_eq("write to a counter error", transfers[2].error, 0);
    expect_eq("learned word 5", transfers[3].read_data, remote_value(R_LEARNED + 12'h014));
    expect_eq("write to a bin counter error", transfers[4].error, 0);
    expect_eq("unmapped address after the counters", transfers[5].error, 1);
    expect_eq("BIN_FLIPS[7]", transfers[6].read_data, remote_value(R_BIN + 12'h03C));
    expect_eq("ERASE_THR after remote reads", transfers[7].read_data, 128);

    $display("[%0t] a reset between the setup phase and PREADY", $time);
    foreach (remote[index]) begin
      if (index % 5 != 0) continue;
      for (int reset_at = 0; reset_at < 3; reset_at++) begin
        bin_data_on = 1'b1;
        read_across_reset(remote[index], reset_at, data, cycles);
        expect_eq($sformatf("0x%03h read across a reset at %0d", remote[index], reset_at), data,
                  remote_value(remote[index]));
        expect_eq($sformatf("cycles from the release to PREADY for 0x%03h", remote[index]),
                  cycles, 4);
      end
    end
    for (int reset_at = 0; reset_at < 3; reset_at++) begin
      read_across_reset(R_ERASE_THR, reset_at, data, cycles);
      expect_eq("ERASE_THR across a reset", data, 128);
      expect_eq("cycles from the release to PREADY for ERASE_THR", cycles, 2);
    end

    $display("[%0t] bin counters answered without the soft units", $time);
    soft0_on = 1'b1;
    for (int word = 0; word < 16; word += 5) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [11:0] address = (kind == 0) ? R_BIN + 12'(4 * word) : R_CNT + 12'(4 * (word % 14));
        @(posedge clk);
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= 1'b0;
        paddr <= address;
        @(posedge clk);
        penable <= 1'b1;
        waits = 0;
        @(posedge clk);
        while (!pready_soft0 && waits < 16) begin
          waits++;
          @(posedge clk);
        end
        expect_eq($sformatf("wait states of 0x%03h without the soft units", address), waits, 2);
        expect_eq($sformatf("0x%03h without the soft units", address), prdata_soft0,
                  (kind == 0) ? 32'd0 : remote_value(address));
        expect_eq($sformatf("error of 0x%03h without the soft units", address), pslverr_soft0, 0);
        psel <= 1'b0;
        penable <= 1'b0;
      end
    end
    @(posedge clk);
    soft0_on = 1'b0;
    bin_data_on = 1'b0;

    $display("[%0t] a retry shadow write waits while a commit is pending", $time);
    take_auto = 1'b0;
    apb_stop = 1'b0;
    wr(R_RETRY + 12'h010, 32'h0A0B0C0D);
    wr(R_TABLE_COMMIT, 32'h1);
    transfers = {pin_read(R_RETRY + 12'h010), pin_read(R_TABLE_COMMIT), pin_write(R_LLR, 32'h1),
                 pin_write(R_RETRY_ACT + 12'h010, 32'h1)};
    apb_stop = 1'b1;
    pin_transfers(transfers);
    expect_eq("shadow read while pending", transfers[0].read_data, 32'h0A0B0C0D);
    expect_eq("TABLE_COMMIT while pending", transfers[1].read_data, 1);
    apb_stop = 1'b0;
    write_cycle = 0;
    fork
      begin
        wr(R_RETRY + 12'h010, 32'h11111111);
        write_cycle = cycle;
      end
      begin
        wait_cycles(25);
        if (write_cycle != 0) fail("retry shadow write completed while a commit was pending");
        take_cycle = cycle;
        pulse_take();
      end
    join
    if (write_cycle <= take_cycle) fail("retry shadow write completed before the take");
    rd(R_RETRY_ACT + 12'h010, data);
    expect_eq("active entry 2 holds the shadow of the commit write", data, 32'h0A0B0C0D);
    rd(R_RETRY + 12'h010, data);
    expect_eq("shadow entry 2 after the held write", data, 32'h11111111);
    take_auto = 1'b1;
    wr(R_TABLE_COMMIT, 32'h1);
    wait_commit_taken();
    rd(R_RETRY_ACT + 12'h010, data);
    expect_eq("active entry 2 after the next commit", data, 32'h11111111);
  endtask

  // Client skid buffers: one beat per cycle with the memory always ready, and
  // every beat through once under random memory readiness

  bit skid_watch = 1'b0;
  int skid_w_stalls = 0;
  int skid_ar_stalls = 0;
  int skid_aw_stalls = 0;
  int skid_w_beats = 0;
  longint skid_w_first = -1;
  longint skid_w_last = -1;

  always @(posedge clk) begin
    if (skid_watch && rst_n) begin
      if (sfb_reg_w_valid && !reg_sfb_w_ready) skid_w_stalls++;
      if (sfb_reg_ar_valid && !reg_sfb_ar_ready) skid_ar_stalls++;
      if (sfb_reg_aw_valid && !reg_sfb_aw_ready) skid_aw_stalls++;
      if (m_axi_wvalid && m_axi_wready) begin
        if (skid_w_first < 0) skid_w_first = cycle;
        skid_w_last = cycle;
        skid_w_beats++;
      end
    end
  end

  task automatic test_skid(int seed);
    $display("[%0t] soft builder spill and read-back with the memory always ready", $time);
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_delay_max = 0;
    sfb_valid_pct = 100;
    sfb_ready_pct = 100;
    wait_cycles(4);
    skid_watch = 1'b1;
    sfb_spill(870, -1, -1);
    skid_watch = 1'b0;
    // Write addresses run ahead of the data only as far as the write order
    // queue allows, so their stalls are reported and not limited
    $display("[%0t] %0d write beats in %0d cycles, stalls: W %0d, AW %0d, AR %0d", $time,
             skid_w_beats, skid_w_last - skid_w_first + 1, skid_w_stalls, skid_aw_stalls,
             skid_ar_stalls);
    expect_eq("write beats of the spill", skid_w_beats, 870);
    expect_eq("cycles of the spill's write beats", skid_w_last - skid_w_first + 1, 870);
    expect_eq("soft builder write data stalls", skid_w_stalls, 0);
    expect_eq("soft builder read address stalls", skid_ar_stalls, 0);

    $display("[%0t] both clients and the rings under random memory readiness", $time);
    start_traffic(4, 6);
    out_share_pct = 100;
    fork
      host_run(3000000, 40, 0, 10, 8);
      begin
        while (host_running || host_start) begin
          ar_ready_pct = $urandom_range(60, 5);
          aw_ready_pct = $urandom_range(60, 5);
          w_ready_pct = $urandom_range(60, 5);
          r_valid_pct = $urandom_range(100, 10);
          wait_cycles($urandom_range(300, 20));
        end
      end
      begin
        wait_cycles(10);
        while (host_running || host_start) begin
          sfb_valid_pct = $urandom_range(100, 50);
          sfb_ready_pct = $urandom_range(100, 50);
          sfb_spill($urandom_range(300, 1), -1, -1);
        end
      end
    join
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    r_valid_pct = 70;
    finish_traffic();
  endtask

  // Run one test

  initial begin
    int seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("[%0t] test %s seed %0d", $time, test_name, seed);
    reset_model();
    rst_n <= 1'b0;
    wait_cycles(2);
    probe_reset();
    release_reset();
    wait_cycles(2);
    case (test_name)
      "regs": test_regs();
      "basic": test_basic();
      "ring_wrap": test_ring_wrap();
      "cq_full": test_cq_full();
      "jobs32": test_jobs32();
      "invalid": test_invalid();
      "fetch_err": test_fetch_err();
      "oversize": test_oversize();
      "cq_err": test_cq_err();
      "drain": test_drain();
      "reset": test_reset();
      "random": test_random(seed);
      "soft_regs": test_soft_regs();
      "sfb": test_sfb();
      "cq_halt": test_cq_halt();
      "cq_err_burst": test_cq_err_burst(seed);
      "apb_phases": test_apb_phases();
      "table_ports": test_table_ports();
      "remote": test_remote();
      "skid": test_skid(seed);
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(10);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  // Stop a hung test
  initial begin
    longint limit = 5000000;
    void'($value$plusargs("LIMIT=%d", limit));
    wait (cycle > limit);
    $display("TEST FAILED %s: watchdog at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
