// Buffer manager checker

module tkn_cbm_chk #(
    parameter int SLOTS = 4,
    parameter int SLOT_W = 2,
    parameter int OWN_W = 3,
    parameter int COUNT_W = 3,
    parameter int COL_W = 8,
    parameter int META_W = 70,
    parameter int DISPATCH_BOUND = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ SLOTS*OWN_W-1:0] cbm_owner_q,
    input logic [             1:0] cbm_ing_count_q,
    input logic [      SLOT_W-1:0] cbm_ing_head_q,
    input logic [      SLOT_W-1:0] cbm_ing_tail_q,
    input logic [      SLOT_W-1:0] cbm_ing_wr_slot,
    input logic [     COUNT_W-1:0] cbm_wait_count,
    input logic                    cbm_wait_in_valid,
    input logic                    cbm_wait_in_ready,
    input logic                    cbm_start,
    input logic                    cbm_wait_valid,
    input logic [      SLOT_W-1:0] cbm_wait_head,
    input logic                    cbm_dec_busy_q,
    input logic [      SLOT_W-1:0] cbm_rx_slot_q,
    input logic [      SLOT_W-1:0] cbm_dec_slot_q,
    input logic [SLOTS*SLOT_W-1:0] cbm_outq_q,
    input logic [     COUNT_W-1:0] cbm_outq_count_q,
    input logic [     COUNT_W-1:0] cbm_outq_count_next,
    input logic                    cbm_out_busy_q,
    input logic [      SLOT_W-1:0] cbm_out_slot_q,
    input logic [       SLOTS-1:0] cbm_free_mask,
    input logic [     COUNT_W-1:0] cbm_free_count,
    input logic [      SLOT_W-1:0] cbm_free_low,
    input logic [      SLOT_W-1:0] cbm_free_high,
    input logic                    cbm_open_q,
    input logic                    cbm_ing_avail,
    input logic                    cbm_ing_take,
    input logic                    ing_cbm_req,
    input logic                    cbm_ing_grant,
    input logic                    ing_cbm_wr_en,
    input logic [       COL_W-1:0] ing_cbm_wr_col,
    input logic                    ing_cbm_done_valid,
    input logic                    cbm_fill_en_s1,
    input logic [      SLOT_W-1:0] cbm_fill_slot_s1,
    input logic [       COL_W-1:0] cbm_fill_col_s1,
    input logic                    cbm_done_s1,
    input logic [      SLOT_W-1:0] cbm_done_slot_s1,
    input logic                    cbm_bfd_start,
    input logic                    cbm_bfd_copy,
    input logic                    bfd_cbm_rx_rd_en,
    input logic                    bfd_cbm_dec_rd_en,
    input logic                    bfd_cbm_dec_wr_en,
    input logic [       COL_W-1:0] bfd_cbm_dec_rd_col,
    input logic [       COL_W-1:0] bfd_cbm_dec_wr_col,
    input logic                    bfd_cbm_done,
    input logic                    cbm_out_valid,
    input logic                    out_cbm_ready,
    input logic                    cbm_out_soft,
    input logic [      META_W-1:0] cbm_out_bundle,
    input logic                    out_cbm_rd_en,
    input logic [       COL_W-1:0] out_cbm_rd_col,
    input logic                    out_cbm_free,
    input logic                    out_cbm_free_rb,
    input logic [             2:0] cbm_sws_owner,
    input logic                    cbm_sws_held,
    input logic                    cbm_sws_pending,
    input logic                    rrs_cbm_sws_valid,
    input logic                    cbm_rrs_sws_ready,
    input logic                    rrs_cbm_sws_release,
    input logic                    sfb_cbm_conv_done,
    input logic                    cbm_lsd_start,
    input logic                    lsd_cbm_done,
    input logic                    cbm_lsd_rd_en,
    input logic [       COL_W-1:0] cbm_lsd_rd_col,
    input logic                    cbm_drain_en_q,
    input logic [       COL_W-1:0] cbm_drain_col_q,
    input logic                    cbm_sfb_rb_start,
    input logic                    sfb_cbm_rb_done
);

  localparam logic [OWN_W-1:0] OWN_FREE = 3'd0;
  localparam logic [OWN_W-1:0] OWN_ING = 3'd1;
  localparam logic [OWN_W-1:0] OWN_WAIT = 3'd2;
  localparam logic [OWN_W-1:0] OWN_BFD_RX = 3'd3;
  localparam logic [OWN_W-1:0] OWN_BFD_DEC = 3'd4;
  localparam logic [OWN_W-1:0] OWN_OUTQ = 3'd5;
  localparam logic [OWN_W-1:0] OWN_OUT = 3'd6;

  localparam logic [2:0] SWS_FREE = 3'd0;
  localparam logic [2:0] SWS_BUILD = 3'd1;
  localparam logic [2:0] SWS_DECODE = 3'd2;
  localparam logic [2:0] SWS_OUTPUT = 3'd3;
  localparam logic [2:0] SWS_READBACK = 3'd4;

  int count_free;
  int count_ing;
  int count_wait;
  int count_rx;
  int count_dec;
  int count_outq;
  int count_out;
  int count_bad;
  logic outq_owned;
  logic outq_distinct;
  logic [7:0] dispatch_wait;

  logic [OWN_W-1:0] own_ing_head;
  logic [OWN_W-1:0] own_ing_tail;
  logic [OWN_W-1:0] own_ing_wr;
  logic [OWN_W-1:0] own_fill;
  logic [OWN_W-1:0] own_done;
  logic [OWN_W-1:0] own_wait_head;
  logic [OWN_W-1:0] own_rx;
  logic [OWN_W-1:0] own_dec;
  logic [OWN_W-1:0] own_out;
  logic [OWN_W-1:0] own_free_low;
  logic [OWN_W-1:0] own_free_high;

  // Owners of the slots the queues and ports name
  assign own_ing_head = cbm_owner_q[cbm_ing_head_q*OWN_W+:OWN_W];
  assign own_ing_tail = cbm_owner_q[cbm_ing_tail_q*OWN_W+:OWN_W];
  assign own_ing_wr = cbm_owner_q[cbm_ing_wr_slot*OWN_W+:OWN_W];
  assign own_fill = cbm_owner_q[cbm_fill_slot_s1*OWN_W+:OWN_W];
  assign own_done = cbm_owner_q[cbm_done_slot_s1*OWN_W+:OWN_W];
  assign own_wait_head = cbm_owner_q[cbm_wait_head*OWN_W+:OWN_W];
  assign own_rx = cbm_owner_q[cbm_rx_slot_q*OWN_W+:OWN_W];
  assign own_dec = cbm_owner_q[cbm_dec_slot_q*OWN_W+:OWN_W];
  assign own_out = cbm_owner_q[cbm_out_slot_q*OWN_W+:OWN_W];
  assign own_free_low = cbm_owner_q[cbm_free_low*OWN_W+:OWN_W];
  assign own_free_high = cbm_owner_q[cbm_free_high*OWN_W+:OWN_W];

  // Count the slots of every owner
  always_comb begin
    count_free = 0;
    count_ing  = 0;
    count_wait = 0;
    count_rx   = 0;
    count_dec  = 0;
    count_outq = 0;
    count_out  = 0;
    count_bad  = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (cbm_owner_q[slot*OWN_W+:OWN_W])
        OWN_FREE: count_free++;
        OWN_ING: count_ing++;
        OWN_WAIT: count_wait++;
        OWN_BFD_RX: count_rx++;
        OWN_BFD_DEC: count_dec++;
        OWN_OUTQ: count_outq++;
        OWN_OUT: count_out++;
        default: count_bad++;
      endcase
    end
  end

  // Queued output slots are owned by the queue and appear once
  always_comb begin
    outq_owned = 1'b1;
    outq_distinct = 1'b1;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (entry < int'(cbm_outq_count_q)) begin
        if (cbm_owner_q[cbm_outq_q[entry*SLOT_W+:SLOT_W]*OWN_W+:OWN_W] != OWN_OUTQ) begin
          outq_owned = 1'b0;
        end
        for (int other = 0; other < entry; other++) begin
          if (cbm_outq_q[other*SLOT_W+:SLOT_W] == cbm_outq_q[entry*SLOT_W+:SLOT_W]) begin
            outq_distinct = 1'b0;
          end
        end
      end
    end
  end

  // Cycles a waiting codeword has been ready to dispatch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_wait <= '0;
    end else if (cbm_open_q && cbm_wait_valid && !cbm_dec_busy_q && cbm_free_mask != '0 &&
                 !cbm_bfd_start) begin
      dispatch_wait <= dispatch_wait + 8'd1;
    end else begin
      dispatch_wait <= '0;
    end
  end

  // Shadow of the waiting queue, oldest slot in the low bits
  logic [SLOTS*SLOT_W-1:0] wait_shadow;
  logic [SLOTS*SLOT_W-1:0] wait_shifted;
  logic [COUNT_W-1:0] wait_shadow_count;
  logic [COUNT_W-1:0] wait_kept;
  logic wait_owned;
  logic wait_distinct;

  assign wait_shifted = cbm_start ? (wait_shadow >> SLOT_W) : wait_shadow;
  assign wait_kept = cbm_start ? wait_shadow_count - 1'b1 : wait_shadow_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_shadow <= '0;
      wait_shadow_count <= '0;
    end else begin
      wait_shadow <= wait_shifted;
      wait_shadow_count <= wait_kept + COUNT_W'(cbm_wait_in_valid);
      for (int position = 0; position < SLOTS; position++) begin
        if (cbm_wait_in_valid && wait_kept == COUNT_W'(position)) begin
          wait_shadow[position*SLOT_W+:SLOT_W] <= cbm_done_slot_s1;
        end
      end
    end
  end

  // Shadow entries name slots that wait, each slot once
  always_comb begin
    wait_owned = 1'b1;
    wait_distinct = 1'b1;
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (entry < int'(wait_shadow_count)) begin
        if (cbm_owner_q[wait_shadow[entry*SLOT_W+:SLOT_W]*OWN_W+:OWN_W] != OWN_WAIT) begin
          wait_owned = 1'b0;
        end
        for (int other = 0; other < entry; other++) begin
          if (wait_shadow[other*SLOT_W+:SLOT_W] == wait_shadow[entry*SLOT_W+:SLOT_W]) begin
            wait_distinct = 1'b0;
          end
        end
      end
    end
  end

  // Hard codewords output takes while the soft working set waits for it
  logic [1:0] hard_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_ahead <= '0;
    end else if (!cbm_sws_pending) begin
      hard_ahead <= '0;
    end else if (cbm_out_valid && out_cbm_ready && !cbm_out_soft && hard_ahead != 2'd3) begin
      hard_ahead <= hard_ahead + 2'd1;
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Every slot has exactly one owner, and the owners agree with the queues
  a_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == 0)
  else $error("tkn_cbm_chk: slot with an undefined owner");

  a_no_slot_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_free + count_ing + count_wait + count_rx + count_dec + count_outq + count_out == SLOTS)
  else $error("tkn_cbm_chk: slots lost");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_free == int'(cbm_free_count))
  else $error("tkn_cbm_chk: free count %0d, owners say %0d", cbm_free_count, count_free);

  // A finished slot stays with ingest for the cycle its registered done takes
  a_ing_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_ing == int'(cbm_ing_count_q) + int'(cbm_done_s1) &&
      (cbm_ing_count_q == '0 || (own_ing_head == OWN_ING && own_ing_tail == OWN_ING)))
  else $error("tkn_cbm_chk: ingest slots and owners disagree");

  a_done_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_done_s1 |-> own_done == OWN_ING &&
          (cbm_ing_count_q == '0 || (cbm_done_slot_s1 != cbm_ing_head_q &&
          cbm_done_slot_s1 != cbm_ing_tail_q)))
  else $error("tkn_cbm_chk: finished slot not held by ingest until its done is taken");

  a_ing_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_ing_count_q == 2'd2 |-> cbm_ing_head_q != cbm_ing_tail_q)
  else $error("tkn_cbm_chk: ingest holds one slot twice");

  a_wait_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_wait == int'(cbm_wait_count) && (!cbm_wait_valid || own_wait_head == OWN_WAIT))
  else $error("tkn_cbm_chk: waiting slots and owners disagree");

  a_dec_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_rx == int'(cbm_dec_busy_q) && count_dec == int'(cbm_dec_busy_q) &&
      (!cbm_dec_busy_q || (own_rx == OWN_BFD_RX && own_dec == OWN_BFD_DEC)))
  else $error("tkn_cbm_chk: decoder slots and owners disagree");

  a_outq_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_outq == int'(cbm_outq_count_q) && outq_owned && outq_distinct)
  else $error("tkn_cbm_chk: output queue and owners disagree");

  a_out_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_out == int'(cbm_out_busy_q) && (!cbm_out_busy_q || own_out == OWN_OUT))
  else $error("tkn_cbm_chk: output slot and owner disagree");

  // The output queue never overflows
  a_outq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_outq_count_q <= COUNT_W'(SLOTS) && cbm_outq_count_next <= COUNT_W'(SLOTS))
  else $error("tkn_cbm_chk: output queue overflow");

  // A slot is written only by its owner
  a_ing_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_wr_en |-> cbm_ing_count_q != '0 && own_ing_wr == OWN_ING)
  else $error("tkn_cbm_chk: ingest wrote a slot it does not own");

  // Ingest writes reach the slot RAMs one cycle late, from registers, while
  // the slot is still ingest's
  a_fill_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> cbm_fill_en_s1 == $past(ing_cbm_wr_en) &&
          cbm_done_s1 == $past(ing_cbm_done_valid) &&
          (!cbm_fill_en_s1 || (cbm_fill_col_s1 == $past(ing_cbm_wr_col) &&
          cbm_fill_slot_s1 == $past(cbm_ing_wr_slot))) &&
          (!cbm_done_s1 || cbm_done_slot_s1 == $past(cbm_ing_head_q)))
  else $error("tkn_cbm_chk: slot write or done not the registered one of ingest");

  a_fill_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_fill_en_s1 |-> own_fill == OWN_ING)
  else $error("tkn_cbm_chk: registered ingest write to a slot ingest does not own");

  a_ing_col0_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cbm_ing_take && ing_cbm_wr_en && ing_cbm_wr_col == '0))
  else $error("tkn_cbm_chk: take and first column write in one cycle");

  a_dec_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bfd_cbm_rx_rd_en || bfd_cbm_dec_rd_en || bfd_cbm_dec_wr_en) |-> cbm_dec_busy_q || cbm_bfd_start)
  else $error("tkn_cbm_chk: decoder used a slot port while it holds no slots");

  a_dec_same_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bfd_cbm_dec_rd_en && bfd_cbm_dec_wr_en && bfd_cbm_dec_rd_col == bfd_cbm_dec_wr_col))
  else $error("tkn_cbm_chk: decision column read and written in one cycle");

  a_out_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_cbm_rd_en || out_cbm_free) |-> cbm_out_busy_q || cbm_sws_held ||
          (cbm_out_valid && out_cbm_ready))
  else $error("tkn_cbm_chk: output used a slot it does not hold");

  // Slots are offered and handed over as the protocol says
  a_avail_reset :
  assert property (@(posedge clk) started && !rst_n |-> !cbm_ing_avail)
  else $error("tkn_cbm_chk: slot offered in reset");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_ing_take |-> cbm_ing_avail)
  else $error("tkn_cbm_chk: slot taken without an offer");

  // No slot goes to ingest ahead of its request, and one request gets one slot
  a_grant_reset :
  assert property (@(posedge clk) started && !rst_n |-> !cbm_ing_grant)
  else $error("tkn_cbm_chk: slot granted in reset");

  a_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_ing_take |-> ing_cbm_req && !cbm_ing_grant)
  else $error("tkn_cbm_chk: slot given to ingest without a pending request");

  a_grant_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && cbm_ing_grant |-> $past(ing_cbm_req) && !$past(cbm_ing_grant))
  else $error("tkn_cbm_chk: grant without a pending request, or twice on one request");

  a_grant_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_ing_grant |-> cbm_owner_q[cbm_ing_tail_q*OWN_W+:OWN_W] == OWN_ING && cbm_ing_count_q != '0)
  else $error("tkn_cbm_chk: grant of a slot that ingest does not own");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_ing_take |-> own_free_high == OWN_FREE && cbm_ing_count_q != 2'd2)
  else $error("tkn_cbm_chk: ingest given a slot that is not free");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_done_valid |-> cbm_ing_count_q != '0)
  else $error("tkn_cbm_chk: ingest done without a slot");

  a_done_routed :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_wait_in_valid |-> cbm_done_s1)
  else $error("tkn_cbm_chk: slot handed on without a registered done");

  a_start_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_bfd_start |-> cbm_wait_valid && own_wait_head == OWN_WAIT && own_free_low == OWN_FREE &&
          !cbm_dec_busy_q)
  else $error("tkn_cbm_chk: decoder started without a waiting and a free slot");

  a_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_bfd_start && cbm_ing_take |-> cbm_free_low != cbm_free_high)
  else $error("tkn_cbm_chk: decoder and ingest given the same slot");

  a_copy_start :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_copy |-> cbm_bfd_start)
  else $error("tkn_cbm_chk: copy without a start");

  // Waiting queue against its shadow: codewords reach the decoder in the
  // order ingest finished them, and no push finds the queue full
  a_wait_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_wait_count == wait_shadow_count && count_wait == int'(wait_shadow_count))
  else $error("tkn_cbm_chk: waiting queue holds %0d, shadow %0d", cbm_wait_count, wait_shadow_count);

  a_wait_shadow_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_wait_valid == (wait_shadow_count != '0) &&
      (!cbm_wait_valid || cbm_wait_head == wait_shadow[SLOT_W-1:0]))
  else $error("tkn_cbm_chk: waiting queue head differs from its shadow");

  a_wait_shadow_entries :
  assert property (@(posedge clk) disable iff (!rst_n) wait_owned && wait_distinct)
  else $error("tkn_cbm_chk: waiting queue names a slot twice or a slot that does not wait");

  a_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_wait_in_valid |-> cbm_wait_in_ready)
  else $error("tkn_cbm_chk: codeword pushed into a full waiting queue");

  a_bfd_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done |-> cbm_dec_busy_q)
  else $error("tkn_cbm_chk: decoder done without a codeword");

  // Priority: the last free slot is not given to ingest while a codeword
  // waits for an idle decoder
  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_ing_take && cbm_wait_valid && !cbm_dec_busy_q |-> cbm_free_count >= COUNT_W'(2))
  else $error("tkn_cbm_chk: last free slot given to ingest ahead of a waiting codeword");

  // Progress: a waiting codeword is dispatched within the bound once the
  // decoder is idle and a slot is free
  a_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_wait < 8'(DISPATCH_BOUND))
  else $error("tkn_cbm_chk: waiting codeword not dispatched");

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_out_valid && !out_cbm_ready |=> cbm_out_valid && $stable(
      {cbm_out_soft, cbm_out_bundle}
  ))
  else $error("tkn_cbm_chk: output offer dropped or changed before it was taken");

  a_out_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_out_valid && out_cbm_ready |-> !cbm_out_busy_q && !cbm_sws_held)
  else $error("tkn_cbm_chk: output took a second slot");

  // Soft working set: exactly one owner, entered only from the state before it
  a_sws_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_sws_owner <= SWS_READBACK)
  else $error("tkn_cbm_chk: soft working set with an undefined owner");

  a_sws_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_cbm_sws_valid && cbm_rrs_sws_ready |-> cbm_sws_owner == SWS_FREE ##1
          cbm_sws_owner == SWS_BUILD)
  else $error("tkn_cbm_chk: working set granted while owned");

  a_sws_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_rrs_sws_ready |-> cbm_sws_owner == SWS_FREE)
  else $error("tkn_cbm_chk: working set offered while owned");

  a_sws_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_cbm_sws_release |-> cbm_sws_owner == SWS_BUILD ##1 cbm_sws_owner == SWS_FREE)
  else $error("tkn_cbm_chk: working set released outside BUILD");

  a_sws_conv :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_cbm_conv_done |-> cbm_sws_owner == SWS_BUILD ##1 cbm_sws_owner == SWS_DECODE &&
          cbm_lsd_start)
  else $error("tkn_cbm_chk: conversion done outside BUILD, or no decoder start");

  a_sws_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_lsd_start |-> cbm_sws_owner == SWS_DECODE)
  else $error("tkn_cbm_chk: decoder started outside DECODE");

  a_sws_decode_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsd_cbm_done |-> cbm_sws_owner == SWS_DECODE ##1 cbm_sws_owner == SWS_OUTPUT)
  else $error("tkn_cbm_chk: decoder done outside DECODE");

  a_sws_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_lsd_rd_en |-> cbm_sws_owner == SWS_OUTPUT && !cbm_out_busy_q &&
          (cbm_sws_held || (cbm_out_valid && out_cbm_ready && cbm_out_soft)))
  else $error("tkn_cbm_chk: working set read while output does not hold it");

  // Output reads reach the slot RAMs and tkn_lsd one cycle late, from
  // registers, for the slot or working set that output holds
  a_sws_rd_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> cbm_lsd_rd_en == $past(out_cbm_rd_en && (cbm_sws_held ||
          (cbm_out_valid && out_cbm_ready && cbm_out_soft))) &&
          (!cbm_lsd_rd_en || cbm_lsd_rd_col == $past(out_cbm_rd_col)))
  else $error("tkn_cbm_chk: working-set read not the registered read of output");

  a_drain_rd_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> cbm_drain_en_q == $past(out_cbm_rd_en && (cbm_out_busy_q ||
          (cbm_out_valid && out_cbm_ready && !cbm_out_soft))) &&
          (!cbm_drain_en_q || (cbm_drain_col_q == $past(out_cbm_rd_col) && cbm_out_busy_q)))
  else $error("tkn_cbm_chk: slot read not the registered read of output");

  a_rd_kinds_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(cbm_lsd_rd_en && cbm_drain_en_q))
  else $error("tkn_cbm_chk: slot and working set read for output in one cycle");

  a_sws_free_rb :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_cbm_free && out_cbm_free_rb |-> cbm_sws_held ##1
          cbm_sws_owner == SWS_READBACK && cbm_sfb_rb_start)
  else $error("tkn_cbm_chk: read-back asked for a hard slot or not started");

  a_sws_rb_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_sfb_rb_start |-> cbm_sws_owner == SWS_READBACK)
  else $error("tkn_cbm_chk: read-back started outside READBACK");

  a_sws_rb_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfb_cbm_rb_done |-> cbm_sws_owner == SWS_READBACK ##1 cbm_sws_owner == SWS_FREE)
  else $error("tkn_cbm_chk: read-back done outside READBACK");

  a_sws_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_sws_held |-> cbm_sws_owner == SWS_OUTPUT && !cbm_out_busy_q)
  else $error("tkn_cbm_chk: output holds the working set outside OUTPUT");

  // The working set waits for at most the one hard codeword already offered
  a_sws_first :
  assert property (@(posedge clk) disable iff (!rst_n) hard_ahead <= 2'd1)
  else $error("tkn_cbm_chk: hard codewords served ahead of the soft working set");

  c_priority_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      cbm_wait_valid && !cbm_dec_busy_q && cbm_free_count == COUNT_W'(1) && !cbm_ing_avail);

  // A decision word takes the last free slot while ingest asks for it
  c_request_behind_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_req && !cbm_ing_grant && cbm_start && cbm_free_count == COUNT_W'(1));

  c_copy :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_bfd_copy);

  c_recompute :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start && !cbm_bfd_copy);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_free_count == '0);

  c_sws_over_hard :
  cover property (@(posedge clk) disable iff (!rst_n)
      cbm_out_valid && out_cbm_ready && cbm_out_soft && cbm_outq_count_q != '0);

  c_sws_release :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_cbm_sws_release);

