// Recovery sequencer unit testbench

module tb_rrs #(
    parameter int TB_SOFT     = 1,
    parameter int TB_RLT      = 1,
    parameter int TB_CONTEXTS = 8,
    parameter int TB_JOBS     = 32,
    parameter int TB_TAGS     = 32
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  localparam int CLK_HALF = 5;
  localparam int CASE_CYCLES = 200000;
  localparam int MAX_ERRORS_SHOWN = 12;
  localparam logic [7:0] CODE_FIRST = 8'd17;

  typedef struct {
    int job;
    logic [TKN_MASK_W-1:0] mask;
  } request_t;

  typedef struct {
    logic [3:0] status;
    logic [TKN_FL_W-1:0] flags;
    logic [1:0] decoder;
    logic [TKN_CORR_W-1:0] corr;
    logic [TKN_ITER_W-1:0] iters;
    logic [TKN_READS_W-1:0] reads;
    logic [TKN_CODE_W-1:0] code;
    logic [TKN_OFFSETS_W-1:0] offsets;
  } record_t;

  typedef struct {
    int job;
    int cw;
    int tag;
    int wait_cycles;
  } delivered_t;

  // A job's plan for its repeat read (-1 by the knobs) and the group that gates its responses
  typedef struct {
    int policy;
    bit write;
    logic [TKN_MASK_W-1:0] mask;
    int repeat_fail;
    int repeat_late;
    int group;
  } admission_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  always #CLK_HALF clk = ~clk;

  // Admission
  logic reg_rrs_job_valid;
  wire rrs_reg_job_ready;
  logic [TKN_JOB_W-1:0] reg_rrs_job_id;
  logic reg_rrs_job_write;
  logic [TKN_DIE_W-1:0] reg_rrs_job_die;
  logic [TKN_ROW_W-1:0] reg_rrs_job_row;
  logic [TKN_PTYPE_W-1:0] reg_rrs_job_ptype;
  logic [TKN_MASK_W-1:0] reg_rrs_job_mask;
  logic [TKN_POLICY_W-1:0] reg_rrs_job_policy;
  logic [TKN_LUT_W-1:0] reg_rrs_job_lut;

  // Job table stand-in
  wire [TKN_JOB_W-1:0] rrs_jt_id;
  logic [TKN_DIE_W-1:0] table_die[TB_JOBS];
  logic [TKN_ROW_W-1:0] table_row[TB_JOBS];
  logic [TKN_PTYPE_W-1:0] table_ptype[TB_JOBS];
  logic [TKN_MASK_W-1:0] table_mask[TB_JOBS];
  logic [TKN_POLICY_W-1:0] table_policy[TB_JOBS];
  logic [TKN_DIE_W-1:0] jt_rrs_die;
  logic [TKN_ROW_W-1:0] jt_rrs_row;
  logic [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  logic [TKN_MASK_W-1:0] jt_rrs_mask;
  logic [TKN_POLICY_W-1:0] jt_rrs_policy;

  // Registered read of the job table: the fields of an id in the cycle after it
  always @(posedge clk) begin
    jt_rrs_die    <= table_die[int'(rrs_jt_id)];
    jt_rrs_row    <= table_row[int'(rrs_jt_id)];
    jt_rrs_ptype  <= table_ptype[int'(rrs_jt_id)];
    jt_rrs_mask   <= table_mask[int'(rrs_jt_id)];
    jt_rrs_policy <= table_policy[int'(rrs_jt_id)];
  end

  // Channel request and response
  wire m_req_valid;
  logic m_req_ready;
  wire [TKN_TAG_W-1:0] m_req_tag;
  wire [1:0] m_req_op;
  wire [TKN_DIE_W-1:0] m_req_die;
  wire [TKN_ROW_W-1:0] m_req_row;
  wire [TKN_PTYPE_W-1:0] m_req_ptype;
  wire [TKN_OFFSETS_W-1:0] m_req_offsets;
  wire [1:0] m_req_sense;
  wire [TKN_MASK_W-1:0] m_req_mask;
  logic s_rsp_valid;
  wire s_rsp_ready;
  logic [TKN_TAG_W-1:0] s_rsp_tag;
  logic s_rsp_fail;

  // Tag lookup and delivery marks
  logic [TKN_TAG_W-1:0] ing_rrs_tag;
  wire rrs_ing_tag_valid;
  wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  wire [TKN_CODE_W-1:0] rrs_ing_tag_code;
  wire [1:0] rrs_ing_tag_sense;
  logic ing_rrs_dlv_valid;
  logic [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  logic [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  // Outcomes
  logic out_rrs_res_valid;
  wire rrs_out_res_ready;
  logic [TKN_RES_W-1:0] out_rrs_res_kind;
  logic [TKN_JOB_W-1:0] out_rrs_res_job;
  logic [TKN_CW_W-1:0] out_rrs_res_cw;
  logic [TKN_TAG_W-1:0] out_rrs_res_tag;
  logic [TKN_CODE_W-1:0] out_rrs_res_code;
  logic [TKN_ITER_W-1:0] out_rrs_res_iters;
  logic [TKN_CORR_W-1:0] out_rrs_res_corr;
  logic out_rrs_res_decoded;
  logic out_rrs_res_bus_err;
  logic [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  logic [TKN_ONES_W-1:0] out_rrs_res_ones;

  // Completions and activity
  wire rrs_reg_cpl_valid;
  logic reg_rrs_cpl_ready;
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
  wire rrs_reg_busy;
  wire [3:0] rrs_reg_rctx_busy;
  wire rrs_read_sent;
  wire rrs_read_fail;

  // Tables and settings. The retry table stands in for tkn_reg: a commit written by a
  // case is held pending until the sequencer takes it, and entries are read through a
  // registered port.
  logic [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  logic reg_retry_commit;
  logic [TKN_RETRY_ALL_W-1:0] retry_shadow;
  logic reg_retry_commit_pending;
  logic [TKN_OFFSETS_W-1:0] reg_retry_rd_data;
  wire rrs_retry_rd_en;
  wire [3:0] rrs_retry_rd_idx;
  wire rrs_retry_commit_take;
  bit commit_request;
  logic [TKN_RETRY_ALL_W-1:0] commit_request_table;
  longint commit_pending_since;
  int commit_wait_max;
  int commits_taken;
  logic reg_rlt_flush;
  logic [TKN_DIE_W-1:0] reg_rlt_flush_die;
  logic [31:0] reg_rr_split;
  logic [31:0] reg_page_levels;
  logic [31:0] reg_soft_delta;
  wire [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned = u_dut.rrs_reg_learned;
  logic [TKN_DIE_W:0] reg_rrs_learned_idx;
  wire [31:0] rrs_reg_learned_data;

  // Tracking cache
  wire rrs_rlt_lu_valid;
  logic rlt_rrs_lu_ready;
  wire [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  wire [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  logic rlt_rrs_lu_resp;
  logic rlt_rrs_lu_hit;
  logic [TKN_RLT_CODE_W-1:0] rlt_rrs_lu_code;
  wire rrs_rlt_up_valid;
  logic rlt_rrs_up_ready;
  wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  wire [TKN_RLT_CODE_W-1:0] rrs_rlt_up_code;

  // Write path
  wire rrs_enc_valid;
  logic enc_rrs_ready;
  wire [TKN_JOB_W-1:0] rrs_enc_job;
  wire [TKN_TAG_W-1:0] rrs_enc_tag;
  wire [TKN_ROW_W-1:0] rrs_enc_row;
  logic enc_rrs_done_valid;
  logic [TKN_JOB_W-1:0] enc_rrs_done_job;
  logic [TKN_MASK_W-1:0] enc_rrs_done_bad;

  // Soft working set, conversion and read-back
  wire rrs_cbm_sws_valid;
  logic cbm_rrs_sws_ready;
  wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  wire rrs_cbm_sws_release;
  wire rrs_sfb_conv_valid;
  logic sfb_rrs_conv_ready;
  wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  logic sfb_rrs_rb_valid;
  logic [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  logic sfb_rrs_rb_missing;
  logic ing_sfb_start;
  logic ing_sfb_end;
  logic ing_rrs_soft_busy;
  logic out_rrs_res_soft;
  wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;

  tkn_rrs #(
      .TKN_SOFT(TB_SOFT),
      .TKN_RLT (TB_RLT),
      .CONTEXTS(TB_CONTEXTS),
      .JOBS    (TB_JOBS),
      .TAGS    (TB_TAGS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .rlt_rrs_lu_code    (rlt_rrs_lu_code),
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

  // Case knobs, in percent per cycle or per event
  string case_name = "";
  int p_job;
  int p_req_ready;
  int p_rsp;
  int p_dlv;
  int p_res;
  int p_cpl_ready;
  int p_fail;
  int p_undeliver;
  int p_late;
  int p_supported;
  int rsp_groups;
  bit hold_rsp;
  int release_rsp;
  bit strict_lookup;
  bit sweep_lookup;
  int sweep_tag = 0;

  // Case results
  int errors = 0;
  int case_errors = 0;
  int passed = 0;
  int failed = 0;

  // Random numbers: xorshift, seeded per case
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned random_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return int'(random_word() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  // Random tag below the tags of the build
  function automatic logic [TKN_TAG_W-1:0] random_tag();
    return TKN_TAG_W'(random_word() % TB_TAGS);
  endfunction

  // Report a check failure of the running case
  function automatic void fail_check(input string message);
    errors++;
    case_errors++;
    if (case_errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR [%s] cycle %0d: %s", case_name, cycle, message);
    end
  endfunction

  // Reference model: jobs, codewords, reads
  admission_t admissions[$];
  int free_jobs[$];
  bit job_active[TB_JOBS];
  int job_left[TB_JOBS];
  int reads[TB_JOBS][TKN_CWS];
  bit repeated[TB_JOBS][TKN_CWS];
  bit failed_step[TB_JOBS][TKN_CWS];
  bit completed[TB_JOBS][TKN_CWS];
  bit expected_valid[TB_JOBS][TKN_CWS];
  int plan_fail[TB_JOBS];
  int plan_late[TB_JOBS];
  int job_group[TB_JOBS];
  record_t expected[TB_JOBS][TKN_CWS];
  request_t expected_requests[$];
  int jobs_admitted;
  int jobs_done;
  int row_serial;

  // Reads sent and not answered, with the channel's plan for each
  bit tag_open[TB_TAGS];
  int tag_job[TB_TAGS];
  logic [TKN_MASK_W-1:0] tag_mask[TB_TAGS];
  logic [TKN_MASK_W-1:0] tag_dlv[TB_TAGS];
  bit tag_fail[TB_TAGS];
  logic [TKN_MASK_W-1:0] tag_plan[TB_TAGS];
  logic [TKN_MASK_W-1:0] tag_driven[TB_TAGS];
  int tag_late_cw[TB_TAGS];
  int tag_late_mode[TB_TAGS];
  int tag_rsp_wait[TB_TAGS];
  bit tag_rsp_queued[TB_TAGS];
  int open_reads[$];
  int responses[$];
  delivered_t outcomes[$];

  // Response accepted last cycle, processed this cycle
  bit process_valid;
  int process_tag;
  bit process_fail;
  int late_next_tag;
  int late_next_cw;

  // Event counts
  int requests_sent;
  int fail_responses;
  int sent_pulses;
  int fail_pulses;
  int completions;
  int lookups_checked;
  int late_marks;
  int repeats_seen;
  int given_up;
  int max_open;

  // Holds of the response in processing, and the batch queue
  int hold_cycles;
  int hold_records;
  int max_hold_records;
  int holds_needed;
  int holds_short;
  int passed_full;
  int repeats_taken_full;
  int batch_full_cycles;

  function automatic int open_count();
    int count = 0;
    for (int tag = 0; tag < TB_TAGS; tag++) count += int'(tag_open[tag]);
    return count;
  endfunction

  // The first-step model covers hard jobs; soft jobs are unsupported only without the soft path
  function automatic bit supported_policy(input int policy, input bit write);
    return !write && policy == int'(TKN_POL_HARD);
  endfunction

  // Clear the model at reset
  function automatic void model_reset();
    admissions.delete();
    free_jobs.delete();
    expected_requests.delete();
    open_reads.delete();
    responses.delete();
    outcomes.delete();
    for (int job = 0; job < TB_JOBS; job++) begin
      free_jobs.push_back(job);
      job_active[job] = 1'b0;
      job_left[job] = 0;
      plan_fail[job] = -1;
      plan_late[job] = -1;
      job_group[job] = 0;
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        reads[job][cw] = 0;
        repeated[job][cw] = 1'b0;
        failed_step[job][cw] = 1'b0;
        completed[job][cw] = 1'b0;
        expected_valid[job][cw] = 1'b0;
      end
    end
    for (int tag = 0; tag < TB_TAGS; tag++) begin
      tag_open[tag] = 1'b0;
      tag_rsp_queued[tag] = 1'b0;
      tag_dlv[tag] = '0;
    end
    process_valid = 1'b0;
    late_next_tag = -1;
    late_next_cw = 0;
    jobs_admitted = 0;
    jobs_done = 0;
    requests_sent = 0;
    fail_responses = 0;
    sent_pulses = 0;
    fail_pulses = 0;
    completions = 0;
    lookups_checked = 0;
    late_marks = 0;
    repeats_seen = 0;
    given_up = 0;
    max_open = 0;
    hold_cycles = 0;
    hold_records = 0;
    max_hold_records = 0;
    holds_needed = 0;
    holds_short = 0;
    passed_full = 0;
    repeats_taken_full = 0;
    batch_full_cycles = 0;
  endfunction

  // Admission: a first read for supported jobs, an unsupported record for the others
  function automatic void admit(input int job, input int policy, input bit write,
                                input logic [TKN_MASK_W-1:0] mask);
    if (job_active[job]) fail_check($sformatf("job %0d admitted while active", job));
    job_active[job] = 1'b1;
    job_left[job] = $countones(mask);
    jobs_admitted++;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      reads[job][cw] = 0;
      repeated[job][cw] = 1'b0;
      failed_step[job][cw] = 1'b0;
      completed[job][cw] = 1'b0;
      expected_valid[job][cw] = 1'b0;
    end
    if (supported_policy(policy, write)) begin
      expected_requests.push_back('{job: job, mask: mask});
    end else begin
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        if (mask[cw]) begin
          expected[job][cw] = '{
              status: TKN_ST_UNCORR,
              flags: 5'(1 << TKN_FL_UNSUPPORTED),
              decoder: TKN_DEC_NONE,
              corr: '0,
              iters: '0,
              reads: '0,
              code: TKN_CODE_NONE,
              offsets: '0
          };
          expected_valid[job][cw] = 1'b1;
        end
      end
    end
  endfunction

  // A request handshake: it must be one the model expects, on a free tag
  function automatic void take_request();
    int job;
    int tag;
    int found;
    bit is_repeat;
    job = int'(m_req_row[TKN_JOB_W-1:0]);
    tag = int'(m_req_tag);
    requests_sent++;
    if (!job_active[job]) begin
      fail_check($sformatf("request for row %h of no active job", m_req_row));
      return;
    end
    if (m_req_die != table_die[job] || m_req_row != table_row[job] ||
        m_req_ptype != table_ptype[job]) begin
      fail_check($sformatf("request die %0d row %h ptype %0d, job %0d has %0d %h %0d", m_req_die,
                           m_req_row, m_req_ptype, job, table_die[job], table_row[job],
                           table_ptype[job]));
    end
    if (m_req_op != TKN_REQ_OP_READ || m_req_sense != TKN_SENSE_HARD || m_req_offsets != '0) begin
      fail_check($sformatf("request op %0d sense %0d offsets %h, expected a hard read at offset 0",
                           m_req_op, m_req_sense, m_req_offsets));
    end
    found = -1;
    foreach (expected_requests[index]) begin
      if (found < 0 && expected_requests[index].job == job &&
          expected_requests[index].mask == m_req_mask) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail_check($sformatf("unexpected request for job %0d mask %h", job, m_req_mask));
    end else begin
      expected_requests.delete(found);
    end
    if (tag_open[tag]) fail_check($sformatf("tag %0d reused while outstanding", m_req_tag));
    tag_open[tag] = 1'b1;
    tag_job[tag] = job;
    tag_mask[tag] = m_req_mask;
    tag_dlv[tag] = '0;
    tag_driven[tag] = '0;
    tag_rsp_queued[tag] = 1'b0;
    is_repeat = 1'b0;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      if (m_req_mask[cw] && repeated[job][cw]) is_repeat = 1'b1;
    end
    if (is_repeat && plan_fail[job] >= 0) tag_fail[tag] = plan_fail[job] != 0;
    else tag_fail[tag] = chance(p_fail);
    tag_plan[tag] = '0;
    tag_late_cw[tag] = -1;
    tag_late_mode[tag] = 0;
    tag_rsp_wait[tag] = pick(0, 6);
    if (!tag_fail[tag]) begin
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        if (m_req_mask[cw] && !chance(p_undeliver)) tag_plan[tag][cw] = 1'b1;
      end
      if (is_repeat && plan_late[job] >= 0) begin
        for (int cw = TKN_CWS - 1; cw >= 0; cw--) begin
          if (tag_late_cw[tag] < 0 && tag_plan[tag][cw]) tag_late_cw[tag] = cw;
        end
        tag_late_mode[tag] = plan_late[job];
      end else if (tag_plan[tag] != '0 && chance(p_late)) begin
        for (int cw = TKN_CWS - 1; cw >= 0; cw--) begin
          if (tag_late_cw[tag] < 0 && tag_plan[tag][cw]) tag_late_cw[tag] = cw;
        end
        tag_late_mode[tag] = pick(0, 1);
      end
    end
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      if (m_req_mask[cw]) begin
        reads[job][cw]++;
        if (reads[job][cw] > 2) begin
          fail_check($sformatf("job %0d codeword %0d read %0d times in its first step", job, cw,
                               reads[job][cw]));
        end
        if (completed[job][cw] || expected_valid[job][cw]) begin
          fail_check($sformatf("job %0d codeword %0d read again after its result", job, cw));
        end
      end
    end
    open_reads.push_back(int'(m_req_tag));
    if (open_count() > max_open) max_open = open_count();
  endfunction

  // A response, taken one cycle after acceptance: repeat or give up what is missing
  function automatic void process_response(input int tag, input bit fail);
    int job;
    logic [TKN_MASK_W-1:0] missing;
    logic [TKN_MASK_W-1:0] again;
    job = tag_job[tag];
    missing = fail ? tag_mask[tag] : (tag_mask[tag] & ~tag_dlv[tag]);
    again = '0;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      if (missing[cw]) begin
        failed_step[job][cw] = 1'b1;
        if (!repeated[job][cw]) begin
          repeated[job][cw] = 1'b1;
          again[cw] = 1'b1;
        end else begin
          expected[job][cw] = '{
              status: TKN_ST_UNCORR,
              flags: 5'(1 << TKN_FL_READ_FAIL),
              decoder: TKN_DEC_NONE,
              corr: '0,
              iters: '0,
              reads: 5'(reads[job][cw]),
              code: TKN_CODE_NONE,
              offsets: '0
          };
          expected_valid[job][cw] = 1'b1;
          given_up++;
        end
      end
    end
    if (again != '0) begin
      expected_requests.push_back('{job: job, mask: again});
      repeats_seen++;
    end
  endfunction

  // An outcome accepted: the record the completion must carry
  function automatic void take_outcome();
    int job;
    int cw;
    record_t record;
    job = int'(out_rrs_res_job);
    cw = int'(out_rrs_res_cw);
    record.reads = 5'(reads[job][cw]);
    record.flags = '0;
    record.corr = '0;
    record.iters = out_rrs_res_iters;
    record.decoder = out_rrs_res_decoded ? TKN_DEC_BF : TKN_DEC_NONE;
    record.code = TKN_CODE_NONE;
    record.offsets = '0;
    case (out_rrs_res_kind)
      TKN_RES_WRITTEN: begin
        record.status = out_rrs_res_decoded ? TKN_ST_CORRECTED : TKN_ST_CLEAN;
        record.corr = out_rrs_res_corr;
        record.code = out_rrs_res_code;
      end
      TKN_RES_ERASED: begin
        record.status = TKN_ST_ERASED;
        record.code = out_rrs_res_code;
      end
      TKN_RES_DEC_FAIL: record.status = TKN_ST_UNCORR;
      default: record.status = TKN_ST_CRC_MISMATCH;
    endcase
    if ((record.status == TKN_ST_UNCORR || record.status == TKN_ST_CRC_MISMATCH) &&
        failed_step[job][cw]) begin
      record.flags[TKN_FL_READ_FAIL] = 1'b1;
    end
    record.flags[TKN_FL_BUS_ERR] = out_rrs_res_bus_err;
    if (completed[job][cw] || expected_valid[job][cw]) begin
      fail_check($sformatf("second outcome for job %0d codeword %0d", job, cw));
    end
    expected[job][cw] = record;
    expected_valid[job][cw] = 1'b1;
  endfunction

  // A completion request: compare with the model's record
  function automatic void take_completion();
    int job;
    int cw;
    record_t want;
    job = int'(rrs_reg_cpl_job);
    cw = int'(rrs_reg_cpl_cw);
    completions++;
    if (!job_active[job] || completed[job][cw]) begin
      fail_check($sformatf("completion for job %0d codeword %0d not pending", job, cw));
      return;
    end
    if (!expected_valid[job][cw]) begin
      fail_check($sformatf("completion for job %0d codeword %0d before its result", job, cw));
      return;
    end
    want = expected[job][cw];
    if (rrs_reg_cpl_status != want.status || rrs_reg_cpl_flags != want.flags ||
        rrs_reg_cpl_decoder != want.decoder || rrs_reg_cpl_corr != want.corr ||
        rrs_reg_cpl_iters != want.iters || rrs_reg_cpl_reads != want.reads ||
        rrs_reg_cpl_code != want.code || rrs_reg_cpl_offsets != '0) begin
      fail_check($sformatf(
          "job %0d cw %0d: got status %0d flags %b decoder %0d corr %0d iters %0d reads %0d code %h offsets %h, expected %0d %b %0d %0d %0d %0d %h 0",
          job, cw, rrs_reg_cpl_status, rrs_reg_cpl_flags, rrs_reg_cpl_decoder, rrs_reg_cpl_corr,
          rrs_reg_cpl_iters, rrs_reg_cpl_reads, rrs_reg_cpl_code, rrs_reg_cpl_offsets, want.status,
          want.flags, want.decoder, want.corr, want.iters, want.reads, want.code));
    end
    completed[job][cw] = 1'b1;
    expected_valid[job][cw] = 1'b0;
    job_left[job]--;
    if (job_left[job] == 0) begin
      job_active[job] = 1'b0;
      free_jobs.push_back(job);
      jobs_done++;
    end
  endfunction

  // Expected result of the tag presented this cycle. The lookup is
  // registered, so the expectation is compared with the outputs one cycle
  // later.
  typedef struct {
    bit pending;
    int tag;
    bit open;
    int job;
    logic [TKN_MASK_W-1:0] mask;
    logic [TKN_MASK_W-1:0] dlv;
    bit strict;
    bit held;
  } lookup_t;

  lookup_t look_q;

  // Check last cycle's tag lookup and note this cycle's
  function automatic void check_lookup();
    int tag;
    bit offered;
    lookup_t last;
    last = look_q;
    tag = int'(ing_rrs_tag);
    offered = m_req_valid && m_req_ready && int'(m_req_tag) == tag;
    look_q = '{
        pending: 1'b1,
        tag: tag,
        open: tag_open[tag],
        job: tag_job[tag],
        mask: tag_mask[tag],
        dlv: tag_dlv[tag],
        strict: strict_lookup && !offered,
        held: m_req_valid && int'(m_req_tag) == tag
    };
    if (!last.pending) return;
    if (last.open) begin
      lookups_checked++;
      if (!rrs_ing_tag_valid || int'(rrs_ing_tag_job) != last.job ||
          rrs_ing_tag_mask != last.mask || rrs_ing_tag_dlv != last.dlv ||
          rrs_ing_tag_code != CODE_FIRST || rrs_ing_tag_sense != TKN_SENSE_HARD) begin
        fail_check($sformatf(
            "lookup of tag %0d: valid %0d job %0d mask %h dlv %h code %0d sense %0d, expected 1 %0d %h %h %0d 0",
            last.tag, rrs_ing_tag_valid, rrs_ing_tag_job, rrs_ing_tag_mask, rrs_ing_tag_dlv,
            rrs_ing_tag_code, rrs_ing_tag_sense, last.job, last.mask, last.dlv, CODE_FIRST));
      end
    end else if (last.strict) begin
      lookups_checked++;
      if (rrs_ing_tag_valid && last.held) begin
        fail_check($sformatf("lookup of tag %0d valid while its request is offered but not taken",
                             last.tag));
      end else if (rrs_ing_tag_valid) begin
        fail_check($sformatf("lookup of tag %0d valid after its response was accepted", last.tag));
      end
    end
  endfunction

  // Choose the tag to look up next cycle
  function automatic logic [TKN_TAG_W-1:0] lookup_choice();
    if (sweep_lookup) begin
      sweep_tag = (sweep_tag + 1) % TB_TAGS;
      return TKN_TAG_W'(sweep_tag);
    end
    if (open_reads.size() != 0 && chance(60)) begin
      return TKN_TAG_W'(open_reads[pick(0, open_reads.size() - 1)]);
    end
    return random_tag();
  endfunction

  // Codewords of the offered read that were read before, and those it would give up
  function automatic bit offered_repeat(input int tag);
    return |(tag_mask[tag] & repeated_mask(tag_job[tag]));
  endfunction

  function automatic bit offered_gives_up(input int tag);
    logic [TKN_MASK_W-1:0] missing;
    missing = tag_fail[tag] ? tag_mask[tag] : (tag_mask[tag] & ~tag_dlv[tag]);
    return |(missing & repeated_mask(tag_job[tag]));
  endfunction

  function automatic logic [TKN_MASK_W-1:0] repeated_mask(input int job);
    logic [TKN_MASK_W-1:0] mask;
    for (int cw = 0; cw < TKN_CWS; cw++) mask[cw] = repeated[job][cw];
    return mask;
  endfunction

  // A response is held at the port only while the batch queue holds eight entries,
  // counting one taken in the cycle before. A response that would give a codeword up
  // waits until the queue has room, within 32 records taken by the completion port,
  // since the completion arbiter serves the batch queue at least every fourth record.
  // Any other response is taken in its second cycle.
  function automatic void check_hold(input bit first, input bit cpl_fire);
    bit held;
    bit full;
    bit full_now;
    bit gives_up;
    int tag;
    held = s_rsp_valid && !s_rsp_ready;
    full_now = (u_dut.u_hard.rrs_batch_count == 4'd8);
    full = (int'(u_dut.u_hard.rrs_batch_count) + int'(u_dut.u_req.rsp_valid_s1)) >= 8;
    batch_full_cycles += int'(full_now);
    if (first && !u_dut.u_req.rsp_valid_s1) fail_check("response accepted but not in processing in the next cycle");
    if (!s_rsp_valid) return;
    tag = int'(s_rsp_tag);
    gives_up = offered_gives_up(tag);
    if (held) begin
      if (!full) begin
        fail_check("response held while the batch queue has room");
      end else if (hold_cycles != 0 && !gives_up) begin
        fail_check($sformatf("response held for %0d cycles with no codeword given up", hold_cycles + 1));
      end
      hold_records += int'(cpl_fire);
      hold_cycles++;
      return;
    end
    repeats_taken_full += int'(full_now && offered_repeat(tag) && !gives_up);
    if (hold_cycles == 0) begin
      passed_full += int'(full_now);
    end else begin
      holds_needed += int'(gives_up);
      holds_short += int'(!gives_up);
      if (hold_records > max_hold_records) max_hold_records = hold_records;
      if (hold_records > 32) begin
        fail_check($sformatf("response held over %0d completion records", hold_records));
      end
    end
    hold_cycles = 0;
    hold_records = 0;
  endfunction

  // First-step model step: sample this cycle's handshakes, update the model, drive the next cycle
  task automatic hard_step();
    bit processing;
    bit job_fire;
    bit req_fire;
    bit rsp_fire;
    bit res_fire;
    bit cpl_fire;
    bit late_driven;
    bit decoded;
    int tag;
    int cw;
    int slot;
    int job;
    int choice;
    admission_t next;
    delivered_t item;
    logic [TKN_MASK_W-1:0] normal;
    logic [TKN_ROW_W-1:0] row;
    logic [TKN_RES_W-1:0] kind;
    job_fire = reg_rrs_job_valid && rrs_reg_job_ready;
    req_fire = m_req_valid && m_req_ready;
    rsp_fire = s_rsp_valid && s_rsp_ready;
    res_fire = out_rrs_res_valid && rrs_out_res_ready;
    cpl_fire = rrs_reg_cpl_valid && reg_rrs_cpl_ready;

    check_lookup();
    sent_pulses += int'(rrs_read_sent);
    fail_pulses += int'(rrs_read_fail);

    // Delivery marks of this cycle
    if (ing_rrs_dlv_valid) begin
      tag = int'(ing_rrs_dlv_tag);
      cw = int'(ing_rrs_dlv_cw);
      tag_dlv[tag][cw] = 1'b1;
      outcomes.push_back('{job: tag_job[tag], cw: cw, tag: tag, wait_cycles: pick(0, 20)});
    end

    // Response accepted last cycle, with this cycle's marks
    processing = process_valid;
    if (process_valid) begin
      process_response(process_tag, process_fail);
      process_valid = 1'b0;
    end
    check_hold(processing, cpl_fire);

    // Response accepted this cycle
    late_driven = 1'b0;
    if (rsp_fire) begin
      tag = int'(s_rsp_tag);
      if (!tag_open[tag]) fail_check($sformatf("response for tag %0d not open", tag));
      tag_open[tag] = 1'b0;
      foreach (open_reads[index]) begin
        if (open_reads[index] == tag) begin
          open_reads.delete(index);
          break;
        end
      end
      fail_responses += int'(s_rsp_fail);
      process_valid = 1'b1;
      process_tag = tag;
      process_fail = s_rsp_fail;
      if (tag_late_cw[tag] >= 0 && tag_late_mode[tag] == 1) begin
        ing_rrs_dlv_valid <= 1'b1;
        ing_rrs_dlv_tag <= TKN_TAG_W'(tag);
        ing_rrs_dlv_cw <= TKN_CW_W'(tag_late_cw[tag]);
        late_marks++;
        late_driven = 1'b1;
      end
    end

    if (req_fire) take_request();
    if (job_fire) begin
      admit(int'(reg_rrs_job_id), int'(reg_rrs_job_policy), reg_rrs_job_write, reg_rrs_job_mask);
    end
    if (res_fire) take_outcome();
    if (cpl_fire) take_completion();

    // Admission
    if (!reg_rrs_job_valid || job_fire) begin
      reg_rrs_job_valid <= 1'b0;
      if (admissions.size() != 0 && free_jobs.size() != 0 && chance(p_job)) begin
        next = admissions.pop_front();
        slot = pick(0, free_jobs.size() - 1);
        job = free_jobs[slot];
        free_jobs.delete(slot);
        row_serial++;
        row = {19'(row_serial), 5'(job)};
        table_die[job] <= TKN_DIE_W'(random_word());
        table_row[job] <= row;
        table_ptype[job] <= TKN_PTYPE_W'(random_word());
        table_mask[job] <= next.mask;
        table_policy[job] <= TKN_POLICY_W'(next.policy);
        plan_fail[job] = next.repeat_fail;
        plan_late[job] = next.repeat_late;
        job_group[job] = next.group;
        reg_rrs_job_valid <= 1'b1;
        reg_rrs_job_id <= TKN_JOB_W'(job);
        reg_rrs_job_write <= next.write;
        reg_rrs_job_die <= TKN_DIE_W'(random_word());
        reg_rrs_job_row <= row;
        reg_rrs_job_ptype <= TKN_PTYPE_W'(random_word());
        reg_rrs_job_mask <= next.mask;
        reg_rrs_job_policy <= TKN_POLICY_W'(next.policy);
        reg_rrs_job_lut <= TKN_LUT_W'(random_word());
      end
    end

    // Reads whose planned marks are all given become ready to answer
    foreach (open_reads[index]) begin
      tag = open_reads[index];
      normal = tag_plan[tag];
      if (tag_late_cw[tag] >= 0) normal[tag_late_cw[tag]] = 1'b0;
      if (!tag_rsp_queued[tag] && (tag_dlv[tag] & normal) == normal) begin
        if (tag_rsp_wait[tag] == 0) begin
          responses.push_back(tag);
          tag_rsp_queued[tag] = 1'b1;
        end else begin
          tag_rsp_wait[tag]--;
        end
      end
    end

    // Responses. A late mark of the first kind goes out in the response's first cycle.
    if (!s_rsp_valid || rsp_fire) begin
      s_rsp_valid <= 1'b0;
      slot = -1;
      if (responses.size() != 0 && (!hold_rsp || release_rsp > 0) && chance(p_rsp)) begin
        slot = pick(0, responses.size() - 1);
        if (rsp_groups >= 0) begin
          slot = -1;
          foreach (responses[index]) begin
            if (slot < 0 && rsp_groups[job_group[tag_job[responses[index]]]]) slot = index;
          end
        end
      end
      if (slot >= 0) begin
        tag = responses[slot];
        responses.delete(slot);
        if (hold_rsp) release_rsp--;
        s_rsp_valid <= 1'b1;
        s_rsp_tag <= TKN_TAG_W'(tag);
        s_rsp_fail <= tag_fail[tag];
        if (tag_late_cw[tag] >= 0 && tag_late_mode[tag] == 0 && !late_driven) begin
          ing_rrs_dlv_valid <= 1'b1;
          ing_rrs_dlv_tag <= TKN_TAG_W'(tag);
          ing_rrs_dlv_cw <= TKN_CW_W'(tag_late_cw[tag]);
          late_marks++;
          late_driven = 1'b1;
        end else if (tag_late_cw[tag] >= 0 && tag_late_mode[tag] == 0) begin
          tag_late_mode[tag] = 1;
        end
      end
    end

    // Delivery marks of codewords that passed the stream checks
    if (!late_driven) begin
      ing_rrs_dlv_valid <= 1'b0;
      if (open_reads.size() != 0 && chance(p_dlv)) begin
        tag = open_reads[pick(0, open_reads.size() - 1)];
        normal = tag_plan[tag] & ~tag_driven[tag];
        if (tag_late_cw[tag] >= 0) normal[tag_late_cw[tag]] = 1'b0;
        for (int index = 0; index < TKN_CWS; index++) begin
          if (normal[index] && !late_driven) begin
            ing_rrs_dlv_valid <= 1'b1;
            ing_rrs_dlv_tag <= TKN_TAG_W'(tag);
            ing_rrs_dlv_cw <= TKN_CW_W'(index);
            tag_driven[tag][index] = 1'b1;
            late_driven = 1'b1;
          end
        end
      end
    end

    // Outcomes from the output unit
    foreach (outcomes[index]) begin
      if (outcomes[index].wait_cycles > 0) outcomes[index].wait_cycles--;
    end
    if (!out_rrs_res_valid || res_fire) begin
      out_rrs_res_valid <= 1'b0;
      if (outcomes.size() != 0 && outcomes[0].wait_cycles == 0 && chance(p_res)) begin
        item = outcomes.pop_front();
        choice = pick(0, 99);
        if (choice < 25) begin
          kind = TKN_RES_WRITTEN;
          decoded = 1'b0;
        end else if (choice < 50) begin
          kind = TKN_RES_WRITTEN;
          decoded = 1'b1;
        end else if (choice < 62) begin
          kind = TKN_RES_ERASED;
          decoded = 1'b0;
        end else if (choice < 80) begin
          kind = TKN_RES_DEC_FAIL;
          decoded = 1'b1;
        end else begin
          kind = TKN_RES_CRC_FAIL;
          decoded = chance(50);
        end
        out_rrs_res_valid <= 1'b1;
        out_rrs_res_kind <= kind;
        out_rrs_res_job <= TKN_JOB_W'(item.job);
        out_rrs_res_cw <= TKN_CW_W'(item.cw);
        out_rrs_res_tag <= TKN_TAG_W'(item.tag);
        out_rrs_res_code <= CODE_FIRST;
        out_rrs_res_decoded <= decoded;
        out_rrs_res_iters <= decoded ? TKN_ITER_W'(pick(1, 8)) : '0;
        out_rrs_res_corr <= (decoded || kind == TKN_RES_CRC_FAIL) ? TKN_CORR_W'(pick(1, 900)) : '0;
        out_rrs_res_bus_err <= (kind == TKN_RES_WRITTEN) && chance(10);
        out_rrs_res_weight <= TKN_WEIGHT_W'(random_word());
        out_rrs_res_ones <= TKN_ONES_W'(random_word());
      end
    end

    // Ready signals and the next lookup
    m_req_ready <= chance(p_req_ready);
    reg_rrs_cpl_ready <= chance(p_cpl_ready);
    ing_rrs_tag <= lookup_choice();
  endtask

`include "tb_rrs_ladder.svh"

  // Retry table of tkn_reg: the read of a cycle comes back in the next, and a taken
  // commit makes the shadow active. The entry read in the cycle of the take is still
  // the old one.
  always @(posedge clk) begin
    reg_retry_commit <= rst_n && rrs_retry_commit_take;
    if (rrs_retry_rd_en) begin
      reg_retry_rd_data <= reg_retry_act[TKN_OFFSETS_W*rrs_retry_rd_idx+:TKN_OFFSETS_W];
    end
    if (rst_n && rrs_retry_commit_take) begin
      if (!reg_retry_commit_pending) fail_check("commit taken while none was pending");
      reg_retry_act <= retry_shadow;
      commits_taken++;
      if (int'(cycle - commit_pending_since) > commit_wait_max) commit_wait_max = int'(cycle - commit_pending_since);
    end
    if (commit_request) begin
      retry_shadow = commit_request_table;
      commit_request = 1'b0;
      reg_retry_commit_pending <= 1'b1;
      commit_pending_since = cycle + 1;
    end else if (rst_n && rrs_retry_commit_take) begin
      reg_retry_commit_pending <= 1'b0;
    end
  end

  // Write a commit of a new table, as TABLE_COMMIT after the shadow writes would
  function automatic void write_commit(input logic [TKN_RETRY_ALL_W-1:0] table_value);
    commit_request = 1'b1;
    commit_request_table = table_value;
  endfunction

  // Testbench step, in the mode of the running case
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reg_rrs_learned_idx <= (TKN_DIE_W + 1)'(cycle * 7);
    if (!rst_n) begin
      if (m_req_valid || s_rsp_ready || rrs_reg_cpl_valid) begin
        fail_check($sformatf("port open in reset: request valid %0d, response ready %0d, completion valid %0d",
                             m_req_valid, s_rsp_ready, rrs_reg_cpl_valid));
      end
      reg_rrs_job_valid <= 1'b0;
      m_req_ready <= 1'b0;
      s_rsp_valid <= 1'b0;
      ing_rrs_dlv_valid <= 1'b0;
      out_rrs_res_valid <= 1'b0;
      reg_rrs_cpl_ready <= 1'b0;
      ing_rrs_tag <= random_tag();
      look_q.pending = 1'b0;
      s_look_q.pending = 1'b0;
      drive_idle();
      script_reset_step();
    end else begin
      drive_idle();
      if (script_mode) script_step();
      else hard_step();
    end
  end

  // Job ids and tags from the sequencer stay below the counts of the build. The
  // sequencer zero-extends them to the port widths, and the model indexes its
  // arrays with them. The job-table port has no valid, so its id is checked only
  // while the sequencer uses the read, because an idle id comes from the empty
  // first queue.
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.rrs_jt_id_valid && int'(rrs_jt_id) >= TB_JOBS) begin
        fail_check($sformatf("job-table read of job %0d", rrs_jt_id));
      end
      if (m_req_valid && int'(m_req_tag) >= TB_TAGS) fail_check($sformatf("request on tag %0d", m_req_tag));
      if (rrs_ing_tag_valid && int'(rrs_ing_tag_job) >= TB_JOBS) begin
        fail_check($sformatf("tag lookup names job %0d", rrs_ing_tag_job));
      end
      if (rrs_reg_cpl_valid && int'(rrs_reg_cpl_job) >= TB_JOBS) begin
        fail_check($sformatf("completion for job %0d", rrs_reg_cpl_job));
      end
      if (rrs_enc_valid && (int'(rrs_enc_job) >= TB_JOBS || int'(rrs_enc_tag) >= TB_TAGS)) begin
        fail_check($sformatf("encoder hand-off of job %0d on tag %0d", rrs_enc_job, rrs_enc_tag));
      end
      if (rrs_cbm_sws_valid && int'(rrs_cbm_sws_job) >= TB_JOBS) begin
        fail_check($sformatf("working-set request for job %0d", rrs_cbm_sws_job));
      end
    end
  end

  // Delayed RR_SPLIT write of a scripted step
  always @(negedge clk) begin
    if (split_armed) begin
      if (split_wait == 0) begin
        reg_rr_split = split_next;
        split_armed = 1'b0;
      end else begin
        split_wait--;
      end
    end
  end

  // Sequencing helpers, acting on falling edges so that they never race the step
  task automatic set_knobs(input int seed);
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    p_job = 60;
    p_req_ready = 100;
    p_rsp = 100;
    p_dlv = 50;
    p_res = 50;
    p_cpl_ready = 100;
    p_fail = 0;
    p_undeliver = 0;
    p_late = 0;
    p_supported = 100;
    hold_rsp = 1'b0;
    release_rsp = 0;
    rsp_groups = -1;
    strict_lookup = 1'b0;
    sweep_lookup = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic queue_jobs(input int count);
    for (int index = 0; index < count; index++) begin
      admission_t item;
      int choice = pick(0, 99);
      item.mask = TKN_MASK_W'(random_word());
      if (item.mask == '0) item.mask = 8'h01;
      item.repeat_fail = -1;
      item.repeat_late = -1;
      item.group = 0;
      if (choice < p_supported || TB_SOFT != 0) begin
        item.write = 1'b0;
        item.policy = int'(TKN_POL_HARD);
      end else begin
        item.write = 1'b0;
        item.policy = pick(int'(TKN_POL_SOFT1), int'(TKN_POL_SOFT3));
      end
      admissions.push_back(item);
    end
  endtask

  // A hard job with a plan for its repeat read and a response group
  task automatic queue_planned(input logic [TKN_MASK_W-1:0] mask, input int repeat_fail,
                               input int repeat_late, input int group);
    admission_t item;
    item.mask = mask;
    item.write = 1'b0;
    item.policy = int'(TKN_POL_HARD);
    item.repeat_fail = repeat_fail;
    item.repeat_late = repeat_late;
    item.group = group;
    admissions.push_back(item);
  endtask

  // Wait until the reads of the allowed groups are answered and processed
  task automatic wait_answered(input int budget);
    int waited = 0;
    bit open;
    do begin
      @(negedge clk);
      waited++;
      open = process_valid || hold_cycles != 0 || expected_requests.size() != 0;
      foreach (open_reads[index]) begin
        if (rsp_groups[job_group[tag_job[open_reads[index]]]]) open = 1'b1;
      end
    end while (open && waited < budget);
    if (open) fail_check($sformatf("reads of groups %b still open after %0d cycles", rsp_groups, budget));
  endtask

  // Wait until every queued job has completed
  task automatic wait_idle(input int budget);
    int waited = 0;
    while ((admissions.size() != 0 || jobs_done != jobs_admitted || reg_rrs_job_valid) &&
           waited < budget) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= budget) begin
      fail_check($sformatf("timeout: %0d of %0d jobs done, %0d queued, %0d requests expected",
                           jobs_done, jobs_admitted, admissions.size(), expected_requests.size()));
    end
    repeat (8) @(negedge clk);
  endtask

  // Final checks of a case: nothing left over, pulses counted
  task automatic check_quiet();
    if (expected_requests.size() != 0) begin
      fail_check($sformatf("%0d expected requests never sent (first: job %0d mask %h)",
                           expected_requests.size(), expected_requests[0].job,
                           expected_requests[0].mask));
    end
    if (open_count() != 0) fail_check($sformatf("%0d reads still open", open_count()));
    if (m_req_valid) fail_check("request offered while idle");
    if (rrs_reg_cpl_valid) fail_check("completion offered while idle");
    if (rrs_reg_busy) fail_check("busy while idle");
    if (sent_pulses != requests_sent) begin
      fail_check($sformatf("%0d read-sent pulses for %0d requests", sent_pulses, requests_sent));
    end
    if (fail_pulses != fail_responses) begin
      fail_check($sformatf("%0d read-fail pulses for %0d FAIL responses", fail_pulses,
                           fail_responses));
    end
  endtask

  task automatic begin_case(input string name, input int seed);
    case_name = name;
    case_errors = 0;
    set_knobs(seed);
    $display("[unit_rrs] case %s: start", name);
  endtask

  task automatic end_case(input string detail);
    if (case_errors == 0) begin
      passed++;
      $display("[unit_rrs] PASS %s (%s)", case_name, detail);
    end else begin
      failed++;
      $display("[unit_rrs] FAIL %s: %0d errors (%s)", case_name, case_errors, detail);
    end
  endtask

  function automatic string stats();
    return $sformatf(
        "%0d jobs, %0d requests, %0d FAIL, %0d repeats, %0d given up, %0d late marks, %0d completions, %0d lookups, max %0d open",
        jobs_admitted, requests_sent, fail_responses, repeats_seen, given_up, late_marks,
        completions, lookups_checked, max_open);
  endfunction

  // Reset: every port closed while reset is low, idle after it
  task automatic case_reset_closed();
    begin_case("reset_closed", 1);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (20) @(negedge clk);
    strict_lookup = 1'b1;
    sweep_lookup = 1'b1;
    rst_n = 1'b1;
    repeat (2 * TB_TAGS) @(negedge clk);
    if (rrs_reg_busy) fail_check("busy after reset");
    end_case("ports closed in reset, no tag valid after it");
  endtask

  // First hard reads of hard jobs, every outcome kind
  task automatic case_first_read();
    begin_case("first_read", 2);
    apply_reset(4);
    queue_jobs(60);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // Soft policies complete unsupported without a request in the build without the soft path
  task automatic case_unsupported();
    begin_case("unsupported", 3);
    p_supported = 30;
    apply_reset(4);
    queue_jobs(40);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // FAIL responses: one repeat, then given up
  task automatic case_fail_repeat();
    begin_case("fail_repeat", 4);
    p_fail = 100;
    apply_reset(4);
    queue_jobs(16);
    wait_idle(CASE_CYCLES);
    check_quiet();
    if (fail_responses != requests_sent || repeats_seen == 0 || given_up == 0) begin
      fail_check("expected every read to fail and every codeword to be given up");
    end
    end_case(stats());
  endtask

  // A mix of FAIL and OK responses
  task automatic case_fail_once();
    begin_case("fail_once", 5);
    p_fail = 50;
    apply_reset(4);
    queue_jobs(30);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // OK responses with codewords missing
  task automatic case_undelivered();
    begin_case("undelivered", 6);
    p_undeliver = 40;
    apply_reset(4);
    queue_jobs(30);
    wait_idle(CASE_CYCLES);
    check_quiet();
    if (given_up == 0 || repeats_seen == 0) fail_check("no repeats or give-ups seen");
    end_case(stats());
  endtask

  // Delivery marks in the cycle of the response and in the cycle after it
  task automatic case_late_marks();
    begin_case("late_marks", 7);
    p_late = 100;
    p_undeliver = 10;
    apply_reset(4);
    queue_jobs(30);
    wait_idle(CASE_CYCLES);
    check_quiet();
    if (late_marks == 0) fail_check("no late marks given");
    end_case(stats());
  endtask

  // Tag exhaustion: a read outstanding on every tag, then released one at a time
  task automatic case_tag_exhaust();
    int waited;
    begin_case("tag_exhaust", 8);
    hold_rsp = 1'b1;
    p_fail = 60;
    p_dlv = 80;
    p_job = 100;
    apply_reset(4);
    queue_jobs(TB_TAGS);
    waited = 0;
    while (open_count() < TB_TAGS && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (open_count() != TB_TAGS) begin
      fail_check($sformatf("only %0d reads outstanding", open_count()));
    end
    repeat (50) begin
      @(negedge clk);
      if (m_req_valid) fail_check("request offered with every tag outstanding");
    end
    while (jobs_done != jobs_admitted && waited < CASE_CYCLES) begin
      @(negedge clk);
      waited++;
      if (waited % 40 == 0) release_rsp = 1;
    end
    hold_rsp = 1'b0;
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // Batch queue full while completions are held back. Every first read FAILs. Eight jobs
  // whose repeats FAIL too fill the queue. Six repeats that deliver every codeword are
  // then taken within two cycles, the three whose last mark comes with the response in
  // their second; a ninth repeat that FAILs waits at the port until completions flow
  // again, within 32 records.
  task automatic case_batch_full();
    int waited;

    // Skip below the case's 15 jobs. A job holds at most one batch entry until its last
    // completion, so with fewer jobs than the queue's eight entries it can never fill.
    if (TB_JOBS < 15) begin
      $display("[unit_rrs] case batch_full: skipped, the queue of %0d entries cannot fill with %0d jobs",
               TKN_BATCH_HOLD, TB_JOBS);
      return;
    end
    begin_case("batch_full", 11);
    p_job = 100;
    p_fail = 100;
    p_cpl_ready = 0;
    p_undeliver = 0;
    rsp_groups = 0;
    apply_reset(4);
    for (int index = 0; index < 8; index++) queue_planned(8'hFF, 1, -1, 0);
    for (int index = 0; index < 3; index++) queue_planned(8'h05, 0, -1, 1);
    for (int index = 0; index < 3; index++) queue_planned(8'h0C, 0, 0, 2);
    queue_planned(8'h01, 1, -1, 3);
    waited = 0;
    while ((admissions.size() != 0 || reg_rrs_job_valid) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    rsp_groups = 32'b0001;
    wait_answered(20000);
    if (u_dut.u_hard.rrs_batch_count != 4'd8) begin
      fail_check($sformatf("batch queue holds %0d entries after eight given-up reads", u_dut.u_hard.rrs_batch_count));
    end
    rsp_groups = 32'b0011;
    wait_answered(20000);
    rsp_groups = 32'b0111;
    wait_answered(20000);
    rsp_groups = 32'b1111;
    waited = 0;
    while (hold_cycles < 300 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (hold_cycles < 300) fail_check("the ninth given-up read was not held while completions were held back");
    p_cpl_ready = 40;
    wait_idle(CASE_CYCLES);
    check_quiet();
    if (repeats_taken_full < 6) begin
      fail_check($sformatf("%0d delivered repeats taken with the batch queue full, expected 6", repeats_taken_full));
    end
    if (holds_short < 3) fail_check($sformatf("%0d one-cycle holds for a mark with the response, expected 3", holds_short));
    if (holds_needed < 1) fail_check("no hold of a given-up read");
    end_case($sformatf("%0d cycles full, %0d passed it, %0d delivered repeats taken full, %0d one-cycle holds, %0d needed holds, at most %0d records held; %s",
                       batch_full_cycles, passed_full, repeats_taken_full, holds_short, holds_needed,
                       max_hold_records, stats()));
  endtask

  // Tag lookup validity: only from the request handshake until the response is accepted
  task automatic case_tag_window();
    begin_case("tag_window", 9);
    strict_lookup = 1'b1;
    p_req_ready = 30;
    p_fail = 20;
    p_undeliver = 20;
    apply_reset(4);
    queue_jobs(40);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // Random traffic with backpressure everywhere
  task automatic case_random(input int seed);
    begin_case($sformatf("random_%0d", seed), 100 + seed);
    p_job = pick(20, 90);
    p_req_ready = pick(20, 100);
    p_rsp = pick(20, 100);
    p_dlv = pick(20, 90);
    p_res = pick(20, 90);
    p_cpl_ready = pick(10, 100);
    p_fail = pick(0, 40);
    p_undeliver = pick(0, 40);
    p_late = pick(0, 60);
    p_supported = pick(60, 100);
    apply_reset(4);
    queue_jobs(400);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case(stats());
  endtask

  // Reset in mid-traffic, then a job offered from the first cycle after reset
  task automatic case_reset_traffic();
    int cut;
    begin_case("reset_traffic", 10);
    p_cpl_ready = 40;
    p_fail = 20;
    p_undeliver = 20;
    apply_reset(4);
    queue_jobs(60);
    cut = pick(300, 900);
    repeat (cut) @(negedge clk);
    if (open_count() == 0 && jobs_admitted == jobs_done) fail_check("no traffic when reset came");
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    p_job = 100;
    p_req_ready = 100;
    hold_rsp = 1'b1;
    strict_lookup = 1'b1;
    sweep_lookup = 1'b1;
    queue_jobs(1);
    rst_n = 1'b1;
    repeat (2 * TB_TAGS) @(negedge clk);
    if (requests_sent != 1) fail_check($sformatf("%0d requests after reset, expected 1", requests_sent));
    strict_lookup = 1'b0;
    sweep_lookup = 1'b0;
    hold_rsp = 1'b0;
    p_job = 60;
    p_req_ready = 70;
    queue_jobs(20);
    wait_idle(CASE_CYCLES);
    check_quiet();
    end_case($sformatf("reset after %0d cycles; %s", cut, stats()));
  endtask

  // Reset falls before the first clock edge so that the asynchronous reset takes effect
  initial begin
    #1 rst_n = 1'b0;
  end

  initial begin
    reg_rrs_job_valid = 1'b0;
    m_req_ready = 1'b0;
    s_rsp_valid = 1'b0;
    ing_rrs_dlv_valid = 1'b0;
    out_rrs_res_valid = 1'b0;
    reg_rrs_cpl_ready = 1'b0;
    ing_rrs_tag = '0;
    out_rrs_res_soft = 1'b0;
    for (int job = 0; job < TB_JOBS; job++) begin
      table_die[job] = '0;
      table_row[job] = '0;
      table_ptype[job] = '0;
      table_mask[job] = '0;
      table_policy[job] = '0;
    end
    set_knobs(0);
    model_reset();
    script_clear();
    registers_reset();
    $display("[unit_rrs] build TKN_SOFT=%0d TKN_RLT=%0d, %0d contexts, %0d jobs, %0d tags", TB_SOFT,
             TB_RLT, TB_CONTEXTS, TB_JOBS, TB_TAGS);

    case_reset_closed();
    case_first_read();
    if (TB_SOFT == 0) case_unsupported();
    case_fail_repeat();
    case_fail_once();
    case_undelivered();
    case_late_marks();
    case_tag_exhaust();
    case_tag_window();
    case_batch_full();
    case_random(1);
    case_random(2);
    case_random(3);
    case_reset_traffic();

    case_ladder_first();
    case_ladder_track();
    case_ladder_stale_track();
    case_ladder_valley();
    case_ladder_soft();
    case_ladder_fail_twice();
    case_ladder_caps();
    case_ladder_two_pages();
    case_ladder_soft_policy();
    case_ladder_write();
    case_ladder_undelivered();
    case_ladder_all_busy();
    case_ladder_first_entries();
    case_ladder_soft_waits();
    case_ladder_first_order();
    case_ladder_commit();
    case_ladder_commit_soft();
    case_ladder_commit_scan();
    case_ladder_commit_centre(1);
    case_ladder_commit_centre(2);
    case_ladder_commit_centre(3);
    case_ladder_commit_track_repeat(1'b0);
    case_ladder_commit_track_repeat(1'b1);
    case_ladder_commit_retry_repeat();
    case_ladder_crc_end();
    case_ladder_pilot_done();
    case_ladder_probe_learn();
    case_ladder_no_weight();
    case_ladder_split_latch();
    case_ladder_base_levels();
    case_ladder_soft_levels();
    case_ladder_commit_twice();
    case_ladder_track_zero();
    case_ladder_random(1, 150, 1'b0);
    case_ladder_random(2, 150, 1'b0);
    case_ladder_random(3, 80, 1'b1);

    $display("[unit_rrs] %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit_rrs: %0d cases failed", failed);
    $finish;
  end

endmodule

bind tkn_fifo tkn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
