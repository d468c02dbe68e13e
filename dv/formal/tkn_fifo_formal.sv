// FIFO proof harness

module tkn_fifo_formal #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  tkn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Reference queue, oldest entry in the low bits
  logic                   push;
  logic                   pop;
  logic [DEPTH*WIDTH-1:0] ref_data;
  logic [DEPTH*WIDTH-1:0] ref_shifted;
  logic [    COUNT_W-1:0] ref_count;
  logic [    COUNT_W-1:0] ref_kept;
  logic                   past_rst_n;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign ref_shifted = pop ? (ref_data >> WIDTH) : ref_data;
  assign ref_kept = pop ? ref_count - 1'b1 : ref_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_data   <= '0;
      ref_count  <= '0;
      past_rst_n <= 1'b0;
    end else begin
      ref_data   <= ref_shifted;
      ref_count  <= ref_kept + COUNT_W'(push);
      past_rst_n <= 1'b1;
      for (int position = 0; position < DEPTH; position++) begin
        if (push && ref_kept == COUNT_W'(position)) begin
          ref_data[position*WIDTH+:WIDTH] <= in_data;
        end
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_overflow : assert (!push || count != FULL);
      a_no_underflow : assert (!out_valid || count != '0);
      a_count : assert (count == ref_count);
      a_valid_filled : assert (out_valid == (count != '0));
      a_order : assert (!out_valid || out_data == ref_data[WIDTH-1:0]);
    end
    if (rst_n && past_rst_n) begin
      a_ready_room : assert (in_ready == (count != FULL));
    end
  end

endmodule
