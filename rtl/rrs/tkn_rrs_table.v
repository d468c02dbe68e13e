// Retry table expansion, retry walk and learned sets
module tkn_rrs_table (
    clk,
    rst_n,
    reg_retry_act,
    reg_retry_max,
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
  input wire [3:0] reg_retry_max;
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

  reg [1:0] eng;
  reg [CTX_W-1:0] owner;
  reg [TBL_OP_W-1:0] op;
  reg [SET_W-1:0] code;
  reg trk;
  reg [TKN_DIE_W-1:0] die;
  reg [TKN_OFFSETS_W-1:0] level_mask;
  reg [TKN_OFFSETS_W-1:0] op_set;
  reg [SET_W-1:0] cand_index;
  reg [3:0] cmp_index;
  reg [TKN_OFFSETS_W-1:0] cand;

  reg pick_valid;
  reg [CTX_W-1:0] pick;
  wire [3:0] read_index;
  wire [TKN_OFFSETS_W-1:0] entry;
  wire [TKN_OFFSETS_W-1:0] entry_masked;
  wire [TKN_OFFSETS_W-1:0] learned_masked;
  wire [TKN_LEVELS-1:0] pick_levels;
  reg [TKN_OFFSETS_W-1:0] pick_mask;
  wire cand_end;
  wire cand_dup;

  integer index;

  // Lowest requesting context; each asks at most once per read, so none starves
  always @(*) begin
    pick_valid = 1'b0;
    pick = {CTX_W{1'b0}};
    for (index = TKN_RCTX - 1; index >= 0; index = index - 1) begin
      if (ctx_tbl_valid[index]) begin
        pick_valid = 1'b1;
        pick = index[CTX_W-1:0];
      end
    end
  end

  // Byte mask of the levels the page type uses
  assign pick_levels = ctx_levels[pick*TKN_LEVELS+:TKN_LEVELS];

  always @(*) begin
    for (index = 0; index < TKN_LEVELS; index = index + 1) begin
      pick_mask[index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{pick_levels[index]}};
    end
  end

  // One retry-table read port, shared by expansion and the walk
  assign read_index = (eng == ENG_CMP) ? cmp_index : (eng == ENG_CAND) ? cand_index[3:0] :
      code[3:0];
  assign entry = reg_retry_act[read_index*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign entry_masked = entry & level_mask;
  assign learned_masked = rrs_reg_learned[die*TKN_OFFSETS_W+:TKN_OFFSETS_W] & level_mask;

  // Walk: an entry is skipped when it equals the default set, the tracking set or an earlier entry
  assign cand_end = cand_index[SET_W-1] || (cand_index[3:0] >= reg_retry_max);
  assign cand_dup = (entry_masked == {TKN_OFFSETS_W{1'b0}}) || (trk && (entry_masked == op_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng             <= ENG_IDLE;
      owner           <= {CTX_W{1'b0}};
      op              <= TBL_EXPAND;
      code            <= {SET_W{1'b0}};
      trk             <= 1'b0;
      die             <= {TKN_DIE_W{1'b0}};
      cand_index      <= {SET_W{1'b0}};
      cmp_index       <= 4'd0;
      ctx_tbl_grant   <= {TKN_RCTX{1'b0}};
      ctx_tbl_done    <= {TKN_RCTX{1'b0}};
      tbl_found       <= 1'b0;
      tbl_index       <= 4'd0;
      rrs_reg_learned <= {TKN_LEARNED_ALL_W{1'b0}};
    end else begin
      ctx_tbl_grant <= {TKN_RCTX{1'b0}};
      ctx_tbl_done  <= {TKN_RCTX{1'b0}};
      case (eng)
        ENG_IDLE: begin
          // Take one request; the grant reaches the context before the done
          if (pick_valid && !ctx_tbl_grant[pick]) begin
            eng                 <= ENG_RUN;
            owner               <= pick;
            op                  <= ctx_tbl_op[pick*TBL_OP_W+:TBL_OP_W];
            code                <= ctx_tbl_code[pick*SET_W+:SET_W];
            trk                 <= ctx_tbl_trk[pick];
            die                 <= ctx_die[pick*TKN_DIE_W+:TKN_DIE_W];
            cand_index          <= ctx_tbl_code[pick*SET_W+:SET_W];
            ctx_tbl_grant[pick] <= 1'b1;
          end
        end
        ENG_RUN: begin
          if (op == TBL_WRITE) begin
            rrs_reg_learned[die*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= op_set;
            ctx_tbl_done[owner] <= 1'b1;
            eng <= ENG_IDLE;
          end else if (op == TBL_SCAN) begin
            eng <= ENG_CAND;
          end else begin
            ctx_tbl_done[owner] <= 1'b1;
            eng <= ENG_IDLE;
          end
        end
        ENG_CAND: begin
          if (cand_end) begin
            tbl_found <= 1'b0;
            ctx_tbl_done[owner] <= 1'b1;
            eng <= ENG_IDLE;
          end else if (cand_dup) begin
            cand_index <= cand_index + 1'b1;
          end else if (cand_index == {SET_W{1'b0}}) begin
            tbl_found <= 1'b1;
            tbl_index <= cand_index[3:0];
            ctx_tbl_done[owner] <= 1'b1;
            eng <= ENG_IDLE;
          end else begin
            cmp_index <= 4'd0;
            eng <= ENG_CMP;
          end
        end
        default: begin
          if (entry_masked == cand) begin
            cand_index <= cand_index + 1'b1;
            eng <= ENG_CAND;
          end else if (cmp_index + 1'b1 == cand_index[3:0]) begin
            tbl_found <= 1'b1;
            tbl_index <= cand_index[3:0];
            ctx_tbl_done[owner] <= 1'b1;
            eng <= ENG_IDLE;
          end else begin
            cmp_index <= cmp_index + 1'b1;
          end
        end
      endcase
    end
  end

  // Operands and results
  always @(posedge clk) begin
    if ((eng == ENG_IDLE) && pick_valid) begin
      level_mask <= pick_mask;
      op_set <= ctx_tbl_set[pick*TKN_OFFSETS_W+:TKN_OFFSETS_W];
    end
    if (eng == ENG_RUN) begin
      if (code[4:1] == 4'b1000) begin
        tbl_offsets <= code[0] ? {TKN_OFFSETS_W{1'b0}} : learned_masked;
      end else begin
        tbl_offsets <= entry_masked;
      end
    end
    if (eng == ENG_CAND) begin
      cand <= entry_masked;
      tbl_offsets <= entry_masked;
    end
  end

  assign tbl_busy = (eng != ENG_IDLE);

endmodule
