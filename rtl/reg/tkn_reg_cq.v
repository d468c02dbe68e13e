// Completion records and in-order publication

module tkn_reg_cq (
    clk,
    rst_n,
    cq_base,
    cq_mask,
    cq_head,
    cq_clear,
    cq_resume,
    cq_tail,
    cq_resv,
    cq_free,
    cq_halted,
    cq_err_event,
    cq_post_event,
    cq_busy,
    jt_admit,
    jt_admit_records,
    jt_head_id,
    jt_head_mask,
    jt_release,
    cq_jt_id,
    jt_cq_first,
    jt_cq_mask,
    jt_cq_tag,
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
    reg_inv_valid,
    reg_inv_ready,
    reg_inv_job,
    reg_inv_cw,
    cq_aw_valid,
    cq_aw_ready,
    cq_aw_addr,
    cq_aw_len,
    cq_w_valid,
    cq_w_ready,
    cq_w_data,
    cq_w_last,
    cq_b_valid,
    cq_b_ready,
    cq_b_err,
    reg_out_cpl_event,
    reg_out_cpl_status,
    reg_out_cpl_corr
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  parameter integer JOBS = TKN_JOBS;

  localparam integer JOB_W = $clog2(JOBS);
  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer LENW = TKN_AXI_LEN_W;
  localparam integer RECORDS_W = 4;
  localparam integer RANK_W = TKN_CW_W;
  localparam integer RECORD_SHIFT = 4;
  localparam integer FIRST_W = JOB_W + TKN_CW_W;
  localparam [LENW-1:0] RECORD_LEN = 4'd1;

  // Record slots between acceptance and the write response
  localparam integer SLOTS = 2;
  localparam integer SLOT_W = 1;
  localparam integer QUEUE_PTR_W = SLOT_W + 1;
  localparam integer SLOT_STATE_W = 2;
  localparam [SLOT_STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_PENDING = 2'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_ISSUED = 2'd2;
  localparam [SLOT_STATE_W-1:0] SLOT_FAILED = 2'd3;

  // Done bits, one per record of every job-table entry
  localparam integer DONE_BITS = JOBS * TKN_CWS;
  localparam integer DONE_W = JOB_W + RANK_W;

  // Statistics of a reserved record: a successful decode keeps its
  // corrected-bit count, which never exceeds the 18,560 bits of a codeword,
  // with the top bit set for RECOVERED. Every other status has no corrected
  // bits and is kept as a count no decode reaches, with the status in the low
  // bits.
  localparam integer STAT_W = TKN_CORR_W + 1;
  localparam integer STAT_STATUS_W = 3;
  localparam integer STAT_MARK_W = TKN_CORR_W - STAT_STATUS_W;
  localparam [STAT_MARK_W-1:0] STAT_MARK = {STAT_MARK_W{1'b1}};

  input wire clk;
  input wire rst_n;

  input wire [AW-1:0] cq_base;
  input wire [IDX_W-1:0] cq_mask;
  input wire [IDX_W-1:0] cq_head;
  input wire cq_clear;
  input wire cq_resume;
  output wire [IDX_W-1:0] cq_tail;
  output wire [IDX_W-1:0] cq_resv;
  output wire [IDX_W-1:0] cq_free;
  output wire cq_halted;
  output wire cq_err_event;
  output wire cq_post_event;
  output wire cq_busy;

  input wire jt_admit;
  input wire [RECORDS_W-1:0] jt_admit_records;
  input wire [JOB_W-1:0] jt_head_id;
  input wire [TKN_MASK_W-1:0] jt_head_mask;
  output wire jt_release;
  output wire [JOB_W-1:0] cq_jt_id;
  input wire [FIRST_W-1:0] jt_cq_first;
  input wire [TKN_MASK_W-1:0] jt_cq_mask;
  input wire [TKN_JOBTAG_W-1:0] jt_cq_tag;

  input wire rrs_reg_cpl_valid;
  output wire reg_rrs_cpl_ready;
  input wire [JOB_W-1:0] rrs_reg_cpl_job;
  input wire [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  input wire [3:0] rrs_reg_cpl_status;
  input wire [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  input wire [1:0] rrs_reg_cpl_decoder;
  input wire [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  input wire [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  input wire [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  input wire [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  input wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  input wire reg_inv_valid;
  output wire reg_inv_ready;
  input wire [JOB_W-1:0] reg_inv_job;
  input wire [TKN_CW_W-1:0] reg_inv_cw;

  output wire cq_aw_valid;
  input wire cq_aw_ready;
  output wire [AW-1:0] cq_aw_addr;
  output wire [LENW-1:0] cq_aw_len;
  output wire cq_w_valid;
  input wire cq_w_ready;
  output wire [DW-1:0] cq_w_data;
  output wire cq_w_last;
  input wire cq_b_valid;
  output wire cq_b_ready;
  input wire cq_b_err;

  output reg reg_out_cpl_event;
  output reg [3:0] reg_out_cpl_status;
  output reg [TKN_CORR_W-1:0] reg_out_cpl_corr;

  function [RECORDS_W-1:0] count_ones;
    input [TKN_MASK_W-1:0] value;
    integer position;
    begin
      count_ones = {RECORDS_W{1'b0}};
      for (position = 0; position < TKN_MASK_W; position = position + 1) begin
        count_ones = count_ones + {{(RECORDS_W - 1) {1'b0}}, value[position]};
      end
    end
  endfunction

  // Rank of a codeword among the selected ones
  function [RANK_W-1:0] rank_of;
    input [TKN_MASK_W-1:0] mask;
    input [TKN_CW_W-1:0] cw;
    integer position;
    begin
      rank_of = {RANK_W{1'b0}};
      for (position = 0; position < TKN_MASK_W - 1; position = position + 1) begin
        if (mask[position] && (position < cw)) begin
          rank_of = rank_of + 1'b1;
        end
      end
    end
  endfunction

  // Pack and unpack the statistics of a record
  function [STAT_W-1:0] stat_pack;
    input [3:0] status;
    input [TKN_CORR_W-1:0] corr;
    begin
      if (status == TKN_ST_CORRECTED) begin
        stat_pack = {1'b0, corr};
      end else if (status == TKN_ST_RECOVERED) begin
        stat_pack = {1'b1, corr};
      end else begin
        stat_pack = {1'b0, STAT_MARK, status[STAT_STATUS_W-1:0]};
      end
    end
  endfunction

  function [3:0] stat_status;
    input [STAT_W-1:0] stat;
    begin
      if (stat[STAT_W-1]) begin
        stat_status = TKN_ST_RECOVERED;
      end else if (stat[TKN_CORR_W-1:STAT_STATUS_W] == STAT_MARK) begin
        stat_status = {1'b0, stat[STAT_STATUS_W-1:0]};
      end else begin
        stat_status = TKN_ST_CORRECTED;
      end
    end
  endfunction

  function [TKN_CORR_W-1:0] stat_corr;
    input [STAT_W-1:0] stat;
    begin
      if (!stat[STAT_W-1] && stat[TKN_CORR_W-1:STAT_STATUS_W] == STAT_MARK) begin
        stat_corr = {TKN_CORR_W{1'b0}};
      end else begin
        stat_corr = stat[TKN_CORR_W-1:0];
      end
    end
  endfunction

  // Lowest slot in a given state
  function [SLOT_W:0] find_slot;
    input [SLOTS*SLOT_STATE_W-1:0] states;
    input [SLOT_STATE_W-1:0] wanted;
    integer slot;
    begin
      find_slot = {(SLOT_W + 1) {1'b0}};
      for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (states[slot*SLOT_STATE_W+:SLOT_STATE_W] == wanted) begin
          find_slot = {1'b1, slot[SLOT_W-1:0]};
        end
      end
    end
  endfunction

  reg [SLOTS*SLOT_STATE_W-1:0] reg_slot_state;
  reg [SLOTS*JOB_W-1:0] reg_slot_job;
  reg [SLOTS*RANK_W-1:0] reg_slot_rank;
  reg [SLOTS*IDX_W-1:0] reg_slot_entry;
  reg [SLOTS*DW-1:0] reg_slot_word0;
  reg [SLOTS*DW-1:0] reg_slot_word1;

  reg [IDX_W-1:0] reg_tail_q;
  reg [IDX_W-1:0] reg_resv_q;
  reg reg_halted_q;
  reg [DONE_BITS-1:0] reg_done_q;
  reg [STAT_W-1:0] reg_stat_q[0:DONE_BITS-1];
  reg [RANK_W-1:0] reg_publish_rank_q;

  reg reg_aw_valid_q;
  reg [SLOT_W-1:0] reg_aw_slot_q;
  reg [AW-1:0] reg_aw_addr_q;

  reg [SLOTS*SLOT_W-1:0] reg_queue_slot;
  reg [QUEUE_PTR_W-1:0] reg_queue_issue_q;
  reg [QUEUE_PTR_W-1:0] reg_queue_data_q;
  reg [QUEUE_PTR_W-1:0] reg_queue_resp_q;
  reg reg_beat_q;

  // Pick a request, invalid-descriptor records first
  wire [SLOT_W:0] reg_free_find;
  wire reg_slot_avail;
  wire [SLOT_W-1:0] reg_free_slot;
  wire reg_take;
  wire [TKN_CW_W-1:0] reg_take_cw;
  wire [RANK_W-1:0] reg_take_rank;
  wire [FIRST_W-1:0] reg_take_gap;
  wire [IDX_W-1:0] reg_take_entry;
  wire [DW-1:0] reg_take_word0;
  wire [DW-1:0] reg_take_word1;
  wire [DW-1:0] reg_cpl_word0;
  wire [DW-1:0] reg_inv_word0;
  wire [TKN_FL_W-1:0] reg_inv_flags;

  // Accept nothing until the first cycle after reset
  reg reg_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_running_q <= 1'b0;
    end else begin
      reg_running_q <= 1'b1;
    end
  end

  assign reg_free_find = find_slot(reg_slot_state, SLOT_FREE);
  assign reg_slot_avail = reg_running_q && reg_free_find[SLOT_W];
  assign reg_free_slot = reg_free_find[SLOT_W-1:0];
  assign reg_inv_ready = reg_slot_avail;
  assign reg_rrs_cpl_ready = reg_slot_avail && !reg_inv_valid;
  assign reg_take = reg_slot_avail && (reg_inv_valid || rrs_reg_cpl_valid);
  assign cq_jt_id = reg_inv_valid ? reg_inv_job : rrs_reg_cpl_job;
  assign reg_take_cw = reg_inv_valid ? reg_inv_cw : rrs_reg_cpl_cw;

  // Place the record in the job's reserved entries
  assign reg_take_rank = rank_of(jt_cq_mask, reg_take_cw);

  // The job table keeps the low bits of the first entry. An unpublished
  // record lies less than 8 entries a job past CQ_TAIL (255 at 32 jobs), so
  // its distance from the tail is taken in those bits and added back to the
  // tail.
  assign reg_take_gap = jt_cq_first + {{(FIRST_W - RANK_W) {1'b0}}, reg_take_rank} -
      reg_tail_q[FIRST_W-1:0];
  assign reg_take_entry = (reg_tail_q + {{(IDX_W - FIRST_W) {1'b0}}, reg_take_gap}) & cq_mask;

  // Build both record words
  assign reg_cpl_word0 = {
    3'd0,
    rrs_reg_cpl_reads,
    3'd0,
    rrs_reg_cpl_iters,
    1'b0,
    rrs_reg_cpl_corr,
    1'b0,
    rrs_reg_cpl_decoder,
    rrs_reg_cpl_flags,
    rrs_reg_cpl_status,
    1'b0,
    rrs_reg_cpl_cw,
    jt_cq_tag
  };
  assign reg_inv_flags = {{(TKN_FL_W - 1) {1'b0}}, 1'b1} << TKN_FL_INVALID;
  assign reg_inv_word0 = {
    3'd0,
    {TKN_READS_W{1'b0}},
    3'd0,
    {TKN_ITER_W{1'b0}},
    1'b0,
    {TKN_CORR_W{1'b0}},
    1'b0,
    TKN_DEC_NONE,
    reg_inv_flags,
    TKN_ST_UNCORR,
    1'b0,
    reg_inv_cw,
    jt_cq_tag
  };
  assign reg_take_word0 = reg_inv_valid ? reg_inv_word0 : reg_cpl_word0;
  assign reg_take_word1 = reg_inv_valid ? {{TKN_OFFSETS_W{1'b0}}, TKN_CODE_NONE} :
      {rrs_reg_cpl_offsets, rrs_reg_cpl_code};

  // Issue the lowest pending slot unless the ring is halted
  wire [SLOT_W:0] reg_pending_find;
  wire reg_aw_load;
  wire reg_aw_offer;
  wire reg_aw_done;
  wire reg_resp_fail;

  // A failing response reaches this unit from the response buffer, a cycle
  // or more after the port. The offer is withdrawn while it is taken and
  // while the ring is halted, so a record loaded before the halt waits here
  // for CTRL.CQ_RESUME instead of going out. The arbiter holds it back from
  // the cycle of the response at the port.
  assign reg_pending_find = find_slot(reg_slot_state, SLOT_PENDING);
  assign reg_aw_load = !reg_aw_valid_q && !reg_halted_q && !reg_resp_fail &&
      reg_pending_find[SLOT_W];
  assign reg_aw_offer = reg_aw_valid_q && !reg_halted_q && !reg_resp_fail;
  assign reg_aw_done = reg_aw_offer && cq_aw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_valid_q <= 1'b0;
      reg_aw_slot_q  <= {SLOT_W{1'b0}};
      reg_aw_addr_q  <= {AW{1'b0}};
    end else if (reg_aw_load) begin
      reg_aw_valid_q <= 1'b1;
      reg_aw_slot_q <= reg_pending_find[SLOT_W-1:0];
      reg_aw_addr_q <= cq_base + {{(AW - IDX_W - RECORD_SHIFT) {1'b0}},
          reg_slot_entry[reg_pending_find[SLOT_W-1:0]*IDX_W+:IDX_W], {RECORD_SHIFT{1'b0}}};
    end else if (reg_aw_done) begin
      reg_aw_valid_q <= 1'b0;
    end
  end

  assign cq_aw_valid = reg_aw_offer;
  assign cq_aw_addr  = reg_aw_addr_q;
  assign cq_aw_len   = RECORD_LEN;

  // Send the two beats of each issued record in issue order
  wire [SLOT_W-1:0] reg_data_slot;
  wire reg_data_take;
  wire [SLOT_W-1:0] reg_resp_slot;
  wire reg_resp_take;
  wire reg_resp_ok;

  assign reg_data_slot = reg_queue_slot[reg_queue_data_q[SLOT_W-1:0]*SLOT_W+:SLOT_W];
  assign cq_w_valid = (reg_queue_data_q != reg_queue_issue_q);
  assign cq_w_data = reg_beat_q ?
      reg_slot_word1[reg_data_slot*DW+:DW] : reg_slot_word0[reg_data_slot*DW+:DW];
  assign cq_w_last = reg_beat_q;
  assign reg_data_take = cq_w_valid && cq_w_ready;

  // Match responses in issue order, which one ID keeps
  assign reg_resp_slot = reg_queue_slot[reg_queue_resp_q[SLOT_W-1:0]*SLOT_W+:SLOT_W];
  assign cq_b_ready = 1'b1;
  assign reg_resp_take = cq_b_valid;
  assign reg_resp_ok = reg_resp_take && !cq_b_err;
  assign reg_resp_fail = reg_resp_take && cq_b_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_queue_slot <= {(SLOTS * SLOT_W) {1'b0}};
      reg_queue_issue_q <= {QUEUE_PTR_W{1'b0}};
      reg_queue_data_q <= {QUEUE_PTR_W{1'b0}};
      reg_queue_resp_q <= {QUEUE_PTR_W{1'b0}};
      reg_beat_q <= 1'b0;
    end else begin
      if (reg_aw_done) begin
        reg_queue_slot[reg_queue_issue_q[SLOT_W-1:0]*SLOT_W+:SLOT_W] <= reg_aw_slot_q;
        reg_queue_issue_q <= reg_queue_issue_q + 1'b1;
      end
      if (reg_data_take) begin
        reg_beat_q <= !reg_beat_q;
        if (reg_beat_q) begin
          reg_queue_data_q <= reg_queue_data_q + 1'b1;
        end
      end
      if (reg_resp_take) begin
        reg_queue_resp_q <= reg_queue_resp_q + 1'b1;
      end
    end
  end

  // Move slots through their states
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
      localparam [SLOT_W-1:0] INDEX = slot_index;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] <= SLOT_FREE;
          reg_slot_job[slot_index*JOB_W+:JOB_W] <= {JOB_W{1'b0}};
          reg_slot_rank[slot_index*RANK_W+:RANK_W] <= {RANK_W{1'b0}};
          reg_slot_entry[slot_index*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
          reg_slot_word0[slot_index*DW+:DW] <= {DW{1'b0}};
          reg_slot_word1[slot_index*DW+:DW] <= {DW{1'b0}};
        end else if (reg_take && (reg_free_slot == INDEX)) begin
          reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] <= SLOT_PENDING;
          reg_slot_job[slot_index*JOB_W+:JOB_W] <= cq_jt_id;
          reg_slot_rank[slot_index*RANK_W+:RANK_W] <= reg_take_rank;
          reg_slot_entry[slot_index*IDX_W+:IDX_W] <= reg_take_entry;
          reg_slot_word0[slot_index*DW+:DW] <= reg_take_word0;
          reg_slot_word1[slot_index*DW+:DW] <= reg_take_word1;
        end else if (reg_aw_done && (reg_aw_slot_q == INDEX)) begin
          reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] <= SLOT_ISSUED;
        end else if (reg_resp_take && (reg_resp_slot == INDEX)) begin
          reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] <= cq_b_err ?
              SLOT_FAILED : SLOT_FREE;
        end else if (cq_resume &&
                     (reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_FAILED)) begin
          reg_slot_state[slot_index*SLOT_STATE_W+:SLOT_STATE_W] <= SLOT_PENDING;
        end
      end
    end
  endgenerate

  // Halt on a failed record write until firmware resumes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_halted_q <= 1'b0;
    end else if (reg_resp_fail) begin
      reg_halted_q <= 1'b1;
    end else if (cq_resume) begin
      reg_halted_q <= 1'b0;
    end
  end

  // Keep the statistics of every accepted record until it is published
  wire [DONE_W-1:0] reg_take_index;
  wire [STAT_W-1:0] reg_take_stat;

  assign reg_take_index = {cq_jt_id, reg_take_rank};
  assign reg_take_stat = reg_inv_valid ? stat_pack(
      TKN_ST_UNCORR, {TKN_CORR_W{1'b0}}
  ) : stat_pack(
      rrs_reg_cpl_status, rrs_reg_cpl_corr
  );

  always @(posedge clk) begin
    if (reg_take) begin
      reg_stat_q[reg_take_index] <= reg_take_stat;
    end
  end

  // Publish the head job's records in order and release the job after its last
  wire [DONE_W-1:0] reg_publish_index;
  wire [DONE_W-1:0] reg_resp_index;
  wire [RECORDS_W-1:0] reg_head_records;
  wire [RECORDS_W-1:0] reg_publish_count;
  wire reg_publish;

  assign reg_publish_index = {jt_head_id, reg_publish_rank_q};
  assign reg_resp_index = {
    reg_slot_job[reg_resp_slot*JOB_W+:JOB_W], reg_slot_rank[reg_resp_slot*RANK_W+:RANK_W]
  };
  assign reg_head_records = (jt_head_mask == {TKN_MASK_W{1'b0}}) ?
      {{(RECORDS_W - 1) {1'b0}}, 1'b1} : count_ones(
      jt_head_mask
  );
  assign reg_publish_count = {1'b0, reg_publish_rank_q} + 1'b1;
  assign reg_publish = reg_done_q[reg_publish_index];
  assign jt_release = reg_publish && (reg_publish_count == reg_head_records);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_done_q <= {DONE_BITS{1'b0}};
      reg_publish_rank_q <= {RANK_W{1'b0}};
    end else begin
      if (reg_resp_ok) begin
        reg_done_q[reg_resp_index] <= 1'b1;
      end
      if (reg_publish) begin
        reg_done_q[reg_publish_index] <= 1'b0;
        reg_publish_rank_q <= jt_release ? {RANK_W{1'b0}} : reg_publish_rank_q + 1'b1;
      end
    end
  end

  // Advance the ring indices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tail_q <= {IDX_W{1'b0}};
      reg_resv_q <= {IDX_W{1'b0}};
    end else if (cq_clear) begin
      reg_tail_q <= {IDX_W{1'b0}};
      reg_resv_q <= {IDX_W{1'b0}};
    end else begin
      if (reg_publish) begin
        reg_tail_q <= (reg_tail_q + 1'b1) & cq_mask;
      end
      if (jt_admit) begin
        reg_resv_q <= (reg_resv_q + {{(IDX_W - RECORDS_W) {1'b0}}, jt_admit_records}) & cq_mask;
      end
    end
  end

  // Count each record for the statistics as CQ_TAIL passes it
  reg [STAT_W-1:0] reg_publish_stat;
  integer stat_entry;

  // Read the record as an AND-OR over the decoded index
  always @(*) begin
    reg_publish_stat = {STAT_W{1'b0}};
    for (stat_entry = 0; stat_entry < DONE_BITS; stat_entry = stat_entry + 1) begin
      reg_publish_stat = reg_publish_stat | (reg_stat_q[stat_entry] &
          {STAT_W{reg_publish_index == stat_entry[DONE_W-1:0]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_out_cpl_event  <= 1'b0;
      reg_out_cpl_status <= 4'd0;
      reg_out_cpl_corr   <= {TKN_CORR_W{1'b0}};
    end else begin
      reg_out_cpl_event <= reg_publish;
      if (reg_publish) begin
        reg_out_cpl_status <= stat_status(reg_publish_stat);
        reg_out_cpl_corr   <= stat_corr(reg_publish_stat);
      end
    end
  end

  assign cq_tail = reg_tail_q;
  assign cq_resv = reg_resv_q;
  assign cq_free = cq_mask - ((reg_resv_q - cq_head) & cq_mask);
  assign cq_halted = reg_halted_q;
  assign cq_err_event = reg_resp_fail;
  assign cq_post_event = reg_publish;
  assign cq_busy = (reg_slot_state != {(SLOTS * SLOT_STATE_W) {1'b0}});

endmodule
