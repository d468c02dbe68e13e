// Single-port SRAM macro core model

module tkn_sram_1p_model #(
    parameter ADDR_W = 8,
    parameter DATA_W = 32
) (
    input  wire              A_CLK,
    input  wire              A_MEN,
    input  wire              A_WEN,
    input  wire              A_REN,
    input  wire [ADDR_W-1:0] A_ADDR,
    input  wire [DATA_W-1:0] A_DIN,
    input  wire              A_DLY,
    input  wire [DATA_W-1:0] A_BM,
    output wire [DATA_W-1:0] A_DOUT,
    input  wire              bist_en
);

  localparam WORDS = 1 << ADDR_W;

  reg  [DATA_W-1:0] memory [0:WORDS-1];
  reg  [DATA_W-1:0] dout_q;
  wire [DATA_W-1:0] merged;

  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // Check the tie-offs, then write and read
  always @(posedge A_CLK) begin
    if (A_DLY !== 1'b1) begin
      $display("%m: ERROR A_DLY must be tied high");
      $stop;
    end
    if (bist_en !== 1'b0) begin
      $display("%m: ERROR BIST enable must be tied low");
      $stop;
    end
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= merged;
    end
    if (A_MEN && A_REN) begin
      dout_q <= A_WEN ? merged : memory[A_ADDR];
    end
  end

  assign A_DOUT = dout_q;

endmodule
