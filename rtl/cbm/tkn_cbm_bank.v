// Hard slot RAMs and port routing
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

  // Writers
  input wire cbm_fill_wr_en;
  input wire [TKN_SLOT_W-1:0] cbm_fill_wr_slot;
  input wire [TKN_COL_W-1:0] cbm_fill_wr_col;
  input wire [TKN_Z-1:0] cbm_fill_wr_data;
  input wire cbm_dec_wr_en;
  input wire [TKN_SLOT_W-1:0] cbm_dec_wr_slot;
  input wire [TKN_COL_W-1:0] cbm_dec_wr_col;
  input wire [TKN_Z-1:0] cbm_dec_wr_data;

  // Readers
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

  wire [TKN_SLOTS*TKN_Z-1:0] cbm_ram_rd_data;

  reg                        cbm_rx_en_s1;
  reg                        cbm_dec_en_s1;
  reg                        cbm_drain_en_s1;
  reg  [     TKN_SLOT_W-1:0] cbm_rx_slot_s1;
  reg  [     TKN_SLOT_W-1:0] cbm_dec_slot_s1;
  reg  [     TKN_SLOT_W-1:0] cbm_drain_slot_s1;
  reg  [          TKN_Z-1:0] cbm_rx_data_s2;
  reg  [          TKN_Z-1:0] cbm_dec_data_s2;
  reg  [          TKN_Z-1:0] cbm_drain_data_s2;
  reg  [          TKN_Z-1:0] cbm_rx_mux;
  reg  [          TKN_Z-1:0] cbm_dec_mux;
  reg  [          TKN_Z-1:0] cbm_drain_mux;

  // One RAM per slot. Ownership gives every slot at most one writer and one
  // reader, so the ports are selected by slot number alone.
  genvar slot;
  generate
    for (slot = 0; slot < TKN_SLOTS; slot = slot + 1) begin : g_slot
      wire                 cbm_fill_hit;
      wire                 cbm_dec_hit;
      wire                 cbm_rx_hit;
      wire                 cbm_dec_rd_hit;
      wire                 cbm_drain_hit;
      wire                 cbm_wr_en;
      wire [TKN_COL_W-1:0] cbm_wr_col;
      wire [    TKN_Z-1:0] cbm_wr_data;
      wire                 cbm_rd_en;
      wire [TKN_COL_W-1:0] cbm_rd_col;

      assign cbm_fill_hit = cbm_fill_wr_en && (cbm_fill_wr_slot == slot);
      assign cbm_dec_hit = cbm_dec_wr_en && (cbm_dec_wr_slot == slot);
      assign cbm_rx_hit = cbm_rx_rd_en && (cbm_rx_rd_slot == slot);
      assign cbm_dec_rd_hit = cbm_dec_rd_en && (cbm_dec_rd_slot == slot);
      assign cbm_drain_hit = cbm_drain_rd_en && (cbm_drain_rd_slot == slot);

      // Select the writer
      assign cbm_wr_en = cbm_fill_hit || cbm_dec_hit;
      assign cbm_wr_col = cbm_fill_hit ? cbm_fill_wr_col : cbm_dec_wr_col;
      assign cbm_wr_data = cbm_fill_hit ? cbm_fill_wr_data : cbm_dec_wr_data;

      // Select the reader
      assign cbm_rd_en = cbm_rx_hit || cbm_dec_rd_hit || cbm_drain_hit;
      assign cbm_rd_col = cbm_rx_hit ? cbm_rx_rd_col : cbm_dec_rd_hit ? cbm_dec_rd_col : cbm_drain_rd_col;

      tkn_ram_1r1w #(
          .DEPTH(TKN_COLS),
          .WIDTH(TKN_Z)
      ) u_ram (
          .clk    (clk),
          .wr_en  (cbm_wr_en),
          .wr_addr(cbm_wr_col),
          .wr_data(cbm_wr_data),
          .rd_en  (cbm_rd_en),
          .rd_addr(cbm_rd_col),
          .rd_data(cbm_ram_rd_data[slot*TKN_Z+:TKN_Z])
      );
    end
  endgenerate

  // Track which slot each read went to
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_rx_en_s1    <= 1'b0;
      cbm_dec_en_s1   <= 1'b0;
      cbm_drain_en_s1   <= 1'b0;
      cbm_rx_slot_s1  <= {TKN_SLOT_W{1'b0}};
      cbm_dec_slot_s1 <= {TKN_SLOT_W{1'b0}};
      cbm_drain_slot_s1 <= {TKN_SLOT_W{1'b0}};
    end else begin
      cbm_rx_en_s1 <= cbm_rx_rd_en;
      cbm_dec_en_s1 <= cbm_dec_rd_en;
      cbm_drain_en_s1 <= cbm_drain_rd_en;
      if (cbm_rx_rd_en) begin
        cbm_rx_slot_s1 <= cbm_rx_rd_slot;
      end
      if (cbm_dec_rd_en) begin
        cbm_dec_slot_s1 <= cbm_dec_rd_slot;
      end
      if (cbm_drain_rd_en) begin
        cbm_drain_slot_s1 <= cbm_drain_rd_slot;
      end
    end
  end

  // Register the RAM output before it leaves the unit
  integer index;
  always @(*) begin
    cbm_rx_mux = {TKN_Z{1'b0}};
    cbm_dec_mux = {TKN_Z{1'b0}};
    cbm_drain_mux = {TKN_Z{1'b0}};
    for (index = 0; index < TKN_SLOTS; index = index + 1) begin
      cbm_rx_mux = cbm_rx_mux | ({TKN_Z{cbm_rx_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                         cbm_ram_rd_data[index*TKN_Z+:TKN_Z]);
      cbm_dec_mux = cbm_dec_mux | ({TKN_Z{cbm_dec_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                           cbm_ram_rd_data[index*TKN_Z+:TKN_Z]);
      cbm_drain_mux = cbm_drain_mux | ({TKN_Z{cbm_drain_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                           cbm_ram_rd_data[index*TKN_Z+:TKN_Z]);
    end
  end

  always @(posedge clk) begin
    if (cbm_rx_en_s1) begin
      cbm_rx_data_s2 <= cbm_rx_mux;
    end
    if (cbm_dec_en_s1) begin
      cbm_dec_data_s2 <= cbm_dec_mux;
    end
    if (cbm_drain_en_s1) begin
      cbm_drain_data_s2 <= cbm_drain_mux;
    end
  end

  assign cbm_rx_rd_data = cbm_rx_data_s2;
  assign cbm_dec_rd_data = cbm_dec_data_s2;
  assign cbm_drain_rd_data = cbm_drain_data_s2;

endmodule
