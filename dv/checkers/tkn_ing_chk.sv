// Ingest checker

module tkn_ing_chk #(
    parameter int SYN_BITS = 1920,
    parameter int BEAT_W   = 11
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_rd_tvalid,
    input logic                s_rd_tready,
    input logic [        15:0] s_rd_tdata,
    input logic                s_rd_tlast,
    input logic [         4:0] s_rd_tid,
    input logic [         2:0] s_rd_tuser,
    input logic                ing_in_valid,
    input logic                ing_accept,
    input logic [        15:0] ing_in_data,
    input logic                ing_in_last,
    input logic [         4:0] ing_in_tid,
    input logic [         2:0] ing_in_tuser,
    input logic [         1:0] ing_skid_count_q,
    input logic                ing_cbm_req,
    input logic                cbm_ing_grant,
    input logic                ing_cbm_wr_en,
    input logic                ing_cbm_done_valid,
    input logic                ing_rrs_dlv_valid,
    input logic                ing_stream_err,
    input logic [SYN_BITS-1:0] ing_bfd_syn,
    input logic                ing_sfb_start,
    input logic                ing_sfb_col_valid,
    input logic [         7:0] ing_sfb_col,
    input logic                ing_sfb_end,
    input logic                ing_sfb_end_good,
    input logic                ing_rrs_soft_busy,
    input logic                ing_valid_s1,
    input logic                ing_valid_s2,
    input logic                ing_valid_s3,
    input logic                ing_valid_s4,
    input logic                ing_valid_s5,
    input logic [  BEAT_W-1:0] ing_beat_q,
    input logic                ing_skip_q,
    input logic                ing_slot_q,
    input logic                ing_soft_q
);

  localparam int SYN_HOLD = 4;
  localparam int SLOT_BEAT = 7;
  localparam int SKID = 2;
  localparam int COLS = 145;
  localparam int COL_GAP = 8;
  localparam int START_LAG = 6;

  logic [1:0] slots_held;
  logic [1:0] good_pending;
  logic [2:0] syn_hold;

  // Slots held: granted and not yet handed over by a done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_held <= '0;
    end else begin
      slots_held <= slots_held + 2'(cbm_ing_grant) - 2'(ing_cbm_done_valid);
    end
  end

  // Beats in the skid buffer, in order, against the port and the consumer
  typedef logic [15+1+5+3:0] beat_t;
  beat_t skid_model[$];
  int    skid_depth;
  logic  skid_lost;
  logic  skid_changed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_model.delete();
      skid_depth <= 0;
      skid_lost <= 1'b0;
      skid_changed <= 1'b0;
    end else begin
      skid_depth <= skid_depth + int'(s_rd_tvalid && s_rd_tready) - int'(ing_accept);
      if (ing_accept) begin
        if (skid_model.size() == 0) begin
          skid_lost <= 1'b1;
        end else begin
          if (skid_model[0] != {ing_in_data, ing_in_last, ing_in_tid, ing_in_tuser}) begin
            skid_changed <= 1'b1;
          end
          void'(skid_model.pop_front());
        end
      end
      if (s_rd_tvalid && s_rd_tready) begin
        skid_model.push_back({s_rd_tdata, s_rd_tlast, s_rd_tid, s_rd_tuser});
      end
    end
  end

  // Good codewords delivered and not yet handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_pending <= '0;
    end else begin
      good_pending <= good_pending + 2'(ing_rrs_dlv_valid && !ing_soft_q) - 2'(ing_cbm_done_valid);
    end
  end

  // Cycles left in which the syndrome must hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_hold <= '0;
    end else if (ing_cbm_done_valid) begin
      syn_hold <= 3'(SYN_HOLD);
    end else if (syn_hold != '0) begin
      syn_hold <= syn_hold - 3'd1;
    end
  end

  // Soft stream to the builder: open codeword, next column and spacing
  logic sfb_open;
  int   sfb_next_col;
  int   sfb_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_open <= 1'b0;
      sfb_next_col <= 0;
      sfb_gap <= COL_GAP;
    end else begin
      if (ing_sfb_start) begin
        sfb_open <= 1'b1;
        sfb_next_col <= 0;
      end else if (ing_sfb_end) begin
        sfb_open <= 1'b0;
      end
      if (ing_sfb_col_valid) begin
        sfb_next_col <= int'(ing_sfb_col) + 1;
        sfb_gap <= 1;
      end else if (sfb_gap < COL_GAP) begin
        sfb_gap <= sfb_gap + 1;
      end
    end
  end

  // Soft busy flag against every forwarded soft read: the cycle in which the
  // read's first beat entered the skid buffer, and the last cycle with the flag low
  longint unsigned now;
  longint unsigned skid_push[$];
  longint unsigned first_accept[$];
  longint unsigned first_push[$];
  longint unsigned soft_push;
  longint unsigned busy_low;
  logic soft_push_known;
  logic end_check;
  logic soft_uncovered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now = 0;
      skid_push.delete();
      first_accept.delete();
      first_push.delete();
      soft_push = 0;
      busy_low = 0;
      soft_push_known = 1'b0;
      end_check = 1'b0;
      soft_uncovered <= 1'b0;
    end else begin
      now++;

      // The flag is registered, so it covers a beat from the cycle after it sits in the buffer
      if (end_check) begin
        if (soft_push_known && (!ing_rrs_soft_busy || busy_low >= soft_push + 2)) soft_uncovered <= 1'b1;
        end_check = 1'b0;
      end
      if (!ing_rrs_soft_busy) busy_low = now;

      if (ing_sfb_start) begin
        soft_push_known = 1'b0;
        foreach (first_accept[i]) begin
          if (first_accept[i] + 64'(START_LAG) == now) begin
            soft_push = first_push[i];
            soft_push_known = 1'b1;
          end
        end
      end
      if (ing_sfb_end) end_check = 1'b1;

      while (first_accept.size() != 0 && first_accept[0] + 64'(START_LAG) < now) begin
        void'(first_accept.pop_front());
        void'(first_push.pop_front());
      end
      if (ing_accept && skid_push.size() != 0) begin
        if (!ing_skip_q && ing_beat_q == '0) begin
          first_accept.push_back(now);
          first_push.push_back(skid_push[0]);
        end
        void'(skid_push.pop_front());
      end
      if (s_rd_tvalid && s_rd_tready) skid_push.push_back(now);
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Reset closes the stream
  a_ready_reset :
  assert property (@(posedge clk) started && !rst_n |-> !s_rd_tready)
  else $error("tkn_ing_chk: s_rd_tready high in reset");

  // Ready comes from a register: it is high exactly when the skid buffer
  // held at most one beat after the last edge
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> s_rd_tready == (ing_skid_count_q < 2'(SKID)))
  else $error("tkn_ing_chk: s_rd_tready does not follow the skid buffer's room");

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_skid_count_q <= 2'(SKID) && int'(ing_skid_count_q) == skid_depth &&
          ing_in_valid == (ing_skid_count_q != '0))
  else $error("tkn_ing_chk: skid buffer holds %0d beats, %0d accepted and not taken",
               ing_skid_count_q, skid_depth);

  // No beat is lost, reordered, changed or taken twice
  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) !skid_lost && !skid_changed)
  else $error("tkn_ing_chk: beat lost, changed or taken twice in the skid buffer");

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_tvalid && s_rd_tready |-> ing_skid_count_q < 2'(SKID) || ing_accept)
  else $error("tkn_ing_chk: beat accepted into a full skid buffer");

  // The stream waits only at the last beat of the first column block of a
  // hard codeword without a slot, once the tag lookup has said that it is hard
  a_wait_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_in_valid && !ing_accept |->
          ing_beat_q == BEAT_W'(SLOT_BEAT) && !ing_skip_q && !ing_slot_q && !ing_soft_q)
  else $error("tkn_ing_chk: beat held outside a slot wait");

  // Soft data never asks for a hard slot. A request is made only without a
  // slot, and it stays up until its grant.
  a_soft_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_cbm_req ##1 ing_cbm_req |-> !ing_soft_q)
  else $error("tkn_ing_chk: slot asked for a soft read");

  a_req_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_req |-> !ing_slot_q)
  else $error("tkn_ing_chk: slot asked for while one is held");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_req && !cbm_ing_grant |=> ing_cbm_req)
  else $error("tkn_ing_chk: slot request withdrawn before its grant");

  a_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_ing_grant |=> !ing_cbm_req && ing_slot_q)
  else $error("tkn_ing_chk: request still up, or no slot held, after a grant");

  // The builder sees whole codewords: start, columns in order, one end
  a_sfb_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sfb_start |-> !sfb_open && !ing_sfb_end && !ing_sfb_col_valid)
  else $error("tkn_ing_chk: soft start inside an open soft codeword");

  a_sfb_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sfb_col_valid |-> sfb_open && int'(ing_sfb_col) == sfb_next_col &&
          int'(ing_sfb_col) < COLS && sfb_gap >= COL_GAP)
  else $error("tkn_ing_chk: soft column %0d out of order or too early", ing_sfb_col);

  a_sfb_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sfb_end |-> sfb_open && !ing_sfb_col_valid &&
          (!ing_sfb_end_good || sfb_next_col == COLS))
  else $error("tkn_ing_chk: soft end without a start, or good before the last column");

  // Ready drops only while a hard codeword waits for its slot
  a_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !s_rd_tready && $past(s_rd_tready) |-> $past(ing_in_valid && !ing_accept))
  else $error("tkn_ing_chk: s_rd_tready dropped without a slot wait");

  // The channel controller holds a beat until it is taken
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_tvalid && !s_rd_tready |=> s_rd_tvalid && $stable(
      s_rd_tdata
  ) && $stable(
      s_rd_tlast
  ))
  else $error("tkn_ing_chk: stream beat changed before it was taken");

  // A grant comes only on a request
  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_ing_grant |-> ing_cbm_req)
  else $error("tkn_ing_chk: slot granted without a request");

  // At most the finishing slot and the next one
  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slots_held <= 2'd2)
  else $error("tkn_ing_chk: ingest holds %0d slots", slots_held);

  // Slot writes only with a slot held
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_wr_en |-> slots_held != '0)
  else $error("tkn_ing_chk: slot write without a slot");

  // One done per good codeword, after its delivery
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_done_valid |-> good_pending == 2'd1)
  else $error("tkn_ing_chk: done without a delivered codeword");

  a_good_bound :
  assert property (@(posedge clk) disable iff (!rst_n) good_pending <= 2'd1)
  else $error("tkn_ing_chk: two good codewords await their done");

  a_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_done_valid |-> slots_held != '0)
  else $error("tkn_ing_chk: done without a slot");

  // A codeword ends either delivered or discarded
  a_end_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_rrs_dlv_valid && ing_stream_err))
  else $error("tkn_ing_chk: codeword both delivered and discarded");

  // The decoder may copy the syndrome for four cycles after the done
  a_syn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) syn_hold != '0 |-> $stable(ing_bfd_syn))
  else $error("tkn_ing_chk: syndrome changed within %0d cycles of a done", SYN_HOLD);

  // Every forwarded soft read keeps the busy flag up from the cycle after its
  // first beat entered the skid buffer to the cycle after its end
  a_soft_busy_cover :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_uncovered)
  else $error("tkn_ing_chk: soft busy flag low while a forwarded soft read was still in ingest");

  // The flag drops once ingest holds no beat at all
  a_soft_busy_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_in_valid && ing_beat_q == '0 && !ing_skip_q && !ing_valid_s1 && !ing_valid_s2 &&
          !ing_valid_s3 && !ing_valid_s4 && !ing_valid_s5 && !ing_sfb_start && !ing_sfb_end
          |=> !ing_rrs_soft_busy)
  else $error("tkn_ing_chk: soft busy flag up with no beat in ingest");

  c_soft_busy_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_rrs_soft_busy && ing_in_valid && !ing_accept && ing_skid_count_q == 2'(SKID) && ing_in_last);

  c_slot_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ing_in_valid && !ing_accept);

  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) ing_skid_count_q == 2'(SKID));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ing_cbm_done_valid && ing_beat_q != '0);

  c_stream_err :
  cover property (@(posedge clk) disable iff (!rst_n) ing_stream_err);

  c_soft_good :
  cover property (@(posedge clk) disable iff (!rst_n) ing_sfb_end && ing_sfb_end_good);

  c_soft_cut :
  cover property (@(posedge clk) disable iff (!rst_n) ing_sfb_end && !ing_sfb_end_good);

