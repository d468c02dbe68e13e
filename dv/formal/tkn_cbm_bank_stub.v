// Hard slot bank without storage

module tkn_cbm_bank (
    clk,
    rst_n,
    cbm_fill_wr_en,
    cbm_fill_wr_slot,
    cbm_fill_wr_col,
    cbm_fill_wr_data,
    cbm_dec_wr_en,
    cbm_dec_wr_slot,
    cbm_dec_wr_col,
    cbm_dec_wr_data,
    cbm_rx_rd_en,
    cbm_rx_rd_slot,
    cbm_rx_rd_col,
    cbm_rx_rd_data,
    cbm_dec_rd_en,
    cbm_dec_rd_slot,
    cbm_dec_rd_col,
    cbm_dec_rd_data,
    cbm_drain_rd_en,
    cbm_drain_rd_slot,
    cbm_drain_rd_col,
    cbm_drain_rd_data
);

  `include "tkn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cbm_fill_wr_en;
  input wire [TKN_SLOT_W-1:0] cbm_fill_wr_slot;
  input wire [TKN_COL_W-1:0] cbm_fill_wr_col;
  input wire [TKN_Z-1:0] cbm_fill_wr_data;
  input wire cbm_dec_wr_en;
  input wire [TKN_SLOT_W-1:0] cbm_dec_wr_slot;
  input wire [TKN_COL_W-1:0] cbm_dec_wr_col;
  input wire [TKN_Z-1:0] cbm_dec_wr_data;
  input wire cbm_rx_rd_en;
  input wire [TKN_SLOT_W-1:0] cbm_rx_rd_slot;
  input wire [TKN_COL_W-1:0] cbm_rx_rd_col;
  output wire [TKN_Z-1:0] cbm_rx_rd_data;
  input wire cbm_dec_rd_en;
  input wire [TKN_SLOT_W-1:0] cbm_dec_rd_slot;
  input wire [TKN_COL_W-1:0] cbm_dec_rd_col;
  output wire [TKN_Z-1:0] cbm_dec_rd_data;
  input wire cbm_drain_rd_en;
  input wire [TKN_SLOT_W-1:0] cbm_drain_rd_slot;
  input wire [TKN_COL_W-1:0] cbm_drain_rd_col;
  output wire [TKN_Z-1:0] cbm_drain_rd_data;

  // Slot contents play no part in the ownership proofs
  assign cbm_rx_rd_data = {TKN_Z{1'b0}};
  assign cbm_dec_rd_data = {TKN_Z{1'b0}};
  assign cbm_drain_rd_data = {TKN_Z{1'b0}};

endmodule
