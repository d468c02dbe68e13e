// First-word fall-through FIFO

module tkn_fifo (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 4;
  parameter integer COUNT_W = value_bits(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [COUNT_W-1:0] count;

  function integer value_bits;
    input integer value;
    begin
      value_bits = 1;
      while ((1 << value_bits) <= value) begin
        value_bits = value_bits + 1;
      end
    end
  endfunction

  localparam PTR_W = value_bits(DEPTH - 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] EMPTY_COUNT = {COUNT_W{1'b0}};

  reg  [  WIDTH-1:0] fifo_storage     [0:DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr;
  reg  [  PTR_W-1:0] fifo_rd_ptr;
  reg  [COUNT_W-1:0] fifo_fill;
  reg                fifo_in_ready_q;
  reg                fifo_out_valid_q;
  reg  [COUNT_W-1:0] fifo_fill_next;

  wire               fifo_push;
  wire               fifo_pop;

  assign fifo_push = in_valid && fifo_in_ready_q;
  assign fifo_pop  = fifo_out_valid_q && out_ready;

  // Next fill level
  always @(*) begin
    fifo_fill_next = fifo_fill;
    if (fifo_push && !fifo_pop) begin
      fifo_fill_next = fifo_fill + 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_fill_next = fifo_fill - 1'b1;
    end
  end

  // Pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr      <= {PTR_W{1'b0}};
      fifo_rd_ptr      <= {PTR_W{1'b0}};
      fifo_fill        <= EMPTY_COUNT;
      fifo_in_ready_q  <= 1'b0;
      fifo_out_valid_q <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      fifo_fill        <= fifo_fill_next;
      fifo_in_ready_q  <= (fifo_fill_next != FULL_COUNT);
      fifo_out_valid_q <= (fifo_fill_next != EMPTY_COUNT);
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_storage[fifo_wr_ptr] <= in_data;
    end
  end

  assign in_ready  = fifo_in_ready_q;
  assign out_valid = fifo_out_valid_q;
  assign out_data  = fifo_storage[fifo_rd_ptr];
  assign count     = fifo_fill;

endmodule
