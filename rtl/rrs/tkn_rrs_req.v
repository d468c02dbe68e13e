// Request port, tag table and response stage
module tkn_rrs_req (
    clk,
    rst_n,
    ctx_req_valid,
    ctx_req_grant,
    ctx_req_mask,
    ctx_cur_offsets,
    ctx_cur_code,
    ctx_die,
    ctx_row,
    ctx_ptype,
    ctx_job,
    soft_req_valid,
    soft_req_ready,
    soft_req_die,
    soft_req_row,
    soft_req_ptype,
    soft_req_mask,
    soft_req_offsets,
    soft_req_pair,
    soft_req_job,
    soft_tag_code,
    base_valid,
    base_grant,
    base_program,
    base_owner,
    base_owner_idx,
    base_job,
    base_mask,
    base_die,
    base_row,
    base_ptype,
    issue_tag,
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
    req_job,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_tag,
    s_rsp_fail,
    rsp_valid_s1,
    rsp_stall,
    rsp_tag_s1,
    rsp_owner_s1,
    rsp_owner_idx_s1,
    rsp_job_s1,
    rsp_mask_s1,
    rsp_fail_s1,
    rsp_dlv_s1,
    ing_rrs_tag,
    rrs_ing_tag_valid,
    rrs_ing_tag_job,
    rrs_ing_tag_mask,
    rrs_ing_tag_dlv,
    rrs_ing_tag_code,
    rrs_ing_tag_sense,
    rrs_ing_tag_pair,
    ing_rrs_dlv_valid,
    ing_rrs_dlv_tag,
    ing_rrs_dlv_cw,
    rrs_read_sent,
    rrs_read_fail,
    req_busy
);

