// Soft information builder checker

module tkn_sfb_chk (
    clk,
    rst_n,
    cbm_sws_owner,
    ing_sfb_start,
    ing_sfb_col_valid,
    ing_sfb_col,
    ing_sfb_end,
    sfb_lsd_app_rd_en,
    sfb_lsd_app_rd_col,
    sfb_lsd_app_wr_en,
    sfb_lsd_app_wr_col,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut,
    sfb_llr_rd_en,
    sfb_llr_rd_idx,
    sfb_cbm_conv_done,
    cbm_sfb_rb_start,
    sfb_cbm_rb_done,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    sfb_reg_aw_valid,
    reg_sfb_aw_ready,
    sfb_reg_aw_addr,
    sfb_reg_aw_len,
    sfb_reg_w_valid,
    reg_sfb_w_ready,
    sfb_reg_w_data,
    sfb_reg_w_last,
    reg_sfb_b_valid,
    sfb_reg_b_ready,
    reg_sfb_b_err,
    sfb_reg_ar_valid,
    reg_sfb_ar_ready,
    sfb_reg_ar_addr,
    sfb_reg_ar_len,
    reg_sfb_r_valid,
    sfb_reg_r_ready,
    reg_sfb_r_err,
    reg_sfb_r_last,
    reg_scratch_addr,
    reg_sfb_bin_clear,
    reg_sfb_bin_idx,
    sfb_reg_bin_data,
    queue_push,
    queue_pop,
    queue_count,
    pass_start,
    commit_active,
    counter_value,
    conv_issue
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam int AW = TKN_ADDR_W;
  localparam int BURSTS = 64;
  localparam int MAX_BEATS = 16;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 8;
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_BEATS = QUEUE_DEPTH * TKN_SPILL_COL_BEATS;

  input logic clk;
  input logic rst_n;
  input logic [TKN_SWS_W-1:0] cbm_sws_owner;
  input logic ing_sfb_start;
  input logic ing_sfb_col_valid;
  input logic [TKN_COL_W-1:0] ing_sfb_col;
  input logic ing_sfb_end;
  input logic sfb_lsd_app_rd_en;
  input logic [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  input logic sfb_lsd_app_wr_en;
  input logic [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  input logic rrs_sfb_conv_valid;
  input logic sfb_rrs_conv_ready;
  input logic [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  input logic sfb_llr_rd_en;
  input logic [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  input logic sfb_cbm_conv_done;
  input logic cbm_sfb_rb_start;
  input logic sfb_cbm_rb_done;
  input logic sfb_rrs_rb_valid;
  input logic [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input logic sfb_rrs_rb_missing;
  input logic sfb_reg_aw_valid;
  input logic reg_sfb_aw_ready;
  input logic [AW-1:0] sfb_reg_aw_addr;
  input logic [TKN_AXI_LEN_W-1:0] sfb_reg_aw_len;
  input logic sfb_reg_w_valid;
  input logic reg_sfb_w_ready;
  input logic [TKN_AXI_DATA_W-1:0] sfb_reg_w_data;
  input logic sfb_reg_w_last;
  input logic reg_sfb_b_valid;
  input logic sfb_reg_b_ready;
  input logic reg_sfb_b_err;
  input logic sfb_reg_ar_valid;
  input logic reg_sfb_ar_ready;
  input logic [AW-1:0] sfb_reg_ar_addr;
  input logic [TKN_AXI_LEN_W-1:0] sfb_reg_ar_len;
  input logic reg_sfb_r_valid;
  input logic sfb_reg_r_ready;
  input logic reg_sfb_r_err;
  input logic reg_sfb_r_last;
  input logic [AW-1:0] reg_scratch_addr;
  input logic reg_sfb_bin_clear;
  input logic [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  input logic [31:0] sfb_reg_bin_data;
  input logic queue_push;
  input logic queue_pop;
  input logic [1:0] queue_count;
  input logic pass_start;
  input logic commit_active;
  input logic [31:0] counter_value;
  input logic conv_issue;

  logic conv_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign conv_fire = rrs_sfb_conv_valid && sfb_rrs_conv_ready;
  assign aw_fire = sfb_reg_aw_valid && reg_sfb_aw_ready;
  assign w_fire = sfb_reg_w_valid && reg_sfb_w_ready;
  assign b_fire = reg_sfb_b_valid && sfb_reg_b_ready;
  assign ar_fire = sfb_reg_ar_valid && reg_sfb_ar_ready;
  assign r_fire = reg_sfb_r_valid && sfb_reg_r_ready;

  // Soft reads, conversions and read-backs in progress
  logic read_open;
  logic [TKN_COL_W:0] next_col;
  logic conv_open;
  logic rb_open;
  int unsigned rb_ar_count;
  logic pass_err;
  int unsigned passes;

  // Spill and read-back traffic
  logic [AW-1:0] base;
  int unsigned aw_beats;
  int unsigned w_beats;
  int unsigned b_count;
  int unsigned aw_bursts;
  int unsigned w_bursts;
  logic spill_err_seen;
  int unsigned ar_pass_beats;
  int unsigned r_owed;
  int unsigned r_head;
  int unsigned r_tail;
  logic [4:0] r_beat;
  logic [4:0] r_len_by_burst[BURSTS];
  logic r_head_last;
  logic [TKN_AXI_LEN_W-1:0] aw_len_by_burst[BURSTS];
  logic [4:0] w_burst_beats;
  logic burst_mismatch;
  logic [12:0] aw_end;
  logic [12:0] ar_end;

  assign aw_end = 13'(sfb_reg_aw_addr[11:0]) + 13'((int'(sfb_reg_aw_len) + 1) * BEAT_BYTES);
  assign ar_end = 13'(sfb_reg_ar_addr[11:0]) + 13'((int'(sfb_reg_ar_len) + 1) * BEAT_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      next_col <= '0;
      conv_open <= 1'b0;
      rb_open <= 1'b0;
      rb_ar_count <= 0;
      pass_err <= 1'b0;
      passes <= 0;
    end else begin
      if (ing_sfb_start) begin
        read_open <= 1'b1;
        next_col  <= '0;
      end else if (ing_sfb_end) begin
        read_open <= 1'b0;
      end
      if (ing_sfb_col_valid) next_col <= next_col + 1'b1;
      if (conv_fire) conv_open <= 1'b1;
      else if (sfb_cbm_conv_done) conv_open <= 1'b0;
      if (cbm_sfb_rb_start) begin
        rb_open <= 1'b1;
        rb_ar_count <= 0;
        passes <= 0;
      end else if (sfb_rrs_rb_valid) begin
        rb_open <= 1'b0;
      end
      if (ar_fire) rb_ar_count <= rb_ar_count + 1;
      if (pass_start) begin
        pass_err <= 1'b0;
        passes   <= passes + 1;
      end else if (r_fire && reg_sfb_r_err) begin
        pass_err <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
      aw_beats <= 0;
      w_beats <= 0;
      b_count <= 0;
      aw_bursts <= 0;
      w_bursts <= 0;
      spill_err_seen <= 1'b0;
      ar_pass_beats <= 0;
      r_owed <= 0;
      r_head <= 0;
      r_tail <= 0;
      r_beat <= '0;
      w_burst_beats <= '0;
      burst_mismatch <= 1'b0;
      for (int index = 0; index < BURSTS; index++) begin
        aw_len_by_burst[index] <= '0;
        r_len_by_burst[index]  <= '0;
      end
    end else begin
      if (conv_fire) begin
        base <= {reg_scratch_addr[AW-1:3], 3'b000};
        aw_beats <= 0;
        w_beats <= 0;
        b_count <= 0;
        aw_bursts <= 0;
        w_bursts <= 0;
        spill_err_seen <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_beats <= aw_beats + int'(sfb_reg_aw_len) + 1;
          aw_len_by_burst[aw_bursts%BURSTS] <= sfb_reg_aw_len;
          aw_bursts <= aw_bursts + 1;
        end
        if (w_fire) begin
          w_beats <= w_beats + 1;
          if (sfb_reg_w_last) begin
            w_bursts <= w_bursts + 1;
            w_burst_beats <= '0;
            if (w_bursts >= aw_bursts ||
                5'(aw_len_by_burst[w_bursts%BURSTS]) != w_burst_beats) begin
              burst_mismatch <= 1'b1;
            end
          end else begin
            w_burst_beats <= w_burst_beats + 5'd1;
          end
        end
        if (b_fire) begin
          b_count <= b_count + 1;
          if (reg_sfb_b_err) spill_err_seen <= 1'b1;
        end
      end
      if (pass_start) ar_pass_beats <= 0;
      else if (ar_fire) ar_pass_beats <= ar_pass_beats + int'(sfb_reg_ar_len) + 1;
      if (ar_fire) begin
        r_len_by_burst[r_tail%BURSTS] <= 5'(sfb_reg_ar_len) + 5'd1;
        r_tail <= r_tail + 1;
      end
      if (r_fire && r_head != r_tail) begin
        if (r_head_last) begin
          r_head <= r_head + 1;
          r_beat <= '0;
        end else begin
          r_beat <= r_beat + 5'd1;
        end
      end
      r_owed <= r_owed + (ar_fire ? int'(sfb_reg_ar_len) + 1 : 0) - int'(r_fire && r_owed != 0);
    end
  end

  assign r_head_last = (r_beat + 5'd1 == r_len_by_burst[r_head%BURSTS]);

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Nothing is offered in reset
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !sfb_lsd_app_rd_en && !sfb_lsd_app_wr_en && !sfb_rrs_conv_ready && !sfb_cbm_conv_done &&
      !sfb_cbm_rb_done && !sfb_rrs_rb_valid && !sfb_reg_aw_valid && !sfb_reg_w_valid &&
      !sfb_reg_ar_valid && !sfb_reg_r_ready)
  else $error("tkn_sfb_chk: port active in reset");

  // The APP port is used only while the builder owns the working set
  a_app_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_lsd_app_rd_en |-> (cbm_sws_owner == TKN_SWS_BUILD || cbm_sws_owner == TKN_SWS_READBACK) &&
          int'(sfb_lsd_app_rd_col) < TKN_COLS)
  else
    $error("tkn_sfb_chk: APP read of column %0d with owner %0d", sfb_lsd_app_rd_col, cbm_sws_owner);

  a_app_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_lsd_app_wr_en |-> cbm_sws_owner == TKN_SWS_BUILD && int'(sfb_lsd_app_wr_col) < TKN_COLS)
  else
    $error(
        "tkn_sfb_chk: APP write of column %0d with owner %0d", sfb_lsd_app_wr_col, cbm_sws_owner
    );

  // Soft stream rules of the ingest side
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sfb_col_valid |-> read_open && !ing_sfb_start &&
          9'(ing_sfb_col) == next_col && int'(ing_sfb_col) < TKN_COLS)
  else $error("tkn_sfb_chk: soft column %0d out of order or outside a read", ing_sfb_col);

  a_stream_end :
  assert property (@(posedge clk) disable iff (!rst_n) ing_sfb_end |-> read_open && !ing_sfb_start)
  else $error("tkn_sfb_chk: soft read end without a start");

  // Conversion handshake, one done per conversion
  a_conv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_sfb_conv_valid && !sfb_rrs_conv_ready |=> rrs_sfb_conv_valid && $stable(
      rrs_sfb_conv_lut
  ))
  else $error("tkn_sfb_chk: conversion request dropped or changed before it was taken");

  // The ready comes from a flop and follows the working set and the soft
  // reads one cycle late
  a_conv_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_rrs_conv_ready |-> $past(rst_n) && $past(cbm_sws_owner) == TKN_SWS_BUILD &&
          !$past(ing_sfb_start) && !read_open && !conv_open && !rb_open)
  else $error("tkn_sfb_chk: conversion ready outside an idle build");

  // A grant lands neither in a released working set nor on a soft read that
  // starts in the same cycle, and the ready drops in the next cycle
  a_conv_grant_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_fire |-> cbm_sws_owner == TKN_SWS_BUILD)
  else $error("tkn_sfb_chk: conversion granted in a released working set");

  a_conv_grant_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_fire |-> !ing_sfb_start && !read_open)
  else $error("tkn_sfb_chk: conversion granted on a soft read");

  a_conv_ready_drop :
  assert property (@(posedge clk) disable iff (!rst_n) conv_fire |=> !sfb_rrs_conv_ready)
  else $error("tkn_sfb_chk: conversion ready still high after a grant");

  // One table read per grant, in the next cycle, and no conversion read or
  // ready until the answer is in the table register
  logic table_pending;
  logic table_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending <= 1'b0;
      table_answer  <= 1'b0;
    end else begin
      table_answer <= sfb_llr_rd_en;
      if (conv_fire) table_pending <= 1'b1;
      else if (table_answer) table_pending <= 1'b0;
    end
  end

  a_llr_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> sfb_llr_rd_en == $past(conv_fire) &&
          (!sfb_llr_rd_en || sfb_llr_rd_idx == $past(rrs_sfb_conv_lut)))
  else $error("tkn_sfb_chk: LLR table read not in the cycle after the grant, or of another table");

  a_conv_ready_table :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_rrs_conv_ready |-> !table_pending)
  else $error("tkn_sfb_chk: conversion ready before the table is in its register");

  a_conv_first_table :
  assert property (@(posedge clk) disable iff (!rst_n) conv_issue |-> !table_pending)
  else $error("tkn_sfb_chk: conversion read before its table is in the register");

  a_conv_done :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_cbm_conv_done |-> conv_open)
  else $error("tkn_sfb_chk: conversion done without a conversion");

  // The conversion stalls on the spill queue, so it ends with at most the
  // queue's beats still to send
  a_conv_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_cbm_conv_done |-> w_beats + QUEUE_BEATS >= TKN_SPILL_BEATS)
  else $error("tkn_sfb_chk: conversion done with only %0d spill beats sent", w_beats);

  // Spill queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> int'(queue_count) < QUEUE_DEPTH)
  else $error("tkn_sfb_chk: spill queue overflow");

  a_queue_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) <= QUEUE_DEPTH && (!queue_pop || queue_count != 2'd0))
  else $error("tkn_sfb_chk: spill queue count %0d or pop while empty", queue_count);

  a_queue_in_conv :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> conv_open)
  else $error("tkn_sfb_chk: bins queued outside a conversion");

  // Bus handshakes hold their payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_aw_valid && !reg_sfb_aw_ready |=> sfb_reg_aw_valid && $stable(
      {sfb_reg_aw_addr, sfb_reg_aw_len}
  ))
  else $error("tkn_sfb_chk: AW dropped or changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_w_valid && !reg_sfb_w_ready |=> sfb_reg_w_valid && $stable(
      {sfb_reg_w_data, sfb_reg_w_last}
  ))
  else $error("tkn_sfb_chk: W dropped or changed before it was taken");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_ar_valid && !reg_sfb_ar_ready |=> sfb_reg_ar_valid && $stable(
      {sfb_reg_ar_addr, sfb_reg_ar_len}
  ))
  else $error("tkn_sfb_chk: AR dropped or changed before it was taken");

  // Spill bursts: contiguous from the scratch base, 870 beats, within 4 KB
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_aw_valid |-> sfb_reg_aw_addr[2:0] == 3'd0 && int'(aw_end) <= PAGE_BYTES &&
          sfb_reg_aw_addr == base + AW'(aw_beats * BEAT_BYTES) &&
          aw_beats + int'(sfb_reg_aw_len) + 1 <= TKN_SPILL_BEATS)
  else
    $error(
        "tkn_sfb_chk: AW at %h, %0d beats, after %0d beats of the spill at %h",
        sfb_reg_aw_addr,
        int'(sfb_reg_aw_len) + 1,
        aw_beats,
        base
    );

  a_w_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_mismatch && int'(w_burst_beats) < MAX_BEATS &&
      (!sfb_reg_w_valid || w_bursts < aw_bursts))
  else $error("tkn_sfb_chk: W burst length differs from its AW, or W before its AW");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) reg_sfb_b_valid |-> b_count < aw_bursts)
  else $error("tkn_sfb_chk: write response without a burst");

  // Read-back: after every spill response, in READBACK, the same beats
  a_ar_after_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_ar_valid |-> rb_open && !spill_err_seen && cbm_sws_owner == TKN_SWS_READBACK &&
          b_count == aw_bursts && w_beats == TKN_SPILL_BEATS && !sfb_reg_aw_valid)
  else $error("tkn_sfb_chk: read-back before the spill was answered or outside READBACK");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_reg_ar_valid |-> sfb_reg_ar_addr[2:0] == 3'd0 && int'(ar_end) <= PAGE_BYTES &&
          sfb_reg_ar_addr == base + AW'(ar_pass_beats * BEAT_BYTES) &&
          ar_pass_beats + int'(sfb_reg_ar_len) + 1 <= TKN_SPILL_BEATS)
  else
    $error(
        "tkn_sfb_chk: AR at %h, %0d beats, after %0d beats of the pass at %h",
        sfb_reg_ar_addr,
        int'(sfb_reg_ar_len) + 1,
        ar_pass_beats,
        base
    );

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_sfb_r_valid |-> r_owed != 0 && r_head != r_tail && reg_sfb_r_last == r_head_last)
  else $error("tkn_sfb_chk: read data without a read, or RLAST on the wrong beat");

  a_pass_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> passes < 2 && r_owed == 0)
  else $error("tkn_sfb_chk: third read-back pass, or a pass restarted with beats owed");

  // Read-back results
  a_rb_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_rrs_rb_valid == sfb_cbm_rb_done && (!sfb_rrs_rb_valid || (rb_open && r_owed == 0)))
  else $error("tkn_sfb_chk: read-back result without a read-back, or before its beats");

  a_rb_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_sfb_rb_start |-> !rb_open && !conv_open && cbm_sws_owner == TKN_SWS_READBACK)
  else $error("tkn_sfb_chk: read-back start while busy or outside READBACK");

  a_rb_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_rrs_rb_valid |-> (sfb_rrs_rb_missing == (spill_err_seen || (passes == 2 && pass_err))) &&
          (!spill_err_seen || (rb_ar_count == 0 && passes == 0)) &&
          (sfb_rrs_rb_missing || (passes != 0 && !pass_err)) &&
          (!sfb_rrs_rb_missing || sfb_rrs_rb_corr == '0))
  else
    $error(
        "tkn_sfb_chk: statistics-missing flag %0d does not follow the bus errors",
        sfb_rrs_rb_missing
    );

  // Counters move only in a commit or by a clear, and a read answers one
  // cycle after its index
  a_counters_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 2) && $past(reg_sfb_bin_idx) == $past(reg_sfb_bin_idx, 2) &&
      !$past(commit_active, 2) && !$past(reg_sfb_bin_clear, 2) |-> $stable(sfb_reg_bin_data))
  else $error("tkn_sfb_chk: bin counter changed outside a commit");

  a_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> sfb_reg_bin_data == $past(counter_value))
  else $error("tkn_sfb_chk: bin counter read does not hold the counter of the last index");

  a_commit_in_rb :
  assert property (@(posedge clk) disable iff (!rst_n) commit_active |-> rb_open && !pass_err)
  else $error("tkn_sfb_chk: counters committed outside a clean read-back");

  c_spill_err :
  cover property (@(posedge clk) disable iff (!rst_n) sfb_rrs_rb_valid && spill_err_seen);

  c_retry_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfb_rrs_rb_valid && passes == 2 && !sfb_rrs_rb_missing);

  c_retry_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfb_rrs_rb_valid && passes == 2 && sfb_rrs_rb_missing);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(queue_count) == QUEUE_DEPTH);

  c_short_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && int'(aw_end) == PAGE_BYTES && sfb_reg_aw_len != 4'd15);

