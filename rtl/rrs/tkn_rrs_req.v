// Request port, tag table and response stage
module tkn_rrs_req (
    clk,
    rst_n,
    rec_valid,
    rec_grant,
    rec_ctx,
    rec_mask,
    rec_offsets,
    rec_die,
    rec_row,
    rec_ptype,
    rec_job,
    look_ctx,
    look_code,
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
    base_repeat,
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
    bat_fill_next,
    rsp_tag_s1,
    rsp_owner_s1,
    rsp_owner_idx_s1,
    rsp_job_s1,
    rsp_mask_s1,
    rsp_fail_s1,
    rsp_dlv_s1,
    rsp_marked_s1,
    rsp_job_next,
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

  // Recovery contexts and request tags, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;
  parameter integer TAGS = TKN_TAGS;

  // An owner index names a context or a write slot
  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;
  localparam integer OWN_W = 2;
  localparam integer IDX_W = 3;
  localparam [1:0] OWN_HARD = 2'd0;
  localparam [1:0] OWN_CTX = 2'd1;
  localparam [1:0] OWN_SOFT = 2'd2;
  localparam [1:0] OWN_WRITE = 2'd3;
  localparam integer HOLD_W = TKN_BATCH_FILL_W + 1;
  localparam [HOLD_W-1:0] HOLD_FILL = TKN_BATCH_HOLD[HOLD_W-1:0];
  localparam [TAGS-1:0] TAG_ONE = {{(TAGS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire rec_valid;
  output wire rec_grant;
  input wire [CTX_W-1:0] rec_ctx;
  input wire [TKN_MASK_W-1:0] rec_mask;
  input wire [TKN_OFFSETS_W-1:0] rec_offsets;
  input wire [TKN_DIE_W-1:0] rec_die;
  input wire [TKN_ROW_W-1:0] rec_row;
  input wire [TKN_PTYPE_W-1:0] rec_ptype;
  input wire [TKN_JOB_W-1:0] rec_job;
  output wire [CTX_W-1:0] look_ctx;
  input wire [TKN_CODE_W-1:0] look_code;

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
  input wire [IDX_W-1:0] base_owner_idx;
  input wire base_repeat;
  input wire [TKN_JOB_W-1:0] base_job;
  input wire [TKN_MASK_W-1:0] base_mask;
  input wire [TKN_DIE_W-1:0] base_die;
  input wire [TKN_ROW_W-1:0] base_row;
  input wire [TKN_PTYPE_W-1:0] base_ptype;
  output wire [TAG_W-1:0] issue_tag;

  output reg m_req_valid;
  input wire m_req_ready;
  output reg [TAG_W-1:0] m_req_tag;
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
  input wire [TAG_W-1:0] s_rsp_tag;
  input wire s_rsp_fail;

  output reg rsp_valid_s1;
  input wire rsp_stall;
  input wire [TKN_BATCH_FILL_W-1:0] bat_fill_next;
  output reg [TAG_W-1:0] rsp_tag_s1;
  output reg [OWN_W-1:0] rsp_owner_s1;
  output reg [IDX_W-1:0] rsp_owner_idx_s1;
  output reg [TKN_JOB_W-1:0] rsp_job_s1;
  output reg [TKN_MASK_W-1:0] rsp_mask_s1;
  output reg rsp_fail_s1;
  output wire [TKN_MASK_W-1:0] rsp_dlv_s1;
  output reg [TKN_MASK_W-1:0] rsp_marked_s1;
  output wire [TKN_JOB_W-1:0] rsp_job_next;

  input wire [TAG_W-1:0] ing_rrs_tag;
  output reg rrs_ing_tag_valid;
  output reg [TKN_JOB_W-1:0] rrs_ing_tag_job;
  output reg [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  output reg [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  output reg [TKN_CODE_W-1:0] rrs_ing_tag_code;
  output reg [1:0] rrs_ing_tag_sense;
  output reg [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  input wire ing_rrs_dlv_valid;
  input wire [TAG_W-1:0] ing_rrs_dlv_tag;
  input wire [TKN_CW_W-1:0] ing_rrs_dlv_cw;

  output reg rrs_read_sent;
  output reg rrs_read_fail;
  output wire req_busy;

  // Tag table
  reg [TAGS-1:0] rrs_tag_valid;
  reg [OWN_W-1:0] rrs_tag_owner[0:TAGS-1];
  reg [IDX_W-1:0] rrs_tag_owner_idx[0:TAGS-1];
  reg [TKN_JOB_W-1:0] rrs_tag_job[0:TAGS-1];
  reg [TKN_MASK_W-1:0] rrs_tag_mask[0:TAGS-1];
  reg [TKN_MASK_W-1:0] rrs_tag_dlv[0:TAGS-1];
  reg [TAGS-1:0] rrs_tag_repeat;
  reg [TKN_PAIR_W-1:0] rrs_soft_pair_q;

  // Arbitration
  reg rrs_tag_free_found;
  reg [TAG_W-1:0] rrs_tag_free;
  wire rrs_req_slot_open;
  reg rrs_last_soft;
  wire rrs_rec_found;
  wire rrs_rec_soft;
  wire rrs_issue_rec;
  wire rrs_issue_base;
  wire rrs_issue;
  reg [TKN_MASK_W-1:0] rrs_issue_mask;
  reg [TKN_DIE_W-1:0] rrs_issue_die;
  reg [TKN_ROW_W-1:0] rrs_issue_row;
  reg [TKN_PTYPE_W-1:0] rrs_issue_ptype;
  reg [TKN_OFFSETS_W-1:0] rrs_issue_offsets;
  reg [TKN_JOB_W-1:0] rrs_issue_job;
  reg [OWN_W-1:0] rrs_issue_owner;
  reg [IDX_W-1:0] rrs_issue_owner_idx;
  reg [1:0] rrs_issue_sense;
  reg [1:0] rrs_issue_op;
  reg rrs_issue_repeat;

  // Responses
  wire rrs_rsp_accept;
  wire rrs_rsp_dlv_here;
  wire [TKN_MASK_W-1:0] rrs_rsp_dlv_bypass;
  wire rrs_take_issue;
  wire rrs_take_mark;
  wire [OWN_W-1:0] rrs_take_owner;
  wire [IDX_W-1:0] rrs_take_owner_idx;
  wire [TKN_JOB_W-1:0] rrs_take_job;
  wire [TKN_MASK_W-1:0] rrs_take_mask;
  wire [TKN_MASK_W-1:0] rrs_take_dlv;
  wire [TKN_MASK_W-1:0] rrs_take_marked;
  wire rrs_hold_issue;
  wire [OWN_W-1:0] rrs_hold_owner;
  wire [IDX_W-1:0] rrs_hold_owner_idx;
  wire [TKN_JOB_W-1:0] rrs_hold_job;
  wire [TKN_MASK_W-1:0] rrs_hold_mask;
  wire [TKN_MASK_W-1:0] rrs_hold_marked;
  wire [OWN_W-1:0] rrs_look_owner;
  wire [IDX_W-1:0] rrs_look_idx;

  // Port hold
  reg rrs_rsp_ready_q;
  reg [TAGS-1:0] rrs_tag_risk;
  wire rrs_take_repeat;
  wire rrs_take_risk;
  wire [TAGS-1:0] rrs_rsp_taken;
  wire rrs_risk_open;
  wire rrs_rsp_pending;
  wire [HOLD_W-1:0] rrs_hold_fill;
  wire rrs_batch_full_next;
  wire rrs_rsp_peek;
  wire rrs_rsp_ready_next;

  // Tag lookup
  wire rrs_look_valid;
  wire [TKN_PAIR_W-1:0] rrs_look_pair;
  reg [TKN_CODE_W-1:0] rrs_look_code;
  reg [1:0] rrs_look_sense;

  integer free_index;
  integer table_index;
  integer risk_index;

  // Lowest free tag
  always @(*) begin
    rrs_tag_free_found = 1'b0;
    rrs_tag_free = {TAG_W{1'b0}};
    for (free_index = TAGS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (!rrs_tag_valid[free_index]) begin
        rrs_tag_free_found = 1'b1;
        rrs_tag_free = free_index[TAG_W-1:0];
      end
    end
  end

  // Recovery reads ahead of first-step reads and programs; the context queue
  // and the soft sequence take turns
  assign rrs_rec_found = rec_valid || soft_req_valid;
  assign rrs_rec_soft = soft_req_valid && (!rec_valid || !rrs_last_soft);

  assign rrs_req_slot_open = !m_req_valid || m_req_ready;
  assign rrs_issue_rec = rrs_req_slot_open && rrs_tag_free_found && rrs_rec_found;
  assign rrs_issue_base = rrs_req_slot_open && rrs_tag_free_found && !rrs_rec_found && base_valid;
  assign rrs_issue = rrs_issue_rec || rrs_issue_base;
  assign rec_grant = rrs_issue_rec && !rrs_rec_soft;
  assign soft_req_ready = rrs_issue_rec && rrs_rec_soft;
  assign base_grant = rrs_issue_base;
  assign issue_tag = rrs_tag_free;

  // Fields of the chosen request
  always @(*) begin
    if (rrs_issue_rec && rrs_rec_soft) begin
      rrs_issue_mask      = soft_req_mask;
      rrs_issue_die       = soft_req_die;
      rrs_issue_row       = soft_req_row;
      rrs_issue_ptype     = soft_req_ptype;
      rrs_issue_offsets   = soft_req_offsets;
      rrs_issue_job       = soft_req_job;
      rrs_issue_owner     = OWN_SOFT;
      rrs_issue_owner_idx = {IDX_W{1'b0}};
      rrs_issue_sense     = TKN_SENSE_SOFT;
      rrs_issue_op        = TKN_REQ_OP_READ;
      rrs_issue_repeat    = 1'b0;
    end else if (rrs_issue_rec) begin
      rrs_issue_mask      = rec_mask;
      rrs_issue_die       = rec_die;
      rrs_issue_row       = rec_row;
      rrs_issue_ptype     = rec_ptype;
      rrs_issue_offsets   = rec_offsets;
      rrs_issue_job       = rec_job;
      rrs_issue_owner     = OWN_CTX;
      rrs_issue_owner_idx = {IDX_W{1'b0}};
      rrs_issue_owner_idx[CTX_W-1:0] = rec_ctx;
      rrs_issue_sense     = TKN_SENSE_HARD;
      rrs_issue_op        = TKN_REQ_OP_READ;
      rrs_issue_repeat    = 1'b0;
    end else begin
      rrs_issue_mask      = base_program ? 8'hFF : base_mask;
      rrs_issue_die       = base_die;
      rrs_issue_row       = base_row;
      rrs_issue_ptype     = base_ptype;
      rrs_issue_offsets   = {TKN_OFFSETS_W{1'b0}};
      rrs_issue_job       = base_job;
      rrs_issue_owner     = base_owner;
      rrs_issue_owner_idx = base_owner_idx;
      rrs_issue_sense     = base_program ? TKN_SENSE_PROGRAM : TKN_SENSE_HARD;
      rrs_issue_op        = base_program ? TKN_REQ_OP_PROGRAM : TKN_REQ_OP_READ;
      rrs_issue_repeat    = base_repeat;
    end
  end

  // Request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_req_valid     <= 1'b0;
      m_req_tag       <= {TAG_W{1'b0}};
      m_req_op        <= TKN_REQ_OP_READ;
      m_req_die       <= {TKN_DIE_W{1'b0}};
      m_req_row       <= {TKN_ROW_W{1'b0}};
      m_req_ptype     <= {TKN_PTYPE_W{1'b0}};
      m_req_offsets   <= {TKN_OFFSETS_W{1'b0}};
      m_req_sense     <= TKN_SENSE_HARD;
      m_req_mask      <= {TKN_MASK_W{1'b0}};
      req_job         <= {TKN_JOB_W{1'b0}};
      rrs_last_soft   <= 1'b1;
      rrs_soft_pair_q <= {TKN_PAIR_W{1'b0}};
      rrs_read_sent   <= 1'b0;
    end else begin
      rrs_read_sent <= m_req_valid && m_req_ready && (m_req_op == TKN_REQ_OP_READ);
      if (rrs_issue) begin
        m_req_valid   <= 1'b1;
        m_req_tag     <= rrs_tag_free;
        m_req_op      <= rrs_issue_op;
        m_req_die     <= rrs_issue_die;
        m_req_row     <= rrs_issue_row;
        m_req_ptype   <= rrs_issue_ptype;
        m_req_offsets <= rrs_issue_offsets;
        m_req_sense   <= rrs_issue_sense;
        m_req_mask    <= rrs_issue_mask;
        req_job       <= rrs_issue_job;
      end else if (m_req_ready) begin
        m_req_valid <= 1'b0;
      end
      if (rrs_issue_rec) begin
        rrs_last_soft <= rrs_rec_soft;
      end
      if (rrs_issue_rec && rrs_rec_soft) begin
        rrs_soft_pair_q <= soft_req_pair;
      end
    end
  end

  // Response capture; processed one cycle later so that late delivery marks are seen
  assign s_rsp_ready = rrs_rsp_ready_q && !(rsp_valid_s1 && rsp_stall);
  assign rrs_rsp_accept = s_rsp_valid && s_rsp_ready;

  // Look up the arriving tag, with the table writes of this cycle
  assign rrs_take_issue = rrs_issue && (rrs_tag_free == s_rsp_tag);
  assign rrs_take_mark = ing_rrs_dlv_valid && (ing_rrs_dlv_tag == s_rsp_tag);
  assign rrs_take_owner = rrs_take_issue ? rrs_issue_owner : rrs_tag_owner[s_rsp_tag];
  assign rrs_take_owner_idx = rrs_take_issue ? rrs_issue_owner_idx : rrs_tag_owner_idx[s_rsp_tag];
  assign rrs_take_job = rrs_take_issue ? rrs_issue_job : rrs_tag_job[s_rsp_tag];
  assign rrs_take_mask = rrs_take_issue ? rrs_issue_mask : rrs_tag_mask[s_rsp_tag];
  assign rrs_take_dlv = rrs_take_issue ? {TKN_MASK_W{1'b0}} :
      (rrs_tag_dlv[s_rsp_tag] | (rrs_take_mark ? (8'd1 << ing_rrs_dlv_cw) : {TKN_MASK_W{1'b0}}));
  assign rrs_take_marked = s_rsp_fail ? {TKN_MASK_W{1'b0}} : (rrs_take_mask & rrs_take_dlv);
  assign rrs_take_repeat = rrs_take_issue ? rrs_issue_repeat : rrs_tag_repeat[s_rsp_tag];

  // A repeat of a hard job's first read with a codeword not yet delivered
  // intact may give a codeword up, so its response needs a batch queue entry
  always @(*) begin
    for (risk_index = 0; risk_index < TAGS; risk_index = risk_index + 1) begin
      rrs_tag_risk[risk_index] = rrs_tag_valid[risk_index] && rrs_tag_repeat[risk_index] &&
          (|(rrs_tag_mask[risk_index] & ~rrs_tag_dlv[risk_index]));
    end
  end

  assign rrs_take_risk = rrs_take_repeat && (s_rsp_fail || (|(rrs_take_mask & ~rrs_take_dlv)));

  // Hold the port while the batch queue is full and a response that may need
  // it can come. s_rsp_ready comes from a flop, so it falls before the tag is
  // seen. A response offered then is taken in its second cycle unless it may
  // need the queue itself.
  assign rrs_rsp_taken = (rrs_rsp_accept ? (TAG_ONE << s_rsp_tag) : {TAGS{1'b0}}) |
      (rsp_valid_s1 ? (TAG_ONE << rsp_tag_s1) : {TAGS{1'b0}});
  assign rrs_risk_open = |(rrs_tag_risk & ~rrs_rsp_taken);
  assign rrs_rsp_pending = (rrs_rsp_accept && rrs_take_risk) || (rsp_valid_s1 && rsp_stall);
  assign rrs_hold_fill = {1'b0, bat_fill_next} + {{TKN_BATCH_FILL_W{1'b0}}, rrs_rsp_pending};
  assign rrs_batch_full_next = (rrs_hold_fill >= HOLD_FILL);
  assign rrs_rsp_peek = s_rsp_valid && !rrs_rsp_accept && !rrs_take_risk;
  assign rrs_rsp_ready_next = !rrs_batch_full_next || !rrs_risk_open || rrs_rsp_peek;

  // Marks of the held tag arriving in this cycle
  assign rrs_rsp_dlv_here = ing_rrs_dlv_valid && (ing_rrs_dlv_tag == rsp_tag_s1);
  assign rrs_rsp_dlv_bypass = rrs_rsp_dlv_here ? (8'd1 << ing_rrs_dlv_cw) : {TKN_MASK_W{1'b0}};
  assign rsp_dlv_s1 = rsp_marked_s1 |
      (rsp_fail_s1 ? {TKN_MASK_W{1'b0}} : (rsp_mask_s1 & rrs_rsp_dlv_bypass));

  // Follow the entry of the held tag. A tag is reissued after its response
  // has left while rsp_tag_s1 still names it, so the copy takes the new entry.
  assign rrs_hold_issue = rrs_issue && (rrs_tag_free == rsp_tag_s1);
  assign rrs_hold_owner = rrs_hold_issue ? rrs_issue_owner : rsp_owner_s1;
  assign rrs_hold_owner_idx = rrs_hold_issue ? rrs_issue_owner_idx : rsp_owner_idx_s1;
  assign rrs_hold_job = rrs_hold_issue ? rrs_issue_job : rsp_job_s1;
  assign rrs_hold_mask = rrs_hold_issue ? rrs_issue_mask : rsp_mask_s1;
  assign rrs_hold_marked = rrs_hold_issue ? {TKN_MASK_W{1'b0}} : rsp_dlv_s1;

  assign rsp_job_next = rrs_rsp_accept ? rrs_take_job : rrs_hold_job;

  // Register the response's tag with its entry, so that no table lookup or
  // tag decode reaches s_rsp_ready. rsp_marked_s1 holds the marks taken
  // before this cycle, masked and cleared on a FAIL.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1     <= 1'b0;
      rsp_tag_s1       <= {TAG_W{1'b0}};
      rsp_fail_s1      <= 1'b0;
      rsp_owner_s1     <= OWN_HARD;
      rsp_owner_idx_s1 <= {IDX_W{1'b0}};
      rsp_job_s1       <= {TKN_JOB_W{1'b0}};
      rsp_mask_s1      <= {TKN_MASK_W{1'b0}};
      rsp_marked_s1    <= {TKN_MASK_W{1'b0}};
      rrs_read_fail    <= 1'b0;
      rrs_rsp_ready_q  <= 1'b0;
    end else begin
      rrs_rsp_ready_q <= rrs_rsp_ready_next;
      rrs_read_fail   <= rrs_rsp_accept && s_rsp_fail;
      if (!(rsp_valid_s1 && rsp_stall)) begin
        rsp_valid_s1 <= rrs_rsp_accept;
      end
      if (rrs_rsp_accept) begin
        rsp_tag_s1       <= s_rsp_tag;
        rsp_fail_s1      <= s_rsp_fail;
        rsp_owner_s1     <= rrs_take_owner;
        rsp_owner_idx_s1 <= rrs_take_owner_idx;
        rsp_job_s1       <= rrs_take_job;
        rsp_mask_s1      <= rrs_take_mask;
        rsp_marked_s1    <= rrs_take_marked;
      end else begin
        rsp_owner_s1     <= rrs_hold_owner;
        rsp_owner_idx_s1 <= rrs_hold_owner_idx;
        rsp_job_s1       <= rrs_hold_job;
        rsp_mask_s1      <= rrs_hold_mask;
        rsp_marked_s1    <= rrs_hold_marked;
      end
    end
  end

  // Tag table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_tag_valid  <= {TAGS{1'b0}};
      rrs_tag_repeat <= {TAGS{1'b0}};
      for (table_index = 0; table_index < TAGS; table_index = table_index + 1) begin
        rrs_tag_owner[table_index]     <= OWN_HARD;
        rrs_tag_owner_idx[table_index] <= {IDX_W{1'b0}};
        rrs_tag_job[table_index]       <= {TKN_JOB_W{1'b0}};
        rrs_tag_mask[table_index]      <= {TKN_MASK_W{1'b0}};
        rrs_tag_dlv[table_index]       <= {TKN_MASK_W{1'b0}};
      end
    end else begin
      if (ing_rrs_dlv_valid) begin
        rrs_tag_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw] <= 1'b1;
      end
      if (rsp_valid_s1 && !rsp_stall) begin
        rrs_tag_valid[rsp_tag_s1] <= 1'b0;
      end
      if (rrs_issue) begin
        rrs_tag_valid[rrs_tag_free]     <= 1'b1;
        rrs_tag_repeat[rrs_tag_free]    <= rrs_issue_repeat;
        rrs_tag_owner[rrs_tag_free]     <= rrs_issue_owner;
        rrs_tag_owner_idx[rrs_tag_free] <= rrs_issue_owner_idx;
        rrs_tag_job[rrs_tag_free]       <= rrs_issue_job;
        rrs_tag_mask[rrs_tag_free]      <= rrs_issue_mask;
        rrs_tag_dlv[rrs_tag_free]       <= {TKN_MASK_W{1'b0}};
      end
    end
  end

  // Tag lookup for ingest: reads only, from the request handshake until the
  // response is accepted
  assign rrs_look_owner = rrs_tag_owner[ing_rrs_tag];
  assign rrs_look_idx = rrs_tag_owner_idx[ing_rrs_tag];
  assign look_ctx = rrs_look_idx[CTX_W-1:0];
  assign rrs_look_valid = rrs_tag_valid[ing_rrs_tag] && (rrs_look_owner != OWN_WRITE) &&
      !(m_req_valid && (m_req_tag == ing_rrs_tag)) &&
      !(rsp_valid_s1 && (rsp_tag_s1 == ing_rrs_tag));
  assign rrs_look_pair = (rrs_look_owner == OWN_SOFT) ? rrs_soft_pair_q : {TKN_PAIR_W{1'b0}};

  always @(*) begin
    case (rrs_look_owner)
      OWN_CTX: begin
        rrs_look_code  = look_code;
        rrs_look_sense = TKN_SENSE_HARD;
      end
      OWN_SOFT: begin
        rrs_look_code  = soft_tag_code;
        rrs_look_sense = TKN_SENSE_SOFT;
      end
      OWN_WRITE: begin
        rrs_look_code  = TKN_CODE_NONE;
        rrs_look_sense = TKN_SENSE_PROGRAM;
      end
      default: begin
        rrs_look_code  = TKN_CODE_DEFAULT;
        rrs_look_sense = TKN_SENSE_HARD;
      end
    endcase
  end

  // Register the result, so that the lookup starts and ends at a flop on
  // both sides; ingest takes it in the cycle after it presents the tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_ing_tag_valid <= 1'b0;
      rrs_ing_tag_job   <= {TKN_JOB_W{1'b0}};
      rrs_ing_tag_mask  <= {TKN_MASK_W{1'b0}};
      rrs_ing_tag_dlv   <= {TKN_MASK_W{1'b0}};
      rrs_ing_tag_code  <= TKN_CODE_DEFAULT;
      rrs_ing_tag_sense <= TKN_SENSE_HARD;
      rrs_ing_tag_pair  <= {TKN_PAIR_W{1'b0}};
    end else begin
      rrs_ing_tag_valid <= rrs_look_valid;
      rrs_ing_tag_job   <= rrs_tag_job[ing_rrs_tag];
      rrs_ing_tag_mask  <= rrs_tag_mask[ing_rrs_tag];
      rrs_ing_tag_dlv   <= rrs_tag_dlv[ing_rrs_tag];
      rrs_ing_tag_code  <= rrs_look_code;
      rrs_ing_tag_sense <= rrs_look_sense;
      rrs_ing_tag_pair  <= rrs_look_pair;
    end
  end

  assign req_busy = (|rrs_tag_valid) || m_req_valid || rsp_valid_s1;

endmodule
