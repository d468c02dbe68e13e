// Recovery request queue
module tkn_rrs_reqq (
    clk,
    rst_n,
    ctx_ctrl_all,
    ctx_data_all,
    push_valid,
    push_ctx,
    alloc_valid,
    alloc_ctx,
    look_ctx,
    look_code,
    rec_valid,
    rec_grant,
    rec_ctx,
    rec_mask,
    rec_offsets,
    rec_die,
    rec_row,
    rec_ptype,
    rec_job,
    reqq_busy
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer QUEUE_CNT_W = $clog2(CONTEXTS + 1);

  input wire clk;
  input wire rst_n;
  input wire [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input wire [CONTEXTS*RD_W-1:0] ctx_data_all;
  input wire push_valid;
  input wire [CTX_W-1:0] push_ctx;
  input wire alloc_valid;
  input wire [CTX_W-1:0] alloc_ctx;
  input wire [CTX_W-1:0] look_ctx;
  output wire [TKN_CODE_W-1:0] look_code;
  output wire rec_valid;
  input wire rec_grant;
  output wire [CTX_W-1:0] rec_ctx;
  output wire [TKN_MASK_W-1:0] rec_mask;
  output wire [TKN_OFFSETS_W-1:0] rec_offsets;
  output wire [TKN_DIE_W-1:0] rec_die;
  output wire [TKN_ROW_W-1:0] rec_row;
  output wire [TKN_PTYPE_W-1:0] rec_ptype;
  output wire [TKN_JOB_W-1:0] rec_job;
  output wire reqq_busy;


  wire rrs_in_ready;
  wire rrs_reqq_valid;
  wire [CTX_W-1:0] rrs_reqq_head;
  wire [QUEUE_CNT_W-1:0] rrs_reqq_count;
  wire [RRS_KIND_W-1:0] rrs_reqq_kind;

  // Offsets and code of a context's read in flight
  function [TKN_OFFSETS_W-1:0] read_offsets;
    input [RRS_KIND_W-1:0] kind;
    input [TKN_OFFSETS_W-1:0] work;
    input [TKN_OFFSETS_W-1:0] alt;
    input [RRS_LVL_W-1:0] level;
    input [TKN_OFS_W-1:0] probe;
    begin
      case (kind)
        RRS_KIND_TRACK: read_offsets = work;
        RRS_KIND_RETRY, RRS_KIND_FINAL: read_offsets = alt;
        RRS_KIND_PROBE: begin
          read_offsets = work;
          read_offsets[level*TKN_OFS_W+:TKN_OFS_W] = probe;
        end
        default: read_offsets = {TKN_OFFSETS_W{1'b0}};
      endcase
    end
  endfunction

  function [TKN_CODE_W-1:0] read_code;
    input [RRS_KIND_W-1:0] kind;
    input [RRS_SET_W-1:0] trk_code;
    input [RRS_SET_W-1:0] retry_e;
    begin
      case (kind)
        RRS_KIND_TRACK: read_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, trk_code};
        RRS_KIND_RETRY: read_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, retry_e};
        RRS_KIND_PROBE, RRS_KIND_FINAL: read_code = TKN_CODE_LEARNED;
        default: read_code = TKN_CODE_DEFAULT;
      endcase
    end
  endfunction

  tkn_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_req_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (rrs_in_ready),
      .in_data  (push_ctx),
      .out_valid(rrs_reqq_valid),
      .out_ready(rec_grant),
      .out_data (rrs_reqq_head),
      .count    (rrs_reqq_count)
  );

  // Kind of the read at the head
  assign rrs_reqq_kind = ctx_ctrl_all[rrs_reqq_head*RC_W+RC_KIND+:RRS_KIND_W];

  // Fields of the context at the head, and of the context a delivered tag names
  assign rec_mask = ctx_data_all[rrs_reqq_head*RD_W+RD_RD_MASK+:TKN_MASK_W];
  assign rec_offsets = read_offsets(
      rrs_reqq_kind,
      ctx_data_all[rrs_reqq_head*RD_W+RD_WORK+:TKN_OFFSETS_W],
      ctx_data_all[rrs_reqq_head*RD_W+RD_ALT+:TKN_OFFSETS_W],
      ctx_data_all[rrs_reqq_head*RD_W+RD_LEVEL+:RRS_LVL_W],
      ctx_data_all[rrs_reqq_head*RD_W+RD_VOFFSET+:TKN_OFS_W]
  );
  assign rec_die = ctx_data_all[rrs_reqq_head*RD_W+RD_DIE+:TKN_DIE_W];
  assign rec_row = ctx_data_all[rrs_reqq_head*RD_W+RD_ROW+:TKN_ROW_W];
  assign rec_ptype = ctx_data_all[rrs_reqq_head*RD_W+RD_PTYPE+:TKN_PTYPE_W];
  assign rec_job = ctx_data_all[rrs_reqq_head*RD_W+RD_JOB+:TKN_JOB_W];
  // A context still waiting for its allocation has only its first read out
  assign look_code = (alloc_valid && (look_ctx == alloc_ctx)) ? TKN_CODE_DEFAULT : read_code(
      ctx_ctrl_all[look_ctx*RC_W+RC_KIND+:RRS_KIND_W],
      ctx_data_all[look_ctx*RD_W+RD_TRK_CODE+:RRS_SET_W],
      ctx_data_all[look_ctx*RD_W+RD_RETRY_E+:RRS_SET_W]
  );

  assign rec_valid = rrs_reqq_valid;
  assign rec_ctx = rrs_reqq_head;
  assign reqq_busy = rrs_reqq_valid;

  wire rrs_unused_reqq;
  assign rrs_unused_reqq = ^{rrs_in_ready, rrs_reqq_count};

endmodule
