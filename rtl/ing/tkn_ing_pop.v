// Population count tree
module tkn_ing_pop (
    bits,
    count
);

  parameter integer LEVELS = 7;

  localparam integer WIDTH = 1 << LEVELS;

  input wire [WIDTH-1:0] bits;
  output wire [LEVELS:0] count;

  // Sum neighbours pairwise, one level per bit of width
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = WIDTH >> level;
      localparam integer SUM_W = level + 1;

      wire [NODES*SUM_W-1:0] sums;

      if (level == 0) begin : g_leaf
        assign sums = bits;
      end else begin : g_add
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          assign sums[node*SUM_W+:SUM_W] =
              {1'b0, g_level[level-1].sums[(2*node)*level+:level]} +
              {1'b0, g_level[level-1].sums[(2*node+1)*level+:level]};
        end
      end
    end
  endgenerate

  assign count = g_level[LEVELS].sums;

endmodule
