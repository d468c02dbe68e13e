// Retry table expansion, retry walk and learned sets
module tkn_rrs_table (
    clk,
    rst_n,
    reg_retry_act,
    ctx_retry_max,
    ctx_tbl_valid,
    ctx_tbl_grant,
    ctx_tbl_op,
    ctx_tbl_code,
    ctx_tbl_trk,
    ctx_tbl_set,
    ctx_die,
    ctx_levels,
    ctx_tbl_done,
    tbl_found,
    tbl_index,
    tbl_offsets,
    tbl_busy,
    rrs_reg_learned
);

  `include "tkn_defs.vh"

  localparam integer TBL_OP_W = 2;
  localparam integer SET_W = 5;
  localparam integer CTX_W = 3;
  localparam [1:0] TBL_EXPAND = 2'd0;
  localparam [1:0] TBL_SCAN = 2'd1;
  localparam [1:0] TBL_WRITE = 2'd2;
  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_RUN = 2'd1;
  localparam [1:0] ENG_CAND = 2'd2;
  localparam [1:0] ENG_CMP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  input wire [TKN_RCTX*4-1:0] ctx_retry_max;
  input wire [TKN_RCTX-1:0] ctx_tbl_valid;
  output reg [TKN_RCTX-1:0] ctx_tbl_grant;
  input wire [TKN_RCTX*TBL_OP_W-1:0] ctx_tbl_op;
  input wire [TKN_RCTX*SET_W-1:0] ctx_tbl_code;
  input wire [TKN_RCTX-1:0] ctx_tbl_trk;
  input wire [TKN_RCTX*TKN_OFFSETS_W-1:0] ctx_tbl_set;
  input wire [TKN_RCTX*TKN_DIE_W-1:0] ctx_die;
  input wire [TKN_RCTX*TKN_LEVELS-1:0] ctx_levels;
  output reg [TKN_RCTX-1:0] ctx_tbl_done;
  output reg tbl_found;
  output reg [3:0] tbl_index;
  output reg [TKN_OFFSETS_W-1:0] tbl_offsets;
  output wire tbl_busy;
  output reg [TKN_LEARNED_ALL_W-1:0] rrs_reg_learned;

  reg [1:0] rrs_eng;
  reg [CTX_W-1:0] rrs_owner;
  reg [TBL_OP_W-1:0] rrs_op;
  reg [SET_W-1:0] rrs_code;
  reg [3:0] rrs_retry_max;
  reg rrs_trk;
  reg [TKN_DIE_W-1:0] rrs_die;
  reg [TKN_OFFSETS_W-1:0] rrs_level_mask;
  reg [TKN_OFFSETS_W-1:0] rrs_op_set;
  reg [SET_W-1:0] rrs_cand_index;
  reg [3:0] rrs_cmp_index;

  reg rrs_pick_valid;
  reg [CTX_W-1:0] rrs_pick;
  wire [3:0] rrs_read_index;
  wire [TKN_OFFSETS_W-1:0] rrs_entry;
  wire [TKN_OFFSETS_W-1:0] rrs_entry_masked;
  wire [TKN_OFFSETS_W-1:0] rrs_learned_masked;
  wire [TKN_OFFSETS_W-1:0] rrs_learned_kept;
  wire [TKN_LEVELS-1:0] rrs_pick_levels;
  reg [TKN_OFFSETS_W-1:0] rrs_pick_mask;
  wire rrs_cand_end;
  wire rrs_cand_dup;

  integer index;
  integer level_index;

  // Lowest requesting context; each asks at most once per read, so none starves
  always @(*) begin
    rrs_pick_valid = 1'b0;
    rrs_pick = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_tbl_valid[index]) begin
        rrs_pick_valid = 1'b1;
        rrs_pick = index[CTX_W-1:0];
      end
    end
  end

  // Byte mask of the levels the page type uses
  assign rrs_pick_levels = ctx_levels[rrs_pick*TKN_LEVELS+:TKN_LEVELS];

  always @(*) begin
    for (level_index = 0; level_index < TKN_LEVELS; level_index = level_index + 1) begin
      rrs_pick_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{rrs_pick_levels[level_index]}};
    end
  end

  // One retry-table read port, shared by expansion and the walk
  assign rrs_read_index = (rrs_eng == ENG_CMP) ? rrs_cmp_index : (rrs_eng == ENG_CAND) ? rrs_cand_index[3:0] :
      rrs_code[3:0];
  assign rrs_entry = reg_retry_act[rrs_read_index*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign rrs_entry_masked = rrs_entry & rrs_level_mask;
  assign rrs_learned_masked = rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & rrs_level_mask;
  assign rrs_learned_kept = rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & ~rrs_level_mask;

  // Walk: an entry is skipped when it equals the default set, the tracking set or an earlier entry
  assign rrs_cand_end = rrs_cand_index[SET_W-1] || (rrs_cand_index[3:0] >= rrs_retry_max);
  assign rrs_cand_dup = (rrs_entry_masked == {TKN_OFFSETS_W{1'b0}}) || (rrs_trk && (rrs_entry_masked == rrs_op_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_eng         <= ENG_IDLE;
      rrs_owner       <= {CTX_W{1'b0}};
      rrs_op          <= TBL_EXPAND;
      rrs_code        <= {SET_W{1'b0}};
      rrs_retry_max   <= 4'd0;
      rrs_trk         <= 1'b0;
      rrs_die         <= {TKN_DIE_W{1'b0}};
      rrs_cand_index  <= {SET_W{1'b0}};
      rrs_cmp_index   <= 4'd0;
      ctx_tbl_grant   <= {TKN_RCTX{1'b0}};
      ctx_tbl_done    <= {TKN_RCTX{1'b0}};
      tbl_found       <= 1'b0;
      tbl_index       <= 4'd0;
      rrs_reg_learned <= {TKN_LEARNED_ALL_W{1'b0}};
    end else begin
      ctx_tbl_grant <= {TKN_RCTX{1'b0}};
      ctx_tbl_done  <= {TKN_RCTX{1'b0}};
      case (rrs_eng)
        ENG_IDLE: begin
          // Take one request; the grant reaches the context before the done
          if (rrs_pick_valid && !ctx_tbl_grant[rrs_pick]) begin
            rrs_eng                 <= ENG_RUN;
            rrs_owner               <= rrs_pick;
            rrs_op                  <= ctx_tbl_op[rrs_pick*TBL_OP_W+:TBL_OP_W];
            rrs_code                <= ctx_tbl_code[rrs_pick*SET_W+:SET_W];
            rrs_retry_max           <= ctx_retry_max[rrs_pick*4+:4];
            rrs_trk                 <= ctx_tbl_trk[rrs_pick];
            rrs_die                 <= ctx_die[rrs_pick*TKN_DIE_W+:TKN_DIE_W];
            rrs_cand_index          <= ctx_tbl_code[rrs_pick*SET_W+:SET_W];
            ctx_tbl_grant[rrs_pick] <= 1'b1;
          end
        end
        ENG_RUN: begin
          if (rrs_op == TBL_WRITE) begin
            // Write only the levels of the page type
            rrs_reg_learned[rrs_die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= rrs_learned_kept | (rrs_op_set & rrs_level_mask);
            ctx_tbl_done[rrs_owner] <= 1'b1;
            rrs_eng <= ENG_IDLE;
          end else if (rrs_op == TBL_SCAN) begin
            rrs_eng <= ENG_CAND;
          end else begin
            ctx_tbl_done[rrs_owner] <= 1'b1;
            rrs_eng <= ENG_IDLE;
          end
        end
        ENG_CAND: begin
          if (rrs_cand_end) begin
            tbl_found <= 1'b0;
            ctx_tbl_done[rrs_owner] <= 1'b1;
            rrs_eng <= ENG_IDLE;
          end else if (rrs_cand_dup) begin
            rrs_cand_index <= rrs_cand_index + 1'b1;
          end else if (rrs_cand_index == {SET_W{1'b0}}) begin
            tbl_found <= 1'b1;
            tbl_index <= rrs_cand_index[3:0];
            ctx_tbl_done[rrs_owner] <= 1'b1;
            rrs_eng <= ENG_IDLE;
          end else begin
            rrs_cmp_index <= 4'd0;
            rrs_eng <= ENG_CMP;
          end
        end
        default: begin
          if (rrs_entry_masked == tbl_offsets) begin
            rrs_cand_index <= rrs_cand_index + 1'b1;
            rrs_eng <= ENG_CAND;
          end else if (rrs_cmp_index + 1'b1 == rrs_cand_index[3:0]) begin
            tbl_found <= 1'b1;
            tbl_index <= rrs_cand_index[3:0];
            ctx_tbl_done[rrs_owner] <= 1'b1;
            rrs_eng <= ENG_IDLE;
          end else begin
            rrs_cmp_index <= rrs_cmp_index + 1'b1;
          end
        end
      endcase
    end
  end

  // Operands and results; during the walk the candidate waits in tbl_offsets
  always @(posedge clk) begin
    if ((rrs_eng == ENG_IDLE) && rrs_pick_valid) begin
      rrs_level_mask <= rrs_pick_mask;
      rrs_op_set <= ctx_tbl_set[rrs_pick*TKN_OFFSETS_W+:TKN_OFFSETS_W];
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

  assign tbl_busy = (rrs_eng != ENG_IDLE);

endmodule
