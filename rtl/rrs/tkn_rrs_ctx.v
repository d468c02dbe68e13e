// Recovery context table
module tkn_rrs_ctx (
    clk,
    rst_n,
    wr_valid,
    wr_ctx,
    wr_ctrl,
    wr_data,
    set_valid,
    set_ctx,
    set_value,
    ctx_ctrl_all,
    ctx_data_all,
    ctx_set_all
);

  parameter integer TKN_SOFT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  // Offsets of the best reads serve only the soft centres
  localparam integer KEEP_W = (TKN_SOFT != 0) ? RD_W : RD_BEST_OFS;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [CTX_W-1:0] wr_ctx;
  input wire [RC_W-1:0] wr_ctrl;
  input wire [RD_W-1:0] wr_data;
  input wire set_valid;
  input wire [CTX_W-1:0] set_ctx;
  input wire [RS_W-1:0] set_value;
  output wire [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  output wire [CONTEXTS*RD_W-1:0] ctx_data_all;
  output wire [CONTEXTS*RS_W-1:0] ctx_set_all;

  // One flop entry per context. Every unit reads its fields in parallel, so the
  // table is no RAM.
  genvar entry;
  generate
    for (entry = 0; entry < CONTEXTS; entry = entry + 1) begin : g_entry
      reg [RC_W-1:0] rrs_ctrl;
      reg [KEEP_W-1:0] rrs_data;
      reg [RS_W-1:0] rrs_set;
      wire rrs_write;
      wire rrs_set_write;

      assign rrs_write = wr_valid && (wr_ctx == entry[CTX_W-1:0]);
      assign rrs_set_write = set_valid && (set_ctx == entry[CTX_W-1:0]);

      // Control fields
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rrs_ctrl <= {RC_W{1'b0}};
        end else if (rrs_write) begin
          rrs_ctrl <= wr_ctrl;
        end
      end

      // Data fields, written before they are read
      always @(posedge clk) begin
        if (rrs_write) begin
          rrs_data <= wr_data[KEEP_W-1:0];
        end
      end

      // Sample the settings at each response outside the engine, so that a
      // response waiting in its queue keeps the values of its own cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rrs_set <= {RS_W{1'b0}};
        end else if (rrs_set_write) begin
          rrs_set <= set_value;
        end
      end

      assign ctx_ctrl_all[entry*RC_W+:RC_W] = rrs_ctrl;
      assign ctx_set_all[entry*RS_W+:RS_W] = rrs_set;
      assign ctx_data_all[entry*RD_W+:KEEP_W] = rrs_data;
      if (KEEP_W < RD_W) begin : g_no_best_offsets
        assign ctx_data_all[entry*RD_W+KEEP_W+:RD_W-KEEP_W] = {(RD_W - KEEP_W) {1'b0}};
      end
    end

    if (KEEP_W < RD_W) begin : g_unused
      wire rrs_unused_best;
      assign rrs_unused_best = ^wr_data[RD_W-1:KEEP_W];
    end
  endgenerate

endmodule
