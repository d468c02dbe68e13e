// Read request sequencer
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
    rrs_reg_busy,
    rrs_reg_rctx_busy,
    rrs_read_sent,
    rrs_read_fail
);

  // The builds differ here only once the recovery ladder and soft path exist
  // verilator lint_off UNUSEDPARAM
  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;
  // verilator lint_on UNUSEDPARAM

`include "tkn_defs.vh"

  // First reads queued per job, repeats per freed tag
  localparam integer FIRST_DEPTH = TKN_JOBS;
  localparam integer REPEAT_DEPTH = TKN_TAGS;
  localparam integer REPEAT_W = TKN_JOB_W + TKN_MASK_W;
  localparam integer BATCH_DEPTH = 8;
  localparam integer BATCH_W = TKN_JOB_W + TKN_MASK_W + 1;
  localparam integer FIRST_CNT_W = 6;
  localparam integer REPEAT_CNT_W = 6;
  localparam integer BATCH_CNT_W = 4;
  localparam integer STEP_BITS = TKN_JOBS * TKN_CWS;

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

  output reg m_req_valid;
  input wire m_req_ready;
  output reg [TKN_TAG_W-1:0] m_req_tag;
  output wire [1:0] m_req_op;
  output reg [TKN_DIE_W-1:0] m_req_die;
  output reg [TKN_ROW_W-1:0] m_req_row;
  output reg [TKN_PTYPE_W-1:0] m_req_ptype;
  output wire [TKN_OFFSETS_W-1:0] m_req_offsets;
  output wire [1:0] m_req_sense;
  output reg [TKN_MASK_W-1:0] m_req_mask;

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

  output wire rrs_reg_busy;
  output wire [3:0] rrs_reg_rctx_busy;
  output reg rrs_read_sent;
  output reg rrs_read_fail;

  // Tag table
  reg [TKN_TAGS-1:0] tag_valid;
  reg [TKN_JOB_W-1:0] tag_job[0:TKN_TAGS-1];
  reg [TKN_MASK_W-1:0] tag_mask[0:TKN_TAGS-1];
  reg [TKN_MASK_W-1:0] tag_dlv[0:TKN_TAGS-1];

  // First-step state per job and codeword
  reg [STEP_BITS-1:0] step_repeat;
  reg [STEP_BITS-1:0] step_failed;

  // Response stage
  reg rsp_valid_s1;
  reg [TKN_TAG_W-1:0] rsp_tag_s1;
  reg rsp_fail_s1;
  reg rsp_open;

  // Issue selection
  wire first_in_valid;
  wire first_in_ready;
  wire first_out_valid;
  wire first_out_ready;
  wire [TKN_JOB_W-1:0] first_out_job;
  wire [FIRST_CNT_W-1:0] first_count;
  wire repeat_in_valid;
  wire repeat_in_ready;
  wire [REPEAT_W-1:0] repeat_in_data;
  wire repeat_out_valid;
  wire repeat_out_ready;
  wire [REPEAT_W-1:0] repeat_out_data;
  wire [REPEAT_CNT_W-1:0] repeat_count;
  wire batch_in_valid;
  wire batch_in_ready;
  wire [BATCH_W-1:0] batch_in_data;
  wire batch_out_valid;
  wire batch_out_ready;
  wire [BATCH_W-1:0] batch_out_data;
  wire [BATCH_CNT_W-1:0] batch_count;

  reg tag_free_found;
  reg [TKN_TAG_W-1:0] tag_free;
  wire req_slot_open;
  wire issue_repeat;
  wire issue_first;
  wire issue;
  wire [TKN_JOB_W-1:0] issue_job;
  wire [TKN_MASK_W-1:0] issue_mask;

  // Admission split
  wire job_supported;
  wire job_push_first;
  wire job_push_batch;

  // Response processing
  wire rsp_accept;
  wire [TKN_MASK_W-1:0] rsp_mask;
  wire [TKN_MASK_W-1:0] rsp_dlv_bypass;
  wire [TKN_MASK_W-1:0] rsp_missing;
  wire [TKN_JOB_W-1:0] rsp_job;
  reg [TKN_MASK_W-1:0] rsp_repeat_used;
  wire [TKN_MASK_W-1:0] rsp_again;
  wire [TKN_MASK_W-1:0] rsp_given_up;
  wire rsp_stall;

  integer free_index;
  integer used_index;
  integer table_index;

  // Admission
  assign job_supported = !reg_rrs_job_write &&
      ((reg_rrs_job_policy == TKN_POL_AUTO) || (reg_rrs_job_policy == TKN_POL_HARD));
  assign rrs_reg_job_ready = first_in_ready && batch_in_ready && !rsp_valid_s1;
  assign job_push_first = reg_rrs_job_valid && rrs_reg_job_ready && job_supported;
  assign job_push_batch = reg_rrs_job_valid && rrs_reg_job_ready && !job_supported;
  assign first_in_valid = job_push_first;

  tkn_fifo #(
      .WIDTH(TKN_JOB_W),
      .DEPTH(FIRST_DEPTH)
  ) u_first_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_in_valid),
      .in_ready (first_in_ready),
      .in_data  (reg_rrs_job_id),
      .out_valid(first_out_valid),
      .out_ready(first_out_ready),
      .out_data (first_out_job),
      .count    (first_count)
  );

  tkn_fifo #(
      .WIDTH(REPEAT_W),
      .DEPTH(REPEAT_DEPTH)
  ) u_repeat_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (repeat_in_valid),
      .in_ready (repeat_in_ready),
      .in_data  (repeat_in_data),
      .out_valid(repeat_out_valid),
      .out_ready(repeat_out_ready),
      .out_data (repeat_out_data),
      .count    (repeat_count)
  );

  // Lowest free tag
  always @(*) begin
    tag_free_found = 1'b0;
    tag_free = {TKN_TAG_W{1'b0}};
    for (free_index = TKN_TAGS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!tag_valid[free_index]) begin
        tag_free_found = 1'b1;
        tag_free = free_index[TKN_TAG_W-1:0];
      end
    end
  end

  // Select the next request; repeats go first
  assign req_slot_open = !m_req_valid || m_req_ready;
  assign issue_repeat = req_slot_open && tag_free_found && repeat_out_valid;
  assign issue_first = req_slot_open && tag_free_found && !repeat_out_valid && first_out_valid;
  assign issue = issue_repeat || issue_first;
  assign repeat_out_ready = issue_repeat;
  assign first_out_ready = issue_first;
  assign issue_job = issue_repeat ? repeat_out_data[REPEAT_W-1:TKN_MASK_W] : first_out_job;
  assign rrs_jt_id = issue_job;
  assign issue_mask = issue_repeat ? repeat_out_data[TKN_MASK_W-1:0] : jt_rrs_mask;

  // Request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_req_valid   <= 1'b0;
      m_req_tag     <= {TKN_TAG_W{1'b0}};
      m_req_die     <= {TKN_DIE_W{1'b0}};
      m_req_row     <= {TKN_ROW_W{1'b0}};
      m_req_ptype   <= {TKN_PTYPE_W{1'b0}};
      m_req_mask    <= {TKN_MASK_W{1'b0}};
      rrs_read_sent <= 1'b0;
    end else begin
      rrs_read_sent <= m_req_valid && m_req_ready;
      if (issue) begin
        m_req_valid <= 1'b1;
        m_req_tag   <= tag_free;
        m_req_die   <= jt_rrs_die;
        m_req_row   <= jt_rrs_row;
        m_req_ptype <= jt_rrs_ptype;
        m_req_mask  <= issue_mask;
      end else if (m_req_ready) begin
        m_req_valid <= 1'b0;
      end
    end
  end

  assign m_req_op      = TKN_REQ_OP_READ;
  assign m_req_sense   = TKN_SENSE_HARD;
  assign m_req_offsets = {TKN_OFFSETS_W{1'b0}};

  // Response capture; processed one cycle later so that late delivery marks are seen
  assign rsp_stall = rsp_valid_s1 &&
      (((|rsp_given_up) && !batch_in_ready) || ((|rsp_again) && !repeat_in_ready));
  assign s_rsp_ready = rsp_open && !rsp_stall;
  assign rsp_accept = s_rsp_valid && s_rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1  <= 1'b0;
      rsp_tag_s1    <= {TKN_TAG_W{1'b0}};
      rsp_fail_s1   <= 1'b0;
      rrs_read_fail <= 1'b0;
      rsp_open      <= 1'b0;
    end else begin
      rsp_open      <= 1'b1;
      rrs_read_fail <= rsp_accept && s_rsp_fail;
      if (!rsp_stall) begin
        rsp_valid_s1 <= rsp_accept;
        if (rsp_accept) begin
          rsp_tag_s1  <= s_rsp_tag;
          rsp_fail_s1 <= s_rsp_fail;
        end
      end
    end
  end

  // Codewords of the read that must be read again or given up
  assign rsp_job = tag_job[rsp_tag_s1];
  assign rsp_mask = tag_mask[rsp_tag_s1];
  assign rsp_dlv_bypass = (ing_rrs_dlv_valid && (ing_rrs_dlv_tag == rsp_tag_s1)) ?
      (8'd1 << ing_rrs_dlv_cw) : {TKN_MASK_W{1'b0}};
  assign rsp_missing = rsp_fail_s1 ? rsp_mask :
      (rsp_mask & ~(tag_dlv[rsp_tag_s1] | rsp_dlv_bypass));

  always @(*) begin
    for (used_index = 0; used_index < TKN_CWS; used_index = used_index + 1) begin
      rsp_repeat_used[used_index] = step_repeat[{rsp_job, used_index[TKN_CW_W-1:0]}];
    end
  end

  assign rsp_again = rsp_missing & ~rsp_repeat_used;
  assign rsp_given_up = rsp_missing & rsp_repeat_used;
  assign repeat_in_valid = rsp_valid_s1 && !rsp_stall && (|rsp_again);
  assign repeat_in_data = {rsp_job, rsp_again};

  // Tag table and first-step state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid   <= {TKN_TAGS{1'b0}};
      step_repeat <= {STEP_BITS{1'b0}};
      step_failed <= {STEP_BITS{1'b0}};
      for (table_index = 0; table_index < TKN_TAGS; table_index = table_index + 1) begin
        tag_job[table_index]  <= {TKN_JOB_W{1'b0}};
        tag_mask[table_index] <= {TKN_MASK_W{1'b0}};
        tag_dlv[table_index]  <= {TKN_MASK_W{1'b0}};
      end
    end else begin
      if (ing_rrs_dlv_valid) begin
        tag_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw] <= 1'b1;
      end
      if (rsp_valid_s1 && !rsp_stall) begin
        tag_valid[rsp_tag_s1] <= 1'b0;
        for (table_index = 0; table_index < TKN_CWS; table_index = table_index + 1) begin
          if (rsp_again[table_index]) begin
            step_repeat[{rsp_job, table_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
          if (rsp_missing[table_index]) begin
            step_failed[{rsp_job, table_index[TKN_CW_W-1:0]}] <= 1'b1;
          end
        end
      end
      if (issue) begin
        tag_valid[tag_free] <= 1'b1;
        tag_job[tag_free]   <= issue_job;
        tag_mask[tag_free]  <= issue_mask;
        tag_dlv[tag_free]   <= {TKN_MASK_W{1'b0}};
      end
      if (reg_rrs_job_valid && rrs_reg_job_ready) begin
        for (table_index = 0; table_index < TKN_CWS; table_index = table_index + 1) begin
          step_repeat[{reg_rrs_job_id, table_index[TKN_CW_W-1:0]}] <= 1'b0;
          step_failed[{reg_rrs_job_id, table_index[TKN_CW_W-1:0]}] <= 1'b0;
        end
      end
    end
  end

  // Tag lookup for ingest
  // A tag is outstanding from its request handshake until its response is accepted
  assign rrs_ing_tag_valid = tag_valid[ing_rrs_tag] &&
      !(m_req_valid && (m_req_tag == ing_rrs_tag)) &&
      !(rsp_valid_s1 && (rsp_tag_s1 == ing_rrs_tag));
  assign rrs_ing_tag_job   = tag_job[ing_rrs_tag];
  assign rrs_ing_tag_mask  = tag_mask[ing_rrs_tag];
  assign rrs_ing_tag_dlv   = tag_dlv[ing_rrs_tag];
  assign rrs_ing_tag_code  = TKN_CODE_DEFAULT;
  assign rrs_ing_tag_sense = TKN_SENSE_HARD;

  // Codewords completed without a decode: unsupported jobs and given-up reads
  assign batch_in_valid = job_push_batch || (rsp_valid_s1 && !rsp_stall && (|rsp_given_up));
  assign batch_in_data = job_push_batch ? {1'b0, reg_rrs_job_id, reg_rrs_job_mask} :
      {1'b1, rsp_job, rsp_given_up};

  tkn_fifo #(
      .WIDTH(BATCH_W),
      .DEPTH(BATCH_DEPTH)
  ) u_batch_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (batch_in_valid),
      .in_ready (batch_in_ready),
      .in_data  (batch_in_data),
      .out_valid(batch_out_valid),
      .out_ready(batch_out_ready),
      .out_data (batch_out_data),
      .count    (batch_count)
  );

  // Completion requests
  tkn_rrs_cpl u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .batch_valid         (batch_out_valid),
      .batch_ready         (batch_out_ready),
      .batch_data          (batch_out_data),
      .step_repeat         (step_repeat),
      .step_failed         (step_failed),
      .out_rrs_res_valid   (out_rrs_res_valid),
      .rrs_out_res_ready   (rrs_out_res_ready),
      .out_rrs_res_kind    (out_rrs_res_kind),
      .out_rrs_res_job     (out_rrs_res_job),
      .out_rrs_res_cw      (out_rrs_res_cw),
      .out_rrs_res_code    (out_rrs_res_code),
      .out_rrs_res_iters   (out_rrs_res_iters),
      .out_rrs_res_corr    (out_rrs_res_corr),
      .out_rrs_res_decoded (out_rrs_res_decoded),
      .out_rrs_res_bus_err (out_rrs_res_bus_err),
      .rrs_reg_cpl_valid   (rrs_reg_cpl_valid),
      .reg_rrs_cpl_ready   (reg_rrs_cpl_ready),
      .rrs_reg_cpl_job     (rrs_reg_cpl_job),
      .rrs_reg_cpl_cw      (rrs_reg_cpl_cw),
      .rrs_reg_cpl_status  (rrs_reg_cpl_status),
      .rrs_reg_cpl_flags   (rrs_reg_cpl_flags),
      .rrs_reg_cpl_decoder (rrs_reg_cpl_decoder),
      .rrs_reg_cpl_corr    (rrs_reg_cpl_corr),
      .rrs_reg_cpl_iters   (rrs_reg_cpl_iters),
      .rrs_reg_cpl_reads   (rrs_reg_cpl_reads),
      .rrs_reg_cpl_code    (rrs_reg_cpl_code),
      .rrs_reg_cpl_offsets (rrs_reg_cpl_offsets)
  );

  // Inputs for the recovery ladder, not used by first reads
  wire unused_recovery;
  assign unused_recovery = ^{reg_rrs_job_die, reg_rrs_job_row, reg_rrs_job_ptype, reg_rrs_job_lut,
                             jt_rrs_policy, out_rrs_res_tag, out_rrs_res_weight, out_rrs_res_ones,
                             first_count, repeat_count, batch_count};

  // Activity
  assign rrs_reg_busy = (|tag_valid) || m_req_valid || rsp_valid_s1 || first_out_valid ||
      repeat_out_valid || batch_out_valid || rrs_reg_cpl_valid;
  assign rrs_reg_rctx_busy = 4'd0;

endmodule
