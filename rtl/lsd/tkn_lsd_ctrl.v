// Layered decoder schedule and control

module tkn_lsd_ctrl #(
    parameter V2C_DEPTH = 38,
    parameter COUNT_W   = 6
) (
    clk,
    rst_n,
    cbm_lsd_start,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    lsd_start,
    lsd_rd_issue_s0,
    lsd_rd_col_s0,
    lsd_rd_edge_s0,
    lsd_rd_check_s0,
    lsd_rd_msg_s2,
    lsd_rd_shift_s2,
    lsd_rd_pos_s1,
    lsd_rd_last_s2,
    lsd_rd_layer_s2,
    lsd_rd_iter1_s2,
    lsd_rd_valid_s3,
    lsd_rd_check_s3,
    lsd_rd_msg_s3,
    lsd_rd_push_s2,
    lsd_rd_first_s3,
    lsd_rd_last_s3,
    lsd_rd_pos_s3,
    lsd_rd_layer_s3,
    lsd_rd_set_s3,
    lsd_v2c_count,
    lsd_wr_pop_s0,
    lsd_wr_pos_s1,
    lsd_wr_set_s1,
    lsd_wr_valid_s3,
    lsd_wr_first_s3,
    lsd_wr_layer_s3,
    lsd_wr_col_s3,
    lsd_wr_shift_s3,
    lsd_wr_edge_s3,
    lsd_wr_set_s3,
    lsd_flags,
    lsd_rd_sat_s3,
    lsd_all_set_s3
);

  `include "tkn_defs.vh"
  `include "tkn_code.vh"

  localparam integer EDGE_W = TKN_CODE_EDGE_W;
  localparam integer LAYER_W = TKN_CODE_LAYER_W;
  localparam integer POS_W = TKN_CODE_DEG_W;
  localparam integer LAYERS = TKN_CODE_ROWS;
  localparam integer LAST_EDGE_INDEX = TKN_CODE_EDGES - 1;
  localparam integer LAST_LAYER_INDEX = TKN_CODE_ROWS - 1;
  localparam integer MAX_ITERS = TKN_LSD_MAX_ITERS;

  localparam [EDGE_W-1:0] FIRST_EDGE = {EDGE_W{1'b0}};
  localparam [EDGE_W-1:0] LAST_EDGE = LAST_EDGE_INDEX[EDGE_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];
  localparam [TKN_ITER_W-1:0] FIRST_ITER = {{(TKN_ITER_W - 1) {1'b0}}, 1'b1};
  localparam [TKN_ITER_W-1:0] LAST_ITER = MAX_ITERS[TKN_ITER_W-1:0];
  localparam [POS_W-1:0] FIRST_POS = {POS_W{1'b0}};
  localparam [COUNT_W-1:0] FIFO_FULL = V2C_DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [LAYERS-1:0] NO_LAYERS = {LAYERS{1'b0}};
  localparam [LAYERS-1:0] FIRST_LAYER_BIT = {{(LAYERS - 1) {1'b0}}, 1'b1};

  // Decoder states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_CHECK_LOAD = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_STOP = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire cbm_lsd_start;
  output wire lsd_cbm_done;
  output wire lsd_cbm_done_ok;
  output wire [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  output wire lsd_start;
  output wire lsd_rd_issue_s0;
  output wire [TKN_COL_W-1:0] lsd_rd_col_s0;
  output wire [EDGE_W-1:0] lsd_rd_edge_s0;
  output wire lsd_rd_check_s0;
  output wire lsd_rd_msg_s2;
  output wire [TKN_SHIFT_W-1:0] lsd_rd_shift_s2;
  output wire [POS_W-1:0] lsd_rd_pos_s1;
  output wire lsd_rd_last_s2;
  output wire [LAYER_W-1:0] lsd_rd_layer_s2;
  output wire lsd_rd_iter1_s2;
  output wire lsd_rd_valid_s3;
  output wire lsd_rd_check_s3;
  output wire lsd_rd_msg_s3;
  output wire lsd_rd_push_s2;
  output wire lsd_rd_first_s3;
  output wire lsd_rd_last_s3;
  output wire [POS_W-1:0] lsd_rd_pos_s3;
  output wire [LAYER_W-1:0] lsd_rd_layer_s3;
  output wire lsd_rd_set_s3;
  input wire [COUNT_W-1:0] lsd_v2c_count;
  output wire lsd_wr_pop_s0;
  output wire [POS_W-1:0] lsd_wr_pos_s1;
  output wire lsd_wr_set_s1;
  output wire lsd_wr_valid_s3;
  output wire lsd_wr_first_s3;
  output wire [LAYER_W-1:0] lsd_wr_layer_s3;
  output wire [TKN_COL_W-1:0] lsd_wr_col_s3;
  output wire [TKN_SHIFT_W-1:0] lsd_wr_shift_s3;
  output wire [EDGE_W-1:0] lsd_wr_edge_s3;
  output wire lsd_wr_set_s3;
  input wire [LAYERS-1:0] lsd_flags;
  input wire lsd_rd_sat_s3;
  input wire lsd_all_set_s3;

  // Lowest layer in a mask; the mask is never empty where the result is used
  function [LAYER_W-1:0] lowest_layer;
    input [LAYERS-1:0] mask;
    integer layer;
    begin
      lowest_layer = {LAYER_W{1'b0}};
      for (layer = LAYERS - 1; layer >= 0; layer = layer - 1) begin
        if (mask[layer]) begin
          lowest_layer = layer[LAYER_W-1:0];
        end
      end
    end
  endfunction

  function [EDGE_W-1:0] layer_start;
    input [LAYER_W-1:0] layer;
    begin
      layer_start = TKN_CODE_LAYER_START[layer*EDGE_W+:EDGE_W];
    end
  endfunction

  // Control
  reg [2:0] lsd_state_q;
  reg lsd_done_ok_q;
  reg [TKN_ITER_W-1:0] lsd_done_iters_q;
  reg [TKN_COLS-1:0] lsd_pending_q;
  reg [COUNT_W-1:0] lsd_used_q;
  reg [1:0] lsd_released_q;
  reg lsd_fin_set_q;
  reg [LAYERS-1:0] lsd_check_todo_q;

  // Read issue stage: the next circulant to read
  reg lsd_rd_valid_s0;
  reg [EDGE_W-1:0] lsd_rd_edge_q;
  reg [TKN_COL_W-1:0] lsd_rd_col_q;
  reg [TKN_SHIFT_W-1:0] lsd_rd_shift_s0;
  reg [LAYER_W-1:0] lsd_rd_layer_s0;
  reg [POS_W-1:0] lsd_rd_pos_s0;
  reg lsd_rd_last_s0;
  reg [TKN_ITER_W-1:0] lsd_rd_iter_s0;
  reg lsd_rd_check_q;
  reg lsd_rd_final_s0;

  // Read stage tags
  reg lsd_rd_valid_s1;
  reg lsd_rd_check_s1;
  reg lsd_rd_final_s1;
  reg [TKN_SHIFT_W-1:0] lsd_rd_shift_s1;
  reg [LAYER_W-1:0] lsd_rd_layer_s1;
  reg [POS_W-1:0] lsd_rd_pos_s1_q;
  reg lsd_rd_last_s1;
  reg lsd_rd_iter1_s1;
  reg lsd_rd_valid_s2_q;
  reg lsd_rd_check_s2_q;
  reg lsd_rd_final_s2;
  reg [TKN_SHIFT_W-1:0] lsd_rd_shift_s2_q;
  reg [LAYER_W-1:0] lsd_rd_layer_s2_q;
  reg [POS_W-1:0] lsd_rd_pos_s2_q;
  reg lsd_rd_last_s2_q;
  reg lsd_rd_iter1_s2_q;
  reg lsd_rd_msg_s2_q;
  reg lsd_rd_valid_s3_q;
  reg lsd_rd_check_s3_q;
  reg lsd_rd_final_s3;
  reg [LAYER_W-1:0] lsd_rd_layer_s3_q;
  reg [POS_W-1:0] lsd_rd_pos_s3_q;
  reg lsd_rd_last_s3_q;
  reg lsd_rd_first_s3_q;
  reg lsd_rd_msg_s3_q;

  // Write pop stage: the next message to take from the FIFO
  reg lsd_wr_valid_s0;
  reg [EDGE_W-1:0] lsd_wr_edge_s0;
  reg [TKN_COL_W-1:0] lsd_wr_col_s0;
  reg [TKN_SHIFT_W-1:0] lsd_wr_shift_s0;
  reg [LAYER_W-1:0] lsd_wr_layer_s0;
  reg [POS_W-1:0] lsd_wr_pos_s0;
  reg lsd_wr_last_s0;
  reg [TKN_ITER_W-1:0] lsd_wr_iter_s0;
  reg lsd_wr_set_s0;

  // Write stage tags
  reg lsd_wr_valid_s1;
  reg [EDGE_W-1:0] lsd_wr_edge_s1;
  reg [TKN_COL_W-1:0] lsd_wr_col_s1;
  reg [TKN_SHIFT_W-1:0] lsd_wr_shift_s1;
  reg [LAYER_W-1:0] lsd_wr_layer_s1;
  reg [POS_W-1:0] lsd_wr_pos_s1_q;
  reg lsd_wr_last_s1;
  reg [TKN_ITER_W-1:0] lsd_wr_iter_s1;
  reg lsd_wr_set_s1_q;
  reg lsd_wr_valid_s2_q;
  reg [EDGE_W-1:0] lsd_wr_edge_s2;
  reg [TKN_COL_W-1:0] lsd_wr_col_s2;
  reg [TKN_SHIFT_W-1:0] lsd_wr_shift_s2;
  reg [LAYER_W-1:0] lsd_wr_layer_s2;
  reg [POS_W-1:0] lsd_wr_pos_s2_q;
  reg lsd_wr_last_s2;
  reg [TKN_ITER_W-1:0] lsd_wr_iter_s2;
  reg lsd_wr_set_s2_q;
  reg lsd_wr_valid_s3_q;
  reg [EDGE_W-1:0] lsd_wr_edge_s3_q;
  reg [TKN_COL_W-1:0] lsd_wr_col_s3_q;
  reg [TKN_SHIFT_W-1:0] lsd_wr_shift_s3_q;
  reg [LAYER_W-1:0] lsd_wr_layer_s3_q;
  reg lsd_wr_first_s3_q;
  reg lsd_wr_last_s3;
  reg [TKN_ITER_W-1:0] lsd_wr_iter_s3;
  reg lsd_wr_set_s3_q;
  reg lsd_wr_valid_s4;
  reg [TKN_COL_W-1:0] lsd_wr_col_s4;

  wire lsd_reading;
  wire lsd_stall_wait;
  wire lsd_stall_full;
  wire lsd_rd_issue;
  wire lsd_rd_msg_issue;
  wire lsd_rd_final_read;
  wire lsd_layer_done_s3;
  wire lsd_success;
  wire lsd_enter_check;
  wire lsd_check_end;
  wire lsd_check_fail;
  wire lsd_check_pass;
  wire lsd_kill;
  wire lsd_release;
  wire lsd_pop;
  wire lsd_wr_final_pop;
  wire [LAYERS-1:0] lsd_check_pick;
  wire [LAYER_W-1:0] lsd_check_layer;
  wire [LAYERS-1:0] lsd_check_rest;
  wire [EDGE_W-1:0] lsd_rd_next_edge;
  wire [TKN_COL_W-1:0] lsd_rd_next_col;
  wire [TKN_SHIFT_W-1:0] lsd_rd_next_shift;
  wire [LAYER_W-1:0] lsd_rd_next_layer;
  wire [POS_W-1:0] lsd_rd_next_pos;
  wire lsd_rd_next_last;
  wire [EDGE_W-1:0] lsd_wr_next_edge;
  wire [TKN_COL_W-1:0] lsd_wr_next_col;
  wire [TKN_SHIFT_W-1:0] lsd_wr_next_shift;
  wire [LAYER_W-1:0] lsd_wr_next_layer;
  wire [POS_W-1:0] lsd_wr_next_pos;
  wire lsd_wr_next_last;
  wire [COUNT_W-1:0] lsd_used_next;

  integer col;

  // Accept a start only while idle
  assign lsd_start = cbm_lsd_start && (lsd_state_q == ST_IDLE);
  assign lsd_reading = (lsd_state_q == ST_RUN) || (lsd_state_q == ST_CHECK);

  // Stall a read while its column waits for a write, or while the FIFO has no room
  assign lsd_stall_wait = lsd_pending_q[lsd_rd_col_q];
  assign lsd_stall_full = !lsd_rd_check_q && (lsd_used_q == FIFO_FULL);
  assign lsd_rd_issue = lsd_reading && lsd_rd_valid_s0 && !lsd_stall_wait && !lsd_stall_full;
  assign lsd_rd_msg_issue = lsd_rd_issue && !lsd_rd_check_q;
  assign lsd_rd_final_read = lsd_rd_check_q ? (lsd_rd_last_s0 && lsd_rd_final_s0) :
      (lsd_rd_edge_q == LAST_EDGE && lsd_rd_iter_s0 == LAST_ITER);

  // Decide the end of a layer after its last write, and of a checked layer after its last read
  assign lsd_layer_done_s3 = (lsd_state_q == ST_RUN) && lsd_wr_valid_s3_q && lsd_wr_last_s3;
  assign lsd_success = lsd_layer_done_s3 && lsd_all_set_s3;
  assign lsd_enter_check = lsd_layer_done_s3 && !lsd_all_set_s3 &&
      (lsd_wr_layer_s3_q == LAST_LAYER) && (lsd_wr_iter_s3 == LAST_ITER);
  assign lsd_check_end = (lsd_state_q == ST_CHECK) && lsd_rd_valid_s3_q && lsd_rd_last_s3_q;
  assign lsd_check_fail = lsd_check_end && !lsd_rd_sat_s3;
  assign lsd_check_pass = lsd_check_end && lsd_rd_sat_s3 && lsd_rd_final_s3;
  assign lsd_kill = lsd_success || lsd_check_fail || lsd_check_pass;

  // Sequence the decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_state_q <= ST_IDLE;
      lsd_done_ok_q <= 1'b0;
      lsd_done_iters_q <= {TKN_ITER_W{1'b0}};
    end else begin
      case (lsd_state_q)
        ST_IDLE: begin
          if (lsd_start) begin
            lsd_state_q <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (lsd_success) begin
            lsd_state_q <= ST_STOP;
            lsd_done_ok_q <= 1'b1;
            lsd_done_iters_q <= lsd_wr_iter_s3;
          end else if (lsd_enter_check) begin
            lsd_state_q <= ST_CHECK_LOAD;
          end
        end

        // The last write of iteration 20 lands while the check pass loads its
        // first circulant; the scoreboard holds a read of that column
        ST_CHECK_LOAD: begin
          lsd_state_q <= ST_CHECK;
        end

        ST_CHECK: begin
          if (lsd_check_fail || lsd_check_pass) begin
            lsd_state_q <= ST_STOP;
            lsd_done_ok_q <= lsd_check_pass;
            lsd_done_iters_q <= LAST_ITER;
          end
        end

        ST_STOP: begin
          if (!lsd_wr_valid_s4) begin
            lsd_state_q <= ST_DONE;
          end
        end

        default: begin
          lsd_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign lsd_cbm_done = (lsd_state_q == ST_DONE);
  assign lsd_cbm_done_ok = lsd_done_ok_q;
  assign lsd_cbm_done_iters = lsd_done_iters_q;

  // Pick the layers of the check pass: those whose flag is clear after iteration 20
  assign lsd_check_pick = (lsd_state_q == ST_CHECK_LOAD) ? ~lsd_flags : lsd_check_todo_q;
  assign lsd_check_layer = lowest_layer(lsd_check_pick);
  assign lsd_check_rest = lsd_check_pick & ~(FIRST_LAYER_BIT << lsd_check_layer);

  // Find the next circulant to read
  assign lsd_rd_next_edge = lsd_start ? FIRST_EDGE :
      (lsd_state_q == ST_CHECK_LOAD || (lsd_rd_check_q && lsd_rd_last_s0)) ?
      layer_start(
      lsd_check_layer
  ) : (lsd_rd_edge_q == LAST_EDGE) ? FIRST_EDGE : lsd_rd_edge_q + 1'b1;

  tkn_lsd_table u_rd_table (
      .lsd_edge      (lsd_rd_next_edge),
      .lsd_edge_col  (lsd_rd_next_col),
      .lsd_edge_shift(lsd_rd_next_shift),
      .lsd_edge_layer(lsd_rd_next_layer),
      .lsd_edge_pos  (lsd_rd_next_pos),
      .lsd_edge_last (lsd_rd_next_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_rd_valid_s0 <= 1'b0;
      lsd_rd_edge_q <= FIRST_EDGE;
      lsd_rd_col_q <= {TKN_COL_W{1'b0}};
      lsd_rd_shift_s0 <= {TKN_SHIFT_W{1'b0}};
      lsd_rd_layer_s0 <= {LAYER_W{1'b0}};
      lsd_rd_pos_s0 <= FIRST_POS;
      lsd_rd_last_s0 <= 1'b0;
      lsd_rd_iter_s0 <= FIRST_ITER;
      lsd_rd_check_q <= 1'b0;
      lsd_rd_final_s0 <= 1'b0;
      lsd_check_todo_q <= NO_LAYERS;
    end else begin
      if (lsd_start || lsd_state_q == ST_CHECK_LOAD ||
          (lsd_rd_issue && !lsd_rd_final_read && !lsd_kill)) begin
        lsd_rd_valid_s0 <= 1'b1;
        lsd_rd_edge_q <= lsd_rd_next_edge;
        lsd_rd_col_q <= lsd_rd_next_col;
        lsd_rd_shift_s0 <= lsd_rd_next_shift;
        lsd_rd_layer_s0 <= lsd_rd_next_layer;
        lsd_rd_pos_s0 <= lsd_rd_next_pos;
        lsd_rd_last_s0 <= lsd_rd_next_last;
      end else if (lsd_rd_issue || lsd_kill) begin
        lsd_rd_valid_s0 <= 1'b0;
      end

      // Count iterations, then switch to the check pass
      if (lsd_start) begin
        lsd_rd_iter_s0  <= FIRST_ITER;
        lsd_rd_check_q  <= 1'b0;
        lsd_rd_final_s0 <= 1'b0;
      end else if (lsd_state_q == ST_CHECK_LOAD) begin
        lsd_rd_check_q   <= 1'b1;
        lsd_rd_final_s0  <= (lsd_check_rest == NO_LAYERS);
        lsd_check_todo_q <= lsd_check_rest;
      end else if (lsd_rd_issue) begin
        if (!lsd_rd_check_q && lsd_rd_edge_q == LAST_EDGE) begin
          lsd_rd_iter_s0 <= lsd_rd_iter_s0 + 1'b1;
        end
        if (lsd_rd_check_q && lsd_rd_last_s0) begin
          lsd_rd_final_s0  <= (lsd_check_rest == NO_LAYERS);
          lsd_check_todo_q <= lsd_check_rest;
        end
      end
    end
  end

  // Carry the read tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_rd_valid_s1 <= 1'b0;
      lsd_rd_check_s1 <= 1'b0;
      lsd_rd_final_s1 <= 1'b0;
      lsd_rd_shift_s1 <= {TKN_SHIFT_W{1'b0}};
      lsd_rd_layer_s1 <= {LAYER_W{1'b0}};
      lsd_rd_pos_s1_q <= FIRST_POS;
      lsd_rd_last_s1 <= 1'b0;
      lsd_rd_iter1_s1 <= 1'b0;
      lsd_rd_valid_s2_q <= 1'b0;
      lsd_rd_check_s2_q <= 1'b0;
      lsd_rd_final_s2 <= 1'b0;
      lsd_rd_shift_s2_q <= {TKN_SHIFT_W{1'b0}};
      lsd_rd_layer_s2_q <= {LAYER_W{1'b0}};
      lsd_rd_pos_s2_q <= FIRST_POS;
      lsd_rd_last_s2_q <= 1'b0;
      lsd_rd_iter1_s2_q <= 1'b0;
      lsd_rd_msg_s2_q <= 1'b0;
      lsd_rd_valid_s3_q <= 1'b0;
      lsd_rd_check_s3_q <= 1'b0;
      lsd_rd_final_s3 <= 1'b0;
      lsd_rd_layer_s3_q <= {LAYER_W{1'b0}};
      lsd_rd_pos_s3_q <= FIRST_POS;
      lsd_rd_last_s3_q <= 1'b0;
      lsd_rd_first_s3_q <= 1'b0;
      lsd_rd_msg_s3_q <= 1'b0;
    end else begin
      lsd_rd_valid_s1 <= lsd_rd_issue && !lsd_kill;
      lsd_rd_check_s1 <= lsd_rd_check_q;
      lsd_rd_final_s1 <= lsd_rd_final_s0;
      lsd_rd_shift_s1 <= lsd_rd_shift_s0;
      lsd_rd_layer_s1 <= lsd_rd_layer_s0;
      lsd_rd_pos_s1_q <= lsd_rd_pos_s0;
      lsd_rd_last_s1 <= lsd_rd_last_s0;
      lsd_rd_iter1_s1 <= (lsd_rd_iter_s0 == FIRST_ITER);
      lsd_rd_valid_s2_q <= lsd_rd_valid_s1 && !lsd_kill;
      lsd_rd_check_s2_q <= lsd_rd_check_s1;
      lsd_rd_final_s2 <= lsd_rd_final_s1;
      lsd_rd_shift_s2_q <= lsd_rd_shift_s1;
      lsd_rd_layer_s2_q <= lsd_rd_layer_s1;
      lsd_rd_pos_s2_q <= lsd_rd_pos_s1_q;
      lsd_rd_last_s2_q <= lsd_rd_last_s1;
      lsd_rd_iter1_s2_q <= lsd_rd_iter1_s1;
      lsd_rd_msg_s2_q <= lsd_rd_valid_s1 && !lsd_rd_check_s1 && !lsd_kill;
      lsd_rd_valid_s3_q <= lsd_rd_valid_s2_q && !lsd_kill;
      lsd_rd_check_s3_q <= lsd_rd_check_s2_q;
      lsd_rd_final_s3 <= lsd_rd_final_s2;
      lsd_rd_layer_s3_q <= lsd_rd_layer_s2_q;
      lsd_rd_pos_s3_q <= lsd_rd_pos_s2_q;
      lsd_rd_last_s3_q <= lsd_rd_last_s2_q;
      lsd_rd_first_s3_q <= (lsd_rd_pos_s2_q == FIRST_POS);
      lsd_rd_msg_s3_q <= lsd_rd_push_s2;
    end
  end

  // Pass a message read on to stage 3 unless a stop drops it
  assign lsd_rd_push_s2 = lsd_rd_msg_s2_q && !lsd_kill;

  // Alternate the finished-layer sets of the check lanes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_fin_set_q <= 1'b0;
    end else if (lsd_start) begin
      lsd_fin_set_q <= 1'b0;
    end else if (lsd_rd_msg_s3_q && lsd_rd_last_s3_q) begin
      lsd_fin_set_q <= !lsd_fin_set_q;
    end
  end

  // Count messages issued and not yet popped, and layers ready for their write phase
  //
  // A layer may start its write phase once its last circulant has reached
  // stage 2, because its check lanes finish one cycle later and the first
  // message popped now reaches them two cycles later.
  assign lsd_release = lsd_rd_msg_s2_q && lsd_rd_last_s2_q;
  assign lsd_pop = (lsd_state_q == ST_RUN) && lsd_wr_valid_s0 &&
      (lsd_released_q != 2'd0 || lsd_release) && (lsd_v2c_count != COUNT_ZERO);
  assign lsd_wr_final_pop = (lsd_wr_edge_s0 == LAST_EDGE) && (lsd_wr_iter_s0 == LAST_ITER);
  assign lsd_used_next = lsd_used_q + (lsd_rd_msg_issue ? COUNT_ONE : COUNT_ZERO) -
      (lsd_pop ? COUNT_ONE : COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_used_q <= COUNT_ZERO;
      lsd_released_q <= 2'd0;
    end else if (lsd_start) begin
      lsd_used_q <= COUNT_ZERO;
      lsd_released_q <= 2'd0;
    end else begin
      lsd_used_q <= lsd_used_next;
      if (lsd_release && !(lsd_pop && lsd_wr_last_s0)) begin
        lsd_released_q <= lsd_released_q + 2'd1;
      end else if (!lsd_release && lsd_pop && lsd_wr_last_s0) begin
        lsd_released_q <= lsd_released_q - 2'd1;
      end
    end
  end

  // Mark a column from its read until its write lands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_pending_q <= {TKN_COLS{1'b0}};
    end else if (lsd_start) begin
      lsd_pending_q <= {TKN_COLS{1'b0}};
    end else begin
      for (col = 0; col < TKN_COLS; col = col + 1) begin
        if (lsd_rd_msg_issue && lsd_rd_col_q == col[TKN_COL_W-1:0]) begin
          lsd_pending_q[col] <= 1'b1;
        end else if (lsd_wr_valid_s4 && lsd_wr_col_s4 == col[TKN_COL_W-1:0]) begin
          lsd_pending_q[col] <= 1'b0;
        end
      end
    end
  end

  // Find the next message to write back
  assign lsd_wr_next_edge = (lsd_start || lsd_wr_edge_s0 == LAST_EDGE) ? FIRST_EDGE :
      lsd_wr_edge_s0 + 1'b1;

  tkn_lsd_table u_wr_table (
      .lsd_edge      (lsd_wr_next_edge),
      .lsd_edge_col  (lsd_wr_next_col),
      .lsd_edge_shift(lsd_wr_next_shift),
      .lsd_edge_layer(lsd_wr_next_layer),
      .lsd_edge_pos  (lsd_wr_next_pos),
      .lsd_edge_last (lsd_wr_next_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_wr_valid_s0 <= 1'b0;
      lsd_wr_edge_s0  <= FIRST_EDGE;
      lsd_wr_col_s0   <= {TKN_COL_W{1'b0}};
      lsd_wr_shift_s0 <= {TKN_SHIFT_W{1'b0}};
      lsd_wr_layer_s0 <= {LAYER_W{1'b0}};
      lsd_wr_pos_s0   <= FIRST_POS;
      lsd_wr_last_s0  <= 1'b0;
      lsd_wr_iter_s0  <= FIRST_ITER;
      lsd_wr_set_s0   <= 1'b0;
    end else begin
      if (lsd_start || (lsd_pop && !lsd_wr_final_pop && !lsd_kill)) begin
        lsd_wr_valid_s0 <= 1'b1;
        lsd_wr_edge_s0  <= lsd_wr_next_edge;
        lsd_wr_col_s0   <= lsd_wr_next_col;
        lsd_wr_shift_s0 <= lsd_wr_next_shift;
        lsd_wr_layer_s0 <= lsd_wr_next_layer;
        lsd_wr_pos_s0   <= lsd_wr_next_pos;
        lsd_wr_last_s0  <= lsd_wr_next_last;
      end else if (lsd_pop || lsd_kill) begin
        lsd_wr_valid_s0 <= 1'b0;
      end

      if (lsd_start) begin
        lsd_wr_iter_s0 <= FIRST_ITER;
        lsd_wr_set_s0  <= 1'b0;
      end else if (lsd_pop) begin
        if (lsd_wr_edge_s0 == LAST_EDGE) begin
          lsd_wr_iter_s0 <= lsd_wr_iter_s0 + 1'b1;
        end
        if (lsd_wr_last_s0) begin
          lsd_wr_set_s0 <= !lsd_wr_set_s0;
        end
      end
    end
  end

  // Carry the write tags; a stop drops every write behind the layer that ended
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsd_wr_valid_s1 <= 1'b0;
      lsd_wr_edge_s1 <= FIRST_EDGE;
      lsd_wr_col_s1 <= {TKN_COL_W{1'b0}};
      lsd_wr_shift_s1 <= {TKN_SHIFT_W{1'b0}};
      lsd_wr_layer_s1 <= {LAYER_W{1'b0}};
      lsd_wr_pos_s1_q <= FIRST_POS;
      lsd_wr_last_s1 <= 1'b0;
      lsd_wr_iter_s1 <= FIRST_ITER;
      lsd_wr_set_s1_q <= 1'b0;
      lsd_wr_valid_s2_q <= 1'b0;
      lsd_wr_edge_s2 <= FIRST_EDGE;
      lsd_wr_col_s2 <= {TKN_COL_W{1'b0}};
      lsd_wr_shift_s2 <= {TKN_SHIFT_W{1'b0}};
      lsd_wr_layer_s2 <= {LAYER_W{1'b0}};
      lsd_wr_pos_s2_q <= FIRST_POS;
      lsd_wr_last_s2 <= 1'b0;
      lsd_wr_iter_s2 <= FIRST_ITER;
      lsd_wr_set_s2_q <= 1'b0;
      lsd_wr_valid_s3_q <= 1'b0;
      lsd_wr_edge_s3_q <= FIRST_EDGE;
      lsd_wr_col_s3_q <= {TKN_COL_W{1'b0}};
      lsd_wr_shift_s3_q <= {TKN_SHIFT_W{1'b0}};
      lsd_wr_layer_s3_q <= {LAYER_W{1'b0}};
      lsd_wr_first_s3_q <= 1'b0;
      lsd_wr_last_s3 <= 1'b0;
      lsd_wr_iter_s3 <= FIRST_ITER;
      lsd_wr_set_s3_q <= 1'b0;
      lsd_wr_valid_s4 <= 1'b0;
      lsd_wr_col_s4 <= {TKN_COL_W{1'b0}};
    end else begin
      lsd_wr_valid_s1 <= lsd_pop && !lsd_kill;
      lsd_wr_edge_s1 <= lsd_wr_edge_s0;
      lsd_wr_col_s1 <= lsd_wr_col_s0;
      lsd_wr_shift_s1 <= lsd_wr_shift_s0;
      lsd_wr_layer_s1 <= lsd_wr_layer_s0;
      lsd_wr_pos_s1_q <= lsd_wr_pos_s0;
      lsd_wr_last_s1 <= lsd_wr_last_s0;
      lsd_wr_iter_s1 <= lsd_wr_iter_s0;
      lsd_wr_set_s1_q <= lsd_wr_set_s0;
      lsd_wr_valid_s2_q <= lsd_wr_valid_s1 && !lsd_kill;
      lsd_wr_edge_s2 <= lsd_wr_edge_s1;
      lsd_wr_col_s2 <= lsd_wr_col_s1;
      lsd_wr_shift_s2 <= lsd_wr_shift_s1;
      lsd_wr_layer_s2 <= lsd_wr_layer_s1;
      lsd_wr_pos_s2_q <= lsd_wr_pos_s1_q;
      lsd_wr_last_s2 <= lsd_wr_last_s1;
      lsd_wr_iter_s2 <= lsd_wr_iter_s1;
      lsd_wr_set_s2_q <= lsd_wr_set_s1_q;
      lsd_wr_valid_s3_q <= lsd_wr_valid_s2_q && !lsd_kill;
      lsd_wr_edge_s3_q <= lsd_wr_edge_s2;
      lsd_wr_col_s3_q <= lsd_wr_col_s2;
      lsd_wr_shift_s3_q <= lsd_wr_shift_s2;
      lsd_wr_layer_s3_q <= lsd_wr_layer_s2;
      lsd_wr_first_s3_q <= (lsd_wr_pos_s2_q == FIRST_POS);
      lsd_wr_last_s3 <= lsd_wr_last_s2;
      lsd_wr_iter_s3 <= lsd_wr_iter_s2;
      lsd_wr_set_s3_q <= lsd_wr_set_s2_q;
      lsd_wr_valid_s4 <= lsd_wr_valid_s3_q;
      lsd_wr_col_s4 <= lsd_wr_col_s3_q;
    end
  end

  // Outputs
  assign lsd_rd_issue_s0 = lsd_rd_issue;
  assign lsd_rd_col_s0   = lsd_rd_col_q;
  assign lsd_rd_edge_s0  = lsd_rd_edge_q;
  assign lsd_rd_check_s0 = lsd_rd_check_q;
  assign lsd_rd_msg_s2   = lsd_rd_msg_s2_q;
  assign lsd_rd_shift_s2 = lsd_rd_shift_s2_q;
  assign lsd_rd_pos_s1   = lsd_rd_pos_s1_q;
  assign lsd_rd_last_s2  = lsd_rd_last_s2_q;
  assign lsd_rd_layer_s2 = lsd_rd_layer_s2_q;
  assign lsd_rd_iter1_s2 = lsd_rd_iter1_s2_q;
  assign lsd_rd_valid_s3 = lsd_rd_valid_s3_q;
  assign lsd_rd_check_s3 = lsd_rd_check_s3_q;
  assign lsd_rd_first_s3 = lsd_rd_first_s3_q;
  assign lsd_rd_msg_s3   = lsd_rd_msg_s3_q;
  assign lsd_rd_last_s3  = lsd_rd_last_s3_q;
  assign lsd_rd_pos_s3   = lsd_rd_pos_s3_q;
  assign lsd_rd_layer_s3 = lsd_rd_layer_s3_q;
  assign lsd_rd_set_s3   = lsd_fin_set_q;
  assign lsd_wr_pop_s0   = lsd_pop;
  assign lsd_wr_pos_s1   = lsd_wr_pos_s1_q;
  assign lsd_wr_set_s1   = lsd_wr_set_s1_q;
  assign lsd_wr_valid_s3 = lsd_wr_valid_s3_q;
  assign lsd_wr_first_s3 = lsd_wr_first_s3_q;
  assign lsd_wr_layer_s3 = lsd_wr_layer_s3_q;
  assign lsd_wr_col_s3   = lsd_wr_col_s3_q;
  assign lsd_wr_shift_s3 = lsd_wr_shift_s3_q;
  assign lsd_wr_edge_s3  = lsd_wr_edge_s3_q;
  assign lsd_wr_set_s3   = lsd_wr_set_s3_q;

endmodule
