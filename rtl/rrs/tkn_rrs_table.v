// Retry table expansion, retry walk, tried sets, commits and learned sets
module tkn_rrs_table (
    clk,
    rst_n,
    rrs_retry_rd_en,
    rrs_retry_rd_idx,
    reg_retry_rd_data,
    reg_retry_commit_pending,
    rrs_retry_commit_take,
    op_valid,
    op_ready,
    op_ctx,
    op_kind,
    op_code,
    op_tried_count,
    op_retry_max,
    op_trk,
    op_set,
    op_die,
    op_levels,
    learn_valid,
    learn_die,
    learn_levels,
    learn_set,
    tbl_valid,
    tbl_take,
    tbl_done,
    tbl_ctx,
    tbl_found,
    tbl_index,
    tbl_offsets,
    tbl_busy,
    rrs_reg_learned
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_RUN = 2'd1;
  localparam [1:0] ENG_EXP = 2'd2;
  localparam [1:0] ENG_SCAN = 2'd3;

  input wire clk;
  input wire rst_n;
  output reg rrs_retry_rd_en;
  output reg [3:0] rrs_retry_rd_idx;
  input wire [TKN_OFFSETS_W-1:0] reg_retry_rd_data;
  input wire reg_retry_commit_pending;
  output reg rrs_retry_commit_take;
  input wire op_valid;
  output wire op_ready;
  input wire [CTX_W-1:0] op_ctx;
  input wire [RRS_TBL_OP_W-1:0] op_kind;
  input wire [RRS_SET_W-1:0] op_code;
  input wire [3:0] op_tried_count;
  input wire [3:0] op_retry_max;
  input wire op_trk;
  input wire [TKN_OFFSETS_W-1:0] op_set;
  input wire [TKN_DIE_W-1:0] op_die;
  input wire [TKN_LEVELS-1:0] op_levels;
  input wire learn_valid;
  input wire [TKN_DIE_W-1:0] learn_die;
  input wire [TKN_LEVELS-1:0] learn_levels;
  input wire [TKN_OFFSETS_W-1:0] learn_set;
  output reg tbl_valid;
  input wire tbl_take;
  output wire tbl_done;
  output reg [CTX_W-1:0] tbl_ctx;
  output reg tbl_found;
  output reg [3:0] tbl_index;
  output reg [TKN_OFFSETS_W-1:0] tbl_offsets;
  output wire tbl_busy;
  output reg [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

  // Operation and its operands
  reg [1:0] rrs_eng;
  reg [RRS_TBL_OP_W-1:0] rrs_op;
  reg rrs_code_default;
  reg [3:0] rrs_retry_max;
  reg rrs_trk;
  reg [TKN_DIE_W-1:0] rrs_die;
  reg [TKN_OFFSETS_W-1:0] rrs_level_mask;
  reg [TKN_OFFSETS_W-1:0] rrs_op_set;
  reg [3:0] rrs_tried_count;
  reg [TKN_OFFSETS_W-1:0] rrs_op_mask;
  reg [TKN_OFFSETS_W-1:0] rrs_learn_mask;

  // Commit arbitration
  reg rrs_after_take;
  wire rrs_op_can_start;
  wire rrs_start;
  wire rrs_take_next;

  // Reads in flight: the role of the read in the port and of the data coming back.
  // A read of the table or of the tried-set store takes the same two cycles.
  reg rrs_rd_en;
  reg rrs_rd_store;
  reg [3:0] rrs_rd_idx;
  reg rrs_rd_cand;
  reg rrs_chk_valid;
  reg rrs_chk_store;
  reg rrs_chk_cand;
  reg [3:0] rrs_chk_idx;
  reg rrs_chk_last;
  reg rrs_rd_last;

  // Walk scan: the next read to issue, and the candidate under comparison
  reg [RRS_SET_W-1:0] rrs_gen_cand;
  reg rrs_gen_is_cand;
  reg [3:0] rrs_gen_tried;
  reg rrs_gen_open;
  reg [3:0] rrs_chk_cand_idx;
  reg [TKN_OFFSETS_W-1:0] rrs_cand_value;

  wire [TKN_OFFSETS_W-1:0] rrs_chk_data;
  wire [TKN_OFFSETS_W-1:0] rrs_data_masked;
  wire rrs_cand_end;
  wire rrs_chk_dup;
  wire rrs_chk_hit;
  wire rrs_chk_found;
  wire rrs_redirect;
  wire [3:0] rrs_cur_cand;
  wire [RRS_SET_W-1:0] rrs_next_cand;
  wire rrs_next_end;
  wire rrs_keep_flight;
  wire rrs_scan_finish;
  wire rrs_exp_finish;
  wire rrs_run_finish;
  wire rrs_finish;

  wire [TKN_OFFSETS_W-1:0] rrs_learned_kept;
  wire rrs_valley_write;
  wire [TKN_OFFSETS_W-1:0] rrs_valley_value;
  wire [TKN_OFFSETS_W-1:0] rrs_learn_before;
  wire [TKN_OFFSETS_W-1:0] rrs_learn_value;
  wire rrs_code_retry;

  integer level_index;

  // Tried sets of every context, one per retry read of its walk in read order.
  // Flops, not a RAM, because the table is small and read by one mux.
  localparam integer STORE_N = CONTEXTS * RRS_TRIED_DEPTH;

  reg [STORE_N*TKN_OFFSETS_W-1:0] rrs_store;
  reg [TKN_OFFSETS_W-1:0] rrs_store_entry;
  reg [TKN_OFFSETS_W-1:0] rrs_store_q;
  reg rrs_store_write;
  wire [TKN_OFFSETS_W-1:0] rrs_found_value;
  integer store_ctx;
  integer store_slot;

  // Byte masks of the levels the page types use
  always @(*) begin
    for (level_index = 0; level_index < TKN_LEVELS; level_index = level_index + 1) begin
      rrs_op_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{op_levels[level_index]}};
      rrs_learn_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{learn_levels[level_index]}};
    end
  end

  // A commit is taken only while no operation runs. An operation that can start goes
  // ahead of a pending commit only right after a commit was taken, so neither waits
  // for more than one of the other.
  assign rrs_op_can_start = (rrs_eng == ENG_IDLE) && op_valid && !tbl_valid && !rrs_retry_commit_take;
  assign rrs_start = rrs_op_can_start && (!reg_retry_commit_pending || rrs_after_take);
  assign op_ready = rrs_start;
  assign rrs_take_next = reg_retry_commit_pending && (rrs_eng == ENG_IDLE) && !rrs_retry_commit_take && !rrs_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_retry_commit_take <= 1'b0;
      rrs_after_take        <= 1'b0;
    end else begin
      rrs_retry_commit_take <= rrs_take_next;
      if (rrs_retry_commit_take) begin
        rrs_after_take <= 1'b1;
      end else if (rrs_start) begin
        rrs_after_take <= 1'b0;
      end
    end
  end

  // Comparisons on the returned set, on the walk's levels only
  assign rrs_chk_data = rrs_chk_store ? rrs_store_q : reg_retry_rd_data;
  assign rrs_data_masked = rrs_chk_data & rrs_level_mask;
  assign rrs_code_retry = !op_code[RRS_SET_W-1];

  // Walk: a candidate is skipped when it equals the default set, the tracking set or a
  // tried set; the last comparison that finds no equal set chooses it
  assign rrs_cand_end = op_code[RRS_SET_W-1] || (op_code[3:0] >= op_retry_max);
  assign rrs_chk_dup = rrs_chk_cand && ((rrs_data_masked == {TKN_OFFSETS_W{1'b0}}) ||
      (rrs_trk && (rrs_data_masked == (rrs_op_set & rrs_level_mask))));
  assign rrs_chk_hit = !rrs_chk_cand && (rrs_data_masked == (rrs_cand_value & rrs_level_mask));
  assign rrs_chk_found = rrs_chk_valid && (rrs_eng == ENG_SCAN) && !rrs_chk_dup && !rrs_chk_hit && rrs_chk_last;
  assign rrs_redirect = rrs_chk_valid && (rrs_eng == ENG_SCAN) && (rrs_chk_dup || rrs_chk_hit);
  assign rrs_cur_cand = rrs_chk_cand ? rrs_chk_idx : rrs_chk_cand_idx;
  assign rrs_next_cand = {1'b0, rrs_cur_cand} + 1'b1;
  assign rrs_next_end = rrs_next_cand[RRS_SET_W-1] || (rrs_next_cand[3:0] >= rrs_retry_max);

  // A redirect to the next candidate keeps the read in flight when that read already
  // is the next candidate's own
  assign rrs_keep_flight = rrs_rd_en && rrs_rd_cand && (rrs_rd_idx == rrs_next_cand[3:0]);

  assign rrs_scan_finish = rrs_chk_found || (rrs_redirect && rrs_next_end);
  assign rrs_exp_finish = (rrs_eng == ENG_EXP) && rrs_chk_valid;
  assign rrs_run_finish = (rrs_eng == ENG_RUN);
  assign rrs_finish = rrs_scan_finish || rrs_exp_finish || rrs_run_finish;

  // Read issue: an expansion reads its entry once, a kept-set read its slot once, and a
  // scan reads each candidate and then the walk's tried sets, one per cycle
  reg rrs_issue;
  reg rrs_issue_cand;
  reg rrs_issue_store;
  reg [3:0] rrs_issue_idx;
  reg rrs_issue_last;
  reg [4:0] rrs_issue_first_tried;
  reg [4:0] rrs_issue_next_tried;
  reg [RRS_SET_W-1:0] rrs_after_cand;
  reg rrs_after_is_cand;
  reg [3:0] rrs_after_tried;
  reg rrs_after_open;

  // Tried slots of a candidate: every retry read of the walk came before the scan, so
  // each candidate compares with slots 0 to count - 1; 16 marks none
  wire [4:0] rrs_op_first_tried;
  wire [4:0] rrs_next_first_tried;
  wire [4:0] rrs_gen_next_tried;

  assign rrs_op_first_tried = (op_tried_count == 4'd0) ? 5'd16 : 5'd0;
  assign rrs_next_first_tried = (rrs_tried_count == 4'd0) ? 5'd16 : 5'd0;
  assign rrs_gen_next_tried = (({1'b0, rrs_gen_tried} + 1'b1) >= {1'b0, rrs_tried_count}) ? 5'd16 :
      ({1'b0, rrs_gen_tried} + 1'b1);

  always @(*) begin
    rrs_issue = 1'b0;
    rrs_issue_cand = 1'b0;
    rrs_issue_store = 1'b0;
    rrs_issue_idx = 4'd0;
    rrs_issue_last = 1'b0;
    rrs_after_cand = rrs_gen_cand;
    rrs_after_is_cand = rrs_gen_is_cand;
    rrs_after_tried = rrs_gen_tried;
    rrs_after_open = rrs_gen_open;
    rrs_issue_first_tried = 5'd16;
    rrs_issue_next_tried = 5'd16;
    if (rrs_start) begin
      // First read of the operation
      if (((op_kind == RRS_TBL_EXPAND) || (op_kind == RRS_TBL_KEPT)) && rrs_code_retry) begin
        rrs_issue = 1'b1;
        rrs_issue_idx = op_code[3:0];
        rrs_issue_store = (op_kind == RRS_TBL_KEPT);
      end else if ((op_kind == RRS_TBL_SCAN) && !rrs_cand_end) begin
        rrs_issue = 1'b1;
        rrs_issue_cand = 1'b1;
        rrs_issue_idx = op_code[3:0];
        rrs_issue_first_tried = rrs_op_first_tried;
        rrs_issue_last = rrs_issue_first_tried[4];
        rrs_after_cand = op_code + 1'b1;
        rrs_after_is_cand = rrs_issue_last;
        rrs_after_tried = rrs_issue_first_tried[3:0];
        rrs_after_open = 1'b1;
      end
    end else if ((rrs_eng == ENG_SCAN) && !rrs_scan_finish) begin
      if (rrs_redirect && !rrs_keep_flight) begin
        // Start the next candidate again after a skip
        rrs_issue = 1'b1;
        rrs_issue_cand = 1'b1;
        rrs_issue_idx = rrs_next_cand[3:0];
        rrs_issue_first_tried = rrs_next_first_tried;
        rrs_issue_last = rrs_issue_first_tried[4];
        rrs_after_cand = rrs_next_cand + 1'b1;
        rrs_after_is_cand = rrs_issue_last;
        rrs_after_tried = rrs_issue_first_tried[3:0];
        rrs_after_open = 1'b1;
      end else if (rrs_gen_open && rrs_gen_is_cand) begin
        // Next candidate, issued ahead of the comparisons of the one before
        if (rrs_gen_cand[RRS_SET_W-1] || (rrs_gen_cand[3:0] >= rrs_retry_max)) begin
          rrs_after_open = 1'b0;
        end else begin
          rrs_issue = 1'b1;
          rrs_issue_cand = 1'b1;
          rrs_issue_idx = rrs_gen_cand[3:0];
          rrs_issue_first_tried = rrs_next_first_tried;
          rrs_issue_last = rrs_issue_first_tried[4];
          rrs_after_cand = rrs_gen_cand + 1'b1;
          rrs_after_is_cand = rrs_issue_last;
          rrs_after_tried = rrs_issue_first_tried[3:0];
        end
      end else if (rrs_gen_open) begin
        // Tried set of the walk, from the store
        rrs_issue = 1'b1;
        rrs_issue_idx = rrs_gen_tried;
        rrs_issue_store = 1'b1;
        rrs_issue_next_tried = rrs_gen_next_tried;
        rrs_issue_last = rrs_issue_next_tried[4];
        rrs_after_is_cand = rrs_issue_last;
        rrs_after_tried = rrs_issue_next_tried[3:0];
      end
    end
  end

  // Read ports and the roles of the reads in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_retry_rd_en  <= 1'b0;
      rrs_retry_rd_idx <= 4'd0;
      rrs_rd_en        <= 1'b0;
      rrs_rd_store     <= 1'b0;
      rrs_rd_idx       <= 4'd0;
      rrs_rd_cand      <= 1'b0;
      rrs_rd_last      <= 1'b0;
      rrs_chk_valid    <= 1'b0;
      rrs_chk_store    <= 1'b0;
      rrs_chk_cand     <= 1'b0;
      rrs_chk_idx      <= 4'd0;
      rrs_chk_last     <= 1'b0;
      rrs_gen_cand     <= {RRS_SET_W{1'b0}};
      rrs_gen_is_cand  <= 1'b0;
      rrs_gen_tried    <= 4'd0;
      rrs_gen_open     <= 1'b0;
    end else begin
      rrs_retry_rd_en  <= rrs_issue && !rrs_issue_store;
      rrs_retry_rd_idx <= rrs_issue_idx;
      rrs_rd_en        <= rrs_issue;
      rrs_rd_store     <= rrs_issue_store;
      rrs_rd_idx       <= rrs_issue_idx;
      rrs_rd_cand      <= rrs_issue_cand;
      rrs_rd_last      <= rrs_issue_last;
      // A read in flight behind a skip is dropped, unless it is the next candidate's
      rrs_chk_valid    <= rrs_rd_en && !rrs_finish && !(rrs_redirect && !rrs_keep_flight);
      rrs_chk_store    <= rrs_rd_store;
      rrs_chk_cand     <= rrs_rd_cand;
      rrs_chk_idx      <= rrs_rd_idx;
      rrs_chk_last     <= rrs_rd_last;
      if (rrs_finish) begin
        rrs_gen_open <= 1'b0;
      end else begin
        rrs_gen_cand    <= rrs_after_cand;
        rrs_gen_is_cand <= rrs_after_is_cand;
        rrs_gen_tried   <= rrs_after_tried;
        rrs_gen_open    <= rrs_after_open;
      end
    end
  end

  // Candidate under comparison: its whole set stays while the tried sets come back
  always @(posedge clk) begin
    if (rrs_chk_valid && rrs_chk_cand && !rrs_chk_dup) begin
      rrs_cand_value <= rrs_chk_data;
    end
    if (rrs_chk_valid && rrs_chk_cand) begin
      rrs_chk_cand_idx <= rrs_chk_idx;
    end
  end

  // Tried-set store: a scan writes its chosen entry as it read it into the context's
  // next slot, and reads the slots back one per cycle, like table entries. The write
  // takes the result register a cycle after the choice, to keep the comparison off
  // the store's write enables; no operation starts before the result is taken.
  assign rrs_found_value = rrs_chk_cand ? rrs_chk_data : rrs_cand_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_store_write <= 1'b0;
    end else begin
      rrs_store_write <= rrs_chk_found && (rrs_tried_count < RRS_TRIED_DEPTH[3:0]);
    end
  end

  always @(*) begin
    rrs_store_entry = {TKN_OFFSETS_W{1'b0}};
    for (store_ctx = 0; store_ctx < CONTEXTS; store_ctx = store_ctx + 1) begin
      for (store_slot = 0; store_slot < RRS_TRIED_DEPTH; store_slot = store_slot + 1) begin
        rrs_store_entry = rrs_store_entry |
            ({TKN_OFFSETS_W{(tbl_ctx == store_ctx[CTX_W-1:0]) && (rrs_rd_idx == store_slot[3:0])}} &
            rrs_store[(store_ctx*RRS_TRIED_DEPTH+store_slot)*TKN_OFFSETS_W+:TKN_OFFSETS_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (rrs_rd_en && rrs_rd_store) begin
      rrs_store_q <= rrs_store_entry;
    end
  end

  genvar ctx_index;
  genvar slot_index;
  generate
    for (ctx_index = 0; ctx_index < CONTEXTS; ctx_index = ctx_index + 1) begin : g_store_ctx
      for (
          slot_index = 0; slot_index < RRS_TRIED_DEPTH; slot_index = slot_index + 1
      ) begin : g_store
        always @(posedge clk) begin
          if (rrs_store_write && (tbl_ctx == ctx_index[CTX_W-1:0]) &&
              (rrs_tried_count == slot_index[3:0])) begin
            rrs_store[(ctx_index*RRS_TRIED_DEPTH+slot_index)*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= tbl_offsets;
          end
        end
      end
    end
  endgenerate

  // Learned sets
  assign rrs_learned_kept = rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & ~rrs_level_mask;

  // Learned-set writes, only the levels of each page type: the valley result of a
  // table operation, and a probe success of the engine. When both meet on one die,
  // the probe's levels are written over the valley result.
  assign rrs_valley_write = (rrs_eng == ENG_RUN) && (rrs_op == RRS_TBL_WRITE);
  assign rrs_valley_value = rrs_learned_kept | (rrs_op_set & rrs_level_mask);
  assign rrs_learn_before = (rrs_valley_write && (rrs_die == learn_die)) ? rrs_valley_value :
      rrs_reg_learned[learn_die*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign rrs_learn_value = (rrs_learn_before & ~rrs_learn_mask) | (learn_set & rrs_learn_mask);

  // Operation state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_eng          <= ENG_IDLE;
      rrs_op           <= RRS_TBL_EXPAND;
      rrs_code_default <= 1'b0;
      rrs_retry_max    <= 4'd0;
      rrs_trk          <= 1'b0;
      rrs_die          <= {TKN_DIE_W{1'b0}};
      rrs_tried_count  <= 4'd0;
      tbl_valid        <= 1'b0;
      tbl_ctx          <= {CTX_W{1'b0}};
      tbl_found        <= 1'b0;
      tbl_index        <= 4'd0;
      rrs_reg_learned  <= {TKN_LEARNED_ALL_W{1'b0}};
    end else begin
      if (tbl_take) begin
        tbl_valid <= 1'b0;
      end
      if (rrs_finish) begin
        tbl_valid <= 1'b1;
        rrs_eng   <= ENG_IDLE;
      end
      if (rrs_start) begin
        tbl_ctx          <= op_ctx;
        rrs_op           <= op_kind;
        rrs_code_default <= op_code[0];
        rrs_retry_max    <= op_retry_max;
        rrs_trk          <= op_trk;
        rrs_die          <= op_die;
        rrs_tried_count  <= op_tried_count;
        if ((op_kind == RRS_TBL_SCAN) && !rrs_cand_end) begin
          rrs_eng <= ENG_SCAN;
        end else if (((op_kind == RRS_TBL_EXPAND) || (op_kind == RRS_TBL_KEPT)) && rrs_code_retry) begin
          rrs_eng <= ENG_EXP;
        end else begin
          rrs_eng <= ENG_RUN;
        end
      end
      if (rrs_chk_found) begin
        tbl_found <= 1'b1;
        tbl_index <= rrs_cur_cand;
      end else if (rrs_finish) begin
        tbl_found <= 1'b0;
      end
      if (rrs_valley_write) begin
        rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= rrs_valley_value;
      end
      if (learn_valid) begin
        rrs_reg_learned[learn_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= rrs_learn_value;
      end
    end
  end

  // Operands and results. A result carries all seven offsets as the operation read
  // them; the sender of each read applies its step's levels.
  always @(posedge clk) begin
    if (rrs_start) begin
      rrs_level_mask <= rrs_op_mask;
      rrs_op_set <= op_set;
    end
    if (rrs_run_finish) begin
      tbl_offsets <= rrs_code_default ? {TKN_OFFSETS_W{1'b0}} :
          rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W];
    end
    if (rrs_exp_finish) begin
      tbl_offsets <= rrs_chk_data;
    end
    if (rrs_chk_found) begin
      tbl_offsets <= rrs_found_value;
    end
  end

  // Result made in this cycle, for the stale-read marks of its context
  assign tbl_done = rrs_finish;
  assign tbl_busy = (rrs_eng != ENG_IDLE) || tbl_valid || rrs_retry_commit_take || rrs_rd_en;

endmodule
