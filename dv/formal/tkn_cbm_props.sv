// Buffer manager proof properties

module tkn_cbm_props (
    clk,
    rst_n,
    cbm_owner_q,
    cbm_ing_count_q,
    cbm_ing_head_q,
    cbm_ing_tail_q,
    cbm_done_s1,
    cbm_done_slot_s1,
    cbm_wait_in_valid,
    cbm_wait_in_ready,
    cbm_ing_head_push,
    cbm_wait_valid,
    cbm_wait_head,
    cbm_wait_count,
    cbm_start,
    cbm_free_low,
    cbm_free_high,
    cbm_ing_take,
    ing_cbm_req,
    cbm_ing_grant,
    cbm_dec_busy_q,
    cbm_rx_slot_q,
    cbm_dec_slot_q,
    cbm_outq_q,
    cbm_outq_count_q,
    cbm_out_busy_q,
    cbm_out_slot_q,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
    cbm_outq_head,
    cbm_sws_owner,
    cbm_sws_held,
    cbm_sws_pending,
    cbm_open_q,
    cbm_free_count
);

  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int OWN_W = 3;
  localparam int COUNT_W = 3;

  localparam logic [OWN_W-1:0] OWN_FREE = 3'd0;
  localparam logic [OWN_W-1:0] OWN_ING = 3'd1;
  localparam logic [OWN_W-1:0] OWN_WAIT = 3'd2;
  localparam logic [OWN_W-1:0] OWN_BFD_RX = 3'd3;
  localparam logic [OWN_W-1:0] OWN_BFD_DEC = 3'd4;
  localparam logic [OWN_W-1:0] OWN_OUTQ = 3'd5;
  localparam logic [OWN_W-1:0] OWN_OUT = 3'd6;
  localparam logic [2:0] SWS_OUTPUT = 3'd3;
  localparam logic [2:0] SWS_LAST = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic [SLOTS*OWN_W-1:0] cbm_owner_q;
  input logic [1:0] cbm_ing_count_q;
  input logic [SLOT_W-1:0] cbm_ing_head_q;
  input logic [SLOT_W-1:0] cbm_ing_tail_q;
  input logic cbm_done_s1;
  input logic [SLOT_W-1:0] cbm_done_slot_s1;
  input logic cbm_wait_in_valid;
  input logic cbm_wait_in_ready;
  input logic [SLOT_W-1:0] cbm_ing_head_push;
  input logic cbm_wait_valid;
  input logic [SLOT_W-1:0] cbm_wait_head;
  input logic [COUNT_W-1:0] cbm_wait_count;
  input logic cbm_start;
  input logic [SLOT_W-1:0] cbm_free_low;
  input logic [SLOT_W-1:0] cbm_free_high;
  input logic cbm_ing_take;
  input logic ing_cbm_req;
  input logic cbm_ing_grant;
  input logic cbm_dec_busy_q;
  input logic [SLOT_W-1:0] cbm_rx_slot_q;
  input logic [SLOT_W-1:0] cbm_dec_slot_q;
  input logic [SLOTS*SLOT_W-1:0] cbm_outq_q;
  input logic [COUNT_W-1:0] cbm_outq_count_q;
  input logic cbm_out_busy_q;
  input logic [SLOT_W-1:0] cbm_out_slot_q;
  input logic cbm_out_valid;
  input logic out_cbm_ready;
  input logic cbm_out_soft;
  input logic [SLOT_W-1:0] cbm_outq_head;
  input logic [2:0] cbm_sws_owner;
  input logic cbm_sws_held;
  input logic cbm_sws_pending;
  input logic cbm_open_q;
  input logic [COUNT_W-1:0] cbm_free_count;

  function automatic logic [OWN_W-1:0] owner_of(input logic [SLOT_W-1:0] slot);
    owner_of = cbm_owner_q[slot*OWN_W+:OWN_W];
  endfunction

  function automatic logic [COUNT_W-1:0] owners(input logic [OWN_W-1:0] code);
    owners = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      owners = owners + COUNT_W'(cbm_owner_q[slot*OWN_W+:OWN_W] == code);
    end
  endfunction

  // Shadow of the waiting queue, oldest in the low bits
  logic [SLOTS*SLOT_W-1:0] wait_shadow;
  logic [SLOTS*SLOT_W-1:0] wait_shifted;
  logic [COUNT_W-1:0] wait_shadow_count;
  logic [COUNT_W-1:0] wait_kept;
  logic wait_pop;

  assign wait_pop = cbm_start;
  assign wait_shifted = wait_pop ? (wait_shadow >> SLOT_W) : wait_shadow;
  assign wait_kept = wait_pop ? wait_shadow_count - 1'b1 : wait_shadow_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_shadow <= '0;
      wait_shadow_count <= '0;
    end else begin
      wait_shadow <= wait_shifted;
      wait_shadow_count <= wait_kept + COUNT_W'(cbm_wait_in_valid);
      for (int position = 0; position < SLOTS; position++) begin
        if (cbm_wait_in_valid && wait_kept == COUNT_W'(position)) begin
          wait_shadow[position*SLOT_W+:SLOT_W] <= cbm_ing_head_push;
        end
      end
    end
  end

  // Offer held from the last cycle and hard takes past a waiting working set
  logic offer_q;
  logic offer_soft_q;
  logic [SLOT_W-1:0] offer_slot_q;
  logic [1:0] overtakes;
  logic request_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
      offer_q <= 1'b0;
      offer_soft_q <= 1'b0;
      offer_slot_q <= '0;
      overtakes <= '0;
    end else begin
      request_pending_q <= ing_cbm_req && !cbm_ing_grant;
      offer_q <= cbm_out_valid && !out_cbm_ready;
      offer_soft_q <= cbm_out_soft;
      offer_slot_q <= cbm_outq_head;
      if (cbm_out_valid && out_cbm_ready && !cbm_out_soft && cbm_sws_pending) begin
        if (overtakes != 2'd3) overtakes <= overtakes + 2'd1;
      end else if (!cbm_sws_pending) begin
        overtakes <= '0;
      end
    end
  end

  // Owner counts and the owners of the slots the tables name
  logic [COUNT_W-1:0] count_ing;
  logic [COUNT_W-1:0] count_wait;
  logic [COUNT_W-1:0] count_rx;
  logic [COUNT_W-1:0] count_dec;
  logic [COUNT_W-1:0] count_outq;
  logic [COUNT_W-1:0] count_out;
  logic [OWN_W-1:0] own_ing_head;
  logic [OWN_W-1:0] own_ing_tail;
  logic [OWN_W-1:0] own_done;
  logic [OWN_W-1:0] own_rx;
  logic [OWN_W-1:0] own_dec;
  logic [OWN_W-1:0] own_out;
  logic [OWN_W-1:0] own_free_high;
  logic [OWN_W-1:0] own_free_low;
  logic ing_ok;
  logic decoder_ok;
  logic output_ok;
  logic offer_ok;

  assign count_ing = owners(OWN_ING);
  assign count_wait = owners(OWN_WAIT);
  assign count_rx = owners(OWN_BFD_RX);
  assign count_dec = owners(OWN_BFD_DEC);
  assign count_outq = owners(OWN_OUTQ);
  assign count_out = owners(OWN_OUT);
  assign own_ing_head = owner_of(cbm_ing_head_q);
  assign own_ing_tail = owner_of(cbm_ing_tail_q);
  assign own_done = owner_of(cbm_done_slot_s1);
  assign own_rx = owner_of(cbm_rx_slot_q);
  assign own_dec = owner_of(cbm_dec_slot_q);
  assign own_out = owner_of(cbm_out_slot_q);
  assign own_free_high = owner_of(cbm_free_high);
  assign own_free_low = owner_of(cbm_free_low);

  // A finished slot stays with ingest for the cycle its registered done takes
  assign ing_ok = cbm_ing_count_q != 2'd3 &&
      count_ing == COUNT_W'(cbm_ing_count_q) + COUNT_W'(cbm_done_s1) &&
      (cbm_ing_count_q == 2'd0 || own_ing_head == OWN_ING) &&
      (cbm_ing_count_q != 2'd2 || (own_ing_tail == OWN_ING && cbm_ing_tail_q != cbm_ing_head_q)) &&
      (!cbm_done_s1 || (own_done == OWN_ING && (cbm_ing_count_q == 2'd0 ||
      (cbm_done_slot_s1 != cbm_ing_head_q && cbm_done_slot_s1 != cbm_ing_tail_q))));
  assign decoder_ok = count_rx == COUNT_W'(cbm_dec_busy_q) &&
      count_dec == COUNT_W'(cbm_dec_busy_q) &&
      (!cbm_dec_busy_q || (own_rx == OWN_BFD_RX && own_dec == OWN_BFD_DEC));
  assign output_ok = count_out == COUNT_W'(cbm_out_busy_q) &&
      (!cbm_out_busy_q || own_out == OWN_OUT);
  assign offer_ok = cbm_out_valid && cbm_out_soft == offer_soft_q &&
      (offer_soft_q || cbm_outq_head == offer_slot_q);

  // Ownership: every slot has one owner code, and the code matches the table
  // that holds the slot
  always @(posedge clk) begin
    if (rst_n) begin
      a_ingest_slots : assert (ing_ok);
      a_wait_count :
      assert (count_wait == wait_shadow_count && cbm_wait_count == wait_shadow_count);
      a_wait_head : assert (cbm_wait_valid == (wait_shadow_count != '0));
      a_wait_head_slot : assert (!cbm_wait_valid || cbm_wait_head == wait_shadow[SLOT_W-1:0]);
      a_wait_room : assert (!cbm_wait_in_valid || cbm_wait_in_ready);
      a_outq_count : assert (cbm_outq_count_q <= COUNT_W'(SLOTS) && count_outq == cbm_outq_count_q);
      a_decoder_pair : assert (decoder_ok);
      a_output_slot : assert (output_ok);

      // Grants go to free slots, and never the same slot twice in one cycle
      a_take_free : assert (!cbm_ing_take || own_free_high == OWN_FREE);
      a_start_free : assert (!cbm_start || own_free_low == OWN_FREE);
      a_grants_apart : assert (!(cbm_ing_take && cbm_start) || cbm_free_low != cbm_free_high);

      // A slot goes to ingest only on a request pending in the cycle before
      // the grant, and the granted slot is the one ingest fills
      a_take_requested : assert (!cbm_ing_take || (ing_cbm_req && !cbm_ing_grant));
      a_grant_pending : assert (!cbm_ing_grant || request_pending_q);
      a_grant_owned :
      assert (!cbm_ing_grant || (cbm_ing_count_q != 2'd0 && own_ing_tail == OWN_ING));

      // Progress: ingest never takes the last free slot from a codeword that
      // waits for an idle decoder, and such a codeword starts at once
      a_priority :
      assert (!(cbm_ing_take && cbm_wait_valid && !cbm_dec_busy_q) || cbm_free_count >= 3'd2);
      a_dispatch :
      assert (!(cbm_open_q && cbm_wait_valid && !cbm_dec_busy_q && cbm_free_count != '0) ||
              cbm_start);

      // Working set: output holds one entry at a time, offers stay until
      // taken, and hard traffic passes a waiting working set at most once
      a_sws_code : assert (cbm_sws_owner <= SWS_LAST);
      a_sws_held : assert (!cbm_sws_held || cbm_sws_owner == SWS_OUTPUT);
      a_output_one : assert (!(cbm_out_busy_q && cbm_sws_held));
      a_offer_stable : assert (!offer_q || offer_ok);
      a_soft_overtake : assert (overtakes <= 2'd1);
    end
  end

  // Queue entries name slots of their own owner code, each slot once
  for (genvar first = 0; first < SLOTS; first++) begin : g_entry
    always @(posedge clk) begin
      if (rst_n) begin
        a_owner_code : assert (owner_of(SLOT_W'(first)) <= OWN_OUT);
        a_wait_entry :
        assert (COUNT_W'(first) >= wait_shadow_count || owner_of(
            wait_shadow[first*SLOT_W+:SLOT_W]
        ) == OWN_WAIT);
        a_outq_entry :
        assert (COUNT_W'(first) >= cbm_outq_count_q || owner_of(
            cbm_outq_q[first*SLOT_W+:SLOT_W]
        ) == OWN_OUTQ);
      end
    end

    for (genvar second = first + 1; second < SLOTS; second++) begin : g_pair
      always @(posedge clk) begin
        if (rst_n) begin
          a_wait_distinct :
          assert (COUNT_W'(second) >= wait_shadow_count ||
              wait_shadow[first*SLOT_W+:SLOT_W] != wait_shadow[second*SLOT_W+:SLOT_W]);
          a_outq_distinct :
          assert (COUNT_W'(second) >= cbm_outq_count_q ||
              cbm_outq_q[first*SLOT_W+:SLOT_W] != cbm_outq_q[second*SLOT_W+:SLOT_W]);
        end
      end
    end
  end

endmodule

bind tkn_cbm tkn_cbm_props u_cbm_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .cbm_owner_q      (cbm_owner_q),
    .cbm_ing_count_q  (cbm_ing_count_q),
    .cbm_ing_head_q   (cbm_ing_head_q),
    .cbm_ing_tail_q   (cbm_ing_tail_q),
    .cbm_done_s1      (cbm_done_s1),
    .cbm_done_slot_s1 (cbm_done_slot_s1),
    .cbm_wait_in_valid(cbm_wait_in_valid),
    .cbm_wait_in_ready(cbm_wait_in_ready),
    .cbm_ing_head_push(cbm_done_slot_s1),
    .cbm_wait_valid   (cbm_wait_valid),
    .cbm_wait_head    (cbm_wait_head),
    .cbm_wait_count   (cbm_wait_count),
    .cbm_start        (cbm_start),
    .cbm_free_low     (cbm_free_low),
    .cbm_free_high    (cbm_free_high),
    .cbm_ing_take     (cbm_ing_take),
    .ing_cbm_req      (ing_cbm_req),
    .cbm_ing_grant    (cbm_ing_grant),
    .cbm_dec_busy_q   (cbm_dec_busy_q),
    .cbm_rx_slot_q    (cbm_rx_slot_q),
    .cbm_dec_slot_q   (cbm_dec_slot_q),
    .cbm_outq_q       (cbm_outq_q),
    .cbm_outq_count_q (cbm_outq_count_q),
    .cbm_out_busy_q   (cbm_out_busy_q),
    .cbm_out_slot_q   (cbm_out_slot_q),
    .cbm_out_valid    (cbm_out_valid),
    .out_cbm_ready    (out_cbm_ready),
    .cbm_out_soft     (cbm_out_soft),
    .cbm_outq_head    (cbm_outq_head),
    .cbm_sws_owner    (cbm_sws_owner),
    .cbm_sws_held     (cbm_sws_held),
    .cbm_sws_pending  (cbm_sws_pending),
    .cbm_open_q       (cbm_open_q),
    .cbm_free_count   (cbm_free_count)
);
