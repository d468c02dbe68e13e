// Encoder parity accumulation and staircase
module tkn_enc_par (
    clk,
    rst_n,
    enc_fold_start,
    enc_fold_col,
    enc_col_data,
    enc_par_take,
    enc_par_index,
    enc_par_ready,
    enc_par_data
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer EDGES = TKN_CODE_MAX_COL_DEG;
  localparam integer STEP_W = 2;
  localparam integer LAST_STEP_INDEX = EDGES - 1;
  localparam [STEP_W-1:0] FIRST_STEP = {STEP_W{1'b0}};
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];
  localparam integer PAR_W = 4;
  localparam [TKN_COL_W-1:0] FIRST_INFO_COL = {TKN_COL_W{1'b0}};
  localparam integer LAST_INFO_INDEX = TKN_INFO_COLS - 1;
  localparam [TKN_COL_W-1:0] LAST_INFO_COL = LAST_INFO_INDEX[TKN_COL_W-1:0];
  localparam integer LAST_PAR_INDEX = TKN_ROWS - 1;
  localparam [PAR_W-1:0] LAST_PAR = LAST_PAR_INDEX[PAR_W-1:0];
  localparam [PAR_W-1:0] FIRST_PAR = {PAR_W{1'b0}};
  localparam [PAR_W-1:0] SECOND_PAR = 4'd1;
  localparam [PAR_W-1:0] MIDDLE_PAR = 4'd8;
  localparam integer PARITY_SHIFT = TKN_CODE_PARITY_SHIFT % TKN_Z;

  // Edge fields
  localparam integer E_ROW = 0;
  localparam integer E_SHIFT = ROW_W;
  localparam integer E_FIRST = ROW_W + TKN_SHIFT_W;
  localparam integer E_VALID = E_FIRST + 1;
  localparam integer EDGE_W = E_VALID + 1;

  input wire clk;
  input wire rst_n;
  input wire enc_fold_start;
  input wire [TKN_COL_W-1:0] enc_fold_col;
  input wire [TKN_Z-1:0] enc_col_data;
  input wire enc_par_take;
  input wire [PAR_W-1:0] enc_par_index;
  output wire enc_par_ready;
  output wire [TKN_Z-1:0] enc_par_data;

  // Edges of every information column: row, shift, and whether the column
  // is the first of its row, which loads the row instead of adding to it
  function [TKN_INFO_COLS*EDGES*EDGE_W-1:0] edge_table;
    input integer unused_arg;
    integer col;
    integer slot;
    integer base;
    integer weight;
    reg [ROW_W-1:0] edge_row;
    reg [TKN_ROWS-1:0] seen;
    begin
      edge_table = {(TKN_INFO_COLS * EDGES * EDGE_W) {1'b0}};
      seen = {TKN_ROWS{1'b0}};
      for (col = 0; col < TKN_INFO_COLS; col = col + 1) begin
        weight = {
          {(32 - TKN_CODE_WEIGHT_W) {1'b0}},
          TKN_CODE_COL_WEIGHT[col*TKN_CODE_WEIGHT_W+:TKN_CODE_WEIGHT_W]
        };
        for (slot = 0; slot < weight; slot = slot + 1) begin
          base = (col * EDGES + slot) * EDGE_W;
          edge_row = TKN_CODE_COL_ROWS[(col*EDGES+slot)*ROW_W+:ROW_W];
          edge_table[base+E_ROW+:ROW_W] = edge_row;
          edge_table[base+E_SHIFT+:TKN_SHIFT_W] =
              TKN_CODE_COL_SHIFTS[(col*EDGES+slot)*TKN_CODE_SHIFT_W+:TKN_SHIFT_W];
          edge_table[base+E_FIRST] = !seen[edge_row];
          edge_table[base+E_VALID] = 1'b1;
          seen[edge_row] = 1'b1;
        end
      end
    end
  endfunction

  localparam [TKN_INFO_COLS*EDGES*EDGE_W-1:0] EDGE_TABLE = edge_table(0);

  reg enc_fold_active_q;
  reg [TKN_COL_W-1:0] enc_fold_col_q;
  reg [STEP_W-1:0] enc_fold_step_q;

  reg enc_edge_valid_s1;
  reg [ROW_W-1:0] enc_edge_row_s1;
  reg [TKN_SHIFT_W-1:0] enc_edge_shift_s1;
  reg enc_edge_first_s1;
  reg enc_edge_open_s1;
  reg enc_edge_last_s1;

  reg [TKN_SYN_BITS-1:0] enc_lambda_q;
  reg enc_lambda_done_q;
  reg enc_par_ready_q;
  reg [TKN_Z-1:0] enc_p0_q;

  reg [TKN_Z-1:0] enc_lambda_sel;
  reg [TKN_Z-1:0] enc_par_next;

  wire [TKN_COL_W+STEP_W-1:0] enc_edge_index;
  wire [EDGE_W-1:0] enc_edge;
  wire [TKN_Z-1:0] enc_rotated;
  wire [TKN_Z-1:0] enc_p0_turned;

  // Walk the column's edges, one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_fold_active_q <= 1'b0;
      enc_fold_col_q    <= {TKN_COL_W{1'b0}};
      enc_fold_step_q   <= {STEP_W{1'b0}};
    end else if (enc_fold_start) begin
      enc_fold_active_q <= 1'b1;
      enc_fold_col_q    <= enc_fold_col;
      enc_fold_step_q   <= {STEP_W{1'b0}};
    end else if (enc_fold_active_q) begin
      enc_fold_step_q <= enc_fold_step_q + 1'b1;
      if (enc_fold_step_q == LAST_STEP) begin
        enc_fold_active_q <= 1'b0;
      end
    end
  end

  // Look up the edge
  assign enc_edge_index = {enc_fold_col_q, enc_fold_step_q};
  assign enc_edge = EDGE_TABLE[enc_edge_index*EDGE_W+:EDGE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_edge_valid_s1 <= 1'b0;
      enc_edge_last_s1  <= 1'b0;
      enc_edge_row_s1   <= {ROW_W{1'b0}};
      enc_edge_shift_s1 <= {TKN_SHIFT_W{1'b0}};
      enc_edge_first_s1 <= 1'b0;
      enc_edge_open_s1  <= 1'b0;
    end else begin
      enc_edge_valid_s1 <= enc_fold_active_q && enc_edge[E_VALID];
      enc_edge_last_s1 <= enc_fold_active_q && (enc_fold_step_q == LAST_STEP) &&
          (enc_fold_col_q == LAST_INFO_COL);
      if (enc_fold_active_q) begin
        enc_edge_row_s1   <= enc_edge[E_ROW+:ROW_W];
        enc_edge_shift_s1 <= enc_edge[E_SHIFT+:TKN_SHIFT_W];
        enc_edge_first_s1 <= enc_edge[E_FIRST];
        enc_edge_open_s1  <= (enc_fold_col_q == FIRST_INFO_COL) && (enc_fold_step_q == FIRST_STEP);
      end
    end
  end

  // Rotate the column into the frame of the row. The column register of the
  // stream holds the column for eight cycles, longer than the four edges.
  tkn_rot #(
      .WIDTH  (TKN_Z),
      .SHIFT_W(TKN_SHIFT_W)
  ) u_rot (
      .in   (enc_col_data),
      .shift(enc_edge_shift_s1),
      .out  (enc_rotated)
  );

  // Add the rotated column into its row. The first edge of a row clears it,
  // and a row without an edge in this cycle adds zero.
  genvar row_index;
  generate
    for (row_index = 0; row_index < TKN_ROWS; row_index = row_index + 1) begin : g_row
      wire enc_row_hit;
      wire enc_row_clear;

      assign enc_row_hit   = enc_edge_valid_s1 && (enc_edge_row_s1 == row_index);
      assign enc_row_clear = enc_row_hit && enc_edge_first_s1;

      always @(posedge clk) begin
        enc_lambda_q[row_index*TKN_Z+:TKN_Z] <=
            (enc_lambda_q[row_index*TKN_Z+:TKN_Z] & {TKN_Z{!enc_row_clear}}) ^
            (enc_rotated & {TKN_Z{enc_row_hit}});
      end
    end
  endgenerate

  // Sum every edge of the codeword into p0 as it is folded. The parity steps
  // that read p0 end before the next codeword's first fold.
  always @(posedge clk) begin
    if (enc_edge_valid_s1) begin
      enc_p0_q <= (enc_p0_q & {TKN_Z{!enc_edge_open_s1}}) ^ enc_rotated;
    end
  end

  // Select the row of the staircase step, row t - 1 for parity block t, as
  // an AND-OR over the decoded index
  integer row;
  always @(*) begin
    enc_lambda_sel = {TKN_Z{1'b0}};
    for (row = 0; row < TKN_ROWS - 1; row = row + 1) begin
      enc_lambda_sel = enc_lambda_sel | ({TKN_Z{enc_par_index == row[PAR_W-1:0] + 1'b1}} &
          enc_lambda_q[row*TKN_Z+:TKN_Z]);
    end
  end

  // Turn p0 by the constant parity shift
  generate
    if (PARITY_SHIFT == 0) begin : g_p0_straight
      assign enc_p0_turned = enc_p0_q;
    end else begin : g_p0_turn
      assign enc_p0_turned = {enc_p0_q[PARITY_SHIFT-1:0], enc_p0_q[TKN_Z-1:PARITY_SHIFT]};
    end
  endgenerate

  // Parity block t: p0, then p1 from p0, then the staircase on the previous
  // block, which is the column register until block t loads, with p0 added
  // once more at p8
  always @(*) begin
    if (enc_par_index == FIRST_PAR) begin
      enc_par_next = enc_p0_q;
    end else if (enc_par_index == SECOND_PAR) begin
      enc_par_next = enc_lambda_sel ^ enc_p0_turned;
    end else if (enc_par_index == MIDDLE_PAR) begin
      enc_par_next = enc_lambda_sel ^ enc_col_data ^ enc_p0_q;
    end else begin
      enc_par_next = enc_lambda_sel ^ enc_col_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_lambda_done_q <= 1'b0;
      enc_par_ready_q   <= 1'b0;
    end else begin
      enc_lambda_done_q <= enc_edge_last_s1;
      if (enc_lambda_done_q) begin
        enc_par_ready_q <= 1'b1;
      end else if (enc_par_take && enc_par_index == LAST_PAR) begin
        enc_par_ready_q <= 1'b0;
      end
    end
  end

  assign enc_par_ready = enc_par_ready_q;
  assign enc_par_data  = enc_par_next;

endmodule
