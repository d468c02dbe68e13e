// First step of hard jobs and codewords completed without a read
module tkn_rrs_hard (
    clk,
    rst_n,
    adm_valid,
    adm_ready,
    adm_job,
    adm_mask,
    adm_unsupported,
    rsp_valid_s1,
    rsp_hard_s1,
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
    res_valid,
    res_kind,
    res_job,
    res_cw,
    res_code,
    res_iters,
    res_corr,
    res_decoded,
    res_bus_err,
    res_record,
    bat_valid,
    bat_take,
    bat_record,
    hard_busy
);

  `include "tkn_defs.vh"

  // Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer REPEAT_DEPTH = TKN_TAGS;
  localparam integer REPEAT_W = TKN_JOB_W + TKN_MASK_W;
  localparam integer BATCH_DEPTH = TKN_BATCH_HOLD + 1;
  localparam integer BATCH_W = TKN_JOB_W + TKN_MASK_W + 1;
  localparam integer REPEAT_CNT_W = 6;
  localparam integer BATCH_CNT_W = TKN_BATCH_FILL_W;
  localparam [BATCH_CNT_W-1:0] BATCH_HOLD_FILL = TKN_BATCH_HOLD[BATCH_CNT_W-1:0];
  localparam integer STEP_BITS = TKN_JOBS * TKN_CWS;
  localparam [TKN_READS_W-1:0] READS_NONE = 5'd0;
  localparam [TKN_READS_W-1:0] READS_FIRST = 5'd1;
  localparam [TKN_READS_W-1:0] READS_REPEAT = 5'd2;

  input wire clk;
  input wire rst_n;

  input wire adm_valid;
  output wire adm_ready;
  input wire [TKN_JOB_W-1:0] adm_job;
  input wire [TKN_MASK_W-1:0] adm_mask;
  input wire adm_unsupported;

  input wire rsp_valid_s1;
  input wire rsp_hard_s1;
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

  input wire res_valid;
  input wire [TKN_RES_W-1:0] res_kind;
  input wire [TKN_JOB_W-1:0] res_job;
  input wire [TKN_CW_W-1:0] res_cw;
  input wire [TKN_CODE_W-1:0] res_code;
  input wire [TKN_ITER_W-1:0] res_iters;
  input wire [TKN_CORR_W-1:0] res_corr;
  input wire res_decoded;
  input wire res_bus_err;
  output wire [CPL_W-1:0] res_record;

  output wire bat_valid;
  input wire bat_take;
  output wire [CPL_W-1:0] bat_record;
  output wire hard_busy;

  // First-step state per job and codeword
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

  integer index;
  integer batch_index;
  integer step_index;

  // Codewords of the read that must be read again or given up
  assign rrs_rsp_here = rsp_valid_s1 && rsp_hard_s1;
  assign rrs_rsp_missing = rsp_mask_s1 & ~rsp_dlv_s1;

  // Register the repeat bits of the response's job with its tag, so that the
  // job decode stays off s_rsp_ready; this cycle's writes are forwarded
  assign rrs_adm_take = adm_valid && adm_ready;

  always @(*) begin
    for (index = 0; index < TKN_CWS; index = index + 1) begin
      rrs_rsp_repeat_next[index] =
          (rrs_step_repeat[{rsp_job_next, index[TKN_CW_W-1:0]}] ||
           (rrs_rsp_go && (rsp_job_s1 == rsp_job_next) && rrs_rsp_again[index])) &&
          !(rrs_adm_take && (adm_job == rsp_job_next));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_rsp_repeat_used <= {TKN_MASK_W{1'b0}};
    end else begin
      rrs_rsp_repeat_used <= rrs_rsp_repeat_next;
    end
  end

  assign rrs_rsp_again = rrs_rsp_missing & ~rrs_rsp_repeat_used;
  assign rrs_rsp_given_up = rrs_rsp_missing & rrs_rsp_repeat_used;

  // Stall on the queue that an unmarked codeword of the read needs. Only marks
  // registered before this cycle count, so that no delivery mark reaches
  // s_rsp_ready. The request port keeps a response that may give a codeword
  // up off the port while the queue is full, so this stall only guards it.
  assign rrs_rsp_unmarked = rsp_mask_s1 & ~rsp_marked_s1;
  assign rrs_rsp_may_give_up = |(rrs_rsp_unmarked & rrs_rsp_repeat_used);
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
            rrs_step_repeat[{rsp_job_s1, step_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
          if (rrs_rsp_missing[step_index]) begin
            rrs_step_failed[{rsp_job_s1, step_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
        end
      end
      if (adm_valid && adm_ready) begin
        for (step_index = 0; step_index < TKN_CWS; step_index = step_index + 1) begin
          rrs_step_repeat[{adm_job, step_index[TKN_CW_W-1:0]}] <= 1'b0;
          rrs_step_failed[{adm_job, step_index[TKN_CW_W-1:0]}] <= 1'b0;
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

  // Codewords completed without a decode: unsupported jobs and given-up reads
  assign rrs_batch_in_valid = (adm_valid && adm_ready && adm_unsupported) ||
      (rrs_rsp_go && (|rrs_rsp_given_up));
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
  assign rrs_bat_repeat = rrs_step_repeat[{rrs_batch_job, rrs_batch_cw}];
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
  assign rrs_res_repeat = rrs_step_repeat[{res_job, res_cw}];
  assign rrs_res_failed = rrs_step_failed[{res_job, res_cw}];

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

  wire rrs_unused_counts;
  assign rrs_unused_counts = ^{rrs_repeat_count, rrs_batch_count, res_valid};

  assign hard_busy = rep_valid || rrs_batch_out_valid;

endmodule
