// Retry table expansion, retry walk and learned sets
module tkn_rrs_table (
    clk,
    rst_n,
    reg_retry_act,
    reg_retry_kept,
    reg_retry_commit,
    op_valid,
    op_ready,
    op_ctx,
    op_kind,
    op_code,
    op_held,
    op_gen,
    op_tried,
    op_tried_gen,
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
    tbl_gen,
    tbl_busy,
    rrs_reg_learned
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_RUN = 2'd1;
  localparam [1:0] ENG_CAND = 2'd2;
  localparam [1:0] ENG_CMP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  input wire [TKN_RETRY_ALL_W-1:0] reg_retry_kept;
  input wire reg_retry_commit;
  input wire op_valid;
  output wire op_ready;
  input wire [RRS_CTX_W-1:0] op_ctx;
  input wire [RRS_TBL_OP_W-1:0] op_kind;
  input wire [RRS_SET_W-1:0] op_code;
  input wire op_held;
  input wire op_gen;
  input wire [TKN_RETRY_ENTRIES-1:0] op_tried;
  input wire [TKN_RETRY_ENTRIES-1:0] op_tried_gen;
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
  output reg [RRS_CTX_W-1:0] tbl_ctx;
  output reg tbl_found;
  output reg [3:0] tbl_index;
  output reg [TKN_OFFSETS_W-1:0] tbl_offsets;
  output reg tbl_gen;
  output wire tbl_busy;
  output reg [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

  reg [1:0] rrs_eng;
  reg [RRS_TBL_OP_W-1:0] rrs_op;
  reg [RRS_SET_W-1:0] rrs_code;
  reg [3:0] rrs_retry_max;
  reg rrs_trk;
  reg [TKN_DIE_W-1:0] rrs_die;
  reg [TKN_OFFSETS_W-1:0] rrs_level_mask;
  reg [TKN_OFFSETS_W-1:0] rrs_op_set;
  reg [RRS_SET_W-1:0] rrs_cand_index;
  reg [3:0] rrs_cmp_index;
  reg rrs_gen;
  reg rrs_held;
  reg rrs_code_gen;
  reg [TKN_RETRY_ENTRIES-1:0] rrs_tried;
  reg [TKN_RETRY_ENTRIES-1:0] rrs_tried_gen;

  wire rrs_gen_now;
  wire rrs_scanning;
  wire rrs_restart;
  wire rrs_read_kept;

  wire rrs_start;
  wire [3:0] rrs_read_index;
  wire [TKN_OFFSETS_W-1:0] rrs_entry;
  wire [TKN_OFFSETS_W-1:0] rrs_entry_masked;
  wire [TKN_OFFSETS_W-1:0] rrs_learned_masked;
  wire [TKN_OFFSETS_W-1:0] rrs_learned_kept;
  reg [TKN_OFFSETS_W-1:0] rrs_op_mask;
  reg [TKN_OFFSETS_W-1:0] rrs_learn_mask;
  wire rrs_valley_write;
  wire [TKN_OFFSETS_W-1:0] rrs_valley_value;
  wire [TKN_OFFSETS_W-1:0] rrs_learn_before;
  wire [TKN_OFFSETS_W-1:0] rrs_learn_value;
  wire rrs_cand_end;
  wire rrs_cand_dup;
  wire rrs_cmp_hit;
  wire rrs_cmp_last;
  wire rrs_finish;

  integer level_index;

  // Take the next operation once the result of the last one was taken
  assign rrs_start = (rrs_eng == ENG_IDLE) && op_valid && !tbl_valid;
  assign op_ready  = rrs_start;

  // Byte masks of the levels the page types use
  always @(*) begin
    for (level_index = 0; level_index < TKN_LEVELS; level_index = level_index + 1) begin
      rrs_op_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{op_levels[level_index]}};
      rrs_learn_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{learn_levels[level_index]}};
    end
  end

  // Table generation, one bit that toggles at every commit. The active table is already
  // the new one in the cycle of the commit pulse, so the pulse counts in that cycle.
  assign rrs_gen_now = rrs_gen ^ reg_retry_commit;

  // A commit during a walk scan starts the scan again from its first candidate. Every
  // entry it reads then comes from the tables of one generation, the one its result
  // carries, and no commit ever falls between two reads of one scan.
  assign rrs_scanning = ((rrs_eng == ENG_RUN) && (rrs_op == RRS_TBL_SCAN)) || (rrs_eng == ENG_CAND) ||
      (rrs_eng == ENG_CMP);
  assign rrs_restart = rrs_scanning && reg_retry_commit;

  // A held code, and a tried walk entry, read an odd number of commits ago name the
  // table of before the latest commit
  assign rrs_read_kept = ((rrs_eng == ENG_RUN) && rrs_held && (rrs_code_gen != rrs_gen_now)) ||
      ((rrs_eng == ENG_CMP) && (rrs_tried_gen[rrs_cmp_index] != rrs_gen));

  // One retry-table read port, shared by expansion and the walk
  assign rrs_read_index = (rrs_eng == ENG_CMP) ? rrs_cmp_index : (rrs_eng == ENG_CAND) ? rrs_cand_index[3:0] :
      rrs_code[3:0];
  assign rrs_entry = rrs_read_kept ? reg_retry_kept[rrs_read_index*TKN_OFFSETS_W+:TKN_OFFSETS_W] :
      reg_retry_act[rrs_read_index*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign rrs_entry_masked = rrs_entry & rrs_level_mask;
  assign rrs_learned_masked = rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & rrs_level_mask;
  assign rrs_learned_kept = rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & ~rrs_level_mask;

  // Learned-set writes, only the levels of each page type: the valley result of a
  // table operation, and a probe success of the engine. When both meet on one die,
  // the probe's levels are written over the valley result.
  assign rrs_valley_write = (rrs_eng == ENG_RUN) && (rrs_op == RRS_TBL_WRITE);
  assign rrs_valley_value = rrs_learned_kept | (rrs_op_set & rrs_level_mask);
  assign rrs_learn_before = (rrs_valley_write && (rrs_die == learn_die)) ? rrs_valley_value :
      rrs_reg_learned[learn_die*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign rrs_learn_value = (rrs_learn_before & ~rrs_learn_mask) | (learn_set & rrs_learn_mask);

  // Walk: a candidate is skipped when it equals the default set, the tracking set or a
  // tried entry before it. Untried entries are compared too, but never match.
  assign rrs_cand_end = rrs_cand_index[RRS_SET_W-1] || (rrs_cand_index[3:0] >= rrs_retry_max);
  assign rrs_cand_dup = (rrs_entry_masked == {TKN_OFFSETS_W{1'b0}}) || (rrs_trk && (rrs_entry_masked == rrs_op_set));
  assign rrs_cmp_hit = rrs_tried[rrs_cmp_index] && (rrs_entry_masked == tbl_offsets);
  assign rrs_cmp_last = (rrs_cmp_index + 1'b1 == rrs_cand_index[3:0]);
  assign rrs_finish = ((rrs_eng == ENG_RUN) && (rrs_op != RRS_TBL_SCAN)) || (!reg_retry_commit &&
      (((rrs_eng == ENG_CAND) && (rrs_cand_end || (!rrs_cand_dup && (rrs_cand_index == {RRS_SET_W{1'b0}})))) ||
       ((rrs_eng == ENG_CMP) && !rrs_cmp_hit && rrs_cmp_last)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_eng         <= ENG_IDLE;
      rrs_op          <= RRS_TBL_EXPAND;
      rrs_code        <= {RRS_SET_W{1'b0}};
      rrs_retry_max   <= 4'd0;
      rrs_trk         <= 1'b0;
      rrs_die         <= {TKN_DIE_W{1'b0}};
      rrs_cand_index  <= {RRS_SET_W{1'b0}};
      rrs_cmp_index   <= 4'd0;
      rrs_gen         <= 1'b0;
      rrs_held        <= 1'b0;
      rrs_code_gen    <= 1'b0;
      rrs_tried       <= {TKN_RETRY_ENTRIES{1'b0}};
      rrs_tried_gen   <= {TKN_RETRY_ENTRIES{1'b0}};
      tbl_gen         <= 1'b0;
      tbl_valid       <= 1'b0;
      tbl_ctx         <= {RRS_CTX_W{1'b0}};
      tbl_found       <= 1'b0;
      tbl_index       <= 4'd0;
      rrs_reg_learned <= {TKN_LEARNED_ALL_W{1'b0}};
    end else begin
      rrs_gen <= rrs_gen_now;
      if (tbl_take) begin
        tbl_valid <= 1'b0;
      end
      if (rrs_finish) begin
        tbl_valid <= 1'b1;
        tbl_gen   <= rrs_gen_now;
      end
      if (rrs_restart) begin
        rrs_cand_index <= rrs_code;
        rrs_eng        <= ENG_CAND;
      end else begin
        case (rrs_eng)
          ENG_IDLE: begin
            if (rrs_start) begin
              rrs_eng        <= ENG_RUN;
              tbl_ctx        <= op_ctx;
              rrs_op         <= op_kind;
              rrs_code       <= op_code;
              rrs_retry_max  <= op_retry_max;
              rrs_trk        <= op_trk;
              rrs_die        <= op_die;
              rrs_cand_index <= op_code;
              rrs_held       <= op_held;
              rrs_code_gen   <= op_gen;
              rrs_tried      <= op_tried;
              rrs_tried_gen  <= op_tried_gen;
            end
          end
          ENG_RUN: begin
            if (rrs_op == RRS_TBL_WRITE) begin
              rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= rrs_valley_value;
              rrs_eng <= ENG_IDLE;
            end else if (rrs_op == RRS_TBL_SCAN) begin
              rrs_eng <= ENG_CAND;
            end else begin
              rrs_eng <= ENG_IDLE;
            end
          end
          ENG_CAND: begin
            if (rrs_cand_end) begin
              tbl_found <= 1'b0;
              rrs_eng   <= ENG_IDLE;
            end else if (rrs_cand_dup) begin
              rrs_cand_index <= rrs_cand_index + 1'b1;
            end else if (rrs_cand_index == {RRS_SET_W{1'b0}}) begin
              tbl_found <= 1'b1;
              tbl_index <= rrs_cand_index[3:0];
              rrs_eng   <= ENG_IDLE;
            end else begin
              rrs_cmp_index <= 4'd0;
              rrs_eng       <= ENG_CMP;
            end
          end
          default: begin
            if (rrs_cmp_hit) begin
              rrs_cand_index <= rrs_cand_index + 1'b1;
              rrs_eng        <= ENG_CAND;
            end else if (rrs_cmp_last) begin
              tbl_found <= 1'b1;
              tbl_index <= rrs_cand_index[3:0];
              rrs_eng   <= ENG_IDLE;
            end else begin
              rrs_cmp_index <= rrs_cmp_index + 1'b1;
            end
          end
        endcase
      end
      if (learn_valid) begin
        rrs_reg_learned[learn_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= rrs_learn_value;
      end
    end
  end

  // Operands and results; during the walk the candidate waits in tbl_offsets
  always @(posedge clk) begin
    if (rrs_start) begin
      rrs_level_mask <= rrs_op_mask;
      rrs_op_set <= op_set;
    end
    if (rrs_eng == ENG_RUN) begin
      if (rrs_code[4:1] == 4'b1000) begin
        tbl_offsets <= rrs_code[0] ? {TKN_OFFSETS_W{1'b0}} : rrs_learned_masked;
      end else begin
        tbl_offsets <= rrs_entry_masked;
      end
    end
    if (rrs_eng == ENG_CAND) begin
      tbl_offsets <= rrs_entry_masked;
    end
  end

  // Result made in this cycle, for the stale-read marks of its context
  assign tbl_done = rrs_finish;
  assign tbl_busy = (rrs_eng != ENG_IDLE) || tbl_valid;

endmodule
