// Request port proof harness

module tkn_rrs_req_formal (
    clk,
    rst_n,
    rec_valid,
    rec_ctx,
    rec_mask,
    rec_offsets,
    rec_die,
    rec_row,
    rec_ptype,
    rec_job,
    look_code,
    soft_req_valid,
    soft_req_die,
    soft_req_row,
    soft_req_ptype,
    soft_req_mask,
    soft_req_offsets,
    soft_req_pair,
    soft_req_job,
    soft_tag_code,
    base_valid,
    base_program,
    base_owner,
    base_owner_idx,
    base_repeat,
    base_job,
    base_mask,
    base_die,
    base_row,
    base_ptype,
    m_req_ready,
    s_rsp_valid,
    s_rsp_tag,
    s_rsp_fail,
    rsp_stall,
    bat_fill_next,
    ing_rrs_tag,
    ing_rrs_dlv_valid,
    ing_rrs_dlv_tag,
    ing_rrs_dlv_cw
);

  `include "tkn_defs.vh"

  localparam integer OWN_W = 2;
  localparam integer CTX_W = 3;

  input logic clk;
  input logic rst_n;
  input logic rec_valid;
  input logic [CTX_W-1:0] rec_ctx;
  input logic [TKN_MASK_W-1:0] rec_mask;
  input logic [TKN_OFFSETS_W-1:0] rec_offsets;
  input logic [TKN_DIE_W-1:0] rec_die;
  input logic [TKN_ROW_W-1:0] rec_row;
  input logic [TKN_PTYPE_W-1:0] rec_ptype;
  input logic [TKN_JOB_W-1:0] rec_job;
  input logic [TKN_CODE_W-1:0] look_code;
  input logic soft_req_valid;
  input logic [TKN_DIE_W-1:0] soft_req_die;
  input logic [TKN_ROW_W-1:0] soft_req_row;
  input logic [TKN_PTYPE_W-1:0] soft_req_ptype;
  input logic [TKN_MASK_W-1:0] soft_req_mask;
  input logic [TKN_OFFSETS_W-1:0] soft_req_offsets;
  input logic [TKN_PAIR_W-1:0] soft_req_pair;
  input logic [TKN_JOB_W-1:0] soft_req_job;
  input logic [TKN_CODE_W-1:0] soft_tag_code;
  input logic base_valid;
  input logic base_program;
  input logic [OWN_W-1:0] base_owner;
  input logic [CTX_W-1:0] base_owner_idx;
  input logic base_repeat;
  input logic [TKN_JOB_W-1:0] base_job;
  input logic [TKN_MASK_W-1:0] base_mask;
  input logic [TKN_DIE_W-1:0] base_die;
  input logic [TKN_ROW_W-1:0] base_row;
  input logic [TKN_PTYPE_W-1:0] base_ptype;
  input logic m_req_ready;
  input logic s_rsp_valid;
  input logic [TKN_TAG_W-1:0] s_rsp_tag;
  input logic s_rsp_fail;
  input logic rsp_stall;
  input logic [TKN_BATCH_FILL_W-1:0] bat_fill_next;
  input logic [TKN_TAG_W-1:0] ing_rrs_tag;
  input logic ing_rrs_dlv_valid;
  input logic [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  input logic [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  logic rec_grant;
  logic [CTX_W-1:0] look_ctx;
  logic soft_req_ready;
  logic base_grant;
  logic [TKN_TAG_W-1:0] issue_tag;
  logic m_req_valid;
  logic [TKN_TAG_W-1:0] m_req_tag;
  logic [1:0] m_req_op;
  logic [TKN_DIE_W-1:0] m_req_die;
  logic [TKN_ROW_W-1:0] m_req_row;
  logic [TKN_PTYPE_W-1:0] m_req_ptype;
  logic [TKN_OFFSETS_W-1:0] m_req_offsets;
  logic [1:0] m_req_sense;
  logic [TKN_MASK_W-1:0] m_req_mask;
  logic [TKN_JOB_W-1:0] req_job;
  logic s_rsp_ready;
  logic rsp_valid_s1;
  logic [TKN_TAG_W-1:0] rsp_tag_s1;
  logic [OWN_W-1:0] rsp_owner_s1;
  logic [CTX_W-1:0] rsp_owner_idx_s1;
  logic [TKN_JOB_W-1:0] rsp_job_s1;
  logic [TKN_MASK_W-1:0] rsp_mask_s1;
  logic rsp_fail_s1;
  logic [TKN_MASK_W-1:0] rsp_dlv_s1;
  logic [TKN_MASK_W-1:0] rsp_marked_s1;
  logic [TKN_JOB_W-1:0] rsp_job_next;
  logic rrs_ing_tag_valid;
  logic [TKN_JOB_W-1:0] rrs_ing_tag_job;
  logic [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  logic [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  logic [TKN_CODE_W-1:0] rrs_ing_tag_code;
  logic [1:0] rrs_ing_tag_sense;
  logic [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  logic rrs_read_sent;
  logic rrs_read_fail;
  logic req_busy;

  tkn_rrs_req u_req (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_valid        (rec_valid),
      .rec_grant        (rec_grant),
      .rec_ctx          (rec_ctx),
      .rec_mask         (rec_mask),
      .rec_offsets      (rec_offsets),
      .rec_die          (rec_die),
      .rec_row          (rec_row),
      .rec_ptype        (rec_ptype),
      .rec_job          (rec_job),
      .look_ctx         (look_ctx),
      .look_code        (look_code),
      .soft_req_valid   (soft_req_valid),
      .soft_req_ready   (soft_req_ready),
      .soft_req_die     (soft_req_die),
      .soft_req_row     (soft_req_row),
      .soft_req_ptype   (soft_req_ptype),
      .soft_req_mask    (soft_req_mask),
      .soft_req_offsets (soft_req_offsets),
      .soft_req_pair    (soft_req_pair),
      .soft_req_job     (soft_req_job),
      .soft_tag_code    (soft_tag_code),
      .base_valid       (base_valid),
      .base_grant       (base_grant),
      .base_program     (base_program),
      .base_owner       (base_owner),
      .base_owner_idx   (base_owner_idx),
      .base_repeat      (base_repeat),
      .base_job         (base_job),
      .base_mask        (base_mask),
      .base_die         (base_die),
      .base_row         (base_row),
      .base_ptype       (base_ptype),
      .issue_tag        (issue_tag),
      .m_req_valid      (m_req_valid),
      .m_req_ready      (m_req_ready),
      .m_req_tag        (m_req_tag),
      .m_req_op         (m_req_op),
      .m_req_die        (m_req_die),
      .m_req_row        (m_req_row),
      .m_req_ptype      (m_req_ptype),
      .m_req_offsets    (m_req_offsets),
      .m_req_sense      (m_req_sense),
      .m_req_mask       (m_req_mask),
      .req_job          (req_job),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_ready      (s_rsp_ready),
      .s_rsp_tag        (s_rsp_tag),
      .s_rsp_fail       (s_rsp_fail),
      .rsp_valid_s1     (rsp_valid_s1),
      .rsp_stall        (rsp_stall),
      .bat_fill_next    (bat_fill_next),
      .rsp_tag_s1       (rsp_tag_s1),
      .rsp_owner_s1     (rsp_owner_s1),
      .rsp_owner_idx_s1 (rsp_owner_idx_s1),
      .rsp_job_s1       (rsp_job_s1),
      .rsp_mask_s1      (rsp_mask_s1),
      .rsp_fail_s1      (rsp_fail_s1),
      .rsp_dlv_s1       (rsp_dlv_s1),
      .rsp_marked_s1    (rsp_marked_s1),
      .rsp_job_next     (rsp_job_next),
      .ing_rrs_tag      (ing_rrs_tag),
      .rrs_ing_tag_valid(rrs_ing_tag_valid),
      .rrs_ing_tag_job  (rrs_ing_tag_job),
      .rrs_ing_tag_mask (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv  (rrs_ing_tag_dlv),
      .rrs_ing_tag_code (rrs_ing_tag_code),
      .rrs_ing_tag_sense(rrs_ing_tag_sense),
      .rrs_ing_tag_pair (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid(ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag  (ing_rrs_dlv_tag),
      .ing_rrs_dlv_cw   (ing_rrs_dlv_cw),
      .rrs_read_sent    (rrs_read_sent),
      .rrs_read_fail    (rrs_read_fail),
      .req_busy         (req_busy)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Channel controller: one response per sent request, only for a tag that
  // is outstanding; ingest delivers only for an outstanding tag
  logic [TKN_TAGS-1:0] sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      for (int tag = 0; tag < TKN_TAGS; tag++) begin
        if (m_req_valid && m_req_ready && m_req_tag == TKN_TAG_W'(tag)) begin
          sent[tag] <= 1'b1;
        end else if (s_rsp_valid && s_rsp_ready && s_rsp_tag == TKN_TAG_W'(tag)) begin
          sent[tag] <= 1'b0;
        end
      end
    end
  end

  // A response stays on the port unchanged until it is taken
  logic rsp_wait_q;
  logic [TKN_TAG_W-1:0] rsp_tag_q;
  logic rsp_fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait_q <= 1'b0;
      rsp_tag_q  <= '0;
      rsp_fail_q <= 1'b0;
    end else begin
      rsp_wait_q <= s_rsp_valid && !s_rsp_ready;
      rsp_tag_q  <= s_rsp_tag;
      rsp_fail_q <= s_rsp_fail;
    end
  end

  always @(*) begin
    if (rst_n && rsp_wait_q) begin
      assume (s_rsp_valid && s_rsp_tag == rsp_tag_q && s_rsp_fail == rsp_fail_q);
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!s_rsp_valid || sent[s_rsp_tag]);
      assume (!ing_rrs_dlv_valid || sent[ing_rrs_dlv_tag]);
    end
  end

endmodule