endmodule

bind tkn_ing tkn_ing_chk #(
    .SYN_BITS(TKN_SYN_BITS),
    .BEAT_W  (BEAT_W)
) u_ing_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_rd_tvalid       (s_rd_tvalid),
    .s_rd_tready       (s_rd_tready),
    .s_rd_tdata        (s_rd_tdata),
    .s_rd_tlast        (s_rd_tlast),
    .s_rd_tid          (s_rd_tid),
    .s_rd_tuser        (s_rd_tuser),
    .ing_in_valid      (ing_in_valid),
    .ing_accept        (ing_accept),
    .ing_in_data       (ing_in_data),
    .ing_in_last       (ing_in_last),
    .ing_in_tid        (ing_in_tid),
    .ing_in_tuser      (ing_in_tuser),
    .ing_skid_count_q  (ing_skid_count_q),
    .ing_cbm_req       (ing_cbm_req),
    .cbm_ing_grant     (cbm_ing_grant),
    .ing_cbm_wr_en     (ing_cbm_wr_en),
    .ing_cbm_done_valid(ing_cbm_done_valid),
    .ing_rrs_dlv_valid (ing_rrs_dlv_valid),
    .ing_stream_err    (ing_stream_err),
    .ing_bfd_syn       (ing_bfd_syn),
    .ing_sfb_start     (ing_sfb_start),
    .ing_sfb_col_valid (ing_sfb_col_valid),
    .ing_sfb_col       (ing_sfb_col),
    .ing_sfb_end       (ing_sfb_end),
    .ing_sfb_end_good  (ing_sfb_end_good),
    .ing_rrs_soft_busy (ing_rrs_soft_busy),
    .ing_valid_s1      (ing_valid_s1),
    .ing_valid_s2      (ing_valid_s2),
    .ing_valid_s3      (ing_valid_s3),
    .ing_valid_s4      (ing_valid_s4),
    .ing_valid_s5      (ing_valid_s5),
    .ing_beat_q        (ing_beat_q),
    .ing_skip_q        (ing_skip_q),
    .ing_slot_q        (ing_slot_q),
    .ing_soft_q        (ing_soft_q)
);
