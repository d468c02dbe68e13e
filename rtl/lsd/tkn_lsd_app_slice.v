// APP memory slice with its own port registers

module tkn_lsd_app_slice (
    clk,
    rst_n,
    cbm_sws_owner,
    sfb_lsd_app_rd_en,
    sfb_lsd_app_rd_col,
    sfb_lsd_app_wr_en,
    sfb_lsd_app_wr_col,
    sfb_lsd_app_wr_data,
    cbm_lsd_rd_en,
    cbm_lsd_rd_col,
    lsd_app_rd_en,
    lsd_app_rd_col,
    lsd_app_wr_en,
    lsd_app_wr_col,
    lsd_app_wr_data,
    lsd_app_rd_data
);

  parameter integer WIDTH = 128;

  `include "tkn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TKN_SWS_W-1:0] cbm_sws_owner;
  input wire sfb_lsd_app_rd_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  input wire sfb_lsd_app_wr_en;
  input wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  input wire [WIDTH-1:0] sfb_lsd_app_wr_data;
  input wire cbm_lsd_rd_en;
  input wire [TKN_COL_W-1:0] cbm_lsd_rd_col;
  input wire lsd_app_rd_en;
  input wire [TKN_COL_W-1:0] lsd_app_rd_col;
  input wire lsd_app_wr_en;
  input wire [TKN_COL_W-1:0] lsd_app_wr_col;
  input wire [WIDTH-1:0] lsd_app_wr_data;
  output wire [WIDTH-1:0] lsd_app_rd_data;

  reg lsd_wr_en_q;
  reg [TKN_COL_W-1:0] lsd_wr_col_q;
  reg [WIDTH-1:0] lsd_wr_data_q;
  reg lsd_bypass_q;
  reg [WIDTH-1:0] lsd_bypass_data_q;
  reg [WIDTH-1:0] lsd_rd_data_q;

  wire lsd_own_build;
  wire lsd_own_decode;
  wire lsd_own_output;
  wire lsd_sfb_hit;
  wire lsd_ram_rd_en;
  wire [TKN_COL_W-1:0] lsd_ram_rd_col;
  wire [WIDTH-1:0] lsd_ram_rd_data;

  // Decode the owner
  assign lsd_own_build  = (cbm_sws_owner == TKN_SWS_BUILD) || (cbm_sws_owner == TKN_SWS_READBACK);
  assign lsd_own_decode = (cbm_sws_owner == TKN_SWS_DECODE);
  assign lsd_own_output = (cbm_sws_owner == TKN_SWS_OUTPUT);

  // Hold every write for one cycle in a register before the macros
  //
  // A builder read and write of one column in one cycle must return the old
  // word, and the macros have no collision handling. The write therefore
  // lands one cycle late, and a builder read of the column that the held
  // write is storing takes the held word instead of the macro.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_wr_en_q  <= 1'b0;
      lsd_wr_col_q <= {TKN_COL_W{1'b0}};
      lsd_bypass_q <= 1'b0;
    end else begin
      lsd_wr_en_q  <= (lsd_own_build && sfb_lsd_app_wr_en) || (lsd_own_decode && lsd_app_wr_en);
      lsd_wr_col_q <= lsd_own_build ? sfb_lsd_app_wr_col : lsd_app_wr_col;
      lsd_bypass_q <= lsd_sfb_hit;
    end
  end

  always @(posedge clk) begin
    lsd_wr_data_q <= lsd_own_build ? sfb_lsd_app_wr_data : lsd_app_wr_data;
    lsd_bypass_data_q <= lsd_wr_data_q;
  end

  // Steer the read port
  assign lsd_sfb_hit = lsd_own_build && sfb_lsd_app_rd_en && lsd_wr_en_q &&
      (lsd_wr_col_q == sfb_lsd_app_rd_col);
  assign lsd_ram_rd_en = (lsd_own_build && sfb_lsd_app_rd_en && !lsd_sfb_hit) ||
      (lsd_own_decode && lsd_app_rd_en) || (lsd_own_output && cbm_lsd_rd_en);
  assign lsd_ram_rd_col = lsd_own_build ? sfb_lsd_app_rd_col :
      lsd_own_output ? cbm_lsd_rd_col : lsd_app_rd_col;

  // APP values of this slice
  tkn_ram_1r1w #(
      .DEPTH (TKN_COLS),
      .WIDTH (WIDTH),
      .ADDR_W(TKN_COL_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (lsd_wr_en_q),
      .wr_addr(lsd_wr_col_q),
      .wr_data(lsd_wr_data_q),
      .rd_en  (lsd_ram_rd_en),
      .rd_addr(lsd_ram_rd_col),
      .rd_data(lsd_ram_rd_data)
  );

  // Register the late macro data; every port sees it two cycles after its read
  always @(posedge clk) begin
    lsd_rd_data_q <= lsd_bypass_q ? lsd_bypass_data_q : lsd_ram_rd_data;
  end

  assign lsd_app_rd_data = lsd_rd_data_q;

endmodule
