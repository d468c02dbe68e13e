// APB register file, status and interrupts

module tkn_reg_apb (
    clk,
    rst_n,
    rst_ready,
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
    apb_wr_en,
    table_rd_data,
    table_hit,
    ctrl_enable,
    ctrl_drain,
    jq_resume,
    cq_resume,
    jq_base,
    jq_mask,
    jq_tail,
    jq_clear,
    cq_base,
    cq_mask,
    cq_head,
    cq_clear,
    jq_head,
    jq_fetch,
    jq_halted,
    jq_busy,
    cq_tail,
    cq_resv,
    cq_halted,
    cq_busy,
    jt_jobs,
    axi_busy,
    rrs_reg_busy,
    rrs_reg_rctx_busy,
    ing_reg_busy,
    jq_err_event,
    cq_err_event,
    cq_post_event,
    ing_stream_err,
    enc_reg_host_err,
    reg_erase_thr,
    reg_out_stats_clear,
    reg_out_cnt_idx,
    out_reg_cnt_data,
    reg_rr_split,
    reg_page_levels,
    reg_soft_delta,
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
    rrs_reg_learned
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;
  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer JOBS_W = TKN_JOB_W + 1;
  localparam integer SIZE_W = 4;
  localparam [SIZE_W-1:0] SIZE_MAX = 4'd12;
  localparam integer JQ_BASE_LSB = 5;
  localparam integer CQ_BASE_LSB = 4;
  localparam integer SCRATCH_LSB = 3;
  localparam integer RLT_SHIFT_W = 5;

  // Control fields
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_DRAIN = 1;
  localparam integer CTRL_JQ_RESUME = 8;
  localparam integer CTRL_CQ_RESUME = 9;
  localparam integer STATS_CLEAR_COUNTERS = 0;
  localparam integer STATS_CLEAR_BINS = 1;
  localparam integer RLT_FLUSH_BUSY = 31;

  // Recovery split fields
  localparam integer SPLIT_RETRY_W = 4;
  localparam integer SPLIT_PROBES_LSB = 8;
  localparam integer SPLIT_PROBES_W = 3;
  localparam integer SPLIT_STEP_LSB = 16;
  localparam integer SPLIT_STEP_W = 8;
  localparam integer SPLIT_TRACK = 24;
  localparam integer LEVEL_MASK_W = 7;
  localparam integer PAGE_TYPES = 4;
  localparam integer DELTA_W = 24;

  // Address windows (bytes)
  localparam integer CNT_END_BYTE = {20'd0, TKN_R_CNT} + 4 * TKN_CNT_N;
  localparam [11:0] CNT_END = CNT_END_BYTE[11:0];
  localparam [11:0] LEARNED_END = TKN_R_LEARNED + 12'h040;
  localparam [11:0] BIN_END = TKN_R_BIN_BITS + 12'h040;

  // Learned sets, 56 bits per die: levels 1 to 4 in the low word
  localparam integer LEARNED_LO_W = 32;
  localparam integer LEARNED_HI_W = TKN_OFFSETS_W - LEARNED_LO_W;
  localparam integer BIN_IDX_W = 4;

  // Build description
  localparam [5:0] BUILD_TAGS = TKN_TAGS[5:0];
  localparam [5:0] BUILD_JOBS = TKN_JOBS[5:0];
  localparam [3:0] BUILD_DIES = TKN_DIES[3:0];
  localparam [0:0] BUILD_SOFT = (TKN_SOFT != 0);
  localparam [0:0] BUILD_RLT = (TKN_RLT != 0);
  localparam [31:0] BUILD_VALUE = {
    2'b00, BUILD_TAGS, 2'b00, BUILD_JOBS, 4'd0, BUILD_DIES, 6'd0, BUILD_RLT, BUILD_SOFT
  };

  input wire clk;
  input wire rst_n;
  input wire rst_ready;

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

  output wire apb_wr_en;
  input wire [31:0] table_rd_data;
  input wire table_hit;

  output wire ctrl_enable;
  output wire ctrl_drain;
  output wire jq_resume;
  output wire cq_resume;
  output wire [AW-1:0] jq_base;
  output wire [IDX_W-1:0] jq_mask;
  output wire [IDX_W-1:0] jq_tail;
  output wire jq_clear;
  output wire [AW-1:0] cq_base;
  output wire [IDX_W-1:0] cq_mask;
  output wire [IDX_W-1:0] cq_head;
  output wire cq_clear;

  input wire [IDX_W-1:0] jq_head;
  input wire [IDX_W-1:0] jq_fetch;
  input wire jq_halted;
  input wire jq_busy;
  input wire [IDX_W-1:0] cq_tail;
  input wire [IDX_W-1:0] cq_resv;
  input wire cq_halted;
  input wire cq_busy;
  input wire [JOBS_W-1:0] jt_jobs;
  input wire axi_busy;
  input wire rrs_reg_busy;
  input wire [3:0] rrs_reg_rctx_busy;
  input wire ing_reg_busy;
  input wire jq_err_event;
  input wire cq_err_event;
  input wire cq_post_event;
  input wire ing_stream_err;

  input wire enc_reg_host_err;

  output wire [TKN_ONES_W-1:0] reg_erase_thr;
  output wire reg_out_stats_clear;
  output wire [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  input wire [31:0] out_reg_cnt_data;

  output wire [31:0] reg_rr_split;
  output wire [31:0] reg_page_levels;
  output wire [31:0] reg_soft_delta;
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
  input wire [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

  // Byte lanes of a partial write
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      merge = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
      end
    end
  endfunction

  // Index mask of a ring, zero when there is no ring
  function [IDX_W-1:0] ring_mask;
    input [SIZE_W-1:0] size;
    begin
      if ((size == {SIZE_W{1'b0}}) || (size > SIZE_MAX)) begin
        ring_mask = {IDX_W{1'b0}};
      end else begin
        ring_mask = ~({IDX_W{1'b1}} << size);
      end
    end
  endfunction

  reg ctrl_enable_q;
  reg ctrl_drain_q;
  reg [TKN_IRQ_W-1:0] irq_status_q;
  reg [TKN_IRQ_W-1:0] irq_enable_q;
  reg [31-JQ_BASE_LSB:0] jq_base_lo_q;
  reg [31:0] jq_base_hi_q;
  reg [SIZE_W-1:0] jq_size_q;
  reg [IDX_W-1:0] jq_tail_q;
  reg [31-CQ_BASE_LSB:0] cq_base_lo_q;
  reg [31:0] cq_base_hi_q;
  reg [SIZE_W-1:0] cq_size_q;
  reg [IDX_W-1:0] cq_head_q;
  reg [31-SCRATCH_LSB:0] scratch_lo_q;
  reg [31:0] scratch_hi_q;
  reg [TKN_ONES_W-1:0] erase_thr_q;
  reg [RLT_SHIFT_W-1:0] rlt_shift_q;
  reg [31:0] rlt_age_q;
  reg [DELTA_W-1:0] soft_delta_q;
  reg [SPLIT_RETRY_W-1:0] split_retry_q;
  reg [SPLIT_PROBES_W-1:0] split_probes_q;
  reg [SPLIT_STEP_W-1:0] split_step_q;
  reg split_track_q;
  reg [PAGE_TYPES*LEVEL_MASK_W-1:0] page_levels_q;
  reg stats_clear_q;
  reg bin_clear_q;
  reg rlt_flush_q;
  reg [TKN_DIE_W-1:0] rlt_flush_die_q;
  reg rlt_age_now_q;
  reg idle_q;
  reg drain_idle_q;

  wire [11:0] offset;
  wire access;
  wire read_access;
  reg [31:0] read_value;
  reg read_hit;
  wire counter_hit;
  wire learned_hit;
  wire bin_hit;
  wire write;
  wire [31:0] write_value;
  wire ring_config_open;
  wire [31:0] page_levels_value;
  wire [31:0] split_value;
  wire [31:0] status_value;
  wire idle_now;
  wire drain_idle;
  wire drained_event;
  wire [TKN_IRQ_W-1:0] irq_events;
  wire [TKN_IRQ_W-1:0] irq_clear;
  wire [2:0] pprot_unused;
  wire [1:0] paddr_byte_unused;
  wire [63:0] jq_base_full;
  wire [63:0] cq_base_full;
  wire [63:0] scratch_full;
  wire [2:0] learned_die;
  wire [TKN_OFFSETS_W-1:0] learned_set;
  wire [31:0] learned_value;

  assign pprot_unused = pprot;
  assign paddr_byte_unused = paddr[1:0];

  // Ring bases keep every written bit, and the address uses the low ones
  assign jq_base_full = {jq_base_hi_q, jq_base_lo_q, {JQ_BASE_LSB{1'b0}}};
  assign cq_base_full = {cq_base_hi_q, cq_base_lo_q, {CQ_BASE_LSB{1'b0}}};
  assign scratch_full = {scratch_hi_q, scratch_lo_q, {SCRATCH_LSB{1'b0}}};

  // Decode the access
  assign offset = {paddr[11:2], 2'b00};
  assign access = psel && penable;
  assign read_access = psel && !pwrite;
  assign counter_hit = (offset >= TKN_R_CNT) && (offset < CNT_END);
  assign learned_hit = (offset >= TKN_R_LEARNED) && (offset < LEARNED_END);
  assign bin_hit = (offset >= TKN_R_BIN_BITS) && (offset < BIN_END);
  assign write = access && pwrite && read_hit;
  assign apb_wr_en = access && pwrite;
  assign write_value = merge(read_value, pwdata, pstrb);
  assign ring_config_open = !ctrl_enable_q && idle_q;

  // PREADY comes from the reset synchronizer's own copy of its last stage,
  // so it rises with the internal release and not through the reset tree
  assign pready = rst_ready;
  assign pslverr = access && !read_hit;
  assign prdata = read_access ? read_value : 32'd0;
  assign reg_out_cnt_idx = paddr[TKN_CNT_IDX_W+1:2];

  // Index the counters of the soft builder: BIN_BITS[b] is b, BIN_FLIPS[b] is 8 + b
  assign reg_sfb_bin_idx = paddr[BIN_IDX_W+1:2];

  // Pick the learned set of a die, levels 5 to 7 in the odd word
  assign learned_die = paddr[5:3];
  assign learned_set = rrs_reg_learned[learned_die*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign learned_value = paddr[2] ?
      {{(32 - LEARNED_HI_W) {1'b0}}, learned_set[TKN_OFFSETS_W-1:LEARNED_LO_W]} :
      learned_set[LEARNED_LO_W-1:0];

  // Assemble packed registers
  assign page_levels_value = {
    1'b0,
    page_levels_q[3*LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    page_levels_q[2*LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    page_levels_q[LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    page_levels_q[0+:LEVEL_MASK_W]
  };
  assign split_value = {
    7'd0, split_track_q, split_step_q, 5'd0, split_probes_q, 4'd0, split_retry_q
  };
  assign status_value = {
    12'd0, rrs_reg_rctx_busy, 2'd0, jt_jobs, 5'd0, cq_halted, jq_halted, idle_q
  };

  // Select the read data
  always @(*) begin
    read_value = 32'd0;
    read_hit   = 1'b1;
    if (table_hit) begin
      read_value = table_rd_data;
    end else if (counter_hit) begin
      read_value = out_reg_cnt_data;
    end else if (learned_hit) begin
      read_value = learned_value;
    end else if (bin_hit) begin
      read_value = sfb_reg_bin_data;
    end else begin
      case (offset)
        TKN_R_ID: read_value = TKN_ID_VALUE;
        TKN_R_BUILD: read_value = BUILD_VALUE;
        TKN_R_CTRL: read_value = {30'd0, ctrl_drain_q, ctrl_enable_q};
        TKN_R_STATUS: read_value = status_value;
        TKN_R_IRQ_STATUS: read_value = {{(32 - TKN_IRQ_W) {1'b0}}, irq_status_q};
        TKN_R_IRQ_ENABLE: read_value = {{(32 - TKN_IRQ_W) {1'b0}}, irq_enable_q};
        TKN_R_JQ_BASE_LO: read_value = {jq_base_lo_q, {JQ_BASE_LSB{1'b0}}};
        TKN_R_JQ_BASE_HI: read_value = jq_base_hi_q;
        TKN_R_JQ_SIZE: read_value = {{(32 - SIZE_W) {1'b0}}, jq_size_q};
        TKN_R_JQ_HEAD: read_value = {{(32 - IDX_W) {1'b0}}, jq_head};
        TKN_R_JQ_TAIL: read_value = {{(32 - IDX_W) {1'b0}}, jq_tail_q};
        TKN_R_JQ_FETCH: read_value = {{(32 - IDX_W) {1'b0}}, jq_fetch};
        TKN_R_CQ_BASE_LO: read_value = {cq_base_lo_q, {CQ_BASE_LSB{1'b0}}};
        TKN_R_CQ_BASE_HI: read_value = cq_base_hi_q;
        TKN_R_CQ_SIZE: read_value = {{(32 - SIZE_W) {1'b0}}, cq_size_q};
        TKN_R_CQ_TAIL: read_value = {{(32 - IDX_W) {1'b0}}, cq_tail};
        TKN_R_CQ_HEAD: read_value = {{(32 - IDX_W) {1'b0}}, cq_head_q};
        TKN_R_CQ_RESV: read_value = {{(32 - IDX_W) {1'b0}}, cq_resv};
        TKN_R_SCRATCH_LO: read_value = {scratch_lo_q, {SCRATCH_LSB{1'b0}}};
        TKN_R_SCRATCH_HI: read_value = scratch_hi_q;
        TKN_R_ERASE_THR: read_value = {{(32 - TKN_ONES_W) {1'b0}}, erase_thr_q};
        TKN_R_RLT_CFG: read_value = {{(32 - RLT_SHIFT_W) {1'b0}}, rlt_shift_q};
        TKN_R_RLT_FLUSH: read_value[RLT_FLUSH_BUSY] = rlt_reg_busy;
        TKN_R_RLT_AGE: read_value = rlt_age_q;
        TKN_R_RLT_AGE_NOW: read_value = 32'd0;
        TKN_R_SOFT_DELTA: read_value = {{(32 - DELTA_W) {1'b0}}, soft_delta_q};
        TKN_R_RR_SPLIT: read_value = split_value;
        TKN_R_PAGE_LEVELS: read_value = page_levels_value;
        TKN_R_STATS_CLEAR: read_value = 32'd0;
        default: read_hit = 1'b0;
      endcase
    end
  end

  // Update the control register
  assign jq_resume = write && (offset == TKN_R_CTRL) && pstrb[1] && pwdata[CTRL_JQ_RESUME];
  assign cq_resume = write && (offset == TKN_R_CTRL) && pstrb[1] && pwdata[CTRL_CQ_RESUME];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      ctrl_drain_q  <= 1'b0;
      irq_enable_q  <= {TKN_IRQ_W{1'b0}};
    end else if (write) begin
      if (offset == TKN_R_CTRL) begin
        ctrl_enable_q <= write_value[CTRL_ENABLE];
        ctrl_drain_q  <= write_value[CTRL_DRAIN];
      end
      if (offset == TKN_R_IRQ_ENABLE) begin
        irq_enable_q <= write_value[TKN_IRQ_W-1:0];
      end
    end
  end

  // Write the ring configuration only while stopped and idle
  assign jq_clear = write && ring_config_open && (offset == TKN_R_JQ_SIZE);
  assign cq_clear = write && ring_config_open && (offset == TKN_R_CQ_SIZE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jq_base_lo_q <= {(32 - JQ_BASE_LSB) {1'b0}};
      jq_base_hi_q <= 32'd0;
      jq_size_q    <= {SIZE_W{1'b0}};
      cq_base_lo_q <= {(32 - CQ_BASE_LSB) {1'b0}};
      cq_base_hi_q <= 32'd0;
      cq_size_q    <= {SIZE_W{1'b0}};
    end else if (write && ring_config_open) begin
      if (offset == TKN_R_JQ_BASE_LO) begin
        jq_base_lo_q <= write_value[31:JQ_BASE_LSB];
      end
      if (offset == TKN_R_JQ_BASE_HI) begin
        jq_base_hi_q <= write_value;
      end
      if (offset == TKN_R_JQ_SIZE) begin
        jq_size_q <= write_value[SIZE_W-1:0];
      end
      if (offset == TKN_R_CQ_BASE_LO) begin
        cq_base_lo_q <= write_value[31:CQ_BASE_LSB];
      end
      if (offset == TKN_R_CQ_BASE_HI) begin
        cq_base_hi_q <= write_value;
      end
      if (offset == TKN_R_CQ_SIZE) begin
        cq_size_q <= write_value[SIZE_W-1:0];
      end
    end
  end

  // Take producer and consumer indices modulo the ring size
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jq_tail_q <= {IDX_W{1'b0}};
      cq_head_q <= {IDX_W{1'b0}};
    end else begin
      if (jq_clear) begin
        jq_tail_q <= {IDX_W{1'b0}};
      end else if (write && (offset == TKN_R_JQ_TAIL)) begin
        jq_tail_q <= write_value[IDX_W-1:0] & jq_mask;
      end
      if (cq_clear) begin
        cq_head_q <= {IDX_W{1'b0}};
      end else if (write && (offset == TKN_R_CQ_HEAD)) begin
        cq_head_q <= write_value[IDX_W-1:0] & cq_mask;
      end
    end
  end

  // Write the decoder and recovery settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_lo_q <= {(32 - SCRATCH_LSB) {1'b0}};
      scratch_hi_q <= 32'd0;
      erase_thr_q <= TKN_ERASE_THR_RESET[TKN_ONES_W-1:0];
      rlt_shift_q <= TKN_RLT_CFG_RESET[RLT_SHIFT_W-1:0];
      rlt_age_q <= 32'd0;
      soft_delta_q <= TKN_SOFT_DELTA_RESET[DELTA_W-1:0];
      split_retry_q <= TKN_RR_SPLIT_RESET[SPLIT_RETRY_W-1:0];
      split_probes_q <= TKN_RR_SPLIT_RESET[SPLIT_PROBES_LSB+:SPLIT_PROBES_W];
      split_step_q <= TKN_RR_SPLIT_RESET[SPLIT_STEP_LSB+:SPLIT_STEP_W];
      split_track_q <= TKN_RR_SPLIT_RESET[SPLIT_TRACK];
      page_levels_q <= {
        TKN_PAGE_LEVELS_RESET[24+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[16+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[8+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[0+:LEVEL_MASK_W]
      };
    end else if (write) begin
      if (offset == TKN_R_SCRATCH_LO) begin
        scratch_lo_q <= write_value[31:SCRATCH_LSB];
      end
      if (offset == TKN_R_SCRATCH_HI) begin
        scratch_hi_q <= write_value;
      end
      if (offset == TKN_R_ERASE_THR) begin
        erase_thr_q <= write_value[TKN_ONES_W-1:0];
      end
      if (offset == TKN_R_RLT_CFG) begin
        rlt_shift_q <= write_value[RLT_SHIFT_W-1:0];
      end
      if (offset == TKN_R_RLT_AGE) begin
        rlt_age_q <= write_value;
      end
      if (offset == TKN_R_SOFT_DELTA) begin
        soft_delta_q <= write_value[DELTA_W-1:0];
      end
      if (offset == TKN_R_RR_SPLIT) begin
        split_retry_q  <= write_value[SPLIT_RETRY_W-1:0];
        split_probes_q <= write_value[SPLIT_PROBES_LSB+:SPLIT_PROBES_W];
        split_step_q   <= write_value[SPLIT_STEP_LSB+:SPLIT_STEP_W];
        split_track_q  <= write_value[SPLIT_TRACK];
      end
      if (offset == TKN_R_PAGE_LEVELS) begin
        page_levels_q <= {
          write_value[24+:LEVEL_MASK_W],
          write_value[16+:LEVEL_MASK_W],
          write_value[8+:LEVEL_MASK_W],
          write_value[0+:LEVEL_MASK_W]
        };
      end
    end
  end

  // Pulse the statistics clears and tracking requests one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_clear_q <= 1'b0;
      bin_clear_q <= 1'b0;
      rlt_flush_q <= 1'b0;
      rlt_flush_die_q <= {TKN_DIE_W{1'b0}};
      rlt_age_now_q <= 1'b0;
    end else begin
      stats_clear_q <= write && (offset == TKN_R_STATS_CLEAR) && pstrb[0] &&
          pwdata[STATS_CLEAR_COUNTERS];
      bin_clear_q <= write && (offset == TKN_R_STATS_CLEAR) && pstrb[0] && pwdata[STATS_CLEAR_BINS];
      rlt_flush_q <= write && (offset == TKN_R_RLT_FLUSH);
      rlt_age_now_q <= write && (offset == TKN_R_RLT_AGE_NOW);
      if (write && (offset == TKN_R_RLT_FLUSH)) begin
        rlt_flush_die_q <= write_value[TKN_DIE_W-1:0];
      end
    end
  end

  // Track idle and drain
  assign idle_now = (jt_jobs == {JOBS_W{1'b0}}) && !jq_busy && !cq_busy && !axi_busy &&
      !rrs_reg_busy && !ing_reg_busy;
  assign drain_idle = ctrl_drain_q && idle_q;
  assign drained_event = drain_idle && !drain_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
      drain_idle_q <= 1'b0;
    end else begin
      idle_q <= idle_now;
      drain_idle_q <= drain_idle;
    end
  end

  // Set and clear the interrupt status. An event wins over a clear in the same
  // cycle.
  assign irq_events = {
    enc_reg_host_err, drained_event, ing_stream_err, cq_err_event, jq_err_event, cq_post_event
  };
  assign irq_clear = (write && (offset == TKN_R_IRQ_STATUS) && pstrb[0]) ?
      pwdata[TKN_IRQ_W-1:0] : {TKN_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {TKN_IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Drive the settings and ring outputs
  assign ctrl_enable = ctrl_enable_q;
  assign ctrl_drain = ctrl_drain_q;
  assign jq_base = jq_base_full[AW-1:0];

  generate
    if (AW < 64) begin : g_base_high
      wire [63-AW:0] base_high_unused;

      assign base_high_unused = jq_base_full[63:AW] ^ cq_base_full[63:AW] ^ scratch_full[63:AW];
    end
  endgenerate

  assign jq_mask = ring_mask(jq_size_q);
  assign jq_tail = jq_tail_q;
  assign cq_base = cq_base_full[AW-1:0];
  assign cq_mask = ring_mask(cq_size_q);
  assign cq_head = cq_head_q;
  assign reg_erase_thr = erase_thr_q;
  assign reg_out_stats_clear = stats_clear_q;

  // Drive the soft path, recovery and tracking settings
  assign reg_rr_split = split_value;
  assign reg_page_levels = page_levels_value;
  assign reg_soft_delta = {{(32 - DELTA_W) {1'b0}}, soft_delta_q};
  assign reg_scratch_addr = scratch_full[AW-1:0];
  assign reg_sfb_bin_clear = bin_clear_q;
  assign reg_rlt_shift = rlt_shift_q;
  assign reg_rlt_flush = rlt_flush_q;
  assign reg_rlt_flush_die = rlt_flush_die_q;
  assign reg_rlt_age_period = rlt_age_q;
  assign reg_rlt_age_now = rlt_age_now_q;

endmodule
