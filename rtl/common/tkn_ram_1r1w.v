// One-read one-write RAM wrapper

module tkn_ram_1r1w (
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
  parameter integer ADDR_W = address_bits(DEPTH);

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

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

  // Macro read data arrives late in the cycle (about 5.3 ns after the clock
  // at the slow corner). Register rd_data before any deep logic.

  localparam BANK_DEPTH = 1024;
  localparam BANK_ADDR_W = 10;
  localparam LANE_W = 32;
  localparam NUM_BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam LAST_BANK_DEPTH = DEPTH - (NUM_BANKS - 1) * BANK_DEPTH;
  localparam NUM_LANES = (WIDTH + LANE_W - 1) / LANE_W;
  localparam LAST_LANE_W = WIDTH - (NUM_LANES - 1) * LANE_W;
  localparam TILE_ADDR_W = (ADDR_W < BANK_ADDR_W) ? ADDR_W : BANK_ADDR_W;
  localparam BANK_SEL_W = (NUM_BANKS > 1) ? ADDR_W - BANK_ADDR_W : 1;

  wire [    TILE_ADDR_W-1:0] ram_tile_rd_addr;
  wire [    TILE_ADDR_W-1:0] ram_tile_wr_addr;
  wire [     BANK_SEL_W-1:0] ram_rd_bank;
  wire [     BANK_SEL_W-1:0] ram_wr_bank;
  wire [NUM_BANKS*WIDTH-1:0] ram_bank_rd_data;

  assign ram_tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
  assign ram_tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];

  genvar bank;
  genvar lane;
  generate
    if (NUM_BANKS > 1) begin : g_banked
      reg     [BANK_SEL_W-1:0] ram_rd_bank_q;
      reg     [     WIDTH-1:0] ram_rd_data_mux;
      integer                  index;

      assign ram_rd_bank = rd_addr[ADDR_W-1:BANK_ADDR_W];
      assign ram_wr_bank = wr_addr[ADDR_W-1:BANK_ADDR_W];

      // Track the bank of the last read
      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_bank_q <= ram_rd_bank;
        end
      end

      // Select read data by bank
      always @(*) begin
        ram_rd_data_mux = {WIDTH{1'b0}};
        for (index = 0; index < NUM_BANKS; index = index + 1) begin
          if (ram_rd_bank_q == index[BANK_SEL_W-1:0]) begin
            ram_rd_data_mux = ram_bank_rd_data[index*WIDTH+:WIDTH];
          end
        end
      end

      assign rd_data = ram_rd_data_mux;
    end else begin : g_single
      assign ram_rd_bank = 1'b0;
      assign ram_wr_bank = 1'b0;
      assign rd_data = ram_bank_rd_data;
    end

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_INDEX = bank;
      localparam THIS_DEPTH = (bank == NUM_BANKS - 1) ? LAST_BANK_DEPTH : BANK_DEPTH;

      wire ram_bank_rd_en;
      wire ram_bank_wr_en;

      assign ram_bank_rd_en = rd_en && (ram_rd_bank == BANK_INDEX);
      assign ram_bank_wr_en = wr_en && (ram_wr_bank == BANK_INDEX);

      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
        localparam THIS_W = (lane == NUM_LANES - 1) ? LAST_LANE_W : LANE_W;

        tkn_ram_2p_macro #(
            .DEPTH (THIS_DEPTH),
            .WIDTH (THIS_W),
            .ADDR_W(TILE_ADDR_W)
        ) u_macro (
            .clk    (clk),
            .wr_en  (ram_bank_wr_en),
            .wr_addr(ram_tile_wr_addr),
            .wr_data(wr_data[lane*LANE_W+:THIS_W]),
            .rd_en  (ram_bank_rd_en),
            .rd_addr(ram_tile_rd_addr),
            .rd_data(ram_bank_rd_data[bank*WIDTH+lane*LANE_W+:THIS_W])
        );
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] ram_storage[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rd_data_q;

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      ram_storage[wr_addr] <= wr_data;
    end
  end

  // Read port
  always @(posedge clk) begin
    if (rd_en) begin
      ram_rd_data_q <= ram_storage[rd_addr];
    end
  end

  assign rd_data = ram_rd_data_q;

`endif

endmodule