`include "tkn_defs.vh"

  localparam integer OWN_W = 2;
  localparam integer CTX_W = 3;
  localparam [1:0] OWN_HARD = 2'd0;
  localparam [1:0] OWN_CTX = 2'd1;
  localparam [1:0] OWN_SOFT = 2'd2;
  localparam [1:0] OWN_WRITE = 2'd3;

  // Recovery sources: the contexts, then the soft sequence
  localparam integer REC_N = TKN_RCTX + 1;
  localparam integer REC_W = 4;
  localparam integer REC_SOFT = TKN_RCTX;

  input wire clk;
  input wire rst_n;

  input wire [TKN_RCTX-1:0] ctx_req_valid;
  output wire [TKN_RCTX-1:0] ctx_req_grant;
  input wire [TKN_RCTX*TKN_MASK_W-1:0] ctx_req_mask;
  input wire [TKN_RCTX*TKN_OFFSETS_W-1:0] ctx_cur_offsets;
  input wire [TKN_RCTX*TKN_CODE_W-1:0] ctx_cur_code;
  input wire [TKN_RCTX*TKN_DIE_W-1:0] ctx_die;
  input wire [TKN_RCTX*TKN_ROW_W-1:0] ctx_row;
  input wire [TKN_RCTX*TKN_PTYPE_W-1:0] ctx_ptype;
  input wire [TKN_RCTX*TKN_JOB_W-1:0] ctx_job;

  input wire soft_req_valid;
  output wire soft_req_ready;
  input wire [TKN_DIE_W-1:0] soft_req_die;
  input wire [TKN_ROW_W-1:0] soft_req_row;
  input wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  input wire [TKN_MASK_W-1:0] soft_req_mask;
  input wire [TKN_OFFSETS_W-1:0] soft_req_offsets;
  input wire [TKN_PAIR_W-1:0] soft_req_pair;
  input wire [TKN_JOB_W-1:0] soft_req_job;
  input wire [TKN_CODE_W-1:0] soft_tag_code;

  input wire base_valid;
  output wire base_grant;
  input wire base_program;
  input wire [OWN_W-1:0] base_owner;
  input wire [CTX_W-1:0] base_owner_idx;
  input wire [TKN_JOB_W-1:0] base_job;
  input wire [TKN_MASK_W-1:0] base_mask;
  input wire [TKN_DIE_W-1:0] base_die;
  input wire [TKN_ROW_W-1:0] base_row;
  input wire [TKN_PTYPE_W-1:0] base_ptype;
  output wire [TKN_TAG_W-1:0] issue_tag;

  output reg m_req_valid;
  input wire m_req_ready;
  output reg [TKN_TAG_W-1:0] m_req_tag;
  output reg [1:0] m_req_op;
  output reg [TKN_DIE_W-1:0] m_req_die;
  output reg [TKN_ROW_W-1:0] m_req_row;
  output reg [TKN_PTYPE_W-1:0] m_req_ptype;
  output reg [TKN_OFFSETS_W-1:0] m_req_offsets;
  output reg [1:0] m_req_sense;
  output reg [TKN_MASK_W-1:0] m_req_mask;
  output reg [TKN_JOB_W-1:0] req_job;

  input wire s_rsp_valid;
  output wire s_rsp_ready;
  input wire [TKN_TAG_W-1:0] s_rsp_tag;
  input wire s_rsp_fail;

  output reg rsp_valid_s1;
  input wire rsp_stall;
  output reg [TKN_TAG_W-1:0] rsp_tag_s1;
  output wire [OWN_W-1:0] rsp_owner_s1;
  output wire [CTX_W-1:0] rsp_owner_idx_s1;
  output wire [TKN_JOB_W-1:0] rsp_job_s1;
  output wire [TKN_MASK_W-1:0] rsp_mask_s1;
  output reg rsp_fail_s1;
  output wire [TKN_MASK_W-1:0] rsp_dlv_s1;

  input wire [TKN_TAG_W-1:0] ing_rrs_tag;
  output wire rrs_ing_tag_valid;
  output wire [TKN_JOB_W-1:0] rrs_ing_tag_job;
  output wire [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  output wire [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  output reg [TKN_CODE_W-1:0] rrs_ing_tag_code;
  output reg [1:0] rrs_ing_tag_sense;
  output wire [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  input wire ing_rrs_dlv_valid;
  input wire [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  input wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  output reg rrs_read_sent;
  output reg rrs_read_fail;
  output wire req_busy;

  // Tag table
  reg [TKN_TAGS-1:0] tag_valid;
  reg [OWN_W-1:0] tag_owner[0:TKN_TAGS-1];
  reg [CTX_W-1:0] tag_owner_idx[0:TKN_TAGS-1];
  reg [TKN_JOB_W-1:0] tag_job[0:TKN_TAGS-1];
  reg [TKN_MASK_W-1:0] tag_mask[0:TKN_TAGS-1];
  reg [TKN_MASK_W-1:0] tag_dlv[0:TKN_TAGS-1];
  reg [TKN_PAIR_W-1:0] soft_pair_q;
  reg rsp_open;

  // Arbitration
  reg tag_free_found;
  reg [TKN_TAG_W-1:0] tag_free;
  wire req_slot_open;
  wire [REC_N-1:0] rec_valid;
  reg [REC_W-1:0] rec_last;
  reg [REC_N-1:0] rec_above;
  reg rec_found;
  reg [REC_W-1:0] rec_pick;
  wire issue_rec;
  wire issue_base;
  wire issue;
  wire rec_soft;
  wire [CTX_W-1:0] rec_ctx;
  reg [TKN_MASK_W-1:0] issue_mask;
  reg [TKN_DIE_W-1:0] issue_die;
  reg [TKN_ROW_W-1:0] issue_row;
  reg [TKN_PTYPE_W-1:0] issue_ptype;
  reg [TKN_OFFSETS_W-1:0] issue_offsets;
  reg [TKN_JOB_W-1:0] issue_job;
  reg [OWN_W-1:0] issue_owner;
  reg [CTX_W-1:0] issue_owner_idx;
  reg [1:0] issue_sense;
  reg [1:0] issue_op;

  // Responses
  wire rsp_accept;
  wire [TKN_MASK_W-1:0] rsp_dlv_bypass;
  wire [OWN_W-1:0] look_owner;
  wire [CTX_W-1:0] look_idx;

  integer free_index;
  integer rec_index;
  integer table_index;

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

  // Recovery reads in rotating order, ahead of first-step reads and programs
  assign rec_valid = {soft_req_valid, ctx_req_valid};

  // Requests above the last granted source go first, then the rest from the bottom
  always @(*) begin
    for (rec_index = 0; rec_index < REC_N; rec_index = rec_index + 1) begin
      rec_above[rec_index] = rec_valid[rec_index] && (rec_index[REC_W-1:0] > rec_last);
    end
  end

  always @(*) begin
    rec_found = 1'b0;
    rec_pick = {REC_W{1'b0}};
    for (rec_index = REC_N - 1; rec_index >= 0; rec_index = rec_index - 1) begin
      if (rec_valid[rec_index]) begin
        rec_found = 1'b1;
        rec_pick = rec_index[REC_W-1:0];
      end
    end
    for (rec_index = REC_N - 1; rec_index >= 0; rec_index = rec_index - 1) begin
      if (rec_above[rec_index]) begin
        rec_pick = rec_index[REC_W-1:0];
      end
    end
  end

  assign req_slot_open = !m_req_valid || m_req_ready;
  assign issue_rec = req_slot_open && tag_free_found && rec_found;
  assign issue_base = req_slot_open && tag_free_found && !rec_found && base_valid;
  assign issue = issue_rec || issue_base;
  assign rec_soft = (rec_pick == REC_SOFT[REC_W-1:0]);
  assign rec_ctx = rec_pick[CTX_W-1:0];
  assign ctx_req_grant = (issue_rec && !rec_soft) ? (8'd1 << rec_ctx) : {TKN_RCTX{1'b0}};
  assign soft_req_ready = issue_rec && rec_soft;
  assign base_grant = issue_base;
  assign issue_tag = tag_free;

  // Fields of the chosen request
  always @(*) begin
    if (issue_rec && rec_soft) begin
      issue_mask      = soft_req_mask;
      issue_die       = soft_req_die;
      issue_row       = soft_req_row;
      issue_ptype     = soft_req_ptype;
      issue_offsets   = soft_req_offsets;
      issue_job       = soft_req_job;
      issue_owner     = OWN_SOFT;
      issue_owner_idx = {CTX_W{1'b0}};
      issue_sense     = TKN_SENSE_SOFT;
      issue_op        = TKN_REQ_OP_READ;
    end else if (issue_rec) begin
      issue_mask      = ctx_req_mask[rec_ctx*TKN_MASK_W+:TKN_MASK_W];
      issue_die       = ctx_die[rec_ctx*TKN_DIE_W+:TKN_DIE_W];
      issue_row       = ctx_row[rec_ctx*TKN_ROW_W+:TKN_ROW_W];
      issue_ptype     = ctx_ptype[rec_ctx*TKN_PTYPE_W+:TKN_PTYPE_W];
      issue_offsets   = ctx_cur_offsets[rec_ctx*TKN_OFFSETS_W+:TKN_OFFSETS_W];
      issue_job       = ctx_job[rec_ctx*TKN_JOB_W+:TKN_JOB_W];
      issue_owner     = OWN_CTX;
      issue_owner_idx = rec_ctx;
      issue_sense     = TKN_SENSE_HARD;
      issue_op        = TKN_REQ_OP_READ;
    end else begin
      issue_mask      = base_program ? 8'hFF : base_mask;
      issue_die       = base_die;
      issue_row       = base_row;
      issue_ptype     = base_ptype;
      issue_offsets   = {TKN_OFFSETS_W{1'b0}};
      issue_job       = base_job;
      issue_owner     = base_owner;
      issue_owner_idx = base_owner_idx;
      issue_sense     = base_program ? TKN_SENSE_PROGRAM : TKN_SENSE_HARD;
      issue_op        = base_program ? TKN_REQ_OP_PROGRAM : TKN_REQ_OP_READ;
    end
  end

  // Request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_req_valid   <= 1'b0;
      m_req_tag     <= {TKN_TAG_W{1'b0}};
      m_req_op      <= TKN_REQ_OP_READ;
      m_req_die     <= {TKN_DIE_W{1'b0}};
      m_req_row     <= {TKN_ROW_W{1'b0}};
      m_req_ptype   <= {TKN_PTYPE_W{1'b0}};
      m_req_offsets <= {TKN_OFFSETS_W{1'b0}};
      m_req_sense   <= TKN_SENSE_HARD;
      m_req_mask    <= {TKN_MASK_W{1'b0}};
      req_job       <= {TKN_JOB_W{1'b0}};
      rec_last      <= REC_SOFT[REC_W-1:0];
      soft_pair_q   <= {TKN_PAIR_W{1'b0}};
      rrs_read_sent <= 1'b0;
    end else begin
      rrs_read_sent <= m_req_valid && m_req_ready && (m_req_op == TKN_REQ_OP_READ);
      if (issue) begin
        m_req_valid   <= 1'b1;
        m_req_tag     <= tag_free;
        m_req_op      <= issue_op;
        m_req_die     <= issue_die;
        m_req_row     <= issue_row;
        m_req_ptype   <= issue_ptype;
        m_req_offsets <= issue_offsets;
        m_req_sense   <= issue_sense;
        m_req_mask    <= issue_mask;
        req_job       <= issue_job;
      end else if (m_req_ready) begin
        m_req_valid <= 1'b0;
      end
      if (issue_rec) begin
        rec_last <= rec_pick;
      end
      if (issue_rec && rec_soft) begin
        soft_pair_q <= soft_req_pair;
      end
    end
  end

  // Response capture; processed one cycle later so that late delivery marks are seen
  assign s_rsp_ready = rsp_open && !(rsp_valid_s1 && rsp_stall);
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
      if (!(rsp_valid_s1 && rsp_stall)) begin
        rsp_valid_s1 <= rsp_accept;
        if (rsp_accept) begin
          rsp_tag_s1  <= s_rsp_tag;
          rsp_fail_s1 <= s_rsp_fail;
        end
      end
    end
  end

  assign rsp_owner_s1 = tag_owner[rsp_tag_s1];
  assign rsp_owner_idx_s1 = tag_owner_idx[rsp_tag_s1];
  assign rsp_job_s1 = tag_job[rsp_tag_s1];
  assign rsp_mask_s1 = tag_mask[rsp_tag_s1];
  assign rsp_dlv_bypass = (ing_rrs_dlv_valid && (ing_rrs_dlv_tag == rsp_tag_s1)) ?
      (8'd1 << ing_rrs_dlv_cw) : {TKN_MASK_W{1'b0}};
  assign rsp_dlv_s1 = rsp_fail_s1 ? {TKN_MASK_W{1'b0}} :
      (rsp_mask_s1 & (tag_dlv[rsp_tag_s1] | rsp_dlv_bypass));

  // Tag table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {TKN_TAGS{1'b0}};
      for (table_index = 0; table_index < TKN_TAGS; table_index = table_index + 1) begin
        tag_owner[table_index]     <= OWN_HARD;
        tag_owner_idx[table_index] <= {CTX_W{1'b0}};
        tag_job[table_index]       <= {TKN_JOB_W{1'b0}};
        tag_mask[table_index]      <= {TKN_MASK_W{1'b0}};
        tag_dlv[table_index]       <= {TKN_MASK_W{1'b0}};
      end
    end else begin
      if (ing_rrs_dlv_valid) begin
        tag_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw] <= 1'b1;
      end
      if (rsp_valid_s1 && !rsp_stall) begin
        tag_valid[rsp_tag_s1] <= 1'b0;
      end
      if (issue) begin
        tag_valid[tag_free]     <= 1'b1;
        tag_owner[tag_free]     <= issue_owner;
        tag_owner_idx[tag_free] <= issue_owner_idx;
        tag_job[tag_free]       <= issue_job;
        tag_mask[tag_free]      <= issue_mask;
        tag_dlv[tag_free]       <= {TKN_MASK_W{1'b0}};
      end
    end
  end

  // Tag lookup for ingest: reads only, from the request handshake until the response is accepted
  assign look_owner = tag_owner[ing_rrs_tag];
  assign look_idx = tag_owner_idx[ing_rrs_tag];
  assign rrs_ing_tag_valid = tag_valid[ing_rrs_tag] && (look_owner != OWN_WRITE) &&
      !(m_req_valid && (m_req_tag == ing_rrs_tag)) &&
      !(rsp_valid_s1 && (rsp_tag_s1 == ing_rrs_tag));
  assign rrs_ing_tag_job = tag_job[ing_rrs_tag];
  assign rrs_ing_tag_mask = tag_mask[ing_rrs_tag];
  assign rrs_ing_tag_dlv = tag_dlv[ing_rrs_tag];
  assign rrs_ing_tag_pair = (look_owner == OWN_SOFT) ? soft_pair_q : {TKN_PAIR_W{1'b0}};

  always @(*) begin
    case (look_owner)
      OWN_CTX: begin
        rrs_ing_tag_code  = ctx_cur_code[look_idx*TKN_CODE_W+:TKN_CODE_W];
        rrs_ing_tag_sense = TKN_SENSE_HARD;
      end
      OWN_SOFT: begin
        rrs_ing_tag_code  = soft_tag_code;
        rrs_ing_tag_sense = TKN_SENSE_SOFT;
      end
      OWN_WRITE: begin
        rrs_ing_tag_code  = TKN_CODE_NONE;
        rrs_ing_tag_sense = TKN_SENSE_PROGRAM;
      end
      default: begin
        rrs_ing_tag_code  = TKN_CODE_DEFAULT;
        rrs_ing_tag_sense = TKN_SENSE_HARD;
      end
    endcase
  end

  assign req_busy = (|tag_valid) || m_req_valid || rsp_valid_s1;

endmodule
