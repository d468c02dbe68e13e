// Recovery engine proof harness

module tkn_rrs_eng_formal (
    clk,
    rst_n,
    alloc_valid,
    alloc_ctx,
    src_valid,
    src_ctx,
    res_cpl,
    ctrl_n,
    cpl_push,
    cpl_take
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  // Event sources ahead of the run bits: response, result, lookup, table, end
  localparam int SOURCES = RRS_REQ_RUN;
  localparam int REQS = RRS_REQ_RUN + CONTEXTS;

  input logic clk;
  input logic rst_n;
  input logic alloc_valid;
  input logic [CTX_W-1:0] alloc_ctx;
  input logic [SOURCES-1:0] src_valid;
  input logic [SOURCES*CTX_W-1:0] src_ctx;
  input logic res_cpl;
  input logic [RC_W-1:0] ctrl_n;
  input logic cpl_push;
  input logic cpl_take;

  logic [RRS_REQ_END:0] ev_take;
  logic alloc_take;
  logic wr_valid;
  logic [CTX_W-1:0] wr_ctx;
  logic [RC_W-1:0] wr_ctrl;
  logic [RD_W-1:0] wr_data;
  logic [3:0] ev_s2;
  logic [CTX_W-1:0] ctx_s2;
  logic [RC_W-1:0] ctrl_s2;
  logic [RD_W-1:0] data_s2;
  logic cpl_valid;
  logic [RRS_CPL_W-1:0] cpl_record;
  logic eng_busy;

  // Context control bits the engine reads: busy, run and final state
  logic [CONTEXTS-1:0] ctx_busy;
  logic [CONTEXTS-1:0] ctx_run;
  logic [CONTEXTS-1:0] ctx_final;
  logic [CONTEXTS*RC_W-1:0] ctrl_all;

  always @(*) begin
    ctrl_all = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      ctrl_all[ctx*RC_W+RC_BUSY] = ctx_busy[ctx];
      ctrl_all[ctx*RC_W+RC_RUN] = ctx_run[ctx];
      if (ctx_final[ctx]) begin
        ctrl_all[ctx*RC_W+RC_STATE+:RRS_STATE_W] = RRS_ST_FINAL;
      end
    end
  end

  tkn_rrs_eng #(
      .CONTEXTS(CONTEXTS)
  ) u_eng (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_ctx   (alloc_ctx),
      .rsp_valid   (src_valid[RRS_REQ_RSP]),
      .rsp_ctx     (src_ctx[RRS_REQ_RSP*CTX_W+:CTX_W]),
      .res_valid   (src_valid[RRS_REQ_RES]),
      .res_ctx     (src_ctx[RRS_REQ_RES*CTX_W+:CTX_W]),
      .res_cpl     (res_cpl),
      .lu_valid    (src_valid[RRS_REQ_LU]),
      .lu_ctx      (src_ctx[RRS_REQ_LU*CTX_W+:CTX_W]),
      .tbl_valid   (src_valid[RRS_REQ_TBL]),
      .tbl_ctx     (src_ctx[RRS_REQ_TBL*CTX_W+:CTX_W]),
      .end_valid   (src_valid[RRS_REQ_END]),
      .end_ctx     (src_ctx[RRS_REQ_END*CTX_W+:CTX_W]),
      .ctx_ctrl_all(ctrl_all),
      .ctx_data_all('0),
      .ev_take     (ev_take),
      .alloc_take  (alloc_take),
      .wr_valid    (wr_valid),
      .wr_ctx      (wr_ctx),
      .wr_ctrl     (wr_ctrl),
      .wr_data     (wr_data),
      .ev_s2       (ev_s2),
      .ctx_s2      (ctx_s2),
      .ctrl_s2     (ctrl_s2),
      .data_s2     (data_s2),
      .ctrl_n      (ctrl_n),
      .data_n      ('0),
      .cpl_push    (cpl_push),
      .cpl_record_n('0),
      .cpl_valid   (cpl_valid),
      .cpl_take    (cpl_take),
      .cpl_record  (cpl_record),
      .eng_busy    (eng_busy)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Context table: only the rule's write of the context in s2 changes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy  <= '0;
      ctx_run   <= '0;
      ctx_final <= '0;
    end else if (wr_valid) begin
      ctx_busy[wr_ctx]  <= wr_ctrl[RC_BUSY];
      ctx_run[wr_ctx]   <= wr_ctrl[RC_RUN];
      ctx_final[wr_ctx] <= wr_ctrl[RC_STATE+:RRS_STATE_W] == RRS_ST_FINAL;
    end
  end

  // Requests held from the last cycle, with their contexts
  logic [SOURCES-1:0] src_valid_q;
  logic [SOURCES*CTX_W-1:0] src_ctx_q;
  logic res_cpl_q;
  logic alloc_valid_q;
  logic [CTX_W-1:0] alloc_ctx_q;
  logic [SOURCES-1:0] src_taken_q;
  logic alloc_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid_q   <= '0;
      src_ctx_q     <= '0;
      res_cpl_q     <= 1'b0;
      alloc_valid_q <= 1'b0;
      alloc_ctx_q   <= '0;
      src_taken_q   <= '0;
      alloc_taken_q <= 1'b0;
    end else begin
      src_valid_q   <= src_valid;
      src_ctx_q     <= src_ctx;
      res_cpl_q     <= res_cpl;
      alloc_valid_q <= alloc_valid;
      alloc_ctx_q   <= alloc_ctx;
      src_taken_q   <= ev_take[SOURCES-1:0];
      alloc_taken_q <= alloc_take;
    end
  end

  // Environment: a source holds its event until the engine takes it, an
  // allocation names a free context and makes it busy, and only the event
  // that reserved the completion register pushes a record
  always @(*) begin
    if (rst_n && started) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (src_valid_q[source] && !src_taken_q[source]) begin
          assume (src_valid[source]);
          assume (src_ctx[source*CTX_W+:CTX_W] == src_ctx_q[source*CTX_W+:CTX_W]);
        end
      end
      if (src_valid_q[RRS_REQ_RES] && !src_taken_q[RRS_REQ_RES]) assume (res_cpl == res_cpl_q);
      if (alloc_valid_q && !alloc_taken_q) assume (alloc_valid && alloc_ctx == alloc_ctx_q);
      assume (!alloc_valid || !ctx_busy[alloc_ctx]);
      assume (!(wr_valid && alloc_take) || wr_ctrl[RC_BUSY]);
      assume (!cpl_push || (wr_valid && u_eng.rrs_cpl_s2));
      for (int source = 0; source < SOURCES; source++) begin
        assume (!src_valid[source] || ctx_busy[src_ctx[source*CTX_W+:CTX_W]]);
      end
    end
  end

  // Requests and their service
  logic [REQS-1:0] req_valid;
  logic [REQS-1:0] req_cpl;
  logic [REQS-1:0] req_served;

  always @(*) begin
    for (int req = 0; req < REQS; req++) begin
      req_valid[req] = u_eng.rrs_rq_valid[req];
      req_cpl[req] = u_eng.rrs_rq_cpl[req];
      if (req < SOURCES) begin
        req_served[req] = ev_take[req];
      end else begin
        req_served[req] = wr_valid && ev_s2 == 4'(RRS_REQ_RUN) && ctx_s2 == CTX_W'(req - SOURCES);
      end
    end
  end

  // Turns: a waiting request sees every other request of its class served
  // once at most, and no cycle is lost twice in a row
  localparam int TURNS = REQS - 1;

  logic rr_lost;
  logic rsv_lost;
  logic rr_lost_q;
  logic rsv_lost_q;
  logic [3:0] rr_passed[REQS];
  logic [3:0] rsv_passed[REQS];

  assign rr_lost = u_eng.rrs_rr_cand != '0 && !u_eng.rrs_alloc_go && !u_eng.rrs_rsv_go &&
      !u_eng.rrs_pick_go;
  assign rsv_lost = u_eng.rrs_rsv_live && !u_eng.rrs_cpl_busy && !alloc_valid && !u_eng.rrs_rsv_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_lost_q  <= 1'b0;
      rsv_lost_q <= 1'b0;
    end else begin
      rr_lost_q  <= rr_lost;
      rsv_lost_q <= rsv_lost;
    end
  end

  for (genvar req = 0; req < REQS; req++) begin : g_req
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rr_passed[req]  <= '0;
        rsv_passed[req] <= '0;
      end else begin
        if (!req_valid[req] || req_cpl[req] || req_served[req]) begin
          rr_passed[req] <= '0;
        end else if (u_eng.rrs_pick_go && u_eng.rrs_pick != RRS_REQ_W'(req) && rr_passed[req] != '1) begin
          rr_passed[req] <= rr_passed[req] + 1'b1;
        end
        if (!req_valid[req] || !req_cpl[req] || req_served[req]) begin
          rsv_passed[req] <= '0;
        end else if (u_eng.rrs_rsv_go && u_eng.rrs_rsv != RRS_REQ_W'(req) && rsv_passed[req] != '1) begin
          rsv_passed[req] <= rsv_passed[req] + 1'b1;
        end
      end
    end

    always @(*) begin
      if (rst_n && started) begin
        a_turns : assert (rr_passed[req] <= 4'(TURNS));
        a_reserved_turns : assert (rsv_passed[req] <= 4'(TURNS));
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      a_turn_length : assert (!(rr_lost && rr_lost_q));
      a_reserved_wait : assert (!(rsv_lost && rsv_lost_q));
    end
  end

  // The completion register is never overwritten
  always @(*) begin
    if (rst_n && started) begin
      a_cpl_kept : assert (!(cpl_push && cpl_valid && !cpl_take));
    end
  end

endmodule
