// Two-port SRAM macro tile

module tkn_ram_2p_macro (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = 10;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  // Pick the smallest macro that holds the tile. The 8-bit shape has no
  // 1024-word version, and at 64 words only the 22 and 32 bit shapes exist.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam MACRO_ADDR_W = (MACRO_DEPTH == 64) ? 6 : (MACRO_DEPTH == 256) ? 8 :
      (MACRO_DEPTH == 512) ? 9 : 10;
  localparam MACRO_W = (MACRO_DEPTH == 64) ? ((WIDTH <= 22) ? 22 : 32) :
      (WIDTH <= 8 && MACRO_DEPTH != 1024) ? 8 : (WIDTH <= 16) ? 16 : 32;

  wire [MACRO_ADDR_W-1:0] macro_rd_addr;
  wire [MACRO_ADDR_W-1:0] macro_wr_addr;
  wire [     MACRO_W-1:0] macro_wr_data;
  wire [     MACRO_W-1:0] macro_rd_data;
  wire [     MACRO_W-1:0] macro_zero_data;
  wire [     MACRO_W-1:0] macro_write_dout_unused;

  assign macro_zero_data = {MACRO_W{1'b0}};

  generate
    // Fit the addresses to the macro
    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      if (ADDR_W > MACRO_ADDR_W) begin : g_high
        wire [ADDR_W-MACRO_ADDR_W-1:0] macro_rd_addr_high_unused;
        wire [ADDR_W-MACRO_ADDR_W-1:0] macro_wr_addr_high_unused;

        assign macro_rd_addr_high_unused = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_wr_addr_high_unused = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      end
    end else begin : g_addr_pad
      assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
    end

    // Pad the data to the macro width
    if (MACRO_W > WIDTH) begin : g_data_pad
      wire [MACRO_W-WIDTH-1:0] macro_rd_data_pad_unused;

      assign macro_wr_data = {{(MACRO_W - WIDTH) {1'b0}}, wr_data};
      assign rd_data = macro_rd_data[WIDTH-1:0];
      assign macro_rd_data_pad_unused = macro_rd_data[MACRO_W-1:WIDTH];
    end else begin : g_data_full
      assign macro_wr_data = wr_data;
      assign rd_data = macro_rd_data;
    end

    // Port A reads, port B writes
    if (MACRO_DEPTH == 64 && MACRO_W == 22) begin : g_64x22
      RM_IHPSG13_2P_64x22_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (rd_en),
          .A_WEN (1'b0),
          .A_REN (rd_en),
          .A_ADDR(macro_rd_addr),
          .A_DIN (macro_zero_data),
          .A_DLY (1'b1),
          .A_DOUT(macro_rd_data),
          .B_CLK (clk),
          .B_MEN (wr_en),
          .B_WEN (wr_en),
          .B_REN (1'b0),
          .B_ADDR(macro_wr_addr),
          .B_DIN (macro_wr_data),
          .B_DLY (1'b1),
          .B_DOUT(macro_write_dout_unused)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_W == 32) begin : g_64x32
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (rd_en),
          .A_WEN (1'b0),
          .A_REN (rd_en),
          .A_ADDR(macro_rd_addr),
          .A_DIN (macro_zero_data),
          .A_DLY (1'b1),
          .A_DOUT(macro_rd_data),
          .B_CLK (clk),
          .B_MEN (wr_en),
          .B_WEN (wr_en),
          .B_REN (1'b0),
          .B_ADDR(macro_wr_addr),
          .B_DIN (macro_wr_data),
          .B_DLY (1'b1),
          .B_DOUT(macro_write_dout_unused)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 8) begin : g_256x8
      RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 16) begin : g_256x16
      RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 32) begin : g_256x32
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 8) begin : g_512x8
      RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 16) begin : g_512x16
      RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 32) begin : g_512x32
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 16) begin : g_1024x16
      RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 32) begin : g_1024x32
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (rd_en),
          .A_WEN      (1'b0),
          .A_REN      (rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      (macro_zero_data),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rd_data),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .A_BIST_DIN (macro_zero_data),
          .A_BIST_BM  (macro_zero_data),
          .B_CLK      (clk),
          .B_MEN      (wr_en),
          .B_WEN      (wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (macro_wr_data),
          .B_DLY      (1'b1),
          .B_DOUT     (macro_write_dout_unused),
          .B_BM       ({MACRO_W{1'b1}}),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
          .B_BIST_DIN (macro_zero_data),
          .B_BIST_BM  (macro_zero_data)
      );
    end
  endgenerate

endmodule
