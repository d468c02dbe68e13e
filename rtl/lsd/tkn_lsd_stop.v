// Layer flags and early stop

module tkn_lsd_stop (
    clk,
    rst_n,
    lsd_stop_clear,
    lsd_rd_valid_s3,
    lsd_rd_check_s3,
    lsd_rd_first_s3,
    lsd_rd_last_s3,
    lsd_rd_set_s3,
    lsd_rd_hd_s3,
    lsd_rd_sat_s3,
    lsd_wr_valid_s3,
    lsd_wr_first_s3,
    lsd_wr_layer_s3,
    lsd_wr_col_s3,
    lsd_wr_set_s3,
    lsd_wr_changed_s3,
    lsd_all_set_s3,
    lsd_flags
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer LAYERS = TKN_CODE_ROWS;
  localparam integer LAYER_W = TKN_CODE_LAYER_W;
  localparam [LAYERS-1:0] NO_FLAGS = {LAYERS{1'b0}};
  localparam [LAYERS-1:0] ALL_FLAGS = {LAYERS{1'b1}};
  localparam [LAYERS-1:0] FIRST_FLAG = {{(LAYERS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire lsd_stop_clear;
  input wire lsd_rd_valid_s3;
  input wire lsd_rd_check_s3;
  input wire lsd_rd_first_s3;
  input wire lsd_rd_last_s3;
  input wire lsd_rd_set_s3;
  input wire [TKN_Z-1:0] lsd_rd_hd_s3;
  output wire lsd_rd_sat_s3;
  input wire lsd_wr_valid_s3;
  input wire lsd_wr_first_s3;
  input wire [LAYER_W-1:0] lsd_wr_layer_s3;
  input wire [TKN_COL_W-1:0] lsd_wr_col_s3;
  input wire lsd_wr_set_s3;
  input wire [TKN_Z-1:0] lsd_wr_changed_s3;
  output wire lsd_all_set_s3;
  output wire [LAYERS-1:0] lsd_flags;

  reg [TKN_Z-1:0] lsd_parity_q;
  reg [1:0] lsd_sat_q;
  reg [LAYERS-1:0] lsd_flags_q;

  wire [TKN_Z-1:0] lsd_rd_parity_s3;
  wire lsd_wr_sat_s3;
  wire [LAYERS-1:0] lsd_set_mask_s3;
  wire [LAYERS-1:0] lsd_clear_mask_s3;
  wire [LAYERS-1:0] lsd_flags_s3;

  // Layers that contain column col
  function [LAYERS-1:0] col_layers;
    input [TKN_COL_W-1:0] col;
    begin
      col_layers = TKN_CODE_COL_LAYER_MASK[col*TKN_CODE_ROWS+:TKN_CODE_ROWS];
    end
  endfunction

  // Fold the decisions of each circulant into the check parities
  assign lsd_rd_parity_s3 = (lsd_rd_first_s3 ? {TKN_Z{1'b0}} : lsd_parity_q) ^ lsd_rd_hd_s3;
  assign lsd_rd_sat_s3 = ~|lsd_rd_parity_s3;

  // Keep the parity, and each finished layer's result until its write phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_parity_q <= {TKN_Z{1'b0}};
      lsd_sat_q <= 2'b00;
    end else if (lsd_stop_clear) begin
      lsd_parity_q <= {TKN_Z{1'b0}};
      lsd_sat_q <= 2'b00;
    end else if (lsd_rd_valid_s3) begin
      lsd_parity_q <= lsd_rd_parity_s3;
      if (lsd_rd_last_s3 && !lsd_rd_check_s3) begin
        lsd_sat_q[lsd_rd_set_s3] <= lsd_rd_sat_s3;
      end
    end
  end

  // Set a layer's flag at its first write, before any clear of that write
  assign lsd_wr_sat_s3 = lsd_sat_q[lsd_wr_set_s3];
  assign lsd_set_mask_s3 = (lsd_wr_first_s3 && lsd_wr_sat_s3) ? (FIRST_FLAG << lsd_wr_layer_s3) : NO_FLAGS;
  assign lsd_clear_mask_s3 = (|lsd_wr_changed_s3) ? col_layers(lsd_wr_col_s3) : NO_FLAGS;
  assign lsd_flags_s3 = (lsd_flags_q | lsd_set_mask_s3) & ~lsd_clear_mask_s3;
  assign lsd_all_set_s3 = (lsd_flags_s3 == ALL_FLAGS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_flags_q <= NO_FLAGS;
    end else if (lsd_stop_clear) begin
      lsd_flags_q <= NO_FLAGS;
    end else if (lsd_wr_valid_s3) begin
      lsd_flags_q <= lsd_flags_s3;
    end
  end

  assign lsd_flags = lsd_flags_q;

endmodule
