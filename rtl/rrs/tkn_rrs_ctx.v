// Recovery context table
module tkn_rrs_ctx (
    clk,
    rst_n,
    wr_valid,
    wr_ctx,
    wr_ctrl,
    wr_data,
    ctx_ctrl_all,
    ctx_data_all
);

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [RRS_CTX_W-1:0] wr_ctx;
  input wire [RC_W-1:0] wr_ctrl;
  input wire [RD_W-1:0] wr_data;
  output wire [TKN_RCTX*RC_W-1:0] ctx_ctrl_all;
  output wire [TKN_RCTX*RD_W-1:0] ctx_data_all;

  // One flop entry per context. Every unit reads its fields in parallel, so the
  // table is no RAM.
  genvar entry;
  generate
    for (entry = 0; entry < TKN_RCTX; entry = entry + 1) begin : g_entry
      reg [RC_W-1:0] rrs_ctrl;
      reg [RD_W-1:0] rrs_data;
      wire rrs_write;

      assign rrs_write = wr_valid && (wr_ctx == entry[RRS_CTX_W-1:0]);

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
          rrs_data <= wr_data;
        end
      end

      assign ctx_ctrl_all[entry*RC_W+:RC_W] = rrs_ctrl;
      assign ctx_data_all[entry*RD_W+:RD_W] = rrs_data;
    end
  endgenerate

endmodule
