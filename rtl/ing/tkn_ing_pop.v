// Population count tree
module tkn_ing_pop (
    ing_pop_bits,
    ing_pop_count
);

  parameter integer LEVELS = 7;

  localparam integer WIDTH = 1 << LEVELS;

  input wire [WIDTH-1:0] ing_pop_bits;
  output wire [LEVELS:0] ing_pop_count;

  // Sum neighbours pairwise, one level per bit of width
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = WIDTH >> level;
      localparam integer SUM_W = level + 1;

      wire [NODES*SUM_W-1:0] ing_pop_sums;

      if (level == 0) begin : g_leaf
        assign ing_pop_sums = ing_pop_bits;
      end else begin : g_add
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          assign ing_pop_sums[node*SUM_W+:SUM_W] =
              {1'b0, g_level[level-1].ing_pop_sums[(2*node)*level+:level]} +
              {1'b0, g_level[level-1].ing_pop_sums[(2*node+1)*level+:level]};
        end
      end
    end
  endgenerate

  assign ing_pop_count = g_level[LEVELS].ing_pop_sums;

endmodule
