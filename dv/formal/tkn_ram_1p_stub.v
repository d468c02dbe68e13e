// Single-port RAM with unconstrained read data

module tkn_ram_1p (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = 6;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // Leave the read data undriven, so that the proof takes any value there
  wire [WIDTH-1:0] rdata_free;

  assign rdata = rdata_free;

endmodule
