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

  parameter integer JOBS = TKN_JOBS;

  localparam integer JOB_W = $clog2(JOBS);
  localparam integer AW = TKN_ADDR_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer JOBS_W = JOB_W + 1;

  // The reserved records of the jobs in flight span at most 8 ring entries a
  // job (256 at 32 jobs), so the low bits of an entry index place it against
  // CQ_TAIL
  localparam integer FIRST_W = JOB_W + TKN_CW_W;
  localparam integer DESC_SHIFT = 5;
  localparam [DESC_SHIFT-1:0] DESC_WORD2 = 5'd16;
  localparam [JOBS_W-1:0] JOBS_MAX = JOBS[JOBS_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire jt_admit;
  input wire [TKN_DIE_W-1:0] jt_admit_die;
  input wire [TKN_ROW_W-1:0] jt_admit_row;
  input wire [TKN_PTYPE_W-1:0] jt_admit_ptype;
  input wire [TKN_MASK_W-1:0] jt_admit_mask;
  input wire [TKN_POLICY_W-1:0] jt_admit_policy;
  input wire [TKN_JOBTAG_W-1:0] jt_admit_tag;
  input wire [FIRST_W-1:0] jt_admit_first;
  input wire jt_release;
  output wire [JOB_W-1:0] jt_alloc_id;
  output wire [JOB_W-1:0] jt_head_id;
  output wire [JOBS_W-1:0] jt_jobs;
  output wire jt_full;
  output wire [TKN_MASK_W-1:0] jt_head_mask;

  input wire [JOB_W-1:0] rrs_jt_id;
  output reg [TKN_DIE_W-1:0] jt_rrs_die;
  output reg [TKN_ROW_W-1:0] jt_rrs_row;
  output reg [TKN_PTYPE_W-1:0] jt_rrs_ptype;
  output reg [TKN_MASK_W-1:0] jt_rrs_mask;
  output reg [TKN_POLICY_W-1:0] jt_rrs_policy;
  input wire [JOB_W-1:0] ing_jt_id;
  output reg [TKN_ROW_W-1:0] jt_ing_row;
  input wire [JOB_W-1:0] out_jt_id;
  output reg [AW-1:0] jt_out_desc_addr;
  input wire [JOB_W-1:0] cq_jt_id;
  output wire [FIRST_W-1:0] jt_cq_first;
  output wire [TKN_MASK_W-1:0] jt_cq_mask;
  output wire [TKN_JOBTAG_W-1:0] jt_cq_tag;

  input wire [AW-1:0] jq_base;
  input wire [IDX_W-1:0] jq_mask;
  input wire [IDX_W-1:0] jq_head;

  // Entries, one field per packed vector
  reg [JOBS*TKN_DIE_W-1:0] reg_entry_die;
  reg [JOBS*TKN_ROW_W-1:0] reg_entry_row;
  reg [JOBS*TKN_PTYPE_W-1:0] reg_entry_ptype;
  reg [JOBS*TKN_MASK_W-1:0] reg_entry_mask;
  reg [JOBS*TKN_POLICY_W-1:0] reg_entry_policy;
  reg [JOBS*TKN_JOBTAG_W-1:0] reg_entry_tag;
  reg [JOBS*FIRST_W-1:0] reg_entry_first;

  // Jobs enter and leave in ring order, so the table is a circular queue
  reg [JOB_W-1:0] reg_alloc_id_q;
  reg [JOB_W-1:0] reg_head_id_q;
  reg [JOBS_W-1:0] reg_jobs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_alloc_id_q <= {JOB_W{1'b0}};
      reg_head_id_q  <= {JOB_W{1'b0}};
      reg_jobs_q     <= {JOBS_W{1'b0}};
    end else begin
      if (jt_admit) begin
        reg_alloc_id_q <= reg_alloc_id_q + 1'b1;
      end
      if (jt_release) begin
        reg_head_id_q <= reg_head_id_q + 1'b1;
      end
      if (jt_admit && !jt_release) begin
        reg_jobs_q <= reg_jobs_q + 1'b1;
      end else if (jt_release && !jt_admit) begin
        reg_jobs_q <= reg_jobs_q - 1'b1;
      end
    end
  end

  assign jt_alloc_id = reg_alloc_id_q;
  assign jt_head_id = reg_head_id_q;
  assign jt_jobs = reg_jobs_q;
  assign jt_full = (reg_jobs_q == JOBS_MAX);

  // Write the entry at admission
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_entry_die    <= {(JOBS * TKN_DIE_W) {1'b0}};
      reg_entry_row    <= {(JOBS * TKN_ROW_W) {1'b0}};
      reg_entry_ptype  <= {(JOBS * TKN_PTYPE_W) {1'b0}};
      reg_entry_mask   <= {(JOBS * TKN_MASK_W) {1'b0}};
      reg_entry_policy <= {(JOBS * TKN_POLICY_W) {1'b0}};
      reg_entry_tag    <= {(JOBS * TKN_JOBTAG_W) {1'b0}};
      reg_entry_first  <= {(JOBS * FIRST_W) {1'b0}};
    end else if (jt_admit) begin
      reg_entry_die[reg_alloc_id_q*TKN_DIE_W+:TKN_DIE_W]          <= jt_admit_die;
      reg_entry_row[reg_alloc_id_q*TKN_ROW_W+:TKN_ROW_W]          <= jt_admit_row;
      reg_entry_ptype[reg_alloc_id_q*TKN_PTYPE_W+:TKN_PTYPE_W]    <= jt_admit_ptype;
      reg_entry_mask[reg_alloc_id_q*TKN_MASK_W+:TKN_MASK_W]       <= jt_admit_mask;
      reg_entry_policy[reg_alloc_id_q*TKN_POLICY_W+:TKN_POLICY_W] <= jt_admit_policy;
      reg_entry_tag[reg_alloc_id_q*TKN_JOBTAG_W+:TKN_JOBTAG_W]    <= jt_admit_tag;
      reg_entry_first[reg_alloc_id_q*FIRST_W+:FIRST_W]            <= jt_admit_first;
    end
  end

  // Look up as AND-ORs over the decoded job indices
  localparam integer RRS_W = TKN_DIE_W + TKN_ROW_W + TKN_PTYPE_W + TKN_MASK_W + TKN_POLICY_W;
  localparam integer CQ_W = FIRST_W + TKN_MASK_W + TKN_JOBTAG_W;

  reg [RRS_W-1:0] reg_rrs_read;
  reg [TKN_ROW_W-1:0] reg_ing_read;
  reg [CQ_W-1:0] reg_cq_read;
  reg [TKN_MASK_W-1:0] reg_head_read;
  integer job;

  always @(*) begin
    reg_rrs_read  = {RRS_W{1'b0}};
    reg_ing_read  = {TKN_ROW_W{1'b0}};
    reg_cq_read   = {CQ_W{1'b0}};
    reg_head_read = {TKN_MASK_W{1'b0}};
    for (job = 0; job < JOBS; job = job + 1) begin
      reg_rrs_read = reg_rrs_read | ({RRS_W{rrs_jt_id == job[JOB_W-1:0]}} & {
          reg_entry_die[job*TKN_DIE_W+:TKN_DIE_W],
          reg_entry_row[job*TKN_ROW_W+:TKN_ROW_W],
          reg_entry_ptype[job*TKN_PTYPE_W+:TKN_PTYPE_W],
          reg_entry_mask[job*TKN_MASK_W+:TKN_MASK_W],
          reg_entry_policy[job*TKN_POLICY_W+:TKN_POLICY_W]
      });
      reg_ing_read = reg_ing_read | ({TKN_ROW_W{ing_jt_id == job[JOB_W-1:0]}} &
          reg_entry_row[job*TKN_ROW_W+:TKN_ROW_W]);
      reg_cq_read = reg_cq_read | ({CQ_W{cq_jt_id == job[JOB_W-1:0]}} & {
          reg_entry_first[job*FIRST_W+:FIRST_W],
          reg_entry_mask[job*TKN_MASK_W+:TKN_MASK_W],
          reg_entry_tag[job*TKN_JOBTAG_W+:TKN_JOBTAG_W]
      });
      reg_head_read = reg_head_read | ({TKN_MASK_W{reg_head_id_q == job[JOB_W-1:0]}} &
          reg_entry_mask[job*TKN_MASK_W+:TKN_MASK_W]);
    end
  end

  // Register the reads of the other units, so that each ends at a flop here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jt_rrs_die    <= {TKN_DIE_W{1'b0}};
      jt_rrs_row    <= {TKN_ROW_W{1'b0}};
      jt_rrs_ptype  <= {TKN_PTYPE_W{1'b0}};
      jt_rrs_mask   <= {TKN_MASK_W{1'b0}};
      jt_rrs_policy <= {TKN_POLICY_W{1'b0}};
      jt_ing_row    <= {TKN_ROW_W{1'b0}};
    end else begin
      {jt_rrs_die, jt_rrs_row, jt_rrs_ptype, jt_rrs_mask, jt_rrs_policy} <= reg_rrs_read;
      jt_ing_row <= reg_ing_read;
    end
  end

  assign {jt_cq_first, jt_cq_mask, jt_cq_tag} = reg_cq_read;
  assign jt_head_mask = reg_head_read;

  // Derive the descriptor index from the head. Descriptors are admitted one
  // per job in ring order, so job head_id + k holds descriptor JQ_HEAD + k.
  localparam integer LOW_W = IDX_W + DESC_SHIFT;
  localparam integer HIGH_W = AW - LOW_W;

  wire [JOB_W-1:0] reg_desc_age;
  wire [IDX_W-1:0] reg_desc_index;
  wire [IDX_W:0] reg_desc_low_sum;
  wire [HIGH_W-1:0] reg_base_high;
  wire [HIGH_W-1:0] reg_base_high_next;
  wire [DESC_SHIFT-1:0] reg_base_low_unused;

  assign reg_desc_age = out_jt_id - reg_head_id_q;
  assign reg_desc_index = (jq_head + {{(IDX_W - JOB_W) {1'b0}}, reg_desc_age}) & jq_mask;

  // Add the index to the base with a carry select on the upper bits to keep
  // the lookup short. The base is 32-byte aligned, so its low bits are zero.
  assign reg_desc_low_sum = {1'b0, jq_base[LOW_W-1:DESC_SHIFT]} + {1'b0, reg_desc_index};
  assign reg_base_high = jq_base[AW-1:LOW_W];
  assign reg_base_high_next = reg_base_high + 1'b1;
  assign reg_base_low_unused = jq_base[DESC_SHIFT-1:0];

  // Register the address, so that the lookup ends at a flop of this unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jt_out_desc_addr <= {AW{1'b0}};
    end else begin
      jt_out_desc_addr <= {
        reg_desc_low_sum[IDX_W] ? reg_base_high_next : reg_base_high,
        reg_desc_low_sum[IDX_W-1:0],
        DESC_WORD2
      };
    end
  end

endmodule
