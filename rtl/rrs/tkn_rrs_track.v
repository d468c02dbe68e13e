// Tracking lookups, pending updates and stale reads
module tkn_rrs_track (
    clk,
    rst_n,
    ctx_die_all,
    ctx_row_all,
    lu_push,
    lu_push_ctx,
    lu_valid,
    lu_ctx,
    lu_hit,
    lu_code,
    lu_take,
    rrs_rlt_lu_valid,
    rlt_rrs_lu_ready,
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    upd_push,
    upd_ctx,
    upd_code,
    upd_soft,
    upd_best,
    upd_cw,
    best_push,
    best_ctx,
    best_cw,
    rd_sent,
    rd_sent_ctx,
    rd_sent_repeat,
    soft_start,
    soft_start_ctx,
    alloc_push,
    alloc_ctx,
    exp_done,
    exp_ctx,
    reg_retry_commit,
    reg_rlt_flush,
    reg_rlt_flush_die,
    rrs_rlt_up_valid,
    rlt_rrs_up_ready,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    rrs_rlt_up_code,
    upd_pending,
    track_busy
);

  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer QUEUE_CNT_W = $clog2(CONTEXTS + 1);

  localparam [TKN_RLT_CODE_W-1:0] RETRY_CODES = 6'd16;

  input wire clk;
  input wire rst_n;
  input wire [CONTEXTS*TKN_DIE_W-1:0] ctx_die_all;
  input wire [CONTEXTS*TKN_ROW_W-1:0] ctx_row_all;
  input wire lu_push;
  input wire [CTX_W-1:0] lu_push_ctx;
  output reg lu_valid;
  output reg [CTX_W-1:0] lu_ctx;
  output reg lu_hit;
  output reg [TKN_RLT_CODE_W-1:0] lu_code;
  input wire lu_take;
  output wire rrs_rlt_lu_valid;
  input wire rlt_rrs_lu_ready;
  output reg [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  output reg [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  input wire rlt_rrs_lu_resp;
  input wire rlt_rrs_lu_hit;
  input wire [TKN_RLT_CODE_W-1:0] rlt_rrs_lu_code;
  input wire upd_push;
  input wire [CTX_W-1:0] upd_ctx;
  input wire [TKN_RLT_CODE_W-1:0] upd_code;
  input wire upd_soft;
  input wire upd_best;
  input wire [TKN_CW_W-1:0] upd_cw;
  input wire best_push;
  input wire [CTX_W-1:0] best_ctx;
  input wire [TKN_CW_W-1:0] best_cw;
  input wire rd_sent;
  input wire [CTX_W-1:0] rd_sent_ctx;
  input wire rd_sent_repeat;
  input wire soft_start;
  input wire [CTX_W-1:0] soft_start_ctx;
  input wire alloc_push;
  input wire [CTX_W-1:0] alloc_ctx;
  input wire exp_done;
  input wire [CTX_W-1:0] exp_ctx;
  input wire reg_retry_commit;
  input wire reg_rlt_flush;
  input wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  output wire rrs_rlt_up_valid;
  input wire rlt_rrs_up_ready;
  output wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  output wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  output wire [TKN_RLT_CODE_W-1:0] rrs_rlt_up_code;
  output reg [CONTEXTS-1:0] upd_pending;
  output wire track_busy;

  // Lookups wait in context order; one is in flight until the engine takes its result
  wire rrs_luq_ready;
  wire rrs_luq_valid;
  wire [CTX_W-1:0] rrs_luq_head;
  wire [QUEUE_CNT_W-1:0] rrs_luq_count;
  wire rrs_lu_start;
  reg rrs_lu_busy;
  reg rrs_lu_offer;

  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_lookup_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lu_push),
      .in_ready (rrs_luq_ready),
      .in_data  (lu_push_ctx),
      .out_valid(rrs_luq_valid),
      .out_ready(rrs_lu_start),
      .out_data (rrs_luq_head),
      .count    (rrs_luq_count)
  );

  assign rrs_lu_start = rrs_luq_valid && !rrs_lu_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_lu_busy    <= 1'b0;
      rrs_lu_offer   <= 1'b0;
      lu_valid       <= 1'b0;
      lu_ctx         <= {CTX_W{1'b0}};
      lu_hit         <= 1'b0;
      lu_code        <= {TKN_RLT_CODE_W{1'b0}};
      rrs_rlt_lu_die <= {TKN_DIE_W{1'b0}};
      rrs_rlt_lu_row <= {TKN_ROW_W{1'b0}};
    end else begin
      if (rrs_lu_start) begin
        rrs_lu_busy    <= 1'b1;
        rrs_lu_offer   <= 1'b1;
        lu_ctx         <= rrs_luq_head;
        rrs_rlt_lu_die <= ctx_die_all[rrs_luq_head*TKN_DIE_W+:TKN_DIE_W];
        rrs_rlt_lu_row <= ctx_row_all[rrs_luq_head*TKN_ROW_W+:TKN_ROW_W];
      end
      if (rrs_lu_offer && rlt_rrs_lu_ready) begin
        rrs_lu_offer <= 1'b0;
      end
      if (rrs_lu_busy && !lu_valid && rlt_rrs_lu_resp) begin
        lu_valid <= 1'b1;
        lu_hit   <= rlt_rrs_lu_hit;
        lu_code  <= rlt_rrs_lu_code;
      end
      if (lu_take) begin
        lu_valid    <= 1'b0;
        rrs_lu_busy <= 1'b0;
      end
    end
  end

  // Without the tracking cache no lookup is queued and the top feeds misses
  assign rrs_rlt_lu_valid = (TKN_RLT != 0) && rrs_lu_offer;

  // Stale reads. A commit is stale for a read when it was taken after the table
  // operation that gave the read its offsets, so a context's mark is cleared by each of
  // its table results, and a best read keeps the mark of its read. A flush is stale
  // for a read sent before it, or a soft sequence started before it. An event in the
  // cycle of the update counts too. A repeat sends the set of the read it repeats, so
  // it keeps that read's marks and adds its own.
  reg [CONTEXTS-1:0] rrs_flush_hit;
  reg [CONTEXTS-1:0] rrs_rd_commit;
  reg [CONTEXTS-1:0] rrs_rd_flush;
  reg [CONTEXTS*TKN_CWS-1:0] rrs_best_commit;
  reg rrs_soft_flush;
  reg [CTX_W-1:0] rrs_soft_ctx;
  wire [CONTEXTS-1:0] rrs_exp_clear;
  integer flush_index;

  always @(*) begin
    for (flush_index = 0; flush_index < CONTEXTS; flush_index = flush_index + 1) begin
      rrs_flush_hit[flush_index] = reg_rlt_flush &&
          (ctx_die_all[flush_index*TKN_DIE_W+:TKN_DIE_W] == reg_rlt_flush_die);
    end
  end

  assign rrs_exp_clear = {{(CONTEXTS - 1) {1'b0}}, exp_done} << exp_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_rd_commit   <= {CONTEXTS{1'b0}};
      rrs_rd_flush    <= {CONTEXTS{1'b0}};
      rrs_best_commit <= {(CONTEXTS * TKN_CWS) {1'b0}};
      rrs_soft_flush  <= 1'b0;
      rrs_soft_ctx    <= {CTX_W{1'b0}};
    end else begin
      rrs_rd_commit   <= (rrs_rd_commit | {CONTEXTS{reg_retry_commit}}) & ~rrs_exp_clear;
      rrs_best_commit <= rrs_best_commit | {(CONTEXTS * TKN_CWS) {reg_retry_commit}};
      if (best_push) begin
        rrs_best_commit[{best_ctx, best_cw}] <= rrs_rd_commit[best_ctx] || reg_retry_commit;
      end
      rrs_rd_flush <= rrs_rd_flush | rrs_flush_hit;
      if (rd_sent && !rd_sent_repeat) begin
        rrs_rd_flush[rd_sent_ctx] <= rrs_flush_hit[rd_sent_ctx];
      end
      if (soft_start) begin
        rrs_soft_ctx   <= soft_start_ctx;
        rrs_soft_flush <= rrs_flush_hit[soft_start_ctx];
      end else begin
        rrs_soft_flush <= rrs_soft_flush || rrs_flush_hit[rrs_soft_ctx];
      end
    end
  end

  // A new update is dropped when stale, and when its context already sent that code
  reg [CONTEXTS*TKN_RLT_CODE_W-1:0] rrs_upd_code;
  reg [CONTEXTS-1:0] rrs_upd_sent;
  reg [CTX_W-1:0] rrs_upd_last;
  reg rrs_upd_found;
  reg [CTX_W-1:0] rrs_upd_pick;
  wire rrs_upd_retry;
  wire rrs_upd_commit;
  wire rrs_upd_stale;
  wire rrs_upd_same;
  wire rrs_upd_take;
  integer offer_index;
  integer update_index;

  assign rrs_upd_retry = (upd_code < RETRY_CODES);
  assign rrs_upd_commit = reg_retry_commit ||
      ((upd_soft && upd_best) ? rrs_best_commit[{upd_ctx, upd_cw}] : rrs_rd_commit[upd_ctx]);
  assign rrs_upd_stale = (rrs_upd_commit && rrs_upd_retry) || (upd_soft ?
      (rrs_soft_flush || rrs_flush_hit[rrs_soft_ctx]) : (rrs_rd_flush[upd_ctx] || rrs_flush_hit[upd_ctx]));
  assign rrs_upd_same = rrs_upd_sent[upd_ctx] &&
      (rrs_upd_code[upd_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] == upd_code);

  // Offer the pending updates in rotating order
  always @(*) begin
    rrs_upd_found = 1'b0;
    rrs_upd_pick  = {CTX_W{1'b0}};
    for (offer_index = CONTEXTS - 1; offer_index >= 0; offer_index = offer_index - 1) begin
      if (upd_pending[offer_index]) begin
        rrs_upd_found = 1'b1;
        rrs_upd_pick  = offer_index[CTX_W-1:0];
      end
    end
    for (offer_index = CONTEXTS - 1; offer_index >= 0; offer_index = offer_index - 1) begin
      if (upd_pending[offer_index] && (offer_index[CTX_W-1:0] > rrs_upd_last)) begin
        rrs_upd_pick = offer_index[CTX_W-1:0];
      end
    end
  end

  assign rrs_upd_take = rrs_rlt_up_valid && rlt_rrs_up_ready;

  // A pending update is replaced by a newer one of its context and dropped when it turns stale
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_pending  <= {CONTEXTS{1'b0}};
      rrs_upd_sent <= {CONTEXTS{1'b0}};
      rrs_upd_code <= {(CONTEXTS * TKN_RLT_CODE_W) {1'b0}};
      rrs_upd_last <= {CTX_W{1'b0}};
    end else begin
      rrs_upd_sent <= rrs_upd_sent & ~rrs_flush_hit & ~{CONTEXTS{reg_retry_commit}};
      if (alloc_push) begin
        rrs_upd_sent[alloc_ctx] <= 1'b0;
      end
      if (rrs_upd_take) begin
        upd_pending[rrs_upd_pick] <= 1'b0;
        rrs_upd_last <= rrs_upd_pick;
      end
      for (update_index = 0; update_index < CONTEXTS; update_index = update_index + 1) begin
        if (rrs_flush_hit[update_index] || (reg_retry_commit &&
            (rrs_upd_code[update_index*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] < RETRY_CODES))) begin
          upd_pending[update_index] <= 1'b0;
        end
      end
      if (upd_push && !rrs_upd_stale && !rrs_upd_same) begin
        upd_pending[upd_ctx] <= 1'b1;
        rrs_upd_sent[upd_ctx] <= 1'b1;
        rrs_upd_code[upd_ctx*TKN_RLT_CODE_W+:TKN_RLT_CODE_W] <= upd_code;
      end
    end
  end

  assign rrs_rlt_up_valid = (TKN_RLT != 0) && rrs_upd_found;
  assign rrs_rlt_up_die = ctx_die_all[rrs_upd_pick*TKN_DIE_W+:TKN_DIE_W];
  assign rrs_rlt_up_row = ctx_row_all[rrs_upd_pick*TKN_ROW_W+:TKN_ROW_W];
  assign rrs_rlt_up_code = rrs_upd_code[rrs_upd_pick*TKN_RLT_CODE_W+:TKN_RLT_CODE_W];

  assign track_busy = rrs_luq_valid || rrs_lu_busy || (|upd_pending);

  wire rrs_unused_track;
  assign rrs_unused_track = ^{rrs_luq_ready, rrs_luq_count};

endmodule
