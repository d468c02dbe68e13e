// RAM wrapper checker

module tkn_ram_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The macros have no read-write conflict handling
  a_no_collision :
  assert property (@(posedge clk) !(wr_en && rd_en && wr_addr == rd_addr))
  else $error("tkn_ram_chk: read and write of address %0d in one cycle", rd_addr);

  // Random initial state of the writer is cleared at its first clock edge
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Addresses stay inside the array
  a_wr_in_range :
  assert property (@(posedge clk) started && wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("tkn_ram_chk: write address %0d outside depth %0d", wr_addr, DEPTH);

  a_rd_in_range :
  assert property (@(posedge clk) started && rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("tkn_ram_chk: read address %0d outside depth %0d", rd_addr, DEPTH);

endmodule
