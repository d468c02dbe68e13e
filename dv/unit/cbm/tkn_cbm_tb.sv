// Buffer manager unit testbench
`timescale 1ns / 1ps

module tkn_cbm_tb;

  `include "tkn_defs.vh"

  localparam int COLS = 145;
  localparam int LAST_COL = COLS - 1;
  // Output reads of a hard slot and of the working set both return four
  // cycles after the read
  localparam int OUT_READ_LATENCY = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Assert reset with an edge, so that the flops start from it and not from
  // their random initial values
  initial #1 rst_n = 1'b0;

  // Ingest side
  logic ing_cbm_req = 1'b0;
  logic cbm_ing_grant;
  logic ing_cbm_wr_en = 1'b0;
  logic [TKN_COL_W-1:0] ing_cbm_wr_col = '0;
  logic [TKN_Z-1:0] ing_cbm_wr_data = '0;
  logic ing_cbm_done_valid = 1'b0;
  logic [TKN_KIND_W-1:0] ing_cbm_done_kind = '0;
  logic [TKN_JOB_W-1:0] ing_cbm_done_job = '0;
  logic [TKN_CW_W-1:0] ing_cbm_done_cw = '0;
  logic [TKN_TAG_W-1:0] ing_cbm_done_tag = '0;
  logic [TKN_CODE_W-1:0] ing_cbm_done_code = '0;
  logic [TKN_WEIGHT_W-1:0] ing_cbm_done_weight = '0;
  logic [TKN_ONES_W-1:0] ing_cbm_done_ones = '0;

  // Decoder side
  logic cbm_bfd_start;
  logic cbm_bfd_copy;
  logic [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  logic bfd_busy = 1'b0;
  logic bfd_cbm_rx_rd_en = 1'b0;
  logic [TKN_COL_W-1:0] bfd_cbm_rx_rd_col = '0;
  logic [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  logic bfd_cbm_dec_rd_en = 1'b0;
  logic [TKN_COL_W-1:0] bfd_cbm_dec_rd_col = '0;
  logic [TKN_Z-1:0] cbm_bfd_dec_rd_data;
  logic bfd_cbm_dec_wr_en = 1'b0;
  logic [TKN_COL_W-1:0] bfd_cbm_dec_wr_col = '0;
  logic [TKN_Z-1:0] bfd_cbm_dec_wr_data = '0;
  logic bfd_cbm_done = 1'b0;
  logic bfd_cbm_done_ok = 1'b0;
  logic [TKN_ITER_W-1:0] bfd_cbm_done_iters = '0;
  logic [TKN_CORR_W-1:0] bfd_cbm_done_corr = '0;

  // Output side
  logic cbm_out_valid;
  logic out_cbm_ready = 1'b0;
  logic [TKN_KIND_W-1:0] cbm_out_kind;
  logic cbm_out_dec_ok;
  logic [TKN_JOB_W-1:0] cbm_out_job;
  logic [TKN_CW_W-1:0] cbm_out_cw;
  logic [TKN_TAG_W-1:0] cbm_out_tag;
  logic [TKN_CODE_W-1:0] cbm_out_code;
  logic [TKN_ITER_W-1:0] cbm_out_iters;
  logic [TKN_CORR_W-1:0] cbm_out_corr;
  logic [TKN_WEIGHT_W-1:0] cbm_out_weight;
  logic [TKN_ONES_W-1:0] cbm_out_ones;
  logic out_cbm_rd_en = 1'b0;
  logic [TKN_COL_W-1:0] out_cbm_rd_col = '0;
  logic [TKN_Z-1:0] cbm_out_rd_data;
  logic out_cbm_free = 1'b0;
  logic out_cbm_free_rb = 1'b0;
  logic cbm_out_soft;

  // Soft working set side
  logic rrs_cbm_sws_valid = 1'b0;
  logic cbm_rrs_sws_ready;
  logic [TKN_JOB_W-1:0] rrs_cbm_sws_job = '0;
  logic [TKN_CW_W-1:0] rrs_cbm_sws_cw = '0;
  logic [TKN_CODE_W-1:0] rrs_cbm_sws_code = '0;
  logic rrs_cbm_sws_release = 1'b0;
  logic sfb_cbm_conv_done = 1'b0;
  logic cbm_lsd_start;
  logic lsd_cbm_done = 1'b0;
  logic lsd_cbm_done_ok = 1'b0;
  logic [TKN_ITER_W-1:0] lsd_cbm_done_iters = '0;
  logic cbm_lsd_rd_en;
  logic [TKN_COL_W-1:0] cbm_lsd_rd_col;
  logic [TKN_Z-1:0] lsd_cbm_rd_sign = '0;
  logic cbm_sfb_rb_start;
  logic sfb_cbm_rb_done = 1'b0;
  logic [TKN_SWS_W-1:0] cbm_sws_owner;

  tkn_cbm u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_cbm_req        (ing_cbm_req),
      .cbm_ing_grant      (cbm_ing_grant),
      .ing_cbm_wr_en      (ing_cbm_wr_en),
      .ing_cbm_wr_col     (ing_cbm_wr_col),
      .ing_cbm_wr_data    (ing_cbm_wr_data),
      .ing_cbm_done_valid (ing_cbm_done_valid),
      .ing_cbm_done_kind  (ing_cbm_done_kind),
      .ing_cbm_done_job   (ing_cbm_done_job),
      .ing_cbm_done_cw    (ing_cbm_done_cw),
      .ing_cbm_done_tag   (ing_cbm_done_tag),
      .ing_cbm_done_code  (ing_cbm_done_code),
      .ing_cbm_done_weight(ing_cbm_done_weight),
      .ing_cbm_done_ones  (ing_cbm_done_ones),
      .cbm_bfd_start      (cbm_bfd_start),
      .cbm_bfd_copy       (cbm_bfd_copy),
      .cbm_bfd_weight     (cbm_bfd_weight),
      .bfd_cbm_rx_rd_en   (bfd_cbm_rx_rd_en),
      .bfd_cbm_rx_rd_col  (bfd_cbm_rx_rd_col),
      .cbm_bfd_rx_rd_data (cbm_bfd_rx_rd_data),
      .bfd_cbm_dec_rd_en  (bfd_cbm_dec_rd_en),
      .bfd_cbm_dec_rd_col (bfd_cbm_dec_rd_col),
      .cbm_bfd_dec_rd_data(cbm_bfd_dec_rd_data),
      .bfd_cbm_dec_wr_en  (bfd_cbm_dec_wr_en),
      .bfd_cbm_dec_wr_col (bfd_cbm_dec_wr_col),
      .bfd_cbm_dec_wr_data(bfd_cbm_dec_wr_data),
      .bfd_cbm_done       (bfd_cbm_done),
      .bfd_cbm_done_ok    (bfd_cbm_done_ok),
      .bfd_cbm_done_iters (bfd_cbm_done_iters),
      .bfd_cbm_done_corr  (bfd_cbm_done_corr),
      .rrs_cbm_sws_valid  (rrs_cbm_sws_valid),
      .cbm_rrs_sws_ready  (cbm_rrs_sws_ready),
      .rrs_cbm_sws_job    (rrs_cbm_sws_job),
      .rrs_cbm_sws_cw     (rrs_cbm_sws_cw),
      .rrs_cbm_sws_code   (rrs_cbm_sws_code),
      .rrs_cbm_sws_release(rrs_cbm_sws_release),
      .sfb_cbm_conv_done  (sfb_cbm_conv_done),
      .cbm_lsd_start      (cbm_lsd_start),
      .lsd_cbm_done       (lsd_cbm_done),
      .lsd_cbm_done_ok    (lsd_cbm_done_ok),
      .lsd_cbm_done_iters (lsd_cbm_done_iters),
      .cbm_lsd_rd_en      (cbm_lsd_rd_en),
      .cbm_lsd_rd_col     (cbm_lsd_rd_col),
      .lsd_cbm_rd_sign    (lsd_cbm_rd_sign),
      .cbm_sfb_rb_start   (cbm_sfb_rb_start),
      .sfb_cbm_rb_done    (sfb_cbm_rb_done),
      .cbm_sws_owner      (cbm_sws_owner),
      .cbm_out_valid      (cbm_out_valid),
      .out_cbm_ready      (out_cbm_ready),
      .cbm_out_soft       (cbm_out_soft),
      .cbm_out_kind       (cbm_out_kind),
      .cbm_out_dec_ok     (cbm_out_dec_ok),
      .cbm_out_job        (cbm_out_job),
      .cbm_out_cw         (cbm_out_cw),
      .cbm_out_tag        (cbm_out_tag),
      .cbm_out_code       (cbm_out_code),
      .cbm_out_iters      (cbm_out_iters),
      .cbm_out_corr       (cbm_out_corr),
      .cbm_out_weight     (cbm_out_weight),
      .cbm_out_ones       (cbm_out_ones),
      .out_cbm_rd_en      (out_cbm_rd_en),
      .out_cbm_rd_col     (out_cbm_rd_col),
      .cbm_out_rd_data    (cbm_out_rd_data),
      .out_cbm_free       (out_cbm_free),
      .out_cbm_free_rb    (out_cbm_free_rb)
  );

  // Codeword contents: the received word and the decoder's decision word
  function automatic bit [127:0] received(int id, int col);
    bit [31:0] mixed;
    mixed = 32'(id) * 32'h9E3779B1 ^ 32'(col) * 32'h85EBCA6B;
    return {32'(id), 32'(col), mixed, ~mixed};
  endfunction

  function automatic bit [127:0] decision(int id, int col);
    bit [31:0] mixed;
    mixed = 32'(id + 17) * 32'hC2B2AE35 ^ 32'(col) * 32'h27D4EB2F;
    return received(id, col) ^ {mixed, ~mixed, mixed, 32'h5A5A_0000 | 32'(col)};
  endfunction

  // Hard decisions of a soft decode
  function automatic bit [127:0] soft_sign(int id, int col);
    bit [31:0] mixed;
    mixed = 32'(id + 91) * 32'h165667B1 ^ 32'(col) * 32'hD3A2646C;
    return {mixed, 32'(col), ~mixed, 32'(id)};
  endfunction

  class cw_rec;
    int id;
    bit is_soft;
    bit [TKN_KIND_W-1:0] kind;
    int weight;
    int ones;
    int done_time;
    bit decoded;
    bit ok;
    int iters;
    int corr;
  endclass

  // Test controls
  int goal = 0;
  int bad_percent = 0;
  int decode_percent = 50;
  int col_gap_min = 1;
  int col_gap_max = 1;
  int idle_max = 0;
  int bfd_latency_max = 0;
  int bfd_bubble_percent = 0;
  int out_ready_percent = 100;
  int out_hold_min = 0;
  int out_hold_max = 0;
  int out_bubble_percent = 0;
  int soft_goal = 0;
  int soft_rate = 0;
  int soft_build_max = 2000;
  int soft_decode_max = 3000;
  int soft_release_percent = 15;

  // Scoreboard
  int errors = 0;
  int mon_cycle = 0;
  int produced = 0;
  int started = 0;
  int consumed = 0;
  int copies = 0;
  int recomputes = 0;
  int take_wait_max = 0;
  int grants = 0;
  bit order_watch = 1'b0;
  bit order_seen = 1'b0;
  bit order_start_first = 1'b0;
  cw_rec wait_exp[$];
  cw_rec out_exp[$];
  int soft_started = 0;
  int soft_finished = 0;
  int soft_served = 0;
  int soft_ahead = 0;
  int hard_ahead = 0;
  bit soft_out_pending = 1'b0;
  cw_rec soft_rec;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("  ERROR at cycle %0d: %s", mon_cycle, message);
    end
  endtask

  // Ingest model: ask for a slot at a codeword's start and hold the request
  // up until the grant, write 145 columns, release the slot at the last
  // beat, then write the last column and send the done a few cycles later,
  // overlapping the next codeword
  bit held = 1'b0;
  bit filling = 1'b0;
  bit fill_bad = 1'b0;
  int fill_id = 0;
  int fill_col = 0;
  int fill_time = 0;
  int fill_stop = 0;
  bit fin = 1'b0;
  int fin_id = 0;
  int fin_wr_time = 0;
  int fin_done_time = 0;
  int next_start = 0;
  int want_since = -1;
  int next_id = 0;
  int now = 0;

  always @(negedge clk) begin
    ing_cbm_wr_en = 1'b0;
    ing_cbm_done_valid = 1'b0;
    if (!rst_n) begin
      ing_cbm_req = 1'b0;
    end else begin
      now++;

      // The grant ends the request and hands the slot over
      if (cbm_ing_grant) begin
        if (!ing_cbm_req || held) begin
          fail("slot granted without a pending request");
        end
        ing_cbm_req = 1'b0;
        held = 1'b1;
        grants++;
        if (now - want_since > take_wait_max) begin
          take_wait_max = now - want_since;
        end
      end

      // Last column and done of the finishing codeword
      if (fin && now == fin_wr_time) begin
        ing_cbm_wr_en   = 1'b1;
        ing_cbm_wr_col  = 8'(LAST_COL);
        ing_cbm_wr_data = received(fin_id, LAST_COL);
      end else if (filling && now >= fill_time) begin
        ing_cbm_wr_en   = 1'b1;
        ing_cbm_wr_col  = 8'(fill_col);
        ing_cbm_wr_data = received(fill_id, fill_col);
        fill_col++;
        fill_time = now + col_gap_min + $urandom_range(col_gap_max - col_gap_min);
        if (fill_bad && fill_col >= fill_stop) begin
          filling = 1'b0;
          next_start = now + 1 + $urandom_range(idle_max);
        end else if (!fill_bad && fill_col == LAST_COL) begin
          filling = 1'b0;
          held = 1'b0;
          fin = 1'b1;
          fin_id = fill_id;
          fin_wr_time = now + 3;
          fin_done_time = now + 7;
          next_start = now + 1 + $urandom_range(idle_max);
        end
      end
      if (fin && now == fin_done_time) begin
        send_done(fin_id);
        fin = 1'b0;
      end

      // First beat of the next codeword
      if (!filling && started < goal && now >= next_start) begin
        if (!held && !ing_cbm_req) begin
          want_since = now;
          ing_cbm_req = 1'b1;
        end
        if (held) begin
          want_since = -1;
          filling = 1'b1;
          fill_id = next_id;
          next_id++;
          fill_col  = 0;
          fill_time = now + 2 + $urandom_range(col_gap_max);
          fill_bad  = ($urandom_range(99) < bad_percent);
          fill_stop = $urandom_range(LAST_COL);
          if (!fill_bad) begin
            started++;
          end
        end
      end
    end
  end

  cw_rec pending_done;

  task automatic send_done(int id);
    cw_rec rec = new();
    int choice = $urandom_range(99);
    rec.id = id;
    rec.kind = (choice < decode_percent) ? TKN_KIND_DECODE :
        (choice < decode_percent + (100 - decode_percent) / 2) ? TKN_KIND_CLEAN :
        TKN_KIND_ERASED;
    rec.weight = (rec.kind == TKN_KIND_CLEAN) ? 0 : 1 + $urandom_range(1900);
    rec.ones = $urandom_range(18560);
    ing_cbm_done_valid = 1'b1;
    ing_cbm_done_kind = rec.kind;
    ing_cbm_done_job = 5'(id);
    ing_cbm_done_cw = 3'(id >> 5);
    ing_cbm_done_tag = 5'(id >> 8);
    ing_cbm_done_code = 8'(id >> 13);
    ing_cbm_done_weight = 11'(rec.weight);
    ing_cbm_done_ones = 15'(rec.ones);
    pending_done = rec;
  endtask

  // Decoder model: read the received word, write the decision word two
  // cycles behind, read the decision word back, then finish
  bit bfd_go = 1'b0;
  int bfd_phase = 0;
  int bfd_col = 0;
  int bfd_wait = 0;
  cw_rec bfd_rec;
  cw_rec bfd_next;
  int bfd_wr_q[$];
  int rx_due[$];
  int rx_col_due[$];
  int dec_due[$];
  int dec_col_due[$];

  always @(negedge clk) begin
    bfd_cbm_rx_rd_en = 1'b0;
    bfd_cbm_dec_rd_en = 1'b0;
    bfd_cbm_dec_wr_en = 1'b0;
    bfd_cbm_done = 1'b0;
    if (!rst_n) begin
      bfd_busy  = 1'b0;
      bfd_phase = 0;
    end else begin
      if (bfd_go) begin
        bfd_go = 1'b0;
        bfd_rec = bfd_next;
        bfd_busy = 1'b1;
        bfd_phase = 1;
        bfd_col = 0;
      end

      // Decision writes trail the received-word reads
      if (bfd_wr_q.size() != 0) begin
        bfd_cbm_dec_wr_en   = 1'b1;
        bfd_cbm_dec_wr_col  = 8'(bfd_wr_q[0]);
        bfd_cbm_dec_wr_data = decision(bfd_rec.id, bfd_wr_q[0]);
        void'(bfd_wr_q.pop_front());
      end

      case (bfd_phase)
        1: begin
          if ($urandom_range(99) >= bfd_bubble_percent) begin
            bfd_cbm_rx_rd_en  = 1'b1;
            bfd_cbm_rx_rd_col = 8'(bfd_col);
            bfd_col++;
            if (bfd_col == COLS) begin
              bfd_phase = 2;
              bfd_col   = 0;
              bfd_wait  = 4;
            end
          end
        end
        2: begin
          // Wait for the last decision write
          if (bfd_wait != 0) begin
            bfd_wait--;
          end else if (bfd_wr_q.size() == 0 && !bfd_cbm_dec_wr_en) begin
            bfd_phase = 3;
          end
        end
        3: begin
          // Read the decision word back; rewrite a column behind the read
          if ($urandom_range(99) >= bfd_bubble_percent) begin
            bfd_cbm_dec_rd_en  = 1'b1;
            bfd_cbm_dec_rd_col = 8'(bfd_col);
            if (bfd_col >= 3 && !bfd_cbm_dec_wr_en) begin
              bfd_cbm_dec_wr_en   = 1'b1;
              bfd_cbm_dec_wr_col  = 8'(bfd_col - 3);
              bfd_cbm_dec_wr_data = decision(bfd_rec.id, bfd_col - 3);
            end
            bfd_col++;
            if (bfd_col == COLS) begin
              bfd_phase = 4;
              bfd_wait  = 2 + $urandom_range(bfd_latency_max);
            end
          end
        end
        4: begin
          if (bfd_wait != 0) begin
            bfd_wait--;
          end else begin
            bfd_rec.ok = 1'($urandom);
            bfd_rec.iters = 1 + $urandom_range(7);
            bfd_rec.corr = $urandom_range(300);
            bfd_rec.decoded = 1'b1;
            bfd_cbm_done = 1'b1;
            bfd_cbm_done_ok = bfd_rec.ok;
            bfd_cbm_done_iters = 5'(bfd_rec.iters);
            bfd_cbm_done_corr = 15'(bfd_rec.corr);
            bfd_phase = 5;
          end
        end
        5: begin
          bfd_busy  = 1'b0;
          bfd_phase = 0;
        end
        default: begin
        end
      endcase
    end
  end

  // Output model: take one slot, read it whole, hold it, free it
  bit out_holding = 1'b0;
  int out_phase = 0;
  int out_col = 0;
  int out_wait = 0;
  bit out_take_seen = 1'b0;
  cw_rec out_rec;
  int out_due[$];
  int out_col_due[$];

  always @(negedge clk) begin
    out_cbm_rd_en = 1'b0;
    out_cbm_free = 1'b0;
    out_cbm_free_rb = 1'b0;
    if (!rst_n) begin
      out_cbm_ready = 1'b0;
      out_phase = 0;
    end else begin
      if (out_take_seen) begin
        out_take_seen = 1'b0;
        out_phase = 1;
        out_col = 0;
      end
      case (out_phase)
        1: begin
          if ($urandom_range(99) >= out_bubble_percent) begin
            out_cbm_rd_en  = 1'b1;
            out_cbm_rd_col = 8'(out_col);
            out_col++;
            if (out_col == COLS) begin
              out_phase = 2;
              out_wait  = 3 + out_hold_min + $urandom_range(out_hold_max - out_hold_min);
            end
          end
        end
        2: begin
          if (out_wait != 0) begin
            out_wait--;
          end else begin
            out_cbm_free = 1'b1;
            out_cbm_free_rb = out_rec.is_soft && out_rec.ok && ($urandom_range(99) < 80);
            out_phase = 0;
            if (!out_rec.is_soft) begin
              consumed++;
            end
          end
        end
        default: begin
        end
      endcase
      out_cbm_ready = (out_phase == 0 || out_cbm_free) && !out_take_seen &&
          ($urandom_range(99) < out_ready_percent);
    end
  end

  // Soft sequence model: take the working set, build, then release it or
  // convert; decode; wait for output and, when asked, read the bins back
  int soft_phase = 0;
  int soft_wait = 0;
  bit soft_granted = 1'b0;
  bit soft_started_seen = 1'b0;
  bit soft_freed = 1'b0;
  bit soft_freed_rb = 1'b0;
  bit soft_rb_seen = 1'b0;

  always @(negedge clk) begin
    sfb_cbm_conv_done = 1'b0;
    lsd_cbm_done = 1'b0;
    rrs_cbm_sws_release = 1'b0;
    sfb_cbm_rb_done = 1'b0;
    if (!rst_n) begin
      rrs_cbm_sws_valid = 1'b0;
      soft_phase = 0;
    end else begin
      case (soft_phase)
        0: begin
          if (soft_started < soft_goal && $urandom_range(999) < soft_rate) begin
            soft_rec = new();
            soft_rec.id = 4096 + soft_started;
            soft_rec.is_soft = 1'b1;
            soft_rec.kind = TKN_KIND_DECODE;
            soft_rec.decoded = 1'b1;
            rrs_cbm_sws_valid = 1'b1;
            rrs_cbm_sws_job = 5'(soft_rec.id);
            rrs_cbm_sws_cw = 3'(soft_rec.id >> 5);
            rrs_cbm_sws_code = 8'(soft_rec.id >> 8);
            soft_granted = 1'b0;
            soft_phase = 1;
            soft_started++;
          end
        end
        1: begin
          if (soft_granted) begin
            rrs_cbm_sws_valid = 1'b0;
            soft_wait = $urandom_range(soft_build_max);
            soft_phase = 2;
          end
        end
        2: begin
          if (soft_wait != 0) begin
            soft_wait--;
          end else if ($urandom_range(99) < soft_release_percent) begin
            rrs_cbm_sws_release = 1'b1;
            soft_finished++;
            soft_phase = 0;
          end else begin
            sfb_cbm_conv_done = 1'b1;
            soft_started_seen = 1'b0;
            soft_phase = 3;
          end
        end
        3: begin
          if (soft_started_seen) begin
            soft_wait  = $urandom_range(soft_decode_max);
            soft_phase = 4;
          end
        end
        4: begin
          if (soft_wait != 0) begin
            soft_wait--;
          end else begin
            soft_rec.ok = 1'($urandom);
            soft_rec.iters = 1 + $urandom_range(19);
            lsd_cbm_done = 1'b1;
            lsd_cbm_done_ok = soft_rec.ok;
            lsd_cbm_done_iters = 5'(soft_rec.iters);
            soft_freed = 1'b0;
            soft_phase = 5;
          end
        end
        5: begin
          if (soft_freed) begin
            soft_rb_seen = 1'b0;
            if (soft_freed_rb) begin
              soft_phase = 6;
            end else begin
              soft_finished++;
              soft_phase = 0;
            end
          end
        end
        6: begin
          if (soft_rb_seen) begin
            soft_wait  = $urandom_range(900);
            soft_phase = 7;
          end
        end
        7: begin
          if (soft_wait != 0) begin
            soft_wait--;
          end else begin
            sfb_cbm_rb_done = 1'b1;
            soft_finished++;
            soft_phase = 0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Hard decisions of the working set, two cycles after each read
  logic lsd_rd_s1 = 1'b0;
  logic [TKN_COL_W-1:0] lsd_col_s1 = '0;

  always @(posedge clk) begin
    lsd_rd_s1  <= cbm_lsd_rd_en;
    lsd_col_s1 <= cbm_lsd_rd_col;
    if (lsd_rd_s1) begin
      lsd_cbm_rd_sign <= soft_sign(soft_rec.id, int'(lsd_col_s1));
    end
  end

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      mon_cycle++;

      // Soft working set handshakes
      if (rrs_cbm_sws_valid && cbm_rrs_sws_ready) begin
        soft_granted = 1'b1;
      end
      if (cbm_lsd_start) begin
        soft_started_seen = 1'b1;
      end
      if (lsd_cbm_done) begin
        soft_out_pending = 1'b1;
        hard_ahead = 0;
      end
      if (cbm_sfb_rb_start) begin
        soft_rb_seen = 1'b1;
      end
      if (out_cbm_free && out_rec != null && out_rec.is_soft) begin
        soft_freed = 1'b1;
        soft_freed_rb = out_cbm_free_rb;
      end

      // Arrivals at output: a decoder result first, then ingest
      if (bfd_cbm_done) begin
        out_exp.push_back(bfd_rec);
      end
      if (ing_cbm_done_valid) begin
        produced++;
        pending_done.done_time = mon_cycle;
        if (pending_done.kind == TKN_KIND_DECODE) begin
          wait_exp.push_back(pending_done);
        end else begin
          out_exp.push_back(pending_done);
        end
      end

      // First owner change after output frees a slot in the grant order test
      if (order_watch && !order_seen && (cbm_bfd_start || cbm_ing_grant)) begin
        order_seen = 1'b1;
        order_start_first = cbm_bfd_start;
      end

      // Decoder start: oldest waiting codeword, copy only when fresh. The done
      // is registered in tkn_cbm, so the earliest start is two cycles after it.
      if (cbm_bfd_start) begin
        if (wait_exp.size() == 0) begin
          fail("decoder started with nothing waiting");
        end else begin
          bfd_next = wait_exp.pop_front();
          if (cbm_bfd_copy != (mon_cycle - bfd_next.done_time <= 2)) begin
            fail($sformatf(
                 "codeword %0d: copy %0d, done %0d cycles before the start",
                 bfd_next.id,
                 cbm_bfd_copy,
                 mon_cycle - bfd_next.done_time
                 ));
          end
          if (cbm_bfd_weight != 11'(bfd_next.weight)) begin
            fail($sformatf(
                 "codeword %0d: start weight %0d, expected %0d",
                 bfd_next.id,
                 cbm_bfd_weight,
                 bfd_next.weight
                 ));
          end
          if (bfd_busy || bfd_phase != 0) begin
            fail("decoder started while busy");
          end
          copies += cbm_bfd_copy;
          recomputes += !cbm_bfd_copy;
          bfd_go = 1'b1;
        end
      end

      // Decoder read data two cycles after each read, output read data four
      if (rx_due.size() != 0 && rx_due[0] == mon_cycle) begin
        if (cbm_bfd_rx_rd_data != received(bfd_rec.id, rx_col_due[0])) begin
          fail($sformatf("codeword %0d: received column %0d wrong", bfd_rec.id, rx_col_due[0]));
        end
        bfd_wr_q.push_back(rx_col_due[0]);
        void'(rx_due.pop_front());
        void'(rx_col_due.pop_front());
      end
      if (dec_due.size() != 0 && dec_due[0] == mon_cycle) begin
        if (cbm_bfd_dec_rd_data != decision(bfd_rec.id, dec_col_due[0])) begin
          fail($sformatf("codeword %0d: decision column %0d wrong", bfd_rec.id, dec_col_due[0]));
        end
        void'(dec_due.pop_front());
        void'(dec_col_due.pop_front());
      end
      if (out_due.size() != 0 && out_due[0] == mon_cycle) begin
        bit [127:0] expect_data;
        expect_data = out_rec.is_soft ? soft_sign(out_rec.id, out_col_due[0]) : out_rec.decoded ?
            decision(out_rec.id, out_col_due[0]) : received(out_rec.id, out_col_due[0]);
        if (cbm_out_rd_data != expect_data) begin
          fail($sformatf("codeword %0d: output column %0d wrong", out_rec.id, out_col_due[0]));
        end
        void'(out_due.pop_front());
        void'(out_col_due.pop_front());
      end
      if (bfd_cbm_rx_rd_en) begin
        rx_due.push_back(mon_cycle + 2);
        rx_col_due.push_back(bfd_cbm_rx_rd_col);
      end
      if (bfd_cbm_dec_rd_en) begin
        dec_due.push_back(mon_cycle + 2);
        dec_col_due.push_back(bfd_cbm_dec_rd_col);
      end
      if (out_cbm_rd_en) begin
        out_due.push_back(mon_cycle + OUT_READ_LATENCY);
        out_col_due.push_back(out_cbm_rd_col);
      end

      // Output handshake: the soft working set first, then slots in arrival order
      if (cbm_out_valid && out_cbm_ready && cbm_out_soft) begin
        if (!soft_out_pending) begin
          fail("soft working set offered before its decode finished");
        end else begin
          out_rec = soft_rec;
          soft_out_pending = 1'b0;
          soft_served++;
          if (hard_ahead != 0) begin
            soft_ahead++;
          end
          if (cbm_out_job != 5'(out_rec.id) || cbm_out_cw != 3'(out_rec.id >> 5) ||
              cbm_out_code != 8'(out_rec.id >> 8) || cbm_out_tag != 0 ||
              cbm_out_kind != TKN_KIND_DECODE || cbm_out_dec_ok != out_rec.ok ||
              cbm_out_iters != 5'(out_rec.iters) || cbm_out_corr != 0 || cbm_out_weight != 0 ||
              cbm_out_ones != 0) begin
            fail($sformatf("soft codeword %0d: output fields wrong", out_rec.id));
          end
          out_take_seen = 1'b1;
        end
      end else if (cbm_out_valid && out_cbm_ready) begin
        if (soft_out_pending) begin
          hard_ahead++;
          if (hard_ahead > 1) begin
            fail("second hard codeword served while the soft working set waits");
          end
        end
        if (out_exp.size() == 0) begin
          fail("output offered a slot nobody queued");
        end else begin
          out_rec = out_exp.pop_front();
          if (cbm_out_job != 5'(out_rec.id) || cbm_out_cw != 3'(out_rec.id >> 5) ||
              cbm_out_tag != 5'(out_rec.id >> 8) || cbm_out_code != 8'(out_rec.id >> 13)) begin
            fail($sformatf("output order: expected codeword %0d", out_rec.id));
          end
          if (cbm_out_kind != out_rec.kind || cbm_out_weight != 11'(out_rec.weight) ||
              cbm_out_ones != 15'(out_rec.ones)) begin
            fail($sformatf("codeword %0d: kind, weight or ones wrong", out_rec.id));
          end
          if (out_rec.decoded && (cbm_out_dec_ok != out_rec.ok ||
                                  cbm_out_iters != 5'(out_rec.iters) ||
                                  cbm_out_corr != 15'(out_rec.corr))) begin
            fail($sformatf("codeword %0d: decoder results wrong", out_rec.id));
          end
          if (!out_rec.decoded && (cbm_out_dec_ok || cbm_out_iters != 0 || cbm_out_corr != 0)) begin
            fail($sformatf("codeword %0d: decoder results on an undecoded codeword", out_rec.id));
          end
          out_take_seen = 1'b1;
        end
      end
    end
  end

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors_before;
  string test_name;

  task automatic begin_test(string name, int codewords);
    test_name = name;
    errors_before = errors;
    goal = codewords;
    started = 0;
    produced = 0;
    consumed = 0;
    copies = 0;
    recomputes = 0;
    take_wait_max = 0;
    soft_goal = 0;
    soft_rate = 0;
    soft_started = 0;
    soft_finished = 0;
    soft_served = 0;
    soft_ahead = 0;
    $display("[unit_cbm] RUN  %s (%0d codewords)", name, codewords);
  endtask

  task automatic finish_test(int watchdog);
    int waited = 0;
    while ((produced < goal || consumed < goal || fin || filling || soft_finished < soft_started ||
            soft_phase != 0) && waited < watchdog) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (produced != goal || consumed != goal) begin
      fail($sformatf(
           "stalled: %0d codewords produced, %0d consumed of %0d", produced, consumed, goal));
    end
    if (wait_exp.size() != 0 || out_exp.size() != 0 || bfd_phase != 0 || out_phase != 0) begin
      fail("work left over at the end");
    end
    if (soft_finished != soft_started || soft_phase != 0 || cbm_sws_owner != TKN_SWS_FREE) begin
      fail($sformatf(
           "%0d of %0d soft sequences finished, working set owner %0d",
           soft_finished,
           soft_started,
           cbm_sws_owner
           ));
    end
  endtask

  task automatic end_test();
    if (errors == errors_before) begin
      passed++;
      $display("[unit_cbm] PASS %s (%0d copy starts, %0d recompute starts, longest slot wait %0d)",
               test_name, copies, recomputes, take_wait_max);
      if (soft_started != 0) begin
        $display("[unit_cbm]      %0d soft sequences, %0d reached output, %0d after a hard offer",
                 soft_started, soft_served, soft_ahead);
      end
    end else begin
      failed++;
      $display("[unit_cbm] FAIL %s (%0d errors)", test_name, errors - errors_before);
    end
  endtask

  // Tests
  task automatic test_basic();
    begin_test("basic_flow", 24);
    decode_percent = 50;
    bad_percent = 0;
    col_gap_max = 2;
    idle_max = 3;
    bfd_latency_max = 50;
    bfd_bubble_percent = 0;
    out_ready_percent = 100;
    out_hold_min = 0;
    out_hold_max = 20;
    out_bubble_percent = 0;
    finish_test(200000);
    end_test();
  endtask

  task automatic test_copy_and_recompute();
    begin_test("copy_and_recompute", 60);
    decode_percent = 100;
    bad_percent = 0;
    col_gap_max = 8;
    idle_max = 0;
    bfd_latency_max = 1500;
    bfd_bubble_percent = 0;
    out_ready_percent = 100;
    out_hold_min = 0;
    out_hold_max = 200;
    finish_test(2000000);
    if (copies == 0 || recomputes == 0) begin
      fail($sformatf("%0d copy and %0d recompute starts, expected both", copies, recomputes));
    end
    end_test();
  endtask

  task automatic test_random_timing();
    begin_test("random_timing", 300);
    decode_percent = 60;
    bad_percent = 15;
    col_gap_max = 4;
    idle_max = 40;
    bfd_latency_max = 400;
    bfd_bubble_percent = 20;
    out_ready_percent = 60;
    out_hold_min = 0;
    out_hold_max = 600;
    out_bubble_percent = 20;
    finish_test(5000000);
    end_test();
  endtask

  // Output very slow for hundreds of codewords: no deadlock, and once the
  // output is fast again ingest gets a slot at once
  task automatic test_slow_output();
    int slow_wait;
    begin_test("slow_output", 300);
    decode_percent = 90;
    bad_percent = 5;
    col_gap_max = 2;
    idle_max = 2;
    bfd_latency_max = 300;
    bfd_bubble_percent = 0;
    out_ready_percent = 100;
    out_hold_min = 2000;
    out_hold_max = 4000;
    out_bubble_percent = 0;
    finish_test(20000000);
    slow_wait = take_wait_max;
    if (slow_wait < 1000) begin
      fail($sformatf("output was slow but ingest never waited long (%0d cycles)", slow_wait));
    end
    end_test();

    begin_test("slow_output_recovery", 40);
    decode_percent = 90;
    bad_percent = 0;
    col_gap_min = 8;
    col_gap_max = 8;
    idle_max = 0;
    bfd_latency_max = 500;
    out_hold_min = 0;
    out_hold_max = 260;
    finish_test(2000000);
    if (take_wait_max > 1) begin
      fail($sformatf("ingest waited %0d cycles for a slot at stream pace", take_wait_max));
    end
    end_test();
  endtask

  // Soft sequences while hard traffic runs at full rate, and with slow output
  task automatic test_soft_working_set();
    begin_test("soft_working_set", 400);
    decode_percent = 60;
    bad_percent = 5;
    col_gap_min = 1;
    col_gap_max = 2;
    idle_max = 3;
    bfd_latency_max = 300;
    bfd_bubble_percent = 10;
    out_ready_percent = 70;
    out_hold_min = 0;
    out_hold_max = 300;
    out_bubble_percent = 10;
    soft_goal = 40;
    soft_rate = 20;
    soft_build_max = 2000;
    soft_decode_max = 3000;
    soft_release_percent = 15;
    finish_test(20000000);
    if (soft_started != 40 || soft_served == 0) begin
      fail($sformatf("%0d soft sequences started, %0d served", soft_started, soft_served));
    end
    end_test();

    begin_test("soft_slow_output", 150);
    decode_percent = 90;
    bad_percent = 0;
    col_gap_max = 2;
    idle_max = 2;
    bfd_latency_max = 300;
    out_ready_percent = 100;
    out_hold_min = 1500;
    out_hold_max = 3000;
    out_bubble_percent = 0;
    soft_goal = 15;
    soft_rate = 50;
    soft_build_max = 100;
    soft_decode_max = 200;
    soft_release_percent = 0;
    finish_test(20000000);
    if (soft_served != 15) begin
      fail($sformatf("%0d of 15 soft codewords served", soft_served));
    end
    end_test();
  endtask

  // Soft decodes that end while output, idle but rarely ready, leaves a hard
  // offer waiting: the offer must stay, and the working set follows it
  task automatic test_soft_behind_offer();
    begin_test("soft_behind_offer", 200);
    decode_percent = 60;
    bad_percent = 0;
    col_gap_min = 1;
    col_gap_max = 2;
    idle_max = 2;
    bfd_latency_max = 100;
    bfd_bubble_percent = 0;
    out_ready_percent = 3;
    out_hold_min = 0;
    out_hold_max = 20;
    out_bubble_percent = 0;
    soft_goal = 20;
    soft_rate = 50;
    soft_build_max = 100;
    soft_decode_max = 300;
    soft_release_percent = 0;
    finish_test(20000000);
    if (soft_ahead == 0) begin
      fail($sformatf("none of %0d soft codewords served behind a hard offer", soft_served));
    end
    end_test();
  endtask

  // A decoded codeword waits for its decision slot while ingest asks for a
  // slot, and output frees the first slot: the decoder gets it, ingest waits
  task automatic test_grant_order();
    begin_test("grant_order", 8);
    decode_percent = 100;
    bad_percent = 0;
    col_gap_min = 1;
    col_gap_max = 1;
    idle_max = 0;
    bfd_latency_max = 0;
    bfd_bubble_percent = 0;
    out_ready_percent = 0;
    out_hold_min = 0;
    out_hold_max = 0;
    out_bubble_percent = 0;
    repeat (6000) @(posedge clk);
    if (out_exp.size() != 3 || wait_exp.size() != 1 || !ing_cbm_req || cbm_ing_grant) begin
      fail($sformatf(
           "output blocked: %0d queued for output, %0d waiting, request %0d, expected 3, 1 and 1",
           out_exp.size(), wait_exp.size(), ing_cbm_req));
    end
    order_seen  = 1'b0;
    order_watch = 1'b1;
    @(negedge clk);
    out_ready_percent = 100;
    finish_test(200000);
    order_watch = 1'b0;
    if (!order_seen || !order_start_first) begin
      fail("the slot freed by output went to ingest ahead of the waiting decision word");
    end
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic", 1000);
    col_gap_min = 1;
    decode_percent = 60;
    bad_percent = 10;
    col_gap_max = 2;
    idle_max = 5;
    bfd_latency_max = 300;
    out_ready_percent = 80;
    out_hold_min = 0;
    out_hold_max = 300;
    soft_goal = 1000;
    soft_rate = 30;
    soft_build_max = 500;
    soft_decode_max = 500;
    repeat (20000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    held = 1'b0;
    filling = 1'b0;
    fin = 1'b0;
    want_since = -1;
    ing_cbm_req = 1'b0;
    next_start = 0;
    now = 0;
    bfd_go = 1'b0;
    out_take_seen = 1'b0;
    wait_exp.delete();
    out_exp.delete();
    bfd_wr_q.delete();
    rx_due.delete();
    rx_col_due.delete();
    dec_due.delete();
    dec_col_due.delete();
    out_due.delete();
    out_col_due.delete();
    mon_cycle = 0;
    out_rec = null;
    soft_out_pending = 1'b0;
    if (cbm_ing_grant || cbm_out_valid || cbm_bfd_start || cbm_rrs_sws_ready ||
        cbm_lsd_start || cbm_sfb_rb_start || cbm_lsd_rd_en || cbm_sws_owner != TKN_SWS_FREE) begin
      fail("ports open in reset");
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    goal = 40;
    started = 0;
    produced = 0;
    consumed = 0;
    soft_goal = 6;
    soft_started = 0;
    soft_finished = 0;
    soft_served = 0;
    finish_test(2000000);
    end_test();
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_basic();
    test_copy_and_recompute();
    test_random_timing();
    test_slow_output();
    test_soft_working_set();
    test_soft_behind_offer();
    test_grant_order();
    test_reset_mid_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
