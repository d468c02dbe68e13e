// Single-port SRAM 512x16 simulation model

module RM_IHPSG13_1P_512x16_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire [15:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  // BIST inputs other than the enable are ignored, as the enable must be low
  tkn_sram_1p_model #(
      .ADDR_W(9),
      .DATA_W(16)
  ) u_core (
      .A_CLK  (A_CLK),
      .A_MEN  (A_MEN),
      .A_WEN  (A_WEN),
      .A_REN  (A_REN),
      .A_ADDR (A_ADDR),
      .A_DIN  (A_DIN),
      .A_DLY  (A_DLY),
      .A_BM   (A_BM),
      .A_DOUT (A_DOUT),
      .bist_en(A_BIST_EN)
  );

endmodule
