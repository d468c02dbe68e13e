// Recovery sequencing engine
module tkn_rrs_eng (
    clk,
    rst_n,
    alloc_valid,
    alloc_ctx,
    rsp_valid,
    rsp_ctx,
    res_valid,
    res_ctx,
    res_cpl,
    lu_valid,
    lu_ctx,
    tbl_valid,
    tbl_ctx,
    end_valid,
    end_ctx,
    ctx_ctrl_all,
    ctx_data_all,
    ev_take,
    alloc_take,
    wr_valid,
    wr_ctx,
    wr_ctrl,
    wr_data,
    ev_s2,
    ctx_s2,
    ctrl_s2,
    data_s2,
    ctrl_n,
    data_n,
    cpl_push,
    cpl_record_n,
    cpl_valid,
    cpl_take,
    cpl_record,
    eng_busy
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam integer REQ_N = RRS_REQ_RUN + CONTEXTS;
  localparam integer REQ_IDX_W = $clog2(REQ_N);

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [CTX_W-1:0] alloc_ctx;
  input wire rsp_valid;
  input wire [CTX_W-1:0] rsp_ctx;
  input wire res_valid;
  input wire [CTX_W-1:0] res_ctx;
  input wire res_cpl;
  input wire lu_valid;
  input wire [CTX_W-1:0] lu_ctx;
  input wire tbl_valid;
  input wire [CTX_W-1:0] tbl_ctx;
  input wire end_valid;
  input wire [CTX_W-1:0] end_ctx;
  input wire [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input wire [CONTEXTS*RD_W-1:0] ctx_data_all;
  output wire [RRS_REQ_END:0] ev_take;
  output wire alloc_take;
  output wire wr_valid;
  output wire [CTX_W-1:0] wr_ctx;
  output wire [RC_W-1:0] wr_ctrl;
  output wire [RD_W-1:0] wr_data;
  output wire [3:0] ev_s2;
  output wire [CTX_W-1:0] ctx_s2;
  output wire [RC_W-1:0] ctrl_s2;
  output wire [RD_W-1:0] data_s2;
  input wire [RC_W-1:0] ctrl_n;
  input wire [RD_W-1:0] data_n;
  input wire cpl_push;
  input wire [RRS_CPL_W-1:0] cpl_record_n;
  output reg cpl_valid;
  input wire cpl_take;
  output reg [RRS_CPL_W-1:0] cpl_record;
  output wire eng_busy;

  // Requesters in rotating order: five event sources, then one run bit per context
  reg [REQ_N-1:0] rrs_rq_valid;
  reg [REQ_N*CTX_W-1:0] rrs_rq_ctx;
  reg [REQ_N-1:0] rrs_rq_cpl;
  wire [REQ_N-1:0] rrs_rr_cand;
  wire [REQ_N-1:0] rrs_rsv_cand;
  reg [RRS_REQ_W-1:0] rrs_rr_last;
  reg rrs_pick_found;
  reg [RRS_REQ_W-1:0] rrs_pick;
  wire [CTX_W-1:0] rrs_pick_ctx;
  reg rrs_next_found;
  reg [RRS_REQ_W-1:0] rrs_next;
  wire rrs_cpl_busy;
  wire rrs_pick_go;
  wire rrs_rsv_go;
  wire rrs_alloc_go;

  // Reservation of the completion register for the next completing event
  reg rrs_rsv_valid;
  reg [RRS_REQ_W-1:0] rrs_rsv;
  wire [CTX_W-1:0] rrs_rsv_ctx;
  wire rrs_rsv_live;

  // Stage s2: source and context of the event in its read-modify-write
  reg rrs_valid_s2;
  reg [3:0] rrs_src_s2;
  reg [CTX_W-1:0] rrs_ctx_s2;
  reg rrs_cpl_s2;

  integer index;
  integer pick_index;

  always @(*) begin
    rrs_rq_valid = {REQ_N{1'b0}};
    rrs_rq_ctx = {(REQ_N * CTX_W) {1'b0}};
    rrs_rq_cpl = {REQ_N{1'b0}};
    rrs_rq_valid[RRS_REQ_RSP] = rsp_valid;
    rrs_rq_ctx[RRS_REQ_RSP*CTX_W+:CTX_W] = rsp_ctx;
    rrs_rq_valid[RRS_REQ_RES] = res_valid;
    rrs_rq_ctx[RRS_REQ_RES*CTX_W+:CTX_W] = res_ctx;
    rrs_rq_cpl[RRS_REQ_RES] = res_cpl;
    rrs_rq_valid[RRS_REQ_LU] = lu_valid;
    rrs_rq_ctx[RRS_REQ_LU*CTX_W+:CTX_W] = lu_ctx;
    rrs_rq_valid[RRS_REQ_TBL] = tbl_valid;
    rrs_rq_ctx[RRS_REQ_TBL*CTX_W+:CTX_W] = tbl_ctx;
    rrs_rq_valid[RRS_REQ_END] = end_valid;
    rrs_rq_ctx[RRS_REQ_END*CTX_W+:CTX_W] = end_ctx;
    rrs_rq_cpl[RRS_REQ_END] = 1'b1;
    for (index = 0; index < CONTEXTS; index = index + 1) begin
      rrs_rq_valid[RRS_REQ_RUN+index] = ctx_ctrl_all[index*RC_W+RC_RUN] && ctx_ctrl_all[index*RC_W+RC_BUSY];
      rrs_rq_ctx[(RRS_REQ_RUN+index)*CTX_W+:CTX_W] = index[CTX_W-1:0];
      rrs_rq_cpl[RRS_REQ_RUN+index] = (ctx_ctrl_all[index*RC_W+RC_STATE+:RRS_STATE_W] == RRS_ST_FINAL);
    end
  end

  // Events that may complete a codeword take the completion register by
  // reservation, so that neither they nor the others wait on the completion port
  assign rrs_rr_cand  = rrs_rq_valid & ~rrs_rq_cpl;
  assign rrs_rsv_cand = rrs_rq_valid & rrs_rq_cpl;

  // Pick the first candidate after the last one served, wrapping
  always @(*) begin
    rrs_pick_found = 1'b0;
    rrs_pick = {RRS_REQ_W{1'b0}};
    rrs_next_found = 1'b0;
    rrs_next = {RRS_REQ_W{1'b0}};
    for (pick_index = REQ_N - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (rrs_rr_cand[pick_index]) begin
        rrs_pick_found = 1'b1;
        rrs_pick = pick_index[RRS_REQ_W-1:0];
      end
      if (rrs_rsv_cand[pick_index]) begin
        rrs_next_found = 1'b1;
        rrs_next = pick_index[RRS_REQ_W-1:0];
      end
    end
    for (pick_index = REQ_N - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (rrs_rr_cand[pick_index] && (pick_index[RRS_REQ_W-1:0] > rrs_rr_last)) begin
        rrs_pick = pick_index[RRS_REQ_W-1:0];
      end
      if (rrs_rsv_cand[pick_index] && (pick_index[RRS_REQ_W-1:0] > rrs_rsv)) begin
        rrs_next = pick_index[RRS_REQ_W-1:0];
      end
    end
  end

  // A context in s2 blocks its next event for one cycle, so no pass reads a stale
  // entry. The allocation goes first, then the reserved completing event, then the rotation.
  assign rrs_pick_ctx = rrs_rq_ctx[rrs_pick*CTX_W+:CTX_W];
  assign rrs_rsv_ctx = rrs_rq_ctx[rrs_rsv*CTX_W+:CTX_W];
  assign rrs_rsv_live = rrs_rsv_valid && rrs_rsv_cand[rrs_rsv[REQ_IDX_W-1:0]];
  assign rrs_cpl_busy = cpl_valid || (rrs_valid_s2 && rrs_cpl_s2);
  assign rrs_alloc_go = alloc_valid && !(rrs_valid_s2 && (rrs_ctx_s2 == alloc_ctx));
  assign rrs_rsv_go = !alloc_valid && rrs_rsv_live && !rrs_cpl_busy && !(rrs_valid_s2 && (rrs_ctx_s2 == rrs_rsv_ctx));
  assign rrs_pick_go = !alloc_valid && !rrs_rsv_go && rrs_pick_found &&
      !(rrs_valid_s2 && (rrs_ctx_s2 == rrs_pick_ctx));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_rsv_valid <= 1'b0;
      rrs_rsv       <= REQ_N[RRS_REQ_W-1:0] - 1'b1;
    end else if (rrs_rsv_go || !rrs_rsv_live) begin
      rrs_rsv_valid <= !rrs_rsv_go && rrs_next_found;
      if (!rrs_rsv_go && rrs_next_found) begin
        rrs_rsv <= rrs_next;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_valid_s2 <= 1'b0;
      rrs_src_s2   <= 4'd0;
      rrs_ctx_s2   <= {CTX_W{1'b0}};
      rrs_cpl_s2   <= 1'b0;
      rrs_rr_last  <= REQ_N[RRS_REQ_W-1:0] - 1'b1;
    end else begin
      rrs_valid_s2 <= rrs_alloc_go || rrs_rsv_go || rrs_pick_go;
      rrs_cpl_s2   <= rrs_rsv_go;
      if (rrs_alloc_go) begin
        rrs_src_s2 <= RRS_EV_ALLOC;
        rrs_ctx_s2 <= alloc_ctx;
      end else if (rrs_rsv_go) begin
        rrs_src_s2 <= rrs_rsv;
        rrs_ctx_s2 <= rrs_rsv_ctx;
      end else if (rrs_pick_go) begin
        rrs_src_s2  <= rrs_pick;
        rrs_ctx_s2  <= rrs_pick_ctx;
        rrs_rr_last <= rrs_pick;
      end
    end
  end

  // Read the entry, apply the rule outside, write it back
  assign ctx_s2 = rrs_ctx_s2;
  assign ev_s2 = !rrs_valid_s2 ? 4'd14 : (rrs_src_s2 >= RRS_REQ_RUN[3:0]) && (rrs_src_s2 != RRS_EV_ALLOC) ?
      RRS_REQ_RUN[3:0] : rrs_src_s2;
  assign ctrl_s2 = ctx_ctrl_all[rrs_ctx_s2*RC_W+:RC_W];
  assign data_s2 = ctx_data_all[rrs_ctx_s2*RD_W+:RD_W];
  assign wr_valid = rrs_valid_s2;
  assign wr_ctx = rrs_ctx_s2;
  assign wr_ctrl = ctrl_n;
  assign wr_data = data_n;

  // Sources are freed when their event leaves s2
  assign ev_take[RRS_REQ_RSP] = rrs_valid_s2 && (rrs_src_s2 == RRS_REQ_RSP[3:0]);
  assign ev_take[RRS_REQ_RES] = rrs_valid_s2 && (rrs_src_s2 == RRS_REQ_RES[3:0]);
  assign ev_take[RRS_REQ_LU] = rrs_valid_s2 && (rrs_src_s2 == RRS_REQ_LU[3:0]);
  assign ev_take[RRS_REQ_TBL] = rrs_valid_s2 && (rrs_src_s2 == RRS_REQ_TBL[3:0]);
  assign ev_take[RRS_REQ_END] = rrs_valid_s2 && (rrs_src_s2 == RRS_REQ_END[3:0]);
  assign alloc_take = rrs_valid_s2 && (rrs_src_s2 == RRS_EV_ALLOC);

  // Completion register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
    end else if (rrs_valid_s2 && cpl_push) begin
      cpl_valid <= 1'b1;
    end else if (cpl_take) begin
      cpl_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rrs_valid_s2 && cpl_push) begin
      cpl_record <= cpl_record_n;
    end
  end

  assign eng_busy = rrs_valid_s2 || cpl_valid || rrs_rsv_valid;

endmodule
