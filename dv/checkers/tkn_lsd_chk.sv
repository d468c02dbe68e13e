// Layered decoder checker

module tkn_lsd_chk #(
    parameter int COLS = 145,
    parameter int LAYERS = 15,
    parameter int V2C_DEPTH = 38,
    parameter int MAX_ITERS = 20,
    parameter int ITER_CYCLES_MAX = 700
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       2:0] cbm_sws_owner,
    input logic              cbm_lsd_start,
    input logic              lsd_cbm_done,
    input logic              lsd_cbm_done_ok,
    input logic [       4:0] lsd_cbm_done_iters,
    input logic [       2:0] state,
    input logic              reading,
    input logic              rd_valid_s0,
    input logic              rd_issue,
    input logic              rd_check,
    input logic [       7:0] rd_col,
    input logic [       9:0] rd_edge,
    input logic              stall_wait,
    input logic              stall_full,
    input logic              rd_msg_s1,
    input logic              rd_msg_s2,
    input logic              rd_msg_s3,
    input logic              fin_event,
    input logic              fin_set,
    input logic              wr_valid_s2,
    input logic              wr_last_s2,
    input logic              wr_set_s2,
    input logic              wr_pop,
    input logic [       5:0] used,
    input logic [       5:0] v2c_count,
    input logic              v2c_push,
    input logic [       1:0] released,
    input logic [  COLS-1:0] pending,
    input logic              app_wr_en,
    input logic [       7:0] app_wr_col,
    input logic [LAYERS-1:0] flags
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_RUN = 3'd1;
  localparam logic [2:0] OWN_DECODE = 3'd2;
  localparam int DECODE_BOUND = MAX_ITERS * ITER_CYCLES_MAX + 1200;

  // Random initial state is cleared at the first clock edge in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Track the decode from start to done
  logic outstanding;
  int busy_cycles;
  logic [COLS-1:0] in_flight;
  int fin_count;
  int fin_tag[2];
  int wr_layer_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      busy_cycles <= 0;
      in_flight <= '0;
      fin_count <= 0;
      fin_tag <= '{-1, -1};
      wr_layer_count <= 0;
    end else begin
      if (cbm_lsd_start && state == ST_IDLE) begin
        outstanding <= 1'b1;
        busy_cycles <= 0;
        in_flight <= '0;
        fin_count <= 0;
        fin_tag <= '{-1, -1};
        wr_layer_count <= 0;
      end else begin
        if (lsd_cbm_done) outstanding <= 1'b0;
        if (state != ST_IDLE) busy_cycles <= busy_cycles + 1;

        // A column is in flight from a message read to the write of its new value
        for (int c = 0; c < COLS; c++) begin
          if (rd_issue && !rd_check && int'(rd_col) == c) in_flight[c] <= 1'b1;
          else if (app_wr_en && cbm_sws_owner == OWN_DECODE && int'(app_wr_col) == c)
            in_flight[c] <= 1'b0;
        end

        // Number the finished layers and the layers written back
        if (fin_event) begin
          fin_tag[fin_set] <= fin_count;
          fin_count <= fin_count + 1;
        end
        if (wr_valid_s2 && wr_last_s2) wr_layer_count <= wr_layer_count + 1;
      end
    end
  end

  // Start and done handshake
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_lsd_start |-> state == ST_IDLE && !outstanding)
  else $error("tkn_lsd_chk: start while a decode runs");

  a_start_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_lsd_start |-> cbm_sws_owner == OWN_DECODE)
  else $error("tkn_lsd_chk: start without the soft working set in DECODE");

  a_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_IDLE |-> cbm_sws_owner == OWN_DECODE)
  else $error("tkn_lsd_chk: soft working set left DECODE during a decode");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) lsd_cbm_done |-> outstanding)
  else $error("tkn_lsd_chk: done without a start");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) lsd_cbm_done |=> !lsd_cbm_done)
  else $error("tkn_lsd_chk: done longer than one cycle");

  a_done_iters :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done |-> lsd_cbm_done_iters >= 5'd1 && int'(lsd_cbm_done_iters) <= MAX_ITERS)
  else $error("tkn_lsd_chk: iteration count %0d out of range", lsd_cbm_done_iters);

  a_fail_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done && !lsd_cbm_done_ok |-> int'(lsd_cbm_done_iters) == MAX_ITERS)
  else $error("tkn_lsd_chk: failure before iteration %0d", MAX_ITERS);

  a_decode_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < DECODE_BOUND)
  else $error("tkn_lsd_chk: decode longer than %0d cycles", DECODE_BOUND);

  // V2C FIFO occupancy
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(v2c_count) <= V2C_DEPTH)
  else $error("tkn_lsd_chk: FIFO holds %0d messages", v2c_count);

  a_fifo_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) v2c_push |-> int'(v2c_count) < V2C_DEPTH)
  else $error("tkn_lsd_chk: push into a full FIFO");

  a_fifo_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pop |-> v2c_count != '0)
  else $error("tkn_lsd_chk: pop from an empty FIFO");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= V2C_DEPTH)
  else $error("tkn_lsd_chk: %0d messages issued and not popped", used);

  a_credit_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_RUN |-> int'(used) == int'(v2c_count) + int'(rd_msg_s1) + int'(rd_msg_s2) + int'(rd_msg_s3))
  else $error("tkn_lsd_chk: credit count %0d disagrees with the FIFO", used);

  a_released_bound :
  assert property (@(posedge clk) disable iff (!rst_n) released <= 2'd2)
  else $error("tkn_lsd_chk: %0d layers waiting for their write phase", released);

  // Scoreboard: no read of a column whose new value has not landed
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !in_flight[rd_col])
  else $error("tkn_lsd_chk: read of column %0d with a write in flight", rd_col);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_wr_en && cbm_sws_owner == OWN_DECODE && state != ST_IDLE |-> in_flight[app_wr_col])
  else $error("tkn_lsd_chk: write of column %0d that no read took", app_wr_col);

  a_scoreboard_covers :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_RUN |-> (in_flight & ~pending) == '0)
  else $error("tkn_lsd_chk: a column in flight is not marked in the scoreboard");

  a_stall_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && rd_valid_s0 && !rd_issue |-> stall_wait || stall_full)
  else $error("tkn_lsd_chk: read stalled without a reason");

  // The write phase takes the check lanes' results of its own layer
  a_finished_set :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_s2 |-> fin_tag[wr_set_s2] == wr_layer_count)
  else
    $error(
        "tkn_lsd_chk: write phase of layer %0d reads finished set %0d holding layer %0d",
        wr_layer_count,
        wr_set_s2,
        fin_tag[wr_set_s2]
    );

  a_flags_clear_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_lsd_start && state == ST_IDLE |=> flags == '0)
  else $error("tkn_lsd_chk: flags not cleared by a start");

  c_stall_full :
  cover property (@(posedge clk) disable iff (!rst_n) reading && rd_valid_s0 && stall_full);

  c_stall_wait :
  cover property (@(posedge clk) disable iff (!rst_n) reading && rd_valid_s0 && stall_wait);

  c_fail :
  cover property (@(posedge clk) disable iff (!rst_n) lsd_cbm_done && !lsd_cbm_done_ok);

  // Measure every iteration from its first read to the first read of the next
  // iteration or of the check pass, with the stall cycles in between
  int iter_start;
  int iter_stalls;
  int iter_waits;
  bit check_seen;
  int worst_cycles = 0;
  int worst_stalls = 0;
  int worst_waits = 0;
  int iterations_seen = 0;

  always @(posedge clk) begin
    if (!rst_n || !started || (cbm_lsd_start && state == ST_IDLE)) begin
      iter_start  <= -1;
      iter_stalls <= 0;
      iter_waits  <= 0;
      check_seen  <= 1'b0;
    end else begin
      if (rd_issue && (rd_check ? !check_seen : rd_edge == '0)) begin
        if (iter_start >= 0) begin
          int cycles;
          cycles = busy_cycles - iter_start;
          iterations_seen <= iterations_seen + 1;
          if (cycles > worst_cycles) begin
            worst_cycles <= cycles;
            worst_stalls <= iter_stalls;
            worst_waits  <= iter_waits;
          end
          a_iteration_cycles :
          assert (cycles <= ITER_CYCLES_MAX)
          else $error("tkn_lsd_chk: iteration of %0d cycles", cycles);
        end
        iter_start  <= busy_cycles;
        iter_stalls <= 0;
        iter_waits  <= 0;
        if (rd_check) check_seen <= 1'b1;
      end else if (reading && rd_valid_s0 && !rd_issue) begin
        iter_stalls <= iter_stalls + 1;
        if (stall_wait) iter_waits <= iter_waits + 1;
      end
    end
  end

  final begin
    $display("lsd: worst iteration %0d cycles, %0d stall cycles, %0d iterations seen",
             worst_cycles, worst_stalls, iterations_seen);
    $display("lsd: %0d of those stall cycles waited for the scoreboard, the rest for FIFO room",
             worst_waits);
  end

endmodule

bind tkn_lsd tkn_lsd_chk #(
    .COLS           (TKN_COLS),
    .LAYERS         (TKN_CODE_ROWS),
    .V2C_DEPTH      (V2C_DEPTH),
    .MAX_ITERS      (TKN_LSD_MAX_ITERS),
    .ITER_CYCLES_MAX(TKN_LSD_ITER_CYCLES_MAX)
) u_lsd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cbm_sws_owner     (cbm_sws_owner),
    .cbm_lsd_start     (cbm_lsd_start),
    .lsd_cbm_done      (lsd_cbm_done),
    .lsd_cbm_done_ok   (lsd_cbm_done_ok),
    .lsd_cbm_done_iters(lsd_cbm_done_iters),
    .state             (u_ctrl.lsd_state_q),
    .reading           (u_ctrl.lsd_reading),
    .rd_valid_s0       (u_ctrl.lsd_rd_valid_s0),
    .rd_issue          (u_ctrl.lsd_rd_issue),
    .rd_check          (u_ctrl.lsd_rd_check_q),
    .rd_col            (u_ctrl.lsd_rd_col_q),
    .rd_edge           (u_ctrl.lsd_rd_edge_q),
    .stall_wait        (u_ctrl.lsd_stall_wait),
    .stall_full        (u_ctrl.lsd_stall_full),
    .rd_msg_s1         (u_ctrl.lsd_rd_valid_s1 && !u_ctrl.lsd_rd_check_s1),
    .rd_msg_s2         (u_ctrl.lsd_rd_valid_s2_q && !u_ctrl.lsd_rd_check_s2_q),
    .rd_msg_s3         (u_ctrl.lsd_rd_valid_s3_q && !u_ctrl.lsd_rd_check_s3_q),
    .fin_event         (lsd_rd_msg_s3 && lsd_rd_last_s3),
    .fin_set           (lsd_rd_set_s3),
    .wr_valid_s2       (u_ctrl.lsd_wr_valid_s2_q),
    .wr_last_s2        (u_ctrl.lsd_wr_last_s2),
    .wr_set_s2         (u_ctrl.lsd_wr_set_s2_q),
    .wr_pop            (lsd_wr_pop_s0),
    .used              (u_ctrl.lsd_used_q),
    .v2c_count         (lsd_v2c_count),
    .v2c_push          (u_v2c.lsd_push_q),
    .released          (u_ctrl.lsd_released_q),
    .pending           (u_ctrl.lsd_pending_q),
    .app_wr_en         (u_app.g_slice[0].u_slice.lsd_wr_en_q),
    .app_wr_col        (u_app.g_slice[0].u_slice.lsd_wr_col_q),
    .flags             (lsd_flags)
);