endmodule

bind tkn_sfb tkn_sfb_chk #(
    .TKN_ADDR_W(TKN_ADDR_W)
) u_sfb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cbm_sws_owner     (cbm_sws_owner),
    .ing_sfb_start     (ing_sfb_start),
    .ing_sfb_col_valid (ing_sfb_col_valid),
    .ing_sfb_col       (ing_sfb_col),
    .ing_sfb_end       (ing_sfb_end),
    .sfb_lsd_app_rd_en (sfb_lsd_app_rd_en),
    .sfb_lsd_app_rd_col(sfb_lsd_app_rd_col),
    .sfb_lsd_app_wr_en (sfb_lsd_app_wr_en),
    .sfb_lsd_app_wr_col(sfb_lsd_app_wr_col),
    .rrs_sfb_conv_valid(rrs_sfb_conv_valid),
    .sfb_rrs_conv_ready(sfb_rrs_conv_ready),
    .rrs_sfb_conv_lut  (rrs_sfb_conv_lut),
    .sfb_llr_rd_en     (sfb_llr_rd_en),
    .sfb_llr_rd_idx    (sfb_llr_rd_idx),
    .sfb_cbm_conv_done (sfb_cbm_conv_done),
    .cbm_sfb_rb_start  (cbm_sfb_rb_start),
    .sfb_cbm_rb_done   (sfb_cbm_rb_done),
    .sfb_rrs_rb_valid  (sfb_rrs_rb_valid),
    .sfb_rrs_rb_corr   (sfb_rrs_rb_corr),
    .sfb_rrs_rb_missing(sfb_rrs_rb_missing),
    .sfb_reg_aw_valid  (sfb_reg_aw_valid),
    .reg_sfb_aw_ready  (reg_sfb_aw_ready),
    .sfb_reg_aw_addr   (sfb_reg_aw_addr),
    .sfb_reg_aw_len    (sfb_reg_aw_len),
    .sfb_reg_w_valid   (sfb_reg_w_valid),
    .reg_sfb_w_ready   (reg_sfb_w_ready),
    .sfb_reg_w_data    (sfb_reg_w_data),
    .sfb_reg_w_last    (sfb_reg_w_last),
    .reg_sfb_b_valid   (reg_sfb_b_valid),
    .sfb_reg_b_ready   (sfb_reg_b_ready),
    .reg_sfb_b_err     (reg_sfb_b_err),
    .sfb_reg_ar_valid  (sfb_reg_ar_valid),
    .reg_sfb_ar_ready  (reg_sfb_ar_ready),
    .sfb_reg_ar_addr   (sfb_reg_ar_addr),
    .sfb_reg_ar_len    (sfb_reg_ar_len),
    .reg_sfb_r_valid   (reg_sfb_r_valid),
    .sfb_reg_r_ready   (sfb_reg_r_ready),
    .reg_sfb_r_err     (reg_sfb_r_err),
    .reg_sfb_r_last    (reg_sfb_r_last),
    .reg_scratch_addr  (reg_scratch_addr),
    .reg_sfb_bin_clear (reg_sfb_bin_clear),
    .reg_sfb_bin_idx   (reg_sfb_bin_idx),
    .sfb_reg_bin_data  (sfb_reg_bin_data),
    .queue_push        (sfb_queue_push),
    .queue_pop         (u_spill.sfb_pop),
    .queue_count       (sfb_queue_count),
    .pass_start        (sfb_pass_start),
    .commit_active     (u_stats.sfb_commit_active),
    .counter_value     (u_stats.sfb_counter[reg_sfb_bin_idx]),
    .conv_issue        (sfb_conv_issue)
);
