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
  wire [(SHIFT_W+1)*WIDTH-1:0] rot_stage;

  assign rot_stage[WIDTH-1:0] = in;

  genvar level;
  generate
    for (level = 0; level < SHIFT_W; level = level + 1) begin : g_stage
      localparam STEP = (1 << level) % WIDTH;

      wire [WIDTH-1:0] rot_previous;
      wire [WIDTH-1:0] rot_rotated;

      assign rot_previous = rot_stage[level*WIDTH+:WIDTH];

      if (STEP == 0) begin : g_whole_turn
        assign rot_rotated = rot_previous;
      end else begin : g_turn
        assign rot_rotated = {rot_previous[STEP-1:0], rot_previous[WIDTH-1:STEP]};
      end

      assign rot_stage[(level+1)*WIDTH+:WIDTH] = shift[level] ? rot_rotated : rot_previous;
    end
  endgenerate

  assign out = rot_stage[SHIFT_W*WIDTH+:WIDTH];

endmodule