endmodule

bind tkn_cbm tkn_cbm_chk #(
    .SLOTS  (TKN_SLOTS),
    .SLOT_W (TKN_SLOT_W),
    .OWN_W  (OWN_W),
    .COUNT_W(COUNT_W),
    .COL_W  (TKN_COL_W),
    .META_W (META_W)
) u_cbm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cbm_owner_q(cbm_owner_q),
    .cbm_ing_count_q(cbm_ing_count_q),
    .cbm_ing_head_q(cbm_ing_head_q),
    .cbm_ing_tail_q(cbm_ing_tail_q),
    .cbm_ing_wr_slot(cbm_ing_wr_slot),
    .cbm_wait_count(cbm_wait_count),
    .cbm_wait_in_valid(cbm_wait_in_valid),
    .cbm_wait_in_ready(cbm_wait_in_ready),
    .cbm_start(cbm_start),
    .cbm_wait_valid(cbm_wait_valid),
    .cbm_wait_head(cbm_wait_head),
    .cbm_dec_busy_q(cbm_dec_busy_q),
    .cbm_rx_slot_q(cbm_rx_slot_q),
    .cbm_dec_slot_q(cbm_dec_slot_q),
    .cbm_outq_q(cbm_outq_q),
    .cbm_outq_count_q(cbm_outq_count_q),
    .cbm_outq_count_next(cbm_outq_count_next),
    .cbm_out_busy_q(cbm_out_busy_q),
    .cbm_out_slot_q(cbm_out_slot_q),
    .cbm_free_mask(cbm_free_mask),
    .cbm_free_count(cbm_free_count),
    .cbm_free_low(cbm_free_low),
    .cbm_free_high(cbm_free_high),
    .cbm_open_q(cbm_open_q),
    .cbm_ing_avail(cbm_ing_avail),
    .cbm_ing_take(cbm_ing_take),
    .ing_cbm_req(ing_cbm_req),
    .cbm_ing_grant(cbm_ing_grant),
    .ing_cbm_wr_en(ing_cbm_wr_en),
    .ing_cbm_wr_col(ing_cbm_wr_col),
    .ing_cbm_done_valid(ing_cbm_done_valid),
    .cbm_fill_en_s1(cbm_fill_en_s1),
    .cbm_fill_slot_s1(cbm_fill_slot_s1),
    .cbm_fill_col_s1(cbm_fill_col_s1),
    .cbm_done_s1(cbm_done_s1),
    .cbm_done_slot_s1(cbm_done_slot_s1),
    .cbm_bfd_start(cbm_bfd_start),
    .cbm_bfd_copy(cbm_bfd_copy),
    .bfd_cbm_rx_rd_en(bfd_cbm_rx_rd_en),
    .bfd_cbm_dec_rd_en(bfd_cbm_dec_rd_en),
    .bfd_cbm_dec_wr_en(bfd_cbm_dec_wr_en),
    .bfd_cbm_dec_rd_col(bfd_cbm_dec_rd_col),
    .bfd_cbm_dec_wr_col(bfd_cbm_dec_wr_col),
    .bfd_cbm_done(bfd_cbm_done),
    .cbm_out_valid(cbm_out_valid),
    .out_cbm_ready(out_cbm_ready),
    .cbm_out_soft(cbm_out_soft),
    .cbm_out_bundle({
      cbm_out_kind,
      cbm_out_dec_ok,
      cbm_out_job,
      cbm_out_cw,
      cbm_out_tag,
      cbm_out_code,
      cbm_out_iters,
      cbm_out_corr,
      cbm_out_weight,
      cbm_out_ones
    }),
    .out_cbm_rd_en(out_cbm_rd_en),
    .out_cbm_rd_col(out_cbm_rd_col),
    .out_cbm_free(out_cbm_free),
    .out_cbm_free_rb(out_cbm_free_rb),
    .cbm_sws_owner(cbm_sws_owner),
    .cbm_sws_held(cbm_sws_held),
    .cbm_sws_pending(cbm_sws_pending),
    .rrs_cbm_sws_valid(rrs_cbm_sws_valid),
    .cbm_rrs_sws_ready(cbm_rrs_sws_ready),
    .rrs_cbm_sws_release(rrs_cbm_sws_release),
    .sfb_cbm_conv_done(sfb_cbm_conv_done),
    .cbm_lsd_start(cbm_lsd_start),
    .lsd_cbm_done(lsd_cbm_done),
    .cbm_lsd_rd_en(cbm_lsd_rd_en),
    .cbm_lsd_rd_col(cbm_lsd_rd_col),
    .cbm_drain_en_q(cbm_drain_en_q),
    .cbm_drain_col_q(cbm_drain_col_q),
    .cbm_sfb_rb_start(cbm_sfb_rb_start),
    .sfb_cbm_rb_done(sfb_cbm_rb_done)
);
