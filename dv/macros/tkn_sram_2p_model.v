// Two-port SRAM macro core model

module tkn_sram_2p_model #(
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
    input  wire              B_CLK,
    input  wire              B_MEN,
    input  wire              B_WEN,
    input  wire              B_REN,
    input  wire [ADDR_W-1:0] B_ADDR,
    input  wire [DATA_W-1:0] B_DIN,
    input  wire              B_DLY,
    input  wire [DATA_W-1:0] B_BM,
    output wire [DATA_W-1:0] B_DOUT,
    input  wire              bist_en
);

  localparam WORDS = 1 << ADDR_W;

  reg  [DATA_W-1:0] memory   [0:WORDS-1];
  reg  [DATA_W-1:0] a_dout_q;
  reg  [DATA_W-1:0] b_dout_q;
  wire [DATA_W-1:0] a_merged;
  wire [DATA_W-1:0] b_merged;
  wire              a_access;
  wire              b_access;

  assign a_merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_merged = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
  assign a_access = A_MEN && (A_WEN || A_REN);
  assign b_access = B_MEN && (B_WEN || B_REN);

  // Both ports are modelled on the port A clock, which the wrappers share
  // with port B. A write and any access of the same word through the two
  // ports in one cycle has no defined result in the macro, so it stops the
  // simulation here.
  always @(posedge A_CLK) begin
    if (B_CLK !== 1'b1) begin
      $display("%m: ERROR ports A and B must share one clock");
      $stop;
    end
    if (A_DLY !== 1'b1 || B_DLY !== 1'b1) begin
      $display("%m: ERROR A_DLY and B_DLY must be tied high");
      $stop;
    end
    if (bist_en !== 1'b0) begin
      $display("%m: ERROR BIST enable must be tied low");
      $stop;
    end
    if (a_access && b_access && (A_WEN || B_WEN) && A_ADDR == B_ADDR) begin
      $display("%m: ERROR port conflict at address %0d", A_ADDR);
      $stop;
    end

    // Port A
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= a_merged;
    end
    if (A_MEN && A_REN) begin
      a_dout_q <= A_WEN ? a_merged : memory[A_ADDR];
    end

    // Port B
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= b_merged;
    end
    if (B_MEN && B_REN) begin
      b_dout_q <= B_WEN ? b_merged : memory[B_ADDR];
    end
  end

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

endmodule
