// Cyclic rotator

module tkn_rot (
    in,
    shift,
    out
);

  parameter integer WIDTH = 128;
  parameter integer SHIFT_W = 7;

  input wire [WIDTH-1:0] in;
  input wire [SHIFT_W-1:0] shift;
  output wire [WIDTH-1:0] out;

  // Stage k rotates right by 2^k modulo WIDTH when shift bit k is set
  wire [(SHIFT_W+1)*WIDTH-1:0] stage;

  assign stage[WIDTH-1:0] = in;

  genvar level;
  generate
    for (level = 0; level < SHIFT_W; level = level + 1) begin : g_stage
      localparam STEP = (1 << level) % WIDTH;

      wire [WIDTH-1:0] previous;
      wire [WIDTH-1:0] rotated;

      assign previous = stage[level*WIDTH+:WIDTH];

      if (STEP == 0) begin : g_whole_turn
        assign rotated = previous;
      end else begin : g_turn
        assign rotated = {previous[STEP-1:0], previous[WIDTH-1:STEP]};
      end

      assign stage[(level+1)*WIDTH+:WIDTH] = shift[level] ? rotated : previous;
    end
  endgenerate

  assign out = stage[SHIFT_W*WIDTH+:WIDTH];

endmodule
