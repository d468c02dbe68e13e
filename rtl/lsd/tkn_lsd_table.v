// Layered decoder edge table

module tkn_lsd_table (
    lsd_edge,
    lsd_edge_col,
    lsd_edge_shift,
    lsd_edge_layer,
    lsd_edge_pos,
    lsd_edge_last
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer EDGE_W = TKN_CODE_EDGE_W;
  localparam integer LAYER_W = TKN_CODE_LAYER_W;
  localparam integer POS_W = TKN_CODE_DEG_W;
  localparam integer ENTRY_W = TKN_COL_W + TKN_SHIFT_W + LAYER_W + POS_W + 1;
  localparam integer COL_LSB = 0;
  localparam integer SHIFT_LSB = COL_LSB + TKN_COL_W;
  localparam integer LAYER_LSB = SHIFT_LSB + TKN_SHIFT_W;
  localparam integer POS_LSB = LAYER_LSB + LAYER_W;
  localparam integer LAST_LSB = POS_LSB + POS_W;

  input wire [EDGE_W-1:0] lsd_edge;
  output wire [TKN_COL_W-1:0] lsd_edge_col;
  output wire [TKN_SHIFT_W-1:0] lsd_edge_shift;
  output wire [LAYER_W-1:0] lsd_edge_layer;
  output wire [POS_W-1:0] lsd_edge_pos;
  output wire lsd_edge_last;

  // Build one entry per edge in processing order: last, position, layer, shift, column
  function [TKN_CODE_EDGES*ENTRY_W-1:0] build_table;
    input integer layers;
    integer layer;
    integer pos;
    integer start;
    integer degree;
    integer index;
    integer base;
    reg [TKN_CODE_EDGES*ENTRY_W-1:0] entries;
    begin
      for (index = 0; index < TKN_CODE_EDGES; index = index + 1) begin
        entries[index*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
      for (layer = 0; layer < layers; layer = layer + 1) begin
        start  = {{(32 - EDGE_W) {1'b0}}, TKN_CODE_LAYER_START[layer*EDGE_W+:EDGE_W]};
        degree = {{(32 - POS_W) {1'b0}}, TKN_CODE_LAYER_DEG[layer*POS_W+:POS_W]};
        for (pos = 0; pos < degree; pos = pos + 1) begin
          index = start + pos;
          base = index * ENTRY_W;
          entries[base+COL_LSB+:TKN_COL_W] =
              TKN_CODE_LAYER_EDGE_COL[index*TKN_CODE_COL_W+:TKN_CODE_COL_W];
          entries[base+SHIFT_LSB+:TKN_SHIFT_W] =
              TKN_CODE_LAYER_EDGE_SHIFT[index*TKN_CODE_SHIFT_W+:TKN_CODE_SHIFT_W];
          entries[base+LAYER_LSB+:LAYER_W] = layer[LAYER_W-1:0];
          entries[base+POS_LSB+:POS_W] = pos[POS_W-1:0];
          entries[base+LAST_LSB] = (pos == degree - 1);
        end
      end
      build_table = entries;
    end
  endfunction

  localparam [TKN_CODE_EDGES*ENTRY_W-1:0] EDGE_TABLE = build_table(TKN_CODE_ROWS);

  wire [ENTRY_W-1:0] lsd_entry;

  // Look up the edge
  assign lsd_entry = EDGE_TABLE[lsd_edge*ENTRY_W+:ENTRY_W];

  assign lsd_edge_col = lsd_entry[COL_LSB+:TKN_COL_W];
  assign lsd_edge_shift = lsd_entry[SHIFT_LSB+:TKN_SHIFT_W];
  assign lsd_edge_layer = lsd_entry[LAYER_LSB+:LAYER_W];
  assign lsd_edge_pos = lsd_entry[POS_LSB+:POS_W];
  assign lsd_edge_last = lsd_entry[LAST_LSB];

endmodule
