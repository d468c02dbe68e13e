// Variable-to-check message FIFO

module tkn_lsd_v2c #(
    parameter DEPTH   = 38,
    parameter WIDTH   = 896,
    parameter PTR_W   = 6,
    parameter COUNT_W = 6
) (
    clk,
    rst_n,
    lsd_v2c_clear,
    lsd_v2c_push_s2,
    lsd_v2c_push_data,
    lsd_v2c_pop,
    lsd_v2c_pop_data,
    lsd_v2c_count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] FIRST_SLOT = {PTR_W{1'b0}};
  localparam [COUNT_W-1:0] EMPTY = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire lsd_v2c_clear;
  input wire lsd_v2c_push_s2;
  input wire [WIDTH-1:0] lsd_v2c_push_data;
  input wire lsd_v2c_pop;
  output wire [WIDTH-1:0] lsd_v2c_pop_data;
  output wire [COUNT_W-1:0] lsd_v2c_count;

  reg [PTR_W-1:0] lsd_wr_ptr_q;
  reg [PTR_W-1:0] lsd_rd_ptr_q;
  reg [COUNT_W-1:0] lsd_count_q;
  reg lsd_push_q;

  wire lsd_v2c_push;

  // Take the push a stage early, so that the macro write enables hang off a local register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_push_q <= 1'b0;
    end else begin
      lsd_push_q <= lsd_v2c_push_s2 && !lsd_v2c_clear;
    end
  end

  assign lsd_v2c_push = lsd_push_q;

  // Pointers and fill level; a pop reads an entry written in an earlier cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_wr_ptr_q <= FIRST_SLOT;
      lsd_rd_ptr_q <= FIRST_SLOT;
      lsd_count_q  <= EMPTY;
    end else if (lsd_v2c_clear) begin
      lsd_wr_ptr_q <= FIRST_SLOT;
      lsd_rd_ptr_q <= FIRST_SLOT;
      lsd_count_q  <= EMPTY;
    end else begin
      if (lsd_v2c_push) begin
        lsd_wr_ptr_q <= (lsd_wr_ptr_q == LAST_SLOT) ? FIRST_SLOT : lsd_wr_ptr_q + 1'b1;
      end
      if (lsd_v2c_pop) begin
        lsd_rd_ptr_q <= (lsd_rd_ptr_q == LAST_SLOT) ? FIRST_SLOT : lsd_rd_ptr_q + 1'b1;
      end
      if (lsd_v2c_push && !lsd_v2c_pop) begin
        lsd_count_q <= lsd_count_q + ONE;
      end else if (lsd_v2c_pop && !lsd_v2c_push) begin
        lsd_count_q <= lsd_count_q - ONE;
      end
    end
  end

  // Message storage; read data arrives in the cycle after the pop
  tkn_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (lsd_v2c_push),
      .wr_addr(lsd_wr_ptr_q),
      .wr_data(lsd_v2c_push_data),
      .rd_en  (lsd_v2c_pop),
      .rd_addr(lsd_rd_ptr_q),
      .rd_data(lsd_v2c_pop_data)
  );

  assign lsd_v2c_count = lsd_count_q;

endmodule
