// Encoder parity accumulation and staircase
module tkn_enc_par (
    clk,
    rst_n,
    fold_start,
    fold_col,
    col_data,
    par_take,
    par_index,
    par_ready,
    par_data
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer ROW_W = TKN_CODE_ROW_W;
  localparam integer EDGES = TKN_CODE_MAX_COL_DEG;
  localparam integer STEP_W = 2;
  localparam integer LAST_STEP_INDEX = EDGES - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];
  localparam integer PAR_W = 4;
  localparam integer LAST_INFO_INDEX = TKN_INFO_COLS - 1;
  localparam [TKN_COL_W-1:0] LAST_INFO_COL = LAST_INFO_INDEX[TKN_COL_W-1:0];
  localparam integer LAST_PAR_INDEX = TKN_ROWS - 1;
  localparam [PAR_W-1:0] LAST_PAR = LAST_PAR_INDEX[PAR_W-1:0];
  localparam [PAR_W-1:0] FIRST_PAR = {PAR_W{1'b0}};
  localparam [PAR_W-1:0] MIDDLE_PAR = 4'd7;
  localparam [TKN_SHIFT_W-1:0] PARITY_SHIFT = TKN_CODE_PARITY_SHIFT[TKN_SHIFT_W-1:0];

  // Edge fields
  localparam integer E_ROW = 0;
  localparam integer E_SHIFT = ROW_W;
  localparam integer E_FIRST = ROW_W + TKN_SHIFT_W;
  localparam integer E_VALID = E_FIRST + 1;
  localparam integer EDGE_W = E_VALID + 1;

  input wire clk;
  input wire rst_n;
  input wire fold_start;
  input wire [TKN_COL_W-1:0] fold_col;
  input wire [TKN_Z-1:0] col_data;
  input wire par_take;
  input wire [PAR_W-1:0] par_index;
  output wire par_ready;
  output wire [TKN_Z-1:0] par_data;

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
  reg enc_edge_last_s1;

  reg enc_rot_valid_s2;
  reg [ROW_W-1:0] enc_rot_row_s2;
  reg enc_rot_first_s2;
  reg enc_rot_last_s2;
  reg [TKN_Z-1:0] enc_rot_data_s2;

  reg [TKN_SYN_BITS-1:0] enc_lambda_q;
  reg enc_lambda_done_q;
  reg enc_par_ready_q;
  reg [TKN_Z-1:0] enc_par_q;
  reg [TKN_Z-1:0] enc_p0_q;

  reg [TKN_Z-1:0] enc_lambda_sum;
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
    end else if (fold_start) begin
      enc_fold_active_q <= 1'b1;
      enc_fold_col_q    <= fold_col;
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
    end else begin
      enc_edge_valid_s1 <= enc_fold_active_q && enc_edge[E_VALID];
      enc_edge_last_s1 <= enc_fold_active_q && (enc_fold_step_q == LAST_STEP) &&
          (enc_fold_col_q == LAST_INFO_COL);
      if (enc_fold_active_q) begin
        enc_edge_row_s1   <= enc_edge[E_ROW+:ROW_W];
        enc_edge_shift_s1 <= enc_edge[E_SHIFT+:TKN_SHIFT_W];
        enc_edge_first_s1 <= enc_edge[E_FIRST];
      end
    end
  end

  // Rotate the column into the frame of the row
  tkn_rot #(
      .WIDTH  (TKN_Z),
      .SHIFT_W(TKN_SHIFT_W)
  ) u_rot (
      .in   (col_data),
      .shift(enc_edge_shift_s1),
      .out  (enc_rotated)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_rot_valid_s2 <= 1'b0;
      enc_rot_last_s2  <= 1'b0;
      enc_rot_row_s2   <= {ROW_W{1'b0}};
      enc_rot_first_s2 <= 1'b0;
    end else begin
      enc_rot_valid_s2 <= enc_edge_valid_s1;
      enc_rot_last_s2  <= enc_edge_last_s1;
      if (enc_edge_valid_s1) begin
        enc_rot_row_s2   <= enc_edge_row_s1;
        enc_rot_first_s2 <= enc_edge_first_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_edge_valid_s1) begin
      enc_rot_data_s2 <= enc_rotated;
    end
  end

  // Add the rotated column into its row
  genvar row_index;
  generate
    for (row_index = 0; row_index < TKN_ROWS; row_index = row_index + 1) begin : g_row
      always @(posedge clk) begin
        if (enc_rot_valid_s2 && enc_rot_row_s2 == row_index) begin
          enc_lambda_q[row_index*TKN_Z+:TKN_Z] <= enc_rot_first_s2 ? enc_rot_data_s2 :
              (enc_lambda_q[row_index*TKN_Z+:TKN_Z] ^ enc_rot_data_s2);
        end
      end
    end
  endgenerate

  // Sum every row for p0 and select the row of the next staircase step
  integer row;
  always @(*) begin
    enc_lambda_sum = {TKN_Z{1'b0}};
    enc_lambda_sel = {TKN_Z{1'b0}};
    for (row = 0; row < TKN_ROWS; row = row + 1) begin
      enc_lambda_sum = enc_lambda_sum ^ enc_lambda_q[row*TKN_Z+:TKN_Z];
      if (par_index == row[PAR_W-1:0]) begin
        enc_lambda_sel = enc_lambda_q[row*TKN_Z+:TKN_Z];
      end
    end
  end

  tkn_rot #(
      .WIDTH  (TKN_Z),
      .SHIFT_W(TKN_SHIFT_W)
  ) u_p0_rot (
      .in   (enc_p0_q),
      .shift(PARITY_SHIFT),
      .out  (enc_p0_turned)
  );

  // Next parity block: p1 from p0, then the staircase with p0 added once more at p8
  always @(*) begin
    if (par_index == FIRST_PAR) begin
      enc_par_next = enc_lambda_sel ^ enc_p0_turned;
    end else if (par_index == MIDDLE_PAR) begin
      enc_par_next = enc_lambda_sel ^ enc_par_q ^ enc_p0_q;
    end else begin
      enc_par_next = enc_lambda_sel ^ enc_par_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_lambda_done_q <= 1'b0;
      enc_par_ready_q   <= 1'b0;
    end else begin
      enc_lambda_done_q <= enc_rot_last_s2;
      if (enc_lambda_done_q) begin
        enc_par_ready_q <= 1'b1;
      end else if (par_take && par_index == LAST_PAR) begin
        enc_par_ready_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_lambda_done_q) begin
      enc_par_q <= enc_lambda_sum;
      enc_p0_q  <= enc_lambda_sum;
    end else if (par_take) begin
      enc_par_q <= enc_par_next;
    end
  end

  assign par_ready = enc_par_ready_q;
  assign par_data  = enc_par_q;

endmodule
