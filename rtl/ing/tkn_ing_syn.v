// Ingest syndrome register
module tkn_ing_syn (
    clk,
    rst_n,
    ing_col_valid,
    ing_col_index,
    ing_col_data,
    ing_blk_valid,
    ing_blk_col,
    ing_blk_data,
    ing_syn,
    ing_weight,
    ing_weight_done,
    ing_syn_busy
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer EDGES = 4;
  localparam integer EDGE_W = 3 + TKN_SHIFT_W + ROW_W;
  localparam integer ENTRY_W = EDGES * EDGE_W;
  localparam integer STEP_W = 2;
  localparam integer LAST_STEP_INDEX = EDGES - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];
  localparam integer ROW_COUNT_W = 4;
  localparam integer POP_LEVELS = 7;
  localparam integer POP_W = POP_LEVELS + 1;

  // Edge fields
  localparam integer E_ROW = 0;
  localparam integer E_MOVE = ROW_W;
  localparam integer E_LAST = ROW_W + TKN_SHIFT_W;
  localparam integer E_FIRST = E_LAST + 1;
  localparam integer E_VALID = E_LAST + 2;

  localparam [ROW_COUNT_W-1:0] ALL_ROWS = TKN_ROWS[ROW_COUNT_W-1:0];
  localparam [TKN_COL_W-1:0] FIRST_COL = 0;

  input wire clk;
  input wire rst_n;
  input wire ing_col_valid;
  input wire [TKN_COL_W-1:0] ing_col_index;
  input wire [TKN_Z-1:0] ing_col_data;
  output wire ing_blk_valid;
  output wire [TKN_COL_W-1:0] ing_blk_col;
  output wire [TKN_Z-1:0] ing_blk_data;
  output wire [TKN_SYN_BITS-1:0] ing_syn;
  output wire [TKN_WEIGHT_W-1:0] ing_weight;
  output wire ing_weight_done;
  output wire ing_syn_busy;

  // Code table accessors
  function integer code_weight;
    input integer col;
    begin
      code_weight = {
        {(32 - TKN_CODE_WEIGHT_W) {1'b0}},
        TKN_CODE_COL_WEIGHT[col*TKN_CODE_WEIGHT_W+:TKN_CODE_WEIGHT_W]
      };
    end
  endfunction

  function [ROW_W-1:0] code_row;
    input integer col;
    input integer slot;
    begin
      code_row = TKN_CODE_COL_ROWS[(col*TKN_CODE_MAX_COL_DEG+slot)*ROW_W+:ROW_W];
    end
  endfunction

  function [TKN_SHIFT_W-1:0] code_delta;
    input integer col;
    input integer slot;
    begin
      code_delta =
          TKN_CODE_COL_DELTA[(col*TKN_CODE_MAX_COL_DEG+slot)*TKN_CODE_SHIFT_W+:TKN_CODE_SHIFT_W];
    end
  endfunction

  // Fold steps of every column: per edge the row, whether the column is the
  // first or last of that row, and the rotation that moves the row from the
  // frame of the row's previous column into this one. The code's delta turns
  // the row the other way, so the rotation is its negation.
  function [TKN_COLS*ENTRY_W-1:0] fold_table;
    input integer unused_arg;
    integer col;
    integer slot;
    reg [ROW_W-1:0] edge_row;
    integer base;
    reg [TKN_SHIFT_W-1:0] move;
    reg [TKN_ROWS-1:0] seen;
    begin
      fold_table = {(TKN_COLS * ENTRY_W) {1'b0}};
      seen = {TKN_ROWS{1'b0}};
      for (col = 0; col < TKN_COLS; col = col + 1) begin
        for (slot = 0; slot < code_weight(col); slot = slot + 1) begin
          edge_row = code_row(col, slot);
          move = {TKN_SHIFT_W{1'b0}} - code_delta(col, slot);
          base = (col * EDGES + slot) * EDGE_W;
          fold_table[base+E_ROW+:ROW_W] = edge_row;
          fold_table[base+E_MOVE+:TKN_SHIFT_W] = move;
          fold_table[base+E_FIRST] = !seen[edge_row];
          fold_table[base+E_VALID] = 1'b1;
          seen[edge_row] = 1'b1;
        end
      end
      seen = {TKN_ROWS{1'b0}};
      for (col = TKN_COLS - 1; col >= 0; col = col - 1) begin
        for (slot = 0; slot < code_weight(col); slot = slot + 1) begin
          edge_row = code_row(col, slot);
          fold_table[(col*EDGES+slot)*EDGE_W+E_LAST] = !seen[edge_row];
          seen[edge_row] = 1'b1;
        end
      end
    end
  endfunction

  localparam [TKN_COLS*ENTRY_W-1:0] FOLD_TABLE = fold_table(0);

  reg                     ing_blk_valid_q;
  reg  [   TKN_COL_W-1:0] ing_blk_col_q;
  reg  [       TKN_Z-1:0] ing_blk_data_q;
  reg  [     ENTRY_W-1:0] ing_entry_q;
  reg  [      STEP_W-1:0] ing_step_q;
  reg  [TKN_SYN_BITS-1:0] ing_syn_q;
  reg                     ing_pop_go_q;
  reg  [       TKN_Z-1:0] ing_pop_data_q;
  reg                     ing_pop_valid_q;
  reg  [       POP_W-1:0] ing_pop_count_q;
  reg  [TKN_WEIGHT_W-1:0] ing_weight_q;
  reg  [ ROW_COUNT_W-1:0] ing_rows_q;

  reg  [       TKN_Z-1:0] ing_row_current;
  reg  [      STEP_W-1:0] ing_step_next;
  wire [     ENTRY_W-1:0] ing_entry_lookup;
  wire                    ing_fold_active;
  wire [      STEP_W-1:0] ing_step;
  wire [      STEP_W-1:0] ing_step_after;
  wire [      EDGE_W-1:0] ing_fold_edge;
  wire [       ROW_W-1:0] ing_fold_row;
  wire [ TKN_SHIFT_W-1:0] ing_fold_move;
  wire                    ing_fold_first;
  wire                    ing_fold_last;
  wire [       TKN_Z-1:0] ing_row_rotated;
  wire [       TKN_Z-1:0] ing_row_new;
  wire [       POP_W-1:0] ing_pop_count;

  // Look up the column's edges while its block is assembled
  assign ing_entry_lookup = FOLD_TABLE[ing_col_index*ENTRY_W+:ENTRY_W];

  // Hold the block and its edges for the fold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_blk_valid_q <= 1'b0;
      ing_blk_col_q   <= {TKN_COL_W{1'b0}};
      ing_entry_q     <= {ENTRY_W{1'b0}};
    end else begin
      ing_blk_valid_q <= ing_col_valid;
      if (ing_col_valid) begin
        ing_blk_col_q <= ing_col_index;
        ing_entry_q   <= ing_entry_lookup;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_col_valid) begin
      ing_blk_data_q <= ing_col_data;
    end
  end

  // Walk the column's edges, one row per cycle
  assign ing_fold_active = ing_blk_valid_q || (ing_step_q != {STEP_W{1'b0}});
  assign ing_step = ing_blk_valid_q ? {STEP_W{1'b0}} : ing_step_q;
  assign ing_fold_edge = ing_entry_q[ing_step*EDGE_W+:EDGE_W];
  assign ing_fold_row = ing_fold_edge[E_ROW+:ROW_W];
  assign ing_fold_move = ing_fold_edge[E_MOVE+:TKN_SHIFT_W];
  assign ing_fold_first = ing_fold_edge[E_FIRST];
  assign ing_fold_last = ing_fold_edge[E_LAST];

  assign ing_step_after = ing_step + 1'b1;

  always @(*) begin
    ing_step_next = {STEP_W{1'b0}};
    if (ing_fold_active && ing_step != LAST_STEP && ing_entry_q[ing_step_after*EDGE_W+E_VALID]) begin
      ing_step_next = ing_step_after;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_step_q <= {STEP_W{1'b0}};
    end else begin
      ing_step_q <= ing_step_next;
    end
  end

  // Select the row of this step
  integer row;
  always @(*) begin
    ing_row_current = {TKN_Z{1'b0}};
    for (row = 0; row < TKN_ROWS; row = row + 1) begin
      ing_row_current = ing_row_current | ({TKN_Z{ing_fold_row == row[ROW_W-1:0]}} & ing_syn_q[row*TKN_Z+:TKN_Z]);
    end
  end

  // Rotate the row into the column's frame and fold the block in. The first
  // column of a row loads the block, so no clear is needed between codewords.
  tkn_rot #(
      .WIDTH  (TKN_Z),
      .SHIFT_W(TKN_SHIFT_W)
  ) u_rot (
      .in   (ing_row_current),
      .shift(ing_fold_move),
      .out  (ing_row_rotated)
  );

  assign ing_row_new = ing_fold_first ? ing_blk_data_q : (ing_row_rotated ^ ing_blk_data_q);

  genvar row_index;
  generate
    for (row_index = 0; row_index < TKN_ROWS; row_index = row_index + 1) begin : g_row
      always @(posedge clk) begin
        if (ing_fold_active && ing_fold_row == row_index) begin
          ing_syn_q[row_index*TKN_Z+:TKN_Z] <= ing_row_new;
        end
      end
    end
  endgenerate

  // Count each row once it is final
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pop_go_q <= 1'b0;
    end else begin
      ing_pop_go_q <= ing_fold_active && ing_fold_last;
    end
  end

  always @(posedge clk) begin
    if (ing_fold_active && ing_fold_last) begin
      ing_pop_data_q <= ing_row_new;
    end
  end

  tkn_ing_pop #(
      .LEVELS(POP_LEVELS)
  ) u_pop (
      .ing_pop_bits (ing_pop_data_q),
      .ing_pop_count(ing_pop_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pop_valid_q <= 1'b0;
      ing_pop_count_q <= {POP_W{1'b0}};
    end else begin
      ing_pop_valid_q <= ing_pop_go_q;
      if (ing_pop_go_q) begin
        ing_pop_count_q <= ing_pop_count;
      end
    end
  end

  // Accumulate the weight, restarting at column 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_weight_q <= {TKN_WEIGHT_W{1'b0}};
      ing_rows_q   <= {ROW_COUNT_W{1'b0}};
    end else if (ing_blk_valid_q && ing_blk_col_q == FIRST_COL) begin
      ing_weight_q <= {TKN_WEIGHT_W{1'b0}};
      ing_rows_q   <= {ROW_COUNT_W{1'b0}};
    end else if (ing_pop_valid_q) begin
      ing_weight_q <= ing_weight_q + {{(TKN_WEIGHT_W - POP_W) {1'b0}}, ing_pop_count_q};
      ing_rows_q   <= ing_rows_q + 1'b1;
    end
  end

  assign ing_blk_valid = ing_blk_valid_q;
  assign ing_blk_col = ing_blk_col_q;
  assign ing_blk_data = ing_blk_data_q;
  assign ing_syn = ing_syn_q;
  assign ing_weight = ing_weight_q;
  assign ing_weight_done = (ing_rows_q == ALL_ROWS);
  assign ing_syn_busy = ing_fold_active || ing_pop_go_q || ing_pop_valid_q;

endmodule
