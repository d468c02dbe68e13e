// Job table

module tkn_reg_jt (
    clk,
    rst_n,
    jt_admit,
    jt_admit_die,
    jt_admit_row,
    jt_admit_ptype,
    jt_admit_mask,
    jt_admit_policy,
    jt_admit_tag,
    jt_admit_first,
    jt_release,
    jt_alloc_id,
    jt_head_id,
    jt_jobs,
    jt_full,
    jt_head_mask,
    rrs_jt_id,
    jt_rrs_die,
    jt_rrs_row,
    jt_rrs_ptype,
    jt_rrs_mask,
    jt_rrs_policy,
    ing_jt_id,
    jt_ing_row,
    out_jt_id,
    jt_out_desc_addr,
    cq_jt_id,
    jt_cq_first,
    jt_cq_mask,
    jt_cq_tag,
    jq_base,
    jq_mask,
    jq_head
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer JOBS_W = TKN_JOB_W + 1;
  localparam integer DESC_SHIFT = 5;
  localparam [DESC_SHIFT-1:0] DESC_WORD2 = 5'd16;
  localparam [JOBS_W-1:0] JOBS_MAX = TKN_JOBS[JOBS_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire jt_admit;
  input wire [TKN_DIE_W-1:0] jt_admit_die;
  input wire [TKN_ROW_W-1:0] jt_admit_row;
  input wire [TKN_PTYPE_W-1:0] jt_admit_ptype;
  input wire [TKN_MASK_W-1:0] jt_admit_mask;
  input wire [TKN_POLICY_W-1:0] jt_admit_policy;
  input wire [TKN_JOBTAG_W-1:0] jt_admit_tag;
  input wire [IDX_W-1:0] jt_admit_first;
  input wire jt_release;
  output wire [TKN_JOB_W-1:0] jt_alloc_id;
  output wire [TKN_JOB_W-1:0] jt_head_id;
  output wire [JOBS_W-1:0] jt_jobs;
  output wire jt_full;
  output wire [TKN_MASK_W-1:0] jt_head_mask;

  input wire [TKN_JOB_W-1:0] rrs_jt_id;
  output wire [TKN_DIE_W-1:0] jt_rrs_die;
  output wire [TKN_ROW_W-1:0] jt_rrs_row;
  output wire [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  output wire [TKN_MASK_W-1:0] jt_rrs_mask;
  output wire [TKN_POLICY_W-1:0] jt_rrs_policy;
  input wire [TKN_JOB_W-1:0] ing_jt_id;
  output wire [TKN_ROW_W-1:0] jt_ing_row;
  input wire [TKN_JOB_W-1:0] out_jt_id;
  output wire [AW-1:0] jt_out_desc_addr;
  input wire [TKN_JOB_W-1:0] cq_jt_id;
  output wire [IDX_W-1:0] jt_cq_first;
  output wire [TKN_MASK_W-1:0] jt_cq_mask;
  output wire [TKN_JOBTAG_W-1:0] jt_cq_tag;

  input wire [AW-1:0] jq_base;
  input wire [IDX_W-1:0] jq_mask;
  input wire [IDX_W-1:0] jq_head;

  // Entries, one field per packed vector
  reg [TKN_JOBS*TKN_DIE_W-1:0] entry_die;
  reg [TKN_JOBS*TKN_ROW_W-1:0] entry_row;
  reg [TKN_JOBS*TKN_PTYPE_W-1:0] entry_ptype;
  reg [TKN_JOBS*TKN_MASK_W-1:0] entry_mask;
  reg [TKN_JOBS*TKN_POLICY_W-1:0] entry_policy;
  reg [TKN_JOBS*TKN_JOBTAG_W-1:0] entry_tag;
  reg [TKN_JOBS*IDX_W-1:0] entry_first;

  // Jobs enter and leave in ring order, so the table is a circular queue
  reg [TKN_JOB_W-1:0] alloc_id_q;
  reg [TKN_JOB_W-1:0] head_id_q;
  reg [JOBS_W-1:0] jobs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_id_q <= {TKN_JOB_W{1'b0}};
      head_id_q  <= {TKN_JOB_W{1'b0}};
      jobs_q     <= {JOBS_W{1'b0}};
    end else begin
      if (jt_admit) begin
        alloc_id_q <= alloc_id_q + 1'b1;
      end
      if (jt_release) begin
        head_id_q <= head_id_q + 1'b1;
      end
      if (jt_admit && !jt_release) begin
        jobs_q <= jobs_q + 1'b1;
      end else if (jt_release && !jt_admit) begin
        jobs_q <= jobs_q - 1'b1;
      end
    end
  end

  assign jt_alloc_id = alloc_id_q;
  assign jt_head_id = head_id_q;
  assign jt_jobs = jobs_q;
  assign jt_full = (jobs_q == JOBS_MAX);

  // Write the entry at admission
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_die    <= {(TKN_JOBS * TKN_DIE_W) {1'b0}};
      entry_row    <= {(TKN_JOBS * TKN_ROW_W) {1'b0}};
      entry_ptype  <= {(TKN_JOBS * TKN_PTYPE_W) {1'b0}};
      entry_mask   <= {(TKN_JOBS * TKN_MASK_W) {1'b0}};
      entry_policy <= {(TKN_JOBS * TKN_POLICY_W) {1'b0}};
      entry_tag    <= {(TKN_JOBS * TKN_JOBTAG_W) {1'b0}};
      entry_first  <= {(TKN_JOBS * IDX_W) {1'b0}};
    end else if (jt_admit) begin
      entry_die[alloc_id_q*TKN_DIE_W+:TKN_DIE_W]          <= jt_admit_die;
      entry_row[alloc_id_q*TKN_ROW_W+:TKN_ROW_W]          <= jt_admit_row;
      entry_ptype[alloc_id_q*TKN_PTYPE_W+:TKN_PTYPE_W]    <= jt_admit_ptype;
      entry_mask[alloc_id_q*TKN_MASK_W+:TKN_MASK_W]       <= jt_admit_mask;
      entry_policy[alloc_id_q*TKN_POLICY_W+:TKN_POLICY_W] <= jt_admit_policy;
      entry_tag[alloc_id_q*TKN_JOBTAG_W+:TKN_JOBTAG_W]    <= jt_admit_tag;
      entry_first[alloc_id_q*IDX_W+:IDX_W]                <= jt_admit_first;
    end
  end

  // Look up for recovery and ingest
  assign jt_rrs_die = entry_die[rrs_jt_id*TKN_DIE_W+:TKN_DIE_W];
  assign jt_rrs_row = entry_row[rrs_jt_id*TKN_ROW_W+:TKN_ROW_W];
  assign jt_rrs_ptype = entry_ptype[rrs_jt_id*TKN_PTYPE_W+:TKN_PTYPE_W];
  assign jt_rrs_mask = entry_mask[rrs_jt_id*TKN_MASK_W+:TKN_MASK_W];
  assign jt_rrs_policy = entry_policy[rrs_jt_id*TKN_POLICY_W+:TKN_POLICY_W];
  assign jt_ing_row = entry_row[ing_jt_id*TKN_ROW_W+:TKN_ROW_W];

  // Look up for the completion path
  assign jt_cq_first = entry_first[cq_jt_id*IDX_W+:IDX_W];
  assign jt_cq_mask = entry_mask[cq_jt_id*TKN_MASK_W+:TKN_MASK_W];
  assign jt_cq_tag = entry_tag[cq_jt_id*TKN_JOBTAG_W+:TKN_JOBTAG_W];
  assign jt_head_mask = entry_mask[head_id_q*TKN_MASK_W+:TKN_MASK_W];

  // Derive the descriptor index from the head. Descriptors are admitted one
  // per job in ring order, so job head_id + k holds descriptor JQ_HEAD + k.
  localparam integer LOW_W = IDX_W + DESC_SHIFT;
  localparam integer HIGH_W = AW - LOW_W;

  wire [TKN_JOB_W-1:0] out_age;
  wire [IDX_W-1:0] out_index;
  wire [IDX_W:0] out_low_sum;
  wire [HIGH_W-1:0] base_high;
  wire [HIGH_W-1:0] base_high_next;
  wire [DESC_SHIFT-1:0] base_low_unused;

  assign out_age = out_jt_id - head_id_q;
  assign out_index = (jq_head + {{(IDX_W - TKN_JOB_W) {1'b0}}, out_age}) & jq_mask;

  // Add the index to the base with a carry select on the upper bits to keep
  // the lookup short. The base is 32-byte aligned, so its low bits are zero.
  assign out_low_sum = {1'b0, jq_base[LOW_W-1:DESC_SHIFT]} + {1'b0, out_index};
  assign base_high = jq_base[AW-1:LOW_W];
  assign base_high_next = base_high + 1'b1;
  assign base_low_unused = jq_base[DESC_SHIFT-1:0];
  assign jt_out_desc_addr = {
    out_low_sum[IDX_W] ? base_high_next : base_high, out_low_sum[IDX_W-1:0], DESC_WORD2
  };

endmodule
