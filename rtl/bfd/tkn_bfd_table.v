// Bit-flipping column table

module tkn_bfd_table (
    bfd_col,
    bfd_col_weight,
    bfd_col_rows,
    bfd_col_shifts
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer LANES = TKN_CODE_MAX_COL_DEG;
  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer WEIGHT_W = TKN_CODE_WEIGHT_W;
  localparam integer ENTRY_W = WEIGHT_W + LANES * (ROW_W + TKN_SHIFT_W);

  input wire [TKN_COL_W-1:0] bfd_col;
  output wire [WEIGHT_W-1:0] bfd_col_weight;
  output wire [LANES*ROW_W-1:0] bfd_col_rows;
  output wire [LANES*TKN_SHIFT_W-1:0] bfd_col_shifts;

  // Read one field of the generated code tables
  function [WEIGHT_W-1:0] code_weight;
    input integer col;
    begin
      code_weight = TKN_CODE_COL_WEIGHT[WEIGHT_W*col+:WEIGHT_W];
    end
  endfunction

  function [ROW_W-1:0] code_row;
    input integer col;
    input integer lane;
    begin
      code_row = TKN_CODE_COL_ROWS[ROW_W*(LANES*col+lane)+:ROW_W];
    end
  endfunction

  function [TKN_SHIFT_W-1:0] code_delta;
    input integer col;
    input integer lane;
    begin
      code_delta = TKN_CODE_COL_DELTA[TKN_SHIFT_W*(LANES*col+lane)+:TKN_SHIFT_W];
    end
  endfunction

  // Build one entry per column: weight, lane rows, lane rotations
  //
  // The table's delta turns a row from the frame of its previous column to
  // this one as s(i,j) - s(i,p), while tkn_rot needs s(i,p) - s(i,j), so the
  // rotation is the negated delta. Unused lanes keep the table's no-row index.
  function [TKN_COLS*ENTRY_W-1:0] build_table;
    input integer cols;
    integer col;
    integer lane;
    integer base;
    reg [TKN_COLS*ENTRY_W-1:0] entries;
    begin
      entries = {TKN_COLS * ENTRY_W{1'b0}};
      for (col = 0; col < cols; col = col + 1) begin
        base = col * ENTRY_W;
        entries[base+:WEIGHT_W] = code_weight(col);
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          entries[base+WEIGHT_W+lane*ROW_W+:ROW_W] = code_row(col, lane);
          entries[base+WEIGHT_W+LANES*ROW_W+lane*TKN_SHIFT_W+:TKN_SHIFT_W] =
              {TKN_SHIFT_W{1'b0}} - code_delta(col, lane);
        end
      end
      build_table = entries;
    end
  endfunction

  localparam [TKN_COLS*ENTRY_W-1:0] COL_TABLE = build_table(TKN_COLS);

  wire [ENTRY_W-1:0] bfd_entry;

  // Look up the column
  assign bfd_entry = COL_TABLE[bfd_col*ENTRY_W+:ENTRY_W];

  assign bfd_col_weight = bfd_entry[0+:WEIGHT_W];
  assign bfd_col_rows = bfd_entry[WEIGHT_W+:LANES*ROW_W];
  assign bfd_col_shifts = bfd_entry[WEIGHT_W+LANES*ROW_W+:LANES*TKN_SHIFT_W];

endmodule
