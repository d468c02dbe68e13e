// Recovery sequencer cover points

module tkn_rrs_cov (
    clk,
    rst_n,
    reg_rrs_job_valid,
    rrs_reg_job_ready,
    reg_rrs_job_id,
    reg_rrs_job_write,
    reg_rrs_job_policy,
    m_req_valid,
    m_req_ready,
    m_req_tag,
    m_req_sense,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_tag,
    s_rsp_fail,
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_code,
    rrs_reg_cpl_valid,
    reg_rrs_cpl_ready,
    rrs_reg_cpl_job,
    rrs_reg_cpl_status,
    rrs_reg_cpl_flags,
    rrs_reg_cpl_decoder,
    rrs_reg_cpl_reads,
    rrs_reg_cpl_code,
    rrs_reg_learned,
    rrs_reg_rctx_busy,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rrs_rlt_up_valid,
    rlt_rrs_up_ready,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut
);

`include "tkn_defs.vh"

  localparam int READ_CAP = 1 + 16 + 7;

  input logic clk;
  input logic rst_n;
  input logic reg_rrs_job_valid;
  input logic rrs_reg_job_ready;
  input logic [TKN_JOB_W-1:0] reg_rrs_job_id;
  input logic reg_rrs_job_write;
  input logic [TKN_POLICY_W-1:0] reg_rrs_job_policy;
  input logic m_req_valid;
  input logic m_req_ready;
  input logic [TKN_TAG_W-1:0] m_req_tag;
  input logic [1:0] m_req_sense;
  input logic s_rsp_valid;
  input logic s_rsp_ready;
  input logic [TKN_TAG_W-1:0] s_rsp_tag;
  input logic s_rsp_fail;
  input logic out_rrs_res_valid;
  input logic rrs_out_res_ready;
  input logic [TKN_RES_W-1:0] out_rrs_res_kind;
  input logic [TKN_CODE_W-1:0] out_rrs_res_code;
  input logic rrs_reg_cpl_valid;
  input logic reg_rrs_cpl_ready;
  input logic [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  input logic [3:0] rrs_reg_cpl_status;
  input logic [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  input logic [1:0] rrs_reg_cpl_decoder;
  input logic [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  input logic [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  input logic [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;
  input logic [3:0] rrs_reg_rctx_busy;
  input logic rlt_rrs_lu_resp;
  input logic rlt_rrs_lu_hit;
  input logic rrs_rlt_up_valid;
  input logic rlt_rrs_up_ready;
  input logic rrs_sfb_conv_valid;
  input logic sfb_rrs_conv_ready;
  input logic [TKN_LUT_W-1:0] rrs_sfb_conv_lut;

  wire req_fire = m_req_valid && m_req_ready;
  wire rsp_fire = s_rsp_valid && s_rsp_ready;
  wire res_fire = out_rrs_res_valid && rrs_out_res_ready;
  wire cpl_fire = rrs_reg_cpl_valid && reg_rrs_cpl_ready;

  // Remember each job's policy and each tag's sense, and count open requests
  logic [TKN_POLICY_W-1:0] job_policy[TKN_JOBS];
  logic job_write[TKN_JOBS];
  logic [1:0] tag_sense[TKN_TAGS];
  int open_tags;
  logic [TKN_LEARNED_ALL_W-1:0] learned_q;

  always @(posedge clk) begin
    learned_q <= rrs_reg_learned;
    if (!rst_n) begin
      open_tags <= 0;
    end else begin
      open_tags <= open_tags + int'(req_fire) - int'(rsp_fire);
    end
    if (reg_rrs_job_valid && rrs_reg_job_ready) begin
      job_policy[reg_rrs_job_id] <= reg_rrs_job_policy;
      job_write[reg_rrs_job_id]  <= reg_rrs_job_write;
    end
    if (req_fire) tag_sense[m_req_tag] <= m_req_sense;
  end

  wire [TKN_POLICY_W-1:0] cpl_policy = job_policy[rrs_reg_cpl_job];
  wire cpl_read = cpl_fire && !job_write[rrs_reg_cpl_job];
  wire cpl_recovered = cpl_read && (rrs_reg_cpl_status == TKN_ST_RECOVERED);
  wire cpl_failed = cpl_read &&
      ((rrs_reg_cpl_status == TKN_ST_UNCORR) || (rrs_reg_cpl_status == TKN_ST_CRC_MISMATCH));

  // Ladder steps, by the reads they make
  cov_ladder_first_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && out_rrs_res_code == TKN_CODE_DEFAULT);

  cov_ladder_track_hit :
  cover property (@(posedge clk) disable iff (!rst_n) rlt_rrs_lu_resp && rlt_rrs_lu_hit);

  cov_ladder_track_miss :
  cover property (@(posedge clk) disable iff (!rst_n) rlt_rrs_lu_resp && !rlt_rrs_lu_hit);

  cov_ladder_retry_read :
  cover property (@(posedge clk) disable iff (!rst_n) res_fire && out_rrs_res_code < 8'd16);

  cov_ladder_valley_read :
  cover property (@(posedge clk) disable iff (!rst_n) res_fire && out_rrs_res_code == TKN_CODE_LEARNED);

  cov_ladder_valley_success :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && out_rrs_res_code == TKN_CODE_LEARNED && out_rrs_res_kind == TKN_RES_WRITTEN);

  cov_ladder_valley_learned :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_reg_learned != learned_q);

  cov_ladder_soft_read :
  cover property (@(posedge clk) disable iff (!rst_n) req_fire && m_req_sense == TKN_SENSE_SOFT);

  // Ladder exits
  cov_exit_first_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_read && rrs_reg_cpl_status <= TKN_ST_CORRECTED && rrs_reg_cpl_reads == 5'd2);

  cov_exit_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_recovered && rrs_reg_cpl_decoder == TKN_DEC_BF && rrs_reg_cpl_code < 8'd16);

  cov_exit_valley :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_recovered && rrs_reg_cpl_decoder == TKN_DEC_BF && rrs_reg_cpl_code == TKN_CODE_LEARNED);

  cov_exit_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_recovered && rrs_reg_cpl_decoder == TKN_DEC_LSD && cpl_policy == TKN_POL_AUTO);

  cov_exit_soft_failed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_failed && rrs_reg_cpl_decoder == TKN_DEC_LSD);

  cov_exit_cap :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_read && int'(rrs_reg_cpl_reads) == READ_CAP);

  cov_exit_read_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_failed && cpl_policy == TKN_POL_AUTO && rrs_reg_cpl_flags[TKN_FL_READ_FAIL]);

  cov_exit_crc_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_read && cpl_policy == TKN_POL_AUTO && rrs_reg_cpl_status == TKN_ST_CRC_MISMATCH &&
      rrs_reg_cpl_reads > 5'd1);

  cov_exit_hard_policy :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_failed && cpl_policy == TKN_POL_HARD);

  cov_exit_track_update :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_rlt_up_valid && rlt_rrs_up_ready);

  // Soft policies and LLR tables
  cov_policy_soft1 :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_recovered && cpl_policy == TKN_POL_SOFT1);

  cov_policy_soft2 :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_recovered && cpl_policy == TKN_POL_SOFT2);

  cov_policy_soft3 :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_recovered && cpl_policy == TKN_POL_SOFT3);

  cov_policy_unsupported :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_read && rrs_reg_cpl_flags[TKN_FL_UNSUPPORTED] && rrs_reg_cpl_reads == '0);

  wire conv_fire = rrs_sfb_conv_valid && sfb_rrs_conv_ready;

  cov_llr_table_0 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd0);

  cov_llr_table_1 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd1);

  cov_llr_table_2 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd2);

  cov_llr_table_3 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd3);

  cov_llr_table_4 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd4);

  cov_llr_table_5 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd5);

  cov_llr_table_6 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd6);

  cov_llr_table_7 :
  cover property (@(posedge clk) disable iff (!rst_n) conv_fire && rrs_sfb_conv_lut == 3'd7);

  // Read failures, on hard and soft reads and on a program
  cov_fail_hard_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && s_rsp_fail && tag_sense[s_rsp_tag] == TKN_SENSE_HARD);

  cov_fail_soft_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && s_rsp_fail && tag_sense[s_rsp_tag] == TKN_SENSE_SOFT);

  cov_fail_program :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && s_rsp_fail && tag_sense[s_rsp_tag] == TKN_SENSE_PROGRAM);

  // Full tag pool and recovery contexts
  cov_tags_full :
  cover property (@(posedge clk) disable iff (!rst_n) open_tags == TKN_TAGS);

  cov_contexts_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(rrs_reg_rctx_busy) == TKN_RCTX);

endmodule
