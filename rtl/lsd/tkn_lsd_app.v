// APP memory and its port steering

module tkn_lsd_app (
    clk,
    rst_n,
    cbm_sws_owner,
    sfb_lsd_app_rd_en,
    sfb_lsd_app_rd_col,
    lsd_sfb_app_rd_data,
    sfb_lsd_app_wr_en,
    sfb_lsd_app_wr_col,
    sfb_lsd_app_wr_data,
    cbm_lsd_rd_en,
    cbm_lsd_rd_col,
    lsd_cbm_rd_sign,
    lsd_app_rd_en,
    lsd_app_rd_col,
    lsd_app_wr_en,
    lsd_app_wr_col,
    lsd_app_wr_data,
    lsd_app_rd_data
);

  `include "tkn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TKN_SWS_W-1:0] cbm_sws_owner;
  input wire sfb_lsd_app_rd_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  output wire [TKN_APP_ROW_W-1:0] lsd_sfb_app_rd_data;
  input wire sfb_lsd_app_wr_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  input wire [TKN_APP_ROW_W-1:0] sfb_lsd_app_wr_data;
  input wire cbm_lsd_rd_en;
  input wire [TKN_COL_W-1:0] cbm_lsd_rd_col;
  output wire [TKN_Z-1:0] lsd_cbm_rd_sign;
  input wire lsd_app_rd_en;
  input wire [TKN_COL_W-1:0] lsd_app_rd_col;
  input wire lsd_app_wr_en;
  input wire [TKN_COL_W-1:0] lsd_app_wr_col;
  input wire [TKN_APP_ROW_W-1:0] lsd_app_wr_data;
  output wire [TKN_APP_ROW_W-1:0] lsd_app_rd_data;

  // Four 32-bit macros to a slice, each slice with its own port registers
  localparam integer SLICE_W = 128;
  localparam integer SLICES = TKN_APP_ROW_W / SLICE_W;

  genvar slice;
  genvar lane;

  // Split the memory into slices of four macros. A single set of port
  // registers would drive the address and enable pins of all 28 macros, so
  // every slice keeps its own copy. The copies are equivalent flops, and the
  // keep_hierarchy attribute stops synthesis from merging them back into one.
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      (* keep_hierarchy *)
      tkn_lsd_app_slice #(
          .WIDTH(SLICE_W)
      ) u_slice (
          .clk                (clk),
          .rst_n              (rst_n),
          .cbm_sws_owner      (cbm_sws_owner),
          .sfb_lsd_app_rd_en  (sfb_lsd_app_rd_en),
          .sfb_lsd_app_rd_col (sfb_lsd_app_rd_col),
          .sfb_lsd_app_wr_en  (sfb_lsd_app_wr_en),
          .sfb_lsd_app_wr_col (sfb_lsd_app_wr_col),
          .sfb_lsd_app_wr_data(sfb_lsd_app_wr_data[SLICE_W*slice+:SLICE_W]),
          .cbm_lsd_rd_en      (cbm_lsd_rd_en),
          .cbm_lsd_rd_col     (cbm_lsd_rd_col),
          .lsd_app_rd_en      (lsd_app_rd_en),
          .lsd_app_rd_col     (lsd_app_rd_col),
          .lsd_app_wr_en      (lsd_app_wr_en),
          .lsd_app_wr_col     (lsd_app_wr_col),
          .lsd_app_wr_data    (lsd_app_wr_data[SLICE_W*slice+:SLICE_W]),
          .lsd_app_rd_data    (lsd_app_rd_data[SLICE_W*slice+:SLICE_W])
      );
    end
  endgenerate

  assign lsd_sfb_app_rd_data = lsd_app_rd_data;

  // Pick the sign bit of every lane for the output port
  generate
    for (lane = 0; lane < TKN_Z; lane = lane + 1) begin : g_sign
      assign lsd_cbm_rd_sign[lane] = lsd_app_rd_data[TKN_APP_W*lane+TKN_APP_W-1];
    end
  endgenerate

endmodule
