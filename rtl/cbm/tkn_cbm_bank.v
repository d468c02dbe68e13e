// Hard slot RAMs and port routing
module tkn_cbm_bank (
    clk,
    rst_n,
    ing_wr_en,
    ing_wr_slot,
    ing_wr_col,
    ing_wr_data,
    dec_wr_en,
    dec_wr_slot,
    dec_wr_col,
    dec_wr_data,
    rx_rd_en,
    rx_rd_slot,
    rx_rd_col,
    rx_rd_data,
    dec_rd_en,
    dec_rd_slot,
    dec_rd_col,
    dec_rd_data,
    out_rd_en,
    out_rd_slot,
    out_rd_col,
    out_rd_data
);

  `include "tkn_defs.vh"

  input wire clk;
  input wire rst_n;

  // Writers
  input wire ing_wr_en;
  input wire [TKN_SLOT_W-1:0] ing_wr_slot;
  input wire [TKN_COL_W-1:0] ing_wr_col;
  input wire [TKN_Z-1:0] ing_wr_data;
  input wire dec_wr_en;
  input wire [TKN_SLOT_W-1:0] dec_wr_slot;
  input wire [TKN_COL_W-1:0] dec_wr_col;
  input wire [TKN_Z-1:0] dec_wr_data;

  // Readers
  input wire rx_rd_en;
  input wire [TKN_SLOT_W-1:0] rx_rd_slot;
  input wire [TKN_COL_W-1:0] rx_rd_col;
  output wire [TKN_Z-1:0] rx_rd_data;
  input wire dec_rd_en;
  input wire [TKN_SLOT_W-1:0] dec_rd_slot;
  input wire [TKN_COL_W-1:0] dec_rd_col;
  output wire [TKN_Z-1:0] dec_rd_data;
  input wire out_rd_en;
  input wire [TKN_SLOT_W-1:0] out_rd_slot;
  input wire [TKN_COL_W-1:0] out_rd_col;
  output wire [TKN_Z-1:0] out_rd_data;

  wire [TKN_SLOTS*TKN_Z-1:0] ram_rd_data;

  reg                        rx_en_s1;
  reg                        dec_en_s1;
  reg                        out_en_s1;
  reg  [     TKN_SLOT_W-1:0] rx_slot_s1;
  reg  [     TKN_SLOT_W-1:0] dec_slot_s1;
  reg  [     TKN_SLOT_W-1:0] out_slot_s1;
  reg  [          TKN_Z-1:0] rx_data_s2;
  reg  [          TKN_Z-1:0] dec_data_s2;
  reg  [          TKN_Z-1:0] out_data_s2;
  reg  [          TKN_Z-1:0] rx_mux;
  reg  [          TKN_Z-1:0] dec_mux;
  reg  [          TKN_Z-1:0] out_mux;

  // One RAM per slot. Ownership gives every slot at most one writer and one
  // reader, so the ports are selected by slot number alone.
  genvar slot;
  generate
    for (slot = 0; slot < TKN_SLOTS; slot = slot + 1) begin : g_slot
      wire                 ing_hit;
      wire                 dec_hit;
      wire                 rx_hit;
      wire                 dec_rd_hit;
      wire                 out_hit;
      wire                 wr_en;
      wire [TKN_COL_W-1:0] wr_col;
      wire [    TKN_Z-1:0] wr_data;
      wire                 rd_en;
      wire [TKN_COL_W-1:0] rd_col;

      assign ing_hit = ing_wr_en && (ing_wr_slot == slot);
      assign dec_hit = dec_wr_en && (dec_wr_slot == slot);
      assign rx_hit = rx_rd_en && (rx_rd_slot == slot);
      assign dec_rd_hit = dec_rd_en && (dec_rd_slot == slot);
      assign out_hit = out_rd_en && (out_rd_slot == slot);

      // Select the writer
      assign wr_en = ing_hit || dec_hit;
      assign wr_col = ing_hit ? ing_wr_col : dec_wr_col;
      assign wr_data = ing_hit ? ing_wr_data : dec_wr_data;

      // Select the reader
      assign rd_en = rx_hit || dec_rd_hit || out_hit;
      assign rd_col = rx_hit ? rx_rd_col : dec_rd_hit ? dec_rd_col : out_rd_col;

      tkn_ram_1r1w #(
          .DEPTH(TKN_COLS),
          .WIDTH(TKN_Z)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_col),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_col),
          .rd_data(ram_rd_data[slot*TKN_Z+:TKN_Z])
      );
    end
  endgenerate

  // Track which slot each read went to
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_en_s1    <= 1'b0;
      dec_en_s1   <= 1'b0;
      out_en_s1   <= 1'b0;
      rx_slot_s1  <= {TKN_SLOT_W{1'b0}};
      dec_slot_s1 <= {TKN_SLOT_W{1'b0}};
      out_slot_s1 <= {TKN_SLOT_W{1'b0}};
    end else begin
      rx_en_s1  <= rx_rd_en;
      dec_en_s1 <= dec_rd_en;
      out_en_s1 <= out_rd_en;
      if (rx_rd_en) begin
        rx_slot_s1 <= rx_rd_slot;
      end
      if (dec_rd_en) begin
        dec_slot_s1 <= dec_rd_slot;
      end
      if (out_rd_en) begin
        out_slot_s1 <= out_rd_slot;
      end
    end
  end

  // Register the RAM output before it leaves the unit
  integer index;
  always @(*) begin
    rx_mux  = {TKN_Z{1'b0}};
    dec_mux = {TKN_Z{1'b0}};
    out_mux = {TKN_Z{1'b0}};
    for (index = 0; index < TKN_SLOTS; index = index + 1) begin
      rx_mux = rx_mux | ({TKN_Z{rx_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                         ram_rd_data[index*TKN_Z+:TKN_Z]);
      dec_mux = dec_mux | ({TKN_Z{dec_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                           ram_rd_data[index*TKN_Z+:TKN_Z]);
      out_mux = out_mux | ({TKN_Z{out_slot_s1 == index[TKN_SLOT_W-1:0]}} &
                           ram_rd_data[index*TKN_Z+:TKN_Z]);
    end
  end

  always @(posedge clk) begin
    if (rx_en_s1) begin
      rx_data_s2 <= rx_mux;
    end
    if (dec_en_s1) begin
      dec_data_s2 <= dec_mux;
    end
    if (out_en_s1) begin
      out_data_s2 <= out_mux;
    end
  end

  assign rx_rd_data  = rx_data_s2;
  assign dec_rd_data = dec_data_s2;
  assign out_rd_data = out_data_s2;

endmodule
