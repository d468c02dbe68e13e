// First step of hard and auto jobs and codewords completed without a read
module tkn_rrs_hard (
    clk,
    rst_n,
    adm_valid,
    adm_ready,
    adm_job,
    adm_mask,
    adm_unsupported,
    adm_auto,
    first_push,
    first_room,
    first_job,
    first_tag,
    first_mask,
    first_ptype,
    first_lut,
    reg_page_levels,
    reg_rr_split,
    rsp_valid_s1,
    rsp_hard_s1,
    rsp_tag_s1,
    rsp_job_s1,
    rsp_mask_s1,
    rsp_dlv_s1,
    rsp_marked_s1,
    rsp_job_next,
    rsp_stall,
    bat_fill_next,
    rep_valid,
    rep_ready,
    rep_job,
    rep_mask,
    rep_hard,
    rep_tag,
    res_valid,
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
    res_record,
    res_cpl_valid,
    res_take,
    res_done,
    mv_valid,
    mv_push,
    mv_take,
    mv_job,
    mv_lut,
    mv_results,
    mv_set,
    bat_valid,
    bat_take,
    bat_record,
    hard_busy
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, jobs in flight and request tags, set by tkn_rrs. Job ids
  // keep the width of the ports, and their upper bits are zero.
  parameter integer CONTEXTS = TKN_RCTX;
  parameter integer JOBS = TKN_JOBS;
  parameter integer TAGS = TKN_TAGS;

  // Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer REPEAT_DEPTH = TAGS;
  localparam integer REPEAT_W = TKN_JOB_W + TKN_MASK_W;
  localparam integer BATCH_DEPTH = TKN_BATCH_HOLD + 1;
  localparam integer BATCH_W = TKN_JOB_W + TKN_MASK_W + 1;
  localparam integer REPEAT_CNT_W = $clog2(TAGS + 1);
  localparam integer BATCH_CNT_W = TKN_BATCH_FILL_W;
  localparam [BATCH_CNT_W-1:0] BATCH_HOLD_FILL = TKN_BATCH_HOLD[BATCH_CNT_W-1:0];
  localparam integer JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam integer TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;
  localparam integer STEP_BITS = JOBS * TKN_CWS;
  localparam [TKN_READS_W-1:0] READS_NONE = 5'd0;
  localparam [TKN_READS_W-1:0] READS_FIRST = 5'd1;
  localparam [TKN_READS_W-1:0] READS_REPEAT = 5'd2;

  // First-step entries of auto pages. Every job in flight that holds no context can
  // hold one, so a first read never waits for a recovery to end.
  localparam integer PAGES = JOBS - CONTEXTS;
  localparam integer PAGE_W = (PAGES > 1) ? $clog2(PAGES) : 1;

  input wire clk;
  input wire rst_n;

  input wire adm_valid;
  output wire adm_ready;
  input wire [TKN_JOB_W-1:0] adm_job;
  input wire [TKN_MASK_W-1:0] adm_mask;
  input wire adm_unsupported;
  input wire adm_auto;

  input wire first_push;
  output wire first_room;
  input wire [TKN_JOB_W-1:0] first_job;
  input wire [TAG_W-1:0] first_tag;
  input wire [TKN_MASK_W-1:0] first_mask;
  input wire [TKN_PTYPE_W-1:0] first_ptype;
  input wire [TKN_LUT_W-1:0] first_lut;
  input wire [31:0] reg_page_levels;
  input wire [31:0] reg_rr_split;

  input wire rsp_valid_s1;
  input wire rsp_hard_s1;
  input wire [TAG_W-1:0] rsp_tag_s1;
  input wire [TKN_JOB_W-1:0] rsp_job_s1;
  input wire [TKN_MASK_W-1:0] rsp_mask_s1;
  input wire [TKN_MASK_W-1:0] rsp_dlv_s1;
  input wire [TKN_MASK_W-1:0] rsp_marked_s1;
  input wire [TKN_JOB_W-1:0] rsp_job_next;
  output wire rsp_stall;
  output wire [BATCH_CNT_W-1:0] bat_fill_next;

  output wire rep_valid;
  input wire rep_ready;
  output wire [TKN_JOB_W-1:0] rep_job;
  output wire [TKN_MASK_W-1:0] rep_mask;
  output wire rep_hard;
  input wire [TAG_W-1:0] rep_tag;

  input wire res_valid;
  input wire [TKN_RES_W-1:0] res_kind;
  input wire [TKN_JOB_W-1:0] res_job;
  input wire [TKN_CW_W-1:0] res_cw;
  input wire [TKN_CODE_W-1:0] res_code;
  input wire [TKN_ITER_W-1:0] res_iters;
  input wire [TKN_CORR_W-1:0] res_corr;
  input wire res_decoded;
  input wire res_bus_err;
  input wire [TKN_WEIGHT_W-1:0] res_weight;
  input wire [TKN_ONES_W-1:0] res_ones;
  output wire [CPL_W-1:0] res_record;
  output wire res_cpl_valid;
  input wire res_take;
  output wire res_done;

  output wire mv_valid;
  input wire mv_push;
  input wire mv_take;
  output wire [TKN_JOB_W-1:0] mv_job;
  output wire [TKN_LUT_W-1:0] mv_lut;
  output wire [RF_W-1:0] mv_results;
  output wire [RS_W-1:0] mv_set;

  output wire bat_valid;
  input wire bat_take;
  output wire [CPL_W-1:0] bat_record;
  output wire hard_busy;

  // First-step state per job and codeword
  wire [JOB_W-1:0] rrs_adm_idx;
  wire [JOB_W-1:0] rrs_rsp_idx;
  wire [JOB_W-1:0] rrs_next_idx;
  wire [JOB_W-1:0] rrs_rep_idx;
  wire [JOB_W-1:0] rrs_res_idx;
  wire [JOB_W-1:0] rrs_mv_idx;
  wire [JOB_W-1:0] rrs_bat_idx;
  reg [STEP_BITS-1:0] rrs_step_repeat;
  reg [STEP_BITS-1:0] rrs_step_failed;

  wire rrs_rsp_here;
  wire [TKN_MASK_W-1:0] rrs_rsp_missing;
  reg [TKN_MASK_W-1:0] rrs_rsp_repeat_used;
  reg [TKN_MASK_W-1:0] rrs_rsp_repeat_next;
  wire rrs_adm_take;
  wire [TKN_MASK_W-1:0] rrs_rsp_again;
  wire [TKN_MASK_W-1:0] rrs_rsp_given_up;
  wire [TKN_MASK_W-1:0] rrs_rsp_unmarked;
  wire rrs_rsp_may_give_up;
  wire rrs_rsp_may_repeat;
  wire rrs_rsp_go;

  wire rrs_repeat_in_valid;
  wire rrs_repeat_in_ready;
  wire [REPEAT_W-1:0] rrs_repeat_in_data;
  wire [REPEAT_W-1:0] rrs_repeat_out_data;
  wire [REPEAT_CNT_W-1:0] rrs_repeat_count;
  wire rrs_batch_in_valid;
  wire rrs_batch_in_ready;
  wire [BATCH_W-1:0] rrs_batch_in_data;
  wire rrs_batch_out_valid;
  wire rrs_batch_out_ready;
  wire [BATCH_W-1:0] rrs_batch_out_data;
  wire [BATCH_CNT_W-1:0] rrs_batch_count;
  wire rrs_batch_push;
  wire rrs_batch_pop;
  wire rrs_batch_room;

  wire rrs_batch_given_up;
  wire [TKN_JOB_W-1:0] rrs_batch_job;
  wire [TKN_MASK_W-1:0] rrs_batch_mask;
  reg [TKN_MASK_W-1:0] rrs_batch_done;
  wire [TKN_MASK_W-1:0] rrs_batch_left;
  reg [TKN_CW_W-1:0] rrs_batch_cw;
  wire [TKN_MASK_W-1:0] rrs_batch_left_after;
  wire rrs_bat_repeat;
  wire [TKN_FL_W-1:0] rrs_bat_flags;
  wire [TKN_READS_W-1:0] rrs_bat_reads;

  wire rrs_res_success;
  wire rrs_res_repeat;
  wire rrs_res_failed;
  reg [3:0] rrs_res_status;
  wire [TKN_FL_W-1:0] rrs_res_flags;
  wire [1:0] rrs_res_decoder;
  wire [TKN_CORR_W-1:0] rrs_res_corr_out;
  wire [TKN_CODE_W-1:0] rrs_res_code_out;

  // Jobs with policy auto, and the first-step entries of their pages
  reg [JOBS-1:0] rrs_job_auto;
  reg rrs_rsp_auto;
  wire rrs_rsp_auto_next;
  reg [PAGES-1:0] rrs_page_valid;
  reg [PAGES-1:0] rrs_page_wait;
  reg [PAGES-1:0] rrs_page_sent;
  reg [PAGES*PAGES-1:0] rrs_page_older;
  reg [TKN_JOB_W-1:0] rrs_page_job[0:PAGES-1];
  reg [TAG_W-1:0] rrs_page_tag[0:PAGES-1];
  reg [TKN_PTYPE_W-1:0] rrs_page_ptype[0:PAGES-1];
  reg [TKN_LUT_W-1:0] rrs_page_lut[0:PAGES-1];
  reg [TKN_MASK_W-1:0] rrs_page_pend[0:PAGES-1];
  reg [TKN_MASK_W-1:0] rrs_page_fail[0:PAGES-1];
  reg [TKN_MASK_W-1:0] rrs_page_crcmis[0:PAGES-1];
  reg [TKN_MASK_W-1:0] rrs_page_bf[0:PAGES-1];
  reg [TKN_MASK_W-1:0] rrs_page_known[0:PAGES-1];
  reg [TKN_CWS*TKN_ITER_W-1:0] rrs_page_iters[0:PAGES-1];
  reg [TKN_CWS*TKN_WEIGHT_W-1:0] rrs_page_weight[0:PAGES-1];
  reg [TKN_CWS*TKN_ONES_W-1:0] rrs_page_ones[0:PAGES-1];
  reg [RS_W-1:0] rrs_page_set[0:PAGES-1];

  reg [PAGES-1:0] rrs_page_over;
  reg [PAGES-1:0] rrs_page_clean;
  reg [PAGES-1:0] rrs_page_ready;
  reg [PAGES-1:0] rrs_ready_q;
  reg [PAGES-1:0] rrs_page_first;
  reg [PAGES-1:0] rrs_page_free_hot;
  reg [PAGES-1:0] rrs_rsp_hot;
  reg [PAGES-1:0] rrs_res_hot;
  reg [PAGES-1:0] rrs_rep_hot;
  reg rrs_mv_held;
  reg [PAGE_W-1:0] rrs_mv_held_page;
  reg [PAGE_W-1:0] rrs_mv_pick;
  reg rrs_page_free_found;
  reg rrs_rsp_page_hit;
  reg [PAGE_W-1:0] rrs_rsp_page;
  reg rrs_res_page_hit;
  reg [PAGE_W-1:0] rrs_res_page;
  reg rrs_rep_page_hit;
  reg [PAGE_W-1:0] rrs_rep_page;
  reg rrs_mv_found;
  reg [PAGE_W-1:0] rrs_mv_page;
  wire rrs_rsp_page_go;
  wire rrs_res_auto;
  wire rrs_res_keep;
  wire rrs_res_page_go;
  wire rrs_rep_page_go;
  wire [TKN_MASK_W-1:0] rrs_res_cw_bit;
  wire [TKN_PTYPE_W-1:0] rrs_rsp_ptype;
  wire [RS_W-1:0] rrs_rsp_set;
  wire [TKN_MASK_W-1:0] rrs_mv_known;
  reg [TKN_CWS*TKN_ITER_W-1:0] rrs_mv_iters;

  integer index;
  integer batch_index;
  integer step_index;
  integer page_index;
  integer older_index;
  integer state_index;
  integer ready_index;
  integer data_index;
  integer find_index;
  integer iter_index;

  // Index the per-job state with the low bits of each job id
  assign rrs_adm_idx = adm_job[JOB_W-1:0];
  assign rrs_rsp_idx = rsp_job_s1[JOB_W-1:0];
  assign rrs_next_idx = rsp_job_next[JOB_W-1:0];
  assign rrs_rep_idx = rep_job[JOB_W-1:0];
  assign rrs_res_idx = res_job[JOB_W-1:0];
  assign rrs_mv_idx = mv_job[JOB_W-1:0];
  assign rrs_bat_idx = rrs_batch_job[JOB_W-1:0];

  // Codewords of the read that must be read again or given up
  assign rrs_rsp_here = rsp_valid_s1 && rsp_hard_s1;
  assign rrs_rsp_missing = rsp_mask_s1 & ~rsp_dlv_s1;

  // Register the repeat bits of the response's job with its tag, so that the
  // job decode stays off s_rsp_ready; this cycle's writes are forwarded
  assign rrs_adm_take = adm_valid && adm_ready;

  always @(*) begin
    for (index = 0; index < TKN_CWS; index = index + 1) begin
      rrs_rsp_repeat_next[index] =
          (rrs_step_repeat[{rrs_next_idx, index[TKN_CW_W-1:0]}] ||
           (rrs_rsp_go && (rsp_job_s1 == rsp_job_next) && rrs_rsp_again[index])) &&
          !(rrs_adm_take && (adm_job == rsp_job_next));
    end
  end

  assign rrs_rsp_auto_next = (rrs_adm_take && (adm_job == rsp_job_next)) ? adm_auto : rrs_job_auto[rrs_next_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_rsp_repeat_used <= {TKN_MASK_W{1'b0}};
      rrs_rsp_auto <= 1'b0;
    end else begin
      rrs_rsp_repeat_used <= rrs_rsp_repeat_next;
      rrs_rsp_auto <= rrs_rsp_auto_next;
    end
  end

  assign rrs_rsp_again = rrs_rsp_missing & ~rrs_rsp_repeat_used;
  assign rrs_rsp_given_up = rrs_rsp_missing & rrs_rsp_repeat_used;

  // Stall on the queue that an unmarked codeword of the read needs. Only marks
  // registered before this cycle count, so that no delivery mark reaches
  // s_rsp_ready. The request port keeps a response that may give a codeword
  // up off the port while the queue is full, so this stall only guards it.
  assign rrs_rsp_unmarked = rsp_mask_s1 & ~rsp_marked_s1;
  assign rrs_rsp_may_give_up = !rrs_rsp_auto && (|(rrs_rsp_unmarked & rrs_rsp_repeat_used));
  assign rrs_rsp_may_repeat = |(rrs_rsp_unmarked & ~rrs_rsp_repeat_used);
  assign rsp_stall = rrs_rsp_here &&
      ((rrs_rsp_may_give_up && !rrs_batch_in_ready) || (rrs_rsp_may_repeat && !rrs_repeat_in_ready));
  assign rrs_rsp_go = rrs_rsp_here && !rsp_stall;

  // Admission waits while the queue is full or a response may push it in the
  // same cycle. The entry above TKN_BATCH_HOLD takes a response that the port let
  // in while an unsupported job was admitted in that cycle.
  assign rrs_batch_room = (rrs_batch_count < BATCH_HOLD_FILL);
  assign adm_ready = rrs_batch_room && !rrs_rsp_here;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_step_repeat <= {STEP_BITS{1'b0}};
      rrs_step_failed <= {STEP_BITS{1'b0}};
    end else begin
      if (rrs_rsp_go) begin
        for (step_index = 0; step_index < TKN_CWS; step_index = step_index + 1) begin
          if (rrs_rsp_again[step_index]) begin
            rrs_step_repeat[{rrs_rsp_idx, step_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
          if (rrs_rsp_missing[step_index]) begin
            rrs_step_failed[{rrs_rsp_idx, step_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
        end
      end
      if (rrs_adm_take) begin
        for (step_index = 0; step_index < TKN_CWS; step_index = step_index + 1) begin
          rrs_step_repeat[{rrs_adm_idx, step_index[TKN_CW_W-1:0]}] <= 1'b0;
          rrs_step_failed[{rrs_adm_idx, step_index[TKN_CW_W-1:0]}] <= 1'b0;
        end
      end
    end
  end

  // Repeats, one request per response
  assign rrs_repeat_in_valid = rrs_rsp_go && (|rrs_rsp_again);
  assign rrs_repeat_in_data  = {rsp_job_s1, rrs_rsp_again};

  tkn_fifo #(
      .WIDTH(REPEAT_W),
      .DEPTH(REPEAT_DEPTH)
  ) u_repeat_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_repeat_in_valid),
      .in_ready (rrs_repeat_in_ready),
      .in_data  (rrs_repeat_in_data),
      .out_valid(rep_valid),
      .out_ready(rep_ready),
      .out_data (rrs_repeat_out_data),
      .count    (rrs_repeat_count)
  );

  assign rep_job = rrs_repeat_out_data[REPEAT_W-1:TKN_MASK_W];
  assign rep_mask = rrs_repeat_out_data[TKN_MASK_W-1:0];
  assign rep_hard = !rrs_job_auto[rrs_rep_idx];

  // Codewords completed without a decode: unsupported jobs and given-up reads
  assign rrs_batch_in_valid = (adm_valid && adm_ready && adm_unsupported) ||
      (rrs_rsp_go && !rrs_rsp_auto && (|rrs_rsp_given_up));
  assign rrs_batch_in_data = (adm_valid && adm_ready && adm_unsupported) ?
      {1'b0, adm_job, adm_mask} : {1'b1, rsp_job_s1, rrs_rsp_given_up};

  tkn_fifo #(
      .WIDTH(BATCH_W),
      .DEPTH(BATCH_DEPTH)
  ) u_batch_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rrs_batch_in_valid),
      .in_ready (rrs_batch_in_ready),
      .in_data  (rrs_batch_in_data),
      .out_valid(rrs_batch_out_valid),
      .out_ready(rrs_batch_out_ready),
      .out_data (rrs_batch_out_data),
      .count    (rrs_batch_count)
  );

  // Fill after this cycle, for the response port's hold
  assign rrs_batch_push = rrs_batch_in_valid && rrs_batch_in_ready;
  assign rrs_batch_pop = rrs_batch_out_valid && rrs_batch_out_ready;
  assign bat_fill_next = rrs_batch_count + {{(BATCH_CNT_W - 1) {1'b0}}, rrs_batch_push} -
      {{(BATCH_CNT_W - 1) {1'b0}}, rrs_batch_pop};

  // Walk the batch mask, lowest codeword first
  assign rrs_batch_given_up = rrs_batch_out_data[BATCH_W-1];
  assign rrs_batch_job = rrs_batch_out_data[BATCH_W-2:TKN_MASK_W];
  assign rrs_batch_mask = rrs_batch_out_data[TKN_MASK_W-1:0];
  assign rrs_batch_left = rrs_batch_mask & ~rrs_batch_done;

  always @(*) begin
    rrs_batch_cw = {TKN_CW_W{1'b0}};
    for (batch_index = TKN_CWS - 1; batch_index >= 0; batch_index = batch_index - 1) begin
      if (rrs_batch_left[batch_index]) begin
        rrs_batch_cw = batch_index[TKN_CW_W-1:0];
      end
    end
  end

  assign rrs_batch_left_after = rrs_batch_left & ~(8'd1 << rrs_batch_cw);
  assign rrs_batch_out_ready  = bat_take && (rrs_batch_left_after == {TKN_MASK_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_batch_done <= {TKN_MASK_W{1'b0}};
    end else if (bat_take) begin
      if (rrs_batch_out_ready) begin
        rrs_batch_done <= {TKN_MASK_W{1'b0}};
      end else begin
        rrs_batch_done <= rrs_batch_done | (8'd1 << rrs_batch_cw);
      end
    end
  end

  assign bat_valid = rrs_batch_out_valid;
  assign rrs_bat_repeat = rrs_step_repeat[{rrs_bat_idx, rrs_batch_cw}];
  assign rrs_bat_flags = rrs_batch_given_up ? (5'd1 << TKN_FL_READ_FAIL) : (5'd1 << TKN_FL_UNSUPPORTED);
  assign rrs_bat_reads = !rrs_batch_given_up ? READS_NONE : (rrs_bat_repeat ? READS_REPEAT : READS_FIRST);
  assign bat_record = {
    rrs_batch_job,
    rrs_batch_cw,
    TKN_ST_UNCORR,
    rrs_bat_flags,
    TKN_DEC_NONE,
    {TKN_CORR_W{1'b0}},
    {TKN_ITER_W{1'b0}},
    rrs_bat_reads,
    TKN_CODE_NONE,
    {TKN_OFFSETS_W{1'b0}}
  };

  // Status of a decoded or erased codeword
  assign rrs_res_success = (res_kind == TKN_RES_WRITTEN) || (res_kind == TKN_RES_ERASED);
  assign rrs_res_repeat = rrs_step_repeat[{rrs_res_idx, res_cw}];
  assign rrs_res_failed = rrs_step_failed[{rrs_res_idx, res_cw}];

  always @(*) begin
    case (res_kind)
      TKN_RES_WRITTEN: rrs_res_status = res_decoded ? TKN_ST_CORRECTED : TKN_ST_CLEAN;
      TKN_RES_ERASED: rrs_res_status = TKN_ST_ERASED;
      TKN_RES_DEC_FAIL: rrs_res_status = TKN_ST_UNCORR;
      default: rrs_res_status = TKN_ST_CRC_MISMATCH;
    endcase
  end

  assign rrs_res_flags = {
    {(TKN_FL_W - 2) {1'b0}}, res_bus_err, (!rrs_res_success && rrs_res_failed)
  };
  assign rrs_res_decoder = res_decoded ? TKN_DEC_BF : TKN_DEC_NONE;
  assign rrs_res_corr_out = (res_kind == TKN_RES_WRITTEN) ? res_corr : {TKN_CORR_W{1'b0}};
  assign rrs_res_code_out = rrs_res_success ? res_code : TKN_CODE_NONE;
  assign res_record = {
    res_job,
    res_cw,
    rrs_res_status,
    rrs_res_flags,
    rrs_res_decoder,
    rrs_res_corr_out,
    res_iters,
    rrs_res_repeat ? READS_REPEAT : READS_FIRST,
    rrs_res_code_out,
    {TKN_OFFSETS_W{1'b0}}
  };

  // Failing outcomes of an auto page's first step are kept, not completed
  assign rrs_res_auto = rrs_job_auto[rrs_res_idx];
  assign rrs_res_keep = res_valid && rrs_res_auto && !rrs_res_success;
  assign res_cpl_valid = res_valid && !rrs_res_keep;
  assign res_done = res_take || rrs_res_keep;

  // Policy of every admitted job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_job_auto <= {JOBS{1'b0}};
    end else if (rrs_adm_take) begin
      rrs_job_auto[rrs_adm_idx] <= adm_auto;
    end
  end

  // Entry states: first step over, clean, ready for a context, and the ready entry
  // whose first read is the oldest. Entries still in their first step are left out,
  // so they hold back no later page.
  always @(*) begin
    for (state_index = 0; state_index < PAGES; state_index = state_index + 1) begin
      rrs_page_over[state_index] = rrs_page_valid[state_index] && !rrs_page_wait[state_index] &&
          (rrs_page_pend[state_index] == {TKN_MASK_W{1'b0}});
      rrs_page_clean[state_index] = rrs_page_valid[state_index] &&
          (rrs_page_pend[state_index] == {TKN_MASK_W{1'b0}}) && (rrs_page_fail[state_index] == {TKN_MASK_W{1'b0}});
      rrs_page_ready[state_index] = rrs_page_over[state_index] &&
          (rrs_page_fail[state_index] != {TKN_MASK_W{1'b0}});
    end
    for (state_index = 0; state_index < PAGES; state_index = state_index + 1) begin
      rrs_page_first[state_index] = rrs_ready_q[state_index] && rrs_page_valid[state_index] &&
          !(|(rrs_page_older[state_index*PAGES+:PAGES] & rrs_ready_q));
    end
  end

  // Register readiness, so that the choice of a page for a context starts from flops.
  // An entry stays ready until its context takes it, so the choice comes one cycle
  // later in the same order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_ready_q <= {PAGES{1'b0}};
    end else begin
      for (ready_index = 0; ready_index < PAGES; ready_index = ready_index + 1) begin
        rrs_ready_q[ready_index] <= rrs_page_ready[ready_index] &&
            !(mv_take && (rrs_mv_page == ready_index[PAGE_W-1:0]));
      end
    end
  end

  // Entry of a response by its tag, of an outcome by its job and pending codeword, of a
  // repeat by its job. A tag is compared only while the entry's read is out, because
  // the tag is free again once its response is taken. Each match hits one entry at
  // most, and so does the oldest ready entry, so their indices are ORed, not searched
  // in order. The free entry is the lowest one, from the valid flops alone.
  always @(*) begin
    for (find_index = 0; find_index < PAGES; find_index = find_index + 1) begin
      rrs_rsp_hot[find_index] = rrs_page_valid[find_index] && rrs_page_sent[find_index] &&
          (rrs_page_tag[find_index] == rsp_tag_s1);
      rrs_res_hot[find_index] = rrs_page_valid[find_index] && (rrs_page_job[find_index] == res_job) &&
          rrs_page_pend[find_index][res_cw];
      rrs_rep_hot[find_index] = rrs_page_valid[find_index] && rrs_page_wait[find_index] &&
          !rrs_page_sent[find_index] && (rrs_page_job[find_index] == rep_job);
    end
    rrs_page_free_hot = ~rrs_page_valid & (rrs_page_valid + 1'b1);
    rrs_page_free_found = |rrs_page_free_hot;
    rrs_rsp_page_hit = |rrs_rsp_hot;
    rrs_res_page_hit = |rrs_res_hot;
    rrs_rep_page_hit = |rrs_rep_hot;
    rrs_mv_found = |rrs_page_first;
    rrs_rsp_page = {PAGE_W{1'b0}};
    rrs_res_page = {PAGE_W{1'b0}};
    rrs_rep_page = {PAGE_W{1'b0}};
    rrs_mv_pick = {PAGE_W{1'b0}};
    for (find_index = 0; find_index < PAGES; find_index = find_index + 1) begin
      rrs_rsp_page = rrs_rsp_page | ({PAGE_W{rrs_rsp_hot[find_index]}} & find_index[PAGE_W-1:0]);
      rrs_res_page = rrs_res_page | ({PAGE_W{rrs_res_hot[find_index]}} & find_index[PAGE_W-1:0]);
      rrs_rep_page = rrs_rep_page | ({PAGE_W{rrs_rep_hot[find_index]}} & find_index[PAGE_W-1:0]);
      rrs_mv_pick = rrs_mv_pick | ({PAGE_W{rrs_page_first[find_index]}} & find_index[PAGE_W-1:0]);
    end
  end

  assign first_room = rrs_page_free_found;
  assign rrs_rsp_page_go = rrs_rsp_go && rrs_rsp_auto && rrs_rsp_page_hit;
  assign rrs_res_page_go = res_valid && rrs_res_auto && res_done && rrs_res_page_hit;
  assign rrs_rep_page_go = rep_valid && rep_ready && rrs_rep_page_hit;
  assign rrs_res_cw_bit = 8'd1 << res_cw;

  // Settings at the response, which the page's tracking step takes
  assign rrs_rsp_ptype = rrs_page_ptype[rrs_rsp_page];
  assign rrs_rsp_set = {
    reg_page_levels[rrs_rsp_ptype*8+:TKN_LEVELS],
    reg_rr_split[TKN_RRS_TRACK_EN],
    reg_rr_split[TKN_RRS_STEP_LSB+:TKN_OFS_W],
    reg_rr_split[TKN_RRS_PROBES_LSB+:3] == 3'd4,
    reg_rr_split[TKN_RRS_RETRY_MAX_LSB+:4]
  };

  // Entry control: taken at the first read, freed clean or at the context's allocation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_page_valid <= {PAGES{1'b0}};
      rrs_page_wait  <= {PAGES{1'b0}};
      rrs_page_sent  <= {PAGES{1'b0}};
      rrs_page_older <= {(PAGES * PAGES) {1'b0}};
      for (page_index = 0; page_index < PAGES; page_index = page_index + 1) begin
        rrs_page_job[page_index]    <= {TKN_JOB_W{1'b0}};
        rrs_page_tag[page_index]    <= {TAG_W{1'b0}};
        rrs_page_pend[page_index]   <= {TKN_MASK_W{1'b0}};
        rrs_page_fail[page_index]   <= {TKN_MASK_W{1'b0}};
        rrs_page_crcmis[page_index] <= {TKN_MASK_W{1'b0}};
        rrs_page_bf[page_index]     <= {TKN_MASK_W{1'b0}};
        rrs_page_known[page_index]  <= {TKN_MASK_W{1'b0}};
      end
    end else begin
      for (page_index = 0; page_index < PAGES; page_index = page_index + 1) begin
        if (rrs_page_clean[page_index]) begin
          rrs_page_valid[page_index] <= 1'b0;
        end
      end
      if (mv_take) begin
        rrs_page_valid[rrs_mv_page] <= 1'b0;
      end
      if (rrs_rsp_page_go) begin
        rrs_page_wait[rrs_rsp_page] <= |rrs_rsp_again;
        rrs_page_sent[rrs_rsp_page] <= 1'b0;
        rrs_page_pend[rrs_rsp_page] <= rrs_page_pend[rrs_rsp_page] & ~rrs_rsp_given_up &
            ~((rrs_res_page_go && (rrs_res_page == rrs_rsp_page)) ? rrs_res_cw_bit : {TKN_MASK_W{1'b0}});
        rrs_page_fail[rrs_rsp_page] <= rrs_page_fail[rrs_rsp_page] | rrs_rsp_given_up |
            ((rrs_res_keep && rrs_res_page_go && (rrs_res_page == rrs_rsp_page)) ? rrs_res_cw_bit :
             {TKN_MASK_W{1'b0}});
      end
      if (rrs_res_page_go && !(rrs_rsp_page_go && (rrs_res_page == rrs_rsp_page))) begin
        rrs_page_pend[rrs_res_page] <= rrs_page_pend[rrs_res_page] & ~rrs_res_cw_bit;
        if (rrs_res_keep) begin
          rrs_page_fail[rrs_res_page] <= rrs_page_fail[rrs_res_page] | rrs_res_cw_bit;
        end
      end
      if (rrs_res_page_go && rrs_res_keep) begin
        rrs_page_known[rrs_res_page] <= rrs_page_known[rrs_res_page] | rrs_res_cw_bit;
        rrs_page_crcmis[rrs_res_page] <= (res_kind == TKN_RES_CRC_FAIL) ?
            (rrs_page_crcmis[rrs_res_page] | rrs_res_cw_bit) : rrs_page_crcmis[rrs_res_page];
        rrs_page_bf[rrs_res_page] <= res_decoded ? (rrs_page_bf[rrs_res_page] | rrs_res_cw_bit) :
            (rrs_page_bf[rrs_res_page] & ~rrs_res_cw_bit);
      end
      if (rrs_rep_page_go) begin
        rrs_page_tag[rrs_rep_page]  <= rep_tag;
        rrs_page_sent[rrs_rep_page] <= 1'b1;
      end
      // Take the free entry with an enable of its own, so that the push fans out to one
      // gate per entry rather than to every bit of the table
      for (page_index = 0; page_index < PAGES; page_index = page_index + 1) begin
        if (first_push && rrs_page_free_hot[page_index]) begin
          rrs_page_valid[page_index]  <= 1'b1;
          rrs_page_wait[page_index]   <= 1'b1;
          rrs_page_sent[page_index]   <= 1'b1;
          rrs_page_job[page_index]    <= first_job;
          rrs_page_tag[page_index]    <= first_tag;
          rrs_page_pend[page_index]   <= first_mask;
          rrs_page_fail[page_index]   <= {TKN_MASK_W{1'b0}};
          rrs_page_crcmis[page_index] <= {TKN_MASK_W{1'b0}};
          rrs_page_bf[page_index]     <= {TKN_MASK_W{1'b0}};
          rrs_page_known[page_index]  <= {TKN_MASK_W{1'b0}};
          for (older_index = 0; older_index < PAGES; older_index = older_index + 1) begin
            rrs_page_older[page_index*PAGES+older_index] <= rrs_page_valid[older_index];
            rrs_page_older[older_index*PAGES+page_index] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry data, written before the mask bit that makes it valid
  always @(posedge clk) begin
    for (data_index = 0; data_index < PAGES; data_index = data_index + 1) begin
      if (first_push && rrs_page_free_hot[data_index]) begin
        rrs_page_ptype[data_index] <= first_ptype;
        rrs_page_lut[data_index]   <= first_lut;
      end
    end
    if (rrs_rsp_page_go) begin
      rrs_page_set[rrs_rsp_page] <= rrs_rsp_set;
    end
    if (rrs_res_page_go && rrs_res_keep) begin
      rrs_page_iters[rrs_res_page][res_cw*TKN_ITER_W+:TKN_ITER_W] <= res_iters;
      rrs_page_weight[rrs_res_page][res_cw*TKN_WEIGHT_W+:TKN_WEIGHT_W] <= res_weight;
      rrs_page_ones[rrs_res_page][res_cw*TKN_ONES_W+:TKN_ONES_W] <= res_ones;
    end
  end

  // Hold the entry chosen at allocation until the context takes it, because an older
  // entry can become ready in between and its results are read at the take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_mv_held <= 1'b0;
      rrs_mv_held_page <= {PAGE_W{1'b0}};
    end else if (mv_push) begin
      rrs_mv_held <= 1'b1;
      rrs_mv_held_page <= rrs_mv_pick;
    end else if (mv_take) begin
      rrs_mv_held <= 1'b0;
    end
  end

  always @(*) begin
    rrs_mv_page = rrs_mv_held ? rrs_mv_held_page : rrs_mv_pick;
  end

  // Oldest ready entry goes to a context
  assign mv_valid = rrs_mv_found || rrs_mv_held;
  assign mv_job = rrs_page_job[rrs_mv_page];
  assign mv_lut = rrs_page_lut[rrs_mv_page];
  assign mv_set = rrs_page_set[rrs_mv_page];
  assign rrs_mv_known = rrs_page_known[rrs_mv_page];

  // A codeword given up without a decode has no iteration count
  always @(*) begin
    for (iter_index = 0; iter_index < TKN_CWS; iter_index = iter_index + 1) begin
      rrs_mv_iters[iter_index*TKN_ITER_W+:TKN_ITER_W] = rrs_mv_known[iter_index] ?
          rrs_page_iters[rrs_mv_page][iter_index*TKN_ITER_W+:TKN_ITER_W] : {TKN_ITER_W{1'b0}};
    end
  end

  assign mv_results = {
    rrs_page_ones[rrs_mv_page],
    rrs_page_weight[rrs_mv_page],
    rrs_mv_iters,
    rrs_step_repeat[rrs_mv_idx*TKN_CWS+:TKN_CWS],
    rrs_mv_known,
    rrs_page_bf[rrs_mv_page],
    rrs_page_crcmis[rrs_mv_page],
    rrs_step_failed[rrs_mv_idx*TKN_CWS+:TKN_CWS],
    rrs_page_fail[rrs_mv_page]
  };

  wire rrs_unused_counts;
  assign rrs_unused_counts = ^{rrs_repeat_count, rrs_batch_count};

  assign hard_busy = rep_valid || rrs_batch_out_valid || (|rrs_page_valid);

endmodule
