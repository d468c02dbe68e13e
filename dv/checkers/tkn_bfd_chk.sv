// Bit-flipping decoder checker

module tkn_bfd_chk (
    input logic clk,
    input logic rst_n,
    input logic cbm_bfd_start,
    input logic cbm_bfd_copy,
    input logic [1919:0] ing_bfd_syn,
    input logic bfd_busy,
    input logic bfd_cbm_rx_rd_en,
    input logic [7:0] bfd_cbm_rx_rd_col,
    input logic bfd_cbm_dec_rd_en,
    input logic [7:0] bfd_cbm_dec_rd_col,
    input logic bfd_cbm_dec_wr_en,
    input logic [7:0] bfd_cbm_dec_wr_col,
    input logic bfd_cbm_done,
    input logic bfd_cbm_done_ok,
    input logic [4:0] bfd_cbm_done_iters,
    input logic [1919:0] bfd_syn,
    input logic [59:0] bfd_sel,
    input logic [10:0] bfd_weight
);

  localparam int COLS = 145;
  localparam int MAX_ITERS = 8;
  localparam logic [7:0] LAST_COL = 8'(COLS - 1);

  // A recompute pass, eight iterations and the pipeline tail
  localparam int DECODE_BOUND = COLS * (MAX_ITERS + 1) + 40;

  logic [COLS-1:0] written;
  logic [10:0] busy_cycles;
  logic started_copy;

  // Track the decision columns written since the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      busy_cycles <= '0;
      started_copy <= 1'b0;
    end else begin
      if (cbm_bfd_start) begin
        written <= '0;
        busy_cycles <= '0;
        started_copy <= cbm_bfd_copy;
      end else begin
        if (bfd_cbm_dec_wr_en && bfd_cbm_dec_wr_col <= LAST_COL) begin
          written[bfd_cbm_dec_wr_col] <= 1'b1;
        end
        if (bfd_busy) begin
          busy_cycles <= busy_cycles + 11'd1;
        end
      end
    end
  end

  // Start and done handshake
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start |-> !bfd_busy);

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start |=> bfd_busy);

  // The first slot read follows the start by one cycle
  first_read_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_bfd_start |=> bfd_cbm_rx_rd_en && bfd_cbm_rx_rd_col == 8'd0);

  // A copy start loads the syndrome in the next cycle, so it must still be offered
  copy_syndrome_held :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start && cbm_bfd_copy |=> $stable(
      ing_bfd_syn
  ));

  // Every row register takes the start in the cycle after it
  rows_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start |=> ##1 bfd_syn == ($past(
      cbm_bfd_copy, 2
  ) ? $past(
      ing_bfd_syn
  ) : '0));

  // No column is in the loop while the rows load or clear, which the rows'
  // multiplexer-free update relies on
  loop_idle_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start |=> bfd_sel == '0);

  busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_busy && !bfd_cbm_done |=> bfd_busy);

  done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done |-> bfd_busy);

  done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done |=> !bfd_busy && !bfd_cbm_done);

  decode_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_busy |-> int'(busy_cycles) < DECODE_BOUND);

  // Slot accesses
  access_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_rx_rd_en || bfd_cbm_dec_rd_en || bfd_cbm_dec_wr_en |-> bfd_busy);

  rx_col_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_rx_rd_en |-> bfd_cbm_rx_rd_col <= LAST_COL);

  dec_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_dec_rd_en |-> bfd_cbm_dec_rd_col <= LAST_COL);

  dec_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_dec_wr_en |-> bfd_cbm_dec_wr_col <= LAST_COL);

  dec_no_read_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bfd_cbm_dec_rd_en && bfd_cbm_dec_wr_en && bfd_cbm_dec_rd_col == bfd_cbm_dec_wr_col));

  // Every decision column is written before the slot passes on
  decision_slot_whole :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done |-> &written);

  // A copy start never reads a stale decision column in its first pass
  copy_first_pass_no_dec_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_dec_rd_en && started_copy |-> int'(busy_cycles) >= COLS);

  // Outcome agrees with the syndrome left in the loop
  done_iters_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_done |-> int'(bfd_cbm_done_iters) >= 1 && int'(bfd_cbm_done_iters) <= MAX_ITERS);

  fail_after_last_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_done && !bfd_cbm_done_ok |-> int'(bfd_cbm_done_iters) == MAX_ITERS);

  success_has_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_done |-> bfd_cbm_done_ok == (bfd_syn == '0));

  weight_matches_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_done |-> int'(bfd_weight) == $countones(
      bfd_syn
  ));

endmodule

bind tkn_bfd tkn_bfd_chk u_bfd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cbm_bfd_start     (cbm_bfd_start),
    .cbm_bfd_copy      (cbm_bfd_copy),
    .ing_bfd_syn       (ing_bfd_syn),
    .bfd_busy          (bfd_busy),
    .bfd_cbm_rx_rd_en  (bfd_cbm_rx_rd_en),
    .bfd_cbm_rx_rd_col (bfd_cbm_rx_rd_col),
    .bfd_cbm_dec_rd_en (bfd_cbm_dec_rd_en),
    .bfd_cbm_dec_rd_col(bfd_cbm_dec_rd_col),
    .bfd_cbm_dec_wr_en (bfd_cbm_dec_wr_en),
    .bfd_cbm_dec_wr_col(bfd_cbm_dec_wr_col),
    .bfd_cbm_done      (bfd_cbm_done),
    .bfd_cbm_done_ok   (bfd_cbm_done_ok),
    .bfd_cbm_done_iters(bfd_cbm_done_iters),
    .bfd_syn           (u_loop.bfd_syn_q),
    .bfd_sel           (bfd_sel_s3),
    .bfd_weight        (bfd_weight_q)
);
