// Single-port RAM wrapper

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
  parameter integer ADDR_W = address_bits(DEPTH);

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  function integer address_bits;
    input integer depth;
    begin
      address_bits = 1;
      while ((1 << address_bits) < depth) begin
        address_bits = address_bits + 1;
      end
    end
  endfunction

`ifdef TKN_SYNTH

  // Macro read data arrives late in the cycle. Register rdata before any
  // deep logic.

  // The single-port family is 64 bits wide at every depth, so lanes are
  // 64 bits here rather than the 32 of the two-port wrapper.
  localparam BANK_DEPTH = 2048;
  localparam BANK_ADDR_W = 11;
  localparam LANE_W = 64;
  localparam NUM_BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam LAST_BANK_DEPTH = DEPTH - (NUM_BANKS - 1) * BANK_DEPTH;
  localparam NUM_LANES = (WIDTH + LANE_W - 1) / LANE_W;
  localparam LAST_LANE_W = WIDTH - (NUM_LANES - 1) * LANE_W;
  localparam TILE_ADDR_W = (ADDR_W < BANK_ADDR_W) ? ADDR_W : BANK_ADDR_W;
  localparam BANK_SEL_W = (NUM_BANKS > 1) ? ADDR_W - BANK_ADDR_W : 1;

  wire [    TILE_ADDR_W-1:0] ram_tile_addr;
  wire [     BANK_SEL_W-1:0] ram_bank_sel;
  wire [NUM_BANKS*WIDTH-1:0] ram_bank_rdata;

  assign ram_tile_addr = addr[TILE_ADDR_W-1:0];

  genvar bank;
  genvar lane;
  generate
    if (NUM_BANKS > 1) begin : g_banked
      reg     [BANK_SEL_W-1:0] ram_rd_bank_q;
      reg     [     WIDTH-1:0] ram_rdata_mux;
      integer                  index;

      assign ram_bank_sel = addr[ADDR_W-1:BANK_ADDR_W];

      // Track the bank of the last read
      always @(posedge clk) begin
        if (en && !we) begin
          ram_rd_bank_q <= ram_bank_sel;
        end
      end

      // Select read data by bank
      always @(*) begin
        ram_rdata_mux = {WIDTH{1'b0}};
        for (index = 0; index < NUM_BANKS; index = index + 1) begin
          if (ram_rd_bank_q == index[BANK_SEL_W-1:0]) begin
            ram_rdata_mux = ram_bank_rdata[index*WIDTH+:WIDTH];
          end
        end
      end

      assign rdata = ram_rdata_mux;
    end else begin : g_single
      assign ram_bank_sel = 1'b0;
      assign rdata = ram_bank_rdata;
    end

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_INDEX = bank;
      localparam THIS_DEPTH = (bank == NUM_BANKS - 1) ? LAST_BANK_DEPTH : BANK_DEPTH;

      wire ram_bank_en;

      assign ram_bank_en = en && (ram_bank_sel == BANK_INDEX);

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        localparam THIS_W = (lane == NUM_LANES - 1) ? LAST_LANE_W : LANE_W;

        tkn_ram_1p_macro #(
            .DEPTH (THIS_DEPTH),
            .WIDTH (THIS_W),
            .ADDR_W(TILE_ADDR_W)
        ) u_macro (
            .clk  (clk),
            .en   (ram_bank_en),
            .we   (we),
            .addr (ram_tile_addr),
            .wdata(wdata[lane*LANE_W+:THIS_W]),
            .rdata(ram_bank_rdata[bank*WIDTH+lane*LANE_W+:THIS_W])
        );
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] ram_storage [0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  // Write, or read into the output register
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_storage[addr] <= wdata;
      end else begin
        ram_rdata_q <= ram_storage[addr];
      end
    end
  end

  assign rdata = ram_rdata_q;

`endif

endmodule
