// APB register file, status and interrupts

module tkn_reg_apb (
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
    reg_apb_wr_en,
    reg_table_rd_data,
    reg_table_hit,
    reg_table_wait,
    reg_ctrl_enable,
    reg_ctrl_drain,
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
    reg_axi_busy,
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
    reg_retry_commit,
    reg_retry_commit_pending,
    reg_rrs_learned_idx,
    rrs_reg_learned_data
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;
  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  parameter integer JOBS = TKN_JOBS;

  localparam integer JOB_W = $clog2(JOBS);
  localparam integer AW = TKN_ADDR_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer JOBS_W = JOB_W + 1;
  localparam integer JOBS_FIELD_W = TKN_JOB_W + 1;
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

  localparam integer BIN_IDX_W = 4;

  // Remote ranges, whose data comes from a register of another unit
  localparam integer REMOTE_W = 2;
  localparam [REMOTE_W-1:0] REMOTE_COUNTERS = 2'd0;
  localparam [REMOTE_W-1:0] REMOTE_BINS = 2'd1;
  localparam [REMOTE_W-1:0] REMOTE_LEARNED = 2'd2;
  localparam [REMOTE_W-1:0] REMOTE_ABSENT = 2'd3;
  localparam integer REMOTE_IDX_W = 4;

  // Build description
  localparam [5:0] BUILD_TAGS = TKN_TAGS[5:0];
  localparam [5:0] BUILD_JOBS = JOBS[5:0];
  localparam [3:0] BUILD_DIES = TKN_DIES[3:0];
  localparam [0:0] BUILD_SOFT = (TKN_SOFT != 0);
  localparam [0:0] BUILD_RLT = (TKN_RLT != 0);
  localparam [31:0] BUILD_VALUE = {
    2'b00, BUILD_TAGS, 2'b00, BUILD_JOBS, 4'd0, BUILD_DIES, 6'd0, BUILD_RLT, BUILD_SOFT
  };

  input wire clk;
  input wire rst_n;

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

  output wire reg_apb_wr_en;
  input wire [31:0] reg_table_rd_data;
  input wire reg_table_hit;
  input wire reg_table_wait;

  output wire reg_ctrl_enable;
  output wire reg_ctrl_drain;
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
  input wire reg_axi_busy;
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
  input wire reg_retry_commit;
  input wire reg_retry_commit_pending;
  output wire [TKN_LEARNED_IDX_W-1:0] reg_rrs_learned_idx;
  input wire [31:0] rrs_reg_learned_data;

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

  reg reg_ctrl_enable_q;
  reg reg_ctrl_drain_q;
  reg [TKN_IRQ_W-1:0] reg_irq_status_q;
  reg [TKN_IRQ_W-1:0] reg_irq_enable_q;
  reg [31-JQ_BASE_LSB:0] jq_base_lo_q;
  reg [31:0] jq_base_hi_q;
  reg [SIZE_W-1:0] jq_size_q;
  reg [IDX_W-1:0] jq_tail_q;
  reg [31-CQ_BASE_LSB:0] cq_base_lo_q;
  reg [31:0] cq_base_hi_q;
  reg [SIZE_W-1:0] cq_size_q;
  reg [IDX_W-1:0] cq_head_q;
  reg [31-SCRATCH_LSB:0] reg_scratch_lo_q;
  reg [31:0] reg_scratch_hi_q;
  reg [TKN_ONES_W-1:0] reg_erase_thr_q;
  reg [RLT_SHIFT_W-1:0] reg_rlt_shift_q;
  reg [31:0] reg_rlt_age_q;
  reg [DELTA_W-1:0] reg_soft_delta_q;
  reg [SPLIT_RETRY_W-1:0] reg_split_retry_q;
  reg [SPLIT_PROBES_W-1:0] reg_split_probes_q;
  reg [SPLIT_STEP_W-1:0] reg_split_step_q;
  reg reg_split_track_q;
  reg [PAGE_TYPES*LEVEL_MASK_W-1:0] reg_page_levels_q;
  reg reg_stats_clear_q;
  reg reg_bin_clear_q;
  reg reg_rlt_flush_q;
  reg [TKN_DIE_W-1:0] reg_rlt_flush_die_q;
  reg reg_rlt_age_now_q;
  reg reg_idle_q;
  reg reg_drain_idle_q;
  reg [31:0] reg_prdata_q;
  reg reg_pslverr_q;
  reg reg_pready_q;
  reg reg_fetch_index_q;
  reg reg_fetch_data_q;
  reg reg_fetch_write_q;
  reg [REMOTE_W-1:0] reg_fetch_range_q;
  reg [REMOTE_IDX_W-1:0] reg_remote_idx_q;
  reg [31:0] reg_remote_data;

  wire [11:0] reg_offset;
  wire reg_access;
  wire reg_start;
  wire reg_remote_hit;
  wire reg_local_wait;
  wire reg_local_done;
  reg [REMOTE_W-1:0] reg_remote_range;
  wire reg_rlt_pending;
  reg [31:0] reg_read_value;
  reg reg_read_hit;
  wire reg_counter_hit;
  wire reg_learned_hit;
  wire reg_bin_hit;
  wire reg_write;
  wire [31:0] reg_write_value;
  wire reg_ring_config_open;
  wire [31:0] reg_page_levels_value;
  wire [31:0] reg_split_value;
  wire [31:0] reg_status_value;
  wire [JOBS_FIELD_W-1:0] reg_jobs_field;
  wire reg_idle_now;
  wire reg_drain_idle;
  wire reg_drained_event;
  wire [TKN_IRQ_W-1:0] reg_irq_events;
  wire [TKN_IRQ_W-1:0] reg_irq_clear;
  wire [2:0] reg_pprot_unused;
  wire [1:0] reg_paddr_byte_unused;
  wire [63:0] jq_base_full;
  wire [63:0] cq_base_full;
  wire [63:0] reg_scratch_full;

  assign reg_pprot_unused = pprot;
  assign reg_paddr_byte_unused = paddr[1:0];

  // Ring bases keep every written bit, and the address uses the low ones
  assign jq_base_full = {jq_base_hi_q, jq_base_lo_q, {JQ_BASE_LSB{1'b0}}};
  assign cq_base_full = {cq_base_hi_q, cq_base_lo_q, {CQ_BASE_LSB{1'b0}}};
  assign reg_scratch_full = {reg_scratch_hi_q, reg_scratch_lo_q, {SCRATCH_LSB{1'b0}}};

  // Decode the access. A write completes in the cycle in which PREADY is
  // high, so every write below is qualified by it.
  assign reg_offset = {paddr[11:2], 2'b00};
  assign reg_access = psel && penable && reg_pready_q;
  assign reg_counter_hit = (reg_offset >= TKN_R_CNT) && (reg_offset < CNT_END);
  assign reg_learned_hit = (reg_offset >= TKN_R_LEARNED) && (reg_offset < LEARNED_END);
  assign reg_bin_hit = (reg_offset >= TKN_R_BIN_BITS) && (reg_offset < BIN_END);
  assign reg_remote_hit = reg_counter_hit || reg_learned_hit || reg_bin_hit;
  assign reg_write = reg_access && pwrite && reg_read_hit;
  assign reg_apb_wr_en = reg_access && pwrite;
  assign reg_write_value = merge(reg_read_value, pwdata, pstrb);
  assign reg_ring_config_open = !reg_ctrl_enable_q && reg_idle_q;

  // Start a fetch in any cycle with PSEL high, PREADY low and none
  // outstanding, so that an access whose setup phase came before a reset
  // still completes after it
  assign reg_start = psel && !reg_pready_q && !reg_fetch_index_q && !reg_fetch_data_q;
  assign reg_local_wait = pwrite && reg_table_wait;
  assign reg_local_done = reg_start && !reg_remote_hit && !reg_local_wait;

  always @(*) begin
    if (reg_counter_hit) begin
      reg_remote_range = REMOTE_COUNTERS;
    end else if (reg_learned_hit) begin
      reg_remote_range = REMOTE_LEARNED;
    end else if (TKN_SOFT != 0) begin
      reg_remote_range = REMOTE_BINS;
    end else begin
      reg_remote_range = REMOTE_ABSENT;
    end
  end

  // Hold PREADY, the read data and the error in registers. A register of this
  // unit answers from the setup phase with no wait state. A remote range
  // sends its index out from a register, the unit answers from its own
  // register a cycle later, and the answer is registered here, so the access
  // takes exactly two wait states.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_pready_q <= 1'b0;
      reg_prdata_q <= 32'd0;
      reg_pslverr_q <= 1'b0;
      reg_fetch_index_q <= 1'b0;
      reg_fetch_data_q <= 1'b0;
      reg_fetch_write_q <= 1'b0;
      reg_fetch_range_q <= REMOTE_COUNTERS;
      reg_remote_idx_q <= {REMOTE_IDX_W{1'b0}};
    end else begin
      reg_fetch_index_q <= reg_start && reg_remote_hit;
      reg_fetch_data_q  <= reg_fetch_index_q;
      if (reg_start && reg_remote_hit) begin
        reg_fetch_write_q <= pwrite;
        reg_fetch_range_q <= reg_remote_range;
        reg_remote_idx_q  <= paddr[REMOTE_IDX_W+1:2];
      end
      if (reg_local_done) begin
        reg_pready_q  <= 1'b1;
        reg_prdata_q  <= pwrite ? 32'd0 : reg_read_value;
        reg_pslverr_q <= !reg_read_hit;
      end else if (reg_fetch_data_q) begin
        reg_pready_q  <= 1'b1;
        reg_prdata_q  <= reg_fetch_write_q ? 32'd0 : reg_remote_data;
        reg_pslverr_q <= 1'b0;
      end else begin
        reg_pready_q  <= 1'b0;
        reg_prdata_q  <= 32'd0;
        reg_pslverr_q <= 1'b0;
      end
    end
  end

  // Take the answer of the unit that holds the range; a unit that the build
  // leaves out is answered here with 0
  always @(*) begin
    case (reg_fetch_range_q)
      REMOTE_COUNTERS: reg_remote_data = out_reg_cnt_data;
      REMOTE_BINS: reg_remote_data = sfb_reg_bin_data;
      REMOTE_LEARNED: reg_remote_data = rrs_reg_learned_data;
      default: reg_remote_data = 32'd0;
    endcase
  end

  assign pready = reg_pready_q;
  assign prdata = reg_prdata_q;
  assign pslverr = reg_pslverr_q;

  // Send the index of a remote register, address bits 5:2 in every range:
  // counter i, BIN_BITS[b] as b and BIN_FLIPS[b] as 8 + b, and the learned
  // set of die d as 2d for LEARNED_LO and 2d + 1 for LEARNED_HI
  assign reg_out_cnt_idx = reg_remote_idx_q[TKN_CNT_IDX_W-1:0];
  assign reg_sfb_bin_idx = reg_remote_idx_q[BIN_IDX_W-1:0];
  assign reg_rrs_learned_idx = reg_remote_idx_q[TKN_LEARNED_IDX_W-1:0];

  // Assemble packed registers
  assign reg_page_levels_value = {
    1'b0,
    reg_page_levels_q[3*LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    reg_page_levels_q[2*LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    reg_page_levels_q[LEVEL_MASK_W+:LEVEL_MASK_W],
    1'b0,
    reg_page_levels_q[0+:LEVEL_MASK_W]
  };
  assign reg_split_value = {
    7'd0, reg_split_track_q, reg_split_step_q, 5'd0, reg_split_probes_q, 4'd0, reg_split_retry_q
  };
  assign reg_status_value = {
    12'd0, rrs_reg_rctx_busy, 2'd0, reg_jobs_field, 5'd0, cq_halted, jq_halted, reg_idle_q
  };

  // Widen the job count to its STATUS field
  generate
    if (JOBS_W < JOBS_FIELD_W) begin : g_jobs_narrow
      assign reg_jobs_field = {{(JOBS_FIELD_W - JOBS_W) {1'b0}}, jt_jobs};
    end else begin : g_jobs_full
      assign reg_jobs_field = jt_jobs;
    end
  endgenerate

  // Show a sweep as busy from the cycle after the write that asks for it. A
  // retry commit asks for one from the write of TABLE_COMMIT on.
  assign reg_rlt_pending = (TKN_RLT != 0) &&
      (reg_rlt_flush_q || reg_rlt_age_now_q || reg_retry_commit_pending || reg_retry_commit);

  // Select the read data of the registers of this unit; a remote range is
  // mapped, and its data comes from the fetch
  always @(*) begin
    reg_read_value = 32'd0;
    reg_read_hit   = 1'b1;
    if (reg_table_hit) begin
      reg_read_value = reg_table_rd_data;
    end else if (!reg_remote_hit) begin
      case (reg_offset)
        TKN_R_ID: reg_read_value = TKN_ID_VALUE;
        TKN_R_BUILD: reg_read_value = BUILD_VALUE;
        TKN_R_CTRL: reg_read_value = {30'd0, reg_ctrl_drain_q, reg_ctrl_enable_q};
        TKN_R_STATUS: reg_read_value = reg_status_value;
        TKN_R_IRQ_STATUS: reg_read_value = {{(32 - TKN_IRQ_W) {1'b0}}, reg_irq_status_q};
        TKN_R_IRQ_ENABLE: reg_read_value = {{(32 - TKN_IRQ_W) {1'b0}}, reg_irq_enable_q};
        TKN_R_JQ_BASE_LO: reg_read_value = {jq_base_lo_q, {JQ_BASE_LSB{1'b0}}};
        TKN_R_JQ_BASE_HI: reg_read_value = jq_base_hi_q;
        TKN_R_JQ_SIZE: reg_read_value = {{(32 - SIZE_W) {1'b0}}, jq_size_q};
        TKN_R_JQ_HEAD: reg_read_value = {{(32 - IDX_W) {1'b0}}, jq_head};
        TKN_R_JQ_TAIL: reg_read_value = {{(32 - IDX_W) {1'b0}}, jq_tail_q};
        TKN_R_JQ_FETCH: reg_read_value = {{(32 - IDX_W) {1'b0}}, jq_fetch};
        TKN_R_CQ_BASE_LO: reg_read_value = {cq_base_lo_q, {CQ_BASE_LSB{1'b0}}};
        TKN_R_CQ_BASE_HI: reg_read_value = cq_base_hi_q;
        TKN_R_CQ_SIZE: reg_read_value = {{(32 - SIZE_W) {1'b0}}, cq_size_q};
        TKN_R_CQ_TAIL: reg_read_value = {{(32 - IDX_W) {1'b0}}, cq_tail};
        TKN_R_CQ_HEAD: reg_read_value = {{(32 - IDX_W) {1'b0}}, cq_head_q};
        TKN_R_CQ_RESV: reg_read_value = {{(32 - IDX_W) {1'b0}}, cq_resv};
        TKN_R_SCRATCH_LO: reg_read_value = {reg_scratch_lo_q, {SCRATCH_LSB{1'b0}}};
        TKN_R_SCRATCH_HI: reg_read_value = reg_scratch_hi_q;
        TKN_R_ERASE_THR: reg_read_value = {{(32 - TKN_ONES_W) {1'b0}}, reg_erase_thr_q};
        TKN_R_RLT_CFG: reg_read_value = {{(32 - RLT_SHIFT_W) {1'b0}}, reg_rlt_shift_q};
        TKN_R_RLT_FLUSH: reg_read_value[RLT_FLUSH_BUSY] = rlt_reg_busy || reg_rlt_pending;
        TKN_R_RLT_AGE: reg_read_value = reg_rlt_age_q;
        TKN_R_RLT_AGE_NOW: reg_read_value = 32'd0;
        TKN_R_SOFT_DELTA: reg_read_value = {{(32 - DELTA_W) {1'b0}}, reg_soft_delta_q};
        TKN_R_RR_SPLIT: reg_read_value = reg_split_value;
        TKN_R_PAGE_LEVELS: reg_read_value = reg_page_levels_value;
        TKN_R_STATS_CLEAR: reg_read_value = 32'd0;
        default: reg_read_hit = 1'b0;
      endcase
    end
  end

  // Update the control register
  assign jq_resume = reg_write && (reg_offset == TKN_R_CTRL) && pstrb[1] && pwdata[CTRL_JQ_RESUME];
  assign cq_resume = reg_write && (reg_offset == TKN_R_CTRL) && pstrb[1] && pwdata[CTRL_CQ_RESUME];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl_enable_q <= 1'b0;
      reg_ctrl_drain_q  <= 1'b0;
      reg_irq_enable_q  <= {TKN_IRQ_W{1'b0}};
    end else if (reg_write) begin
      if (reg_offset == TKN_R_CTRL) begin
        reg_ctrl_enable_q <= reg_write_value[CTRL_ENABLE];
        reg_ctrl_drain_q  <= reg_write_value[CTRL_DRAIN];
      end
      if (reg_offset == TKN_R_IRQ_ENABLE) begin
        reg_irq_enable_q <= reg_write_value[TKN_IRQ_W-1:0];
      end
    end
  end

  // Write the ring configuration only while stopped and idle
  assign jq_clear = reg_write && reg_ring_config_open && (reg_offset == TKN_R_JQ_SIZE);
  assign cq_clear = reg_write && reg_ring_config_open && (reg_offset == TKN_R_CQ_SIZE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jq_base_lo_q <= {(32 - JQ_BASE_LSB) {1'b0}};
      jq_base_hi_q <= 32'd0;
      jq_size_q    <= {SIZE_W{1'b0}};
      cq_base_lo_q <= {(32 - CQ_BASE_LSB) {1'b0}};
      cq_base_hi_q <= 32'd0;
      cq_size_q    <= {SIZE_W{1'b0}};
    end else if (reg_write && reg_ring_config_open) begin
      if (reg_offset == TKN_R_JQ_BASE_LO) begin
        jq_base_lo_q <= reg_write_value[31:JQ_BASE_LSB];
      end
      if (reg_offset == TKN_R_JQ_BASE_HI) begin
        jq_base_hi_q <= reg_write_value;
      end
      if (reg_offset == TKN_R_JQ_SIZE) begin
        jq_size_q <= reg_write_value[SIZE_W-1:0];
      end
      if (reg_offset == TKN_R_CQ_BASE_LO) begin
        cq_base_lo_q <= reg_write_value[31:CQ_BASE_LSB];
      end
      if (reg_offset == TKN_R_CQ_BASE_HI) begin
        cq_base_hi_q <= reg_write_value;
      end
      if (reg_offset == TKN_R_CQ_SIZE) begin
        cq_size_q <= reg_write_value[SIZE_W-1:0];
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
      end else if (reg_write && (reg_offset == TKN_R_JQ_TAIL)) begin
        jq_tail_q <= reg_write_value[IDX_W-1:0] & jq_mask;
      end
      if (cq_clear) begin
        cq_head_q <= {IDX_W{1'b0}};
      end else if (reg_write && (reg_offset == TKN_R_CQ_HEAD)) begin
        cq_head_q <= reg_write_value[IDX_W-1:0] & cq_mask;
      end
    end
  end

  // Write the decoder and recovery settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_scratch_lo_q <= {(32 - SCRATCH_LSB) {1'b0}};
      reg_scratch_hi_q <= 32'd0;
      reg_erase_thr_q <= TKN_ERASE_THR_RESET[TKN_ONES_W-1:0];
      reg_rlt_shift_q <= TKN_RLT_CFG_RESET[RLT_SHIFT_W-1:0];
      reg_rlt_age_q <= 32'd0;
      reg_soft_delta_q <= TKN_SOFT_DELTA_RESET[DELTA_W-1:0];
      reg_split_retry_q <= TKN_RR_SPLIT_RESET[SPLIT_RETRY_W-1:0];
      reg_split_probes_q <= TKN_RR_SPLIT_RESET[SPLIT_PROBES_LSB+:SPLIT_PROBES_W];
      reg_split_step_q <= TKN_RR_SPLIT_RESET[SPLIT_STEP_LSB+:SPLIT_STEP_W];
      reg_split_track_q <= TKN_RR_SPLIT_RESET[SPLIT_TRACK];
      reg_page_levels_q <= {
        TKN_PAGE_LEVELS_RESET[24+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[16+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[8+:LEVEL_MASK_W],
        TKN_PAGE_LEVELS_RESET[0+:LEVEL_MASK_W]
      };
    end else if (reg_write) begin
      if (reg_offset == TKN_R_SCRATCH_LO) begin
        reg_scratch_lo_q <= reg_write_value[31:SCRATCH_LSB];
      end
      if (reg_offset == TKN_R_SCRATCH_HI) begin
        reg_scratch_hi_q <= reg_write_value;
      end
      if (reg_offset == TKN_R_ERASE_THR) begin
        reg_erase_thr_q <= reg_write_value[TKN_ONES_W-1:0];
      end
      if (reg_offset == TKN_R_RLT_CFG) begin
        reg_rlt_shift_q <= reg_write_value[RLT_SHIFT_W-1:0];
      end
      if (reg_offset == TKN_R_RLT_AGE) begin
        reg_rlt_age_q <= reg_write_value;
      end
      if (reg_offset == TKN_R_SOFT_DELTA) begin
        reg_soft_delta_q <= reg_write_value[DELTA_W-1:0];
      end
      if (reg_offset == TKN_R_RR_SPLIT) begin
        reg_split_retry_q  <= reg_write_value[SPLIT_RETRY_W-1:0];
        reg_split_probes_q <= reg_write_value[SPLIT_PROBES_LSB+:SPLIT_PROBES_W];
        reg_split_step_q   <= reg_write_value[SPLIT_STEP_LSB+:SPLIT_STEP_W];
        reg_split_track_q  <= reg_write_value[SPLIT_TRACK];
      end
      if (reg_offset == TKN_R_PAGE_LEVELS) begin
        reg_page_levels_q <= {
          reg_write_value[24+:LEVEL_MASK_W],
          reg_write_value[16+:LEVEL_MASK_W],
          reg_write_value[8+:LEVEL_MASK_W],
          reg_write_value[0+:LEVEL_MASK_W]
        };
      end
    end
  end

  // Pulse the statistics clears and tracking requests one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_stats_clear_q <= 1'b0;
      reg_bin_clear_q <= 1'b0;
      reg_rlt_flush_q <= 1'b0;
      reg_rlt_flush_die_q <= {TKN_DIE_W{1'b0}};
      reg_rlt_age_now_q <= 1'b0;
    end else begin
      reg_stats_clear_q <= reg_write && (reg_offset == TKN_R_STATS_CLEAR) && pstrb[0] &&
          pwdata[STATS_CLEAR_COUNTERS];
      reg_bin_clear_q <= reg_write && (reg_offset == TKN_R_STATS_CLEAR) && pstrb[0] &&
          pwdata[STATS_CLEAR_BINS];
      reg_rlt_flush_q <= reg_write && (reg_offset == TKN_R_RLT_FLUSH);
      reg_rlt_age_now_q <= reg_write && (reg_offset == TKN_R_RLT_AGE_NOW);
      if (reg_write && (reg_offset == TKN_R_RLT_FLUSH)) begin
        reg_rlt_flush_die_q <= reg_write_value[TKN_DIE_W-1:0];
      end
    end
  end

  // Track idle and drain
  assign reg_idle_now = (jt_jobs == {JOBS_W{1'b0}}) && !jq_busy && !cq_busy && !reg_axi_busy &&
      !rrs_reg_busy && !ing_reg_busy;
  assign reg_drain_idle = reg_ctrl_drain_q && reg_idle_q;
  assign reg_drained_event = reg_drain_idle && !reg_drain_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_idle_q <= 1'b1;
      reg_drain_idle_q <= 1'b0;
    end else begin
      reg_idle_q <= reg_idle_now;
      reg_drain_idle_q <= reg_drain_idle;
    end
  end

  // Set and clear the interrupt status. An event wins over a clear in the same
  // cycle.
  assign reg_irq_events = {
    enc_reg_host_err, reg_drained_event, ing_stream_err, cq_err_event, jq_err_event, cq_post_event
  };
  assign reg_irq_clear = (reg_write && (reg_offset == TKN_R_IRQ_STATUS) && pstrb[0]) ?
      pwdata[TKN_IRQ_W-1:0] : {TKN_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status_q <= {TKN_IRQ_W{1'b0}};
    end else begin
      reg_irq_status_q <= (reg_irq_status_q & ~reg_irq_clear) | reg_irq_events;
    end
  end

  assign irq = |(reg_irq_status_q & reg_irq_enable_q);

  // Drive the settings and ring outputs
  assign reg_ctrl_enable = reg_ctrl_enable_q;
  assign reg_ctrl_drain = reg_ctrl_drain_q;
  assign jq_base = jq_base_full[AW-1:0];

  generate
    if (AW < 64) begin : g_base_high
      wire [63-AW:0] reg_base_high_unused;

      assign reg_base_high_unused = jq_base_full[63:AW] ^ cq_base_full[63:AW] ^
          reg_scratch_full[63:AW];
    end
  endgenerate

  assign jq_mask = ring_mask(jq_size_q);
  assign jq_tail = jq_tail_q;
  assign cq_base = cq_base_full[AW-1:0];
  assign cq_mask = ring_mask(cq_size_q);
  assign cq_head = cq_head_q;
  assign reg_erase_thr = reg_erase_thr_q;
  assign reg_out_stats_clear = reg_stats_clear_q;

  // Drive the soft path, recovery and tracking settings
  assign reg_rr_split = reg_split_value;
  assign reg_page_levels = reg_page_levels_value;
  assign reg_soft_delta = {{(32 - DELTA_W) {1'b0}}, reg_soft_delta_q};
  assign reg_scratch_addr = reg_scratch_full[AW-1:0];
  assign reg_sfb_bin_clear = reg_bin_clear_q;
  assign reg_rlt_shift = reg_rlt_shift_q;
  assign reg_rlt_flush = reg_rlt_flush_q;
  assign reg_rlt_flush_die = reg_rlt_flush_die_q;
  assign reg_rlt_age_period = reg_rlt_age_q;
  assign reg_rlt_age_now = reg_rlt_age_now_q;

endmodule
