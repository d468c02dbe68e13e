// Single-port SRAM macro tile

module tkn_ram_1p_macro (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = 11;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // Pick the smallest macro that holds the tile. At 64 and 2048 words only
  // the 64-bit shape exists, and the 48-bit shape only at 256 words.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
      (DEPTH <= 1024) ? 1024 : 2048;
  localparam MACRO_ADDR_W = (MACRO_DEPTH == 64) ? 6 : (MACRO_DEPTH == 256) ? 8 :
      (MACRO_DEPTH == 512) ? 9 : (MACRO_DEPTH == 1024) ? 10 : 11;
  localparam MACRO_W = (MACRO_DEPTH == 64 || MACRO_DEPTH == 2048) ? 64 : (WIDTH <= 8) ? 8 :
      (WIDTH <= 16) ? 16 : (WIDTH <= 32) ? 32 : (WIDTH <= 48 && MACRO_DEPTH == 256) ? 48 : 64;

  wire                    macro_rd_en;
  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [     MACRO_W-1:0] macro_wr_data;
  wire [     MACRO_W-1:0] macro_rd_data;
  wire [     MACRO_W-1:0] macro_zero_data;

  // Read only when not writing, so rdata holds across writes
  assign macro_rd_en = en && !we;

  assign macro_zero_data = {MACRO_W{1'b0}};

  generate
    // Fit the address to the macro
    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_cut
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      if (ADDR_W > MACRO_ADDR_W) begin : g_high
        wire [ADDR_W-MACRO_ADDR_W-1:0] macro_addr_high_unused;

        assign macro_addr_high_unused = addr[ADDR_W-1:MACRO_ADDR_W];
      end
    end else begin : g_addr_pad
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
    end

    // Pad the data to the macro width
    if (MACRO_W > WIDTH) begin : g_data_pad
      wire [MACRO_W-WIDTH-1:0] macro_rdata_pad_unused;

      assign macro_wr_data = {{(MACRO_W - WIDTH) {1'b0}}, wdata};
      assign rdata = macro_rd_data[WIDTH-1:0];
      assign macro_rdata_pad_unused = macro_rd_data[MACRO_W-1:WIDTH];
    end else begin : g_data_full
      assign macro_wr_data = wdata;
      assign rdata = macro_rd_data;
    end

    // Instantiate the chosen macro
    if (MACRO_DEPTH == 64 && MACRO_W == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 8) begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_W == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 8) begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 512 && MACRO_W == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 8) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_W == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end else if (MACRO_DEPTH == 2048 && MACRO_W == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (macro_rd_en),
          .A_ADDR     (macro_addr),
          .A_DIN      (macro_wr_data),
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
          .A_BIST_BM  (macro_zero_data)
      );
    end
  endgenerate

endmodule
