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
    input logic [ SLOTS*OWN_W-1:0] owner_q,
    input logic [             1:0] ing_count_q,
    input logic [      SLOT_W-1:0] ing_head_q,
    input logic [      SLOT_W-1:0] ing_tail_q,
    input logic [      SLOT_W-1:0] ing_wr_slot,
    input logic [     COUNT_W-1:0] wait_count,
    input logic                    wait_valid,
    input logic [      SLOT_W-1:0] wait_head,
    input logic                    dec_busy_q,
    input logic [      SLOT_W-1:0] rx_slot_q,
    input logic [      SLOT_W-1:0] dec_slot_q,
    input logic [SLOTS*SLOT_W-1:0] outq_q,
    input logic [     COUNT_W-1:0] outq_count_q,
    input logic [     COUNT_W-1:0] outq_count_next,
    input logic                    out_busy_q,
    input logic [      SLOT_W-1:0] out_slot_q,
    input logic [       SLOTS-1:0] free_mask,
    input logic [     COUNT_W-1:0] free_count,
    input logic [      SLOT_W-1:0] free_low,
    input logic [      SLOT_W-1:0] free_high,
    input logic                    open_q,
    input logic                    cbm_ing_avail,
    input logic                    ing_cbm_take,
    input logic                    ing_cbm_wr_en,
    input logic [       COL_W-1:0] ing_cbm_wr_col,
    input logic                    ing_cbm_done_valid,
    input logic                    cbm_bfd_start,
    input logic                    cbm_bfd_copy,
    input logic                    bfd_busy,
    input logic                    bfd_cbm_rx_rd_en,
    input logic                    bfd_cbm_dec_rd_en,
    input logic                    bfd_cbm_dec_wr_en,
    input logic [       COL_W-1:0] bfd_cbm_dec_rd_col,
    input logic [       COL_W-1:0] bfd_cbm_dec_wr_col,
    input logic                    bfd_cbm_done,
    input logic                    cbm_out_valid,
    input logic                    out_cbm_ready,
    input logic [      META_W-1:0] head_meta,
    input logic                    out_cbm_rd_en,
    input logic                    out_cbm_free
);

  localparam logic [OWN_W-1:0] OWN_FREE = 3'd0;
  localparam logic [OWN_W-1:0] OWN_ING = 3'd1;
  localparam logic [OWN_W-1:0] OWN_WAIT = 3'd2;
  localparam logic [OWN_W-1:0] OWN_BFD_RX = 3'd3;
  localparam logic [OWN_W-1:0] OWN_BFD_DEC = 3'd4;
  localparam logic [OWN_W-1:0] OWN_OUTQ = 3'd5;
  localparam logic [OWN_W-1:0] OWN_OUT = 3'd6;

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
  logic [OWN_W-1:0] own_wait_head;
  logic [OWN_W-1:0] own_rx;
  logic [OWN_W-1:0] own_dec;
  logic [OWN_W-1:0] own_out;
  logic [OWN_W-1:0] own_free_low;
  logic [OWN_W-1:0] own_free_high;

  // Owners of the slots the queues and ports name
  assign own_ing_head = owner_q[ing_head_q*OWN_W+:OWN_W];
  assign own_ing_tail = owner_q[ing_tail_q*OWN_W+:OWN_W];
  assign own_ing_wr = owner_q[ing_wr_slot*OWN_W+:OWN_W];
  assign own_wait_head = owner_q[wait_head*OWN_W+:OWN_W];
  assign own_rx = owner_q[rx_slot_q*OWN_W+:OWN_W];
  assign own_dec = owner_q[dec_slot_q*OWN_W+:OWN_W];
  assign own_out = owner_q[out_slot_q*OWN_W+:OWN_W];
  assign own_free_low = owner_q[free_low*OWN_W+:OWN_W];
  assign own_free_high = owner_q[free_high*OWN_W+:OWN_W];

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
      case (owner_q[slot*OWN_W+:OWN_W])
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
      if (entry < int'(outq_count_q)) begin
        if (owner_q[outq_q[entry*SLOT_W+:SLOT_W]*OWN_W+:OWN_W] != OWN_OUTQ) begin
          outq_owned = 1'b0;
        end
        for (int other = 0; other < entry; other++) begin
          if (outq_q[other*SLOT_W+:SLOT_W] == outq_q[entry*SLOT_W+:SLOT_W]) begin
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
    end else if (open_q && wait_valid && !dec_busy_q && !bfd_busy && free_mask != '0 &&
                 !cbm_bfd_start) begin
      dispatch_wait <= dispatch_wait + 8'd1;
    end else begin
      dispatch_wait <= '0;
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
  assert property (@(posedge clk) disable iff (!rst_n) count_free == int'(free_count))
  else $error("tkn_cbm_chk: free count %0d, owners say %0d", free_count, count_free);

  a_ing_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_ing == int'(ing_count_q) &&
      (ing_count_q == '0 || (own_ing_head == OWN_ING && own_ing_tail == OWN_ING)))
  else $error("tkn_cbm_chk: ingest slots and owners disagree");

  a_ing_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_count_q == 2'd2 |-> ing_head_q != ing_tail_q)
  else $error("tkn_cbm_chk: ingest holds one slot twice");

  a_wait_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_wait == int'(wait_count) && (!wait_valid || own_wait_head == OWN_WAIT))
  else $error("tkn_cbm_chk: waiting slots and owners disagree");

  a_dec_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_rx == int'(dec_busy_q) && count_dec == int'(dec_busy_q) &&
      (!dec_busy_q || (own_rx == OWN_BFD_RX && own_dec == OWN_BFD_DEC)))
  else $error("tkn_cbm_chk: decoder slots and owners disagree");

  a_outq_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_outq == int'(outq_count_q) && outq_owned && outq_distinct)
  else $error("tkn_cbm_chk: output queue and owners disagree");

  a_out_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_out == int'(out_busy_q) && (!out_busy_q || own_out == OWN_OUT))
  else $error("tkn_cbm_chk: output slot and owner disagree");

  // The output queue never overflows
  a_outq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      outq_count_q <= COUNT_W'(SLOTS) && outq_count_next <= COUNT_W'(SLOTS))
  else $error("tkn_cbm_chk: output queue overflow");

  // A slot is written only by its owner
  a_ing_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_wr_en |-> ing_count_q != '0 && own_ing_wr == OWN_ING)
  else $error("tkn_cbm_chk: ingest wrote a slot it does not own");

  a_ing_col0_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_cbm_take && ing_cbm_wr_en && ing_cbm_wr_col == '0))
  else $error("tkn_cbm_chk: take and first column write in one cycle");

  a_dec_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bfd_cbm_rx_rd_en || bfd_cbm_dec_rd_en || bfd_cbm_dec_wr_en) |-> dec_busy_q || cbm_bfd_start)
  else $error("tkn_cbm_chk: decoder used a slot port while it holds no slots");

  a_dec_same_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bfd_cbm_dec_rd_en && bfd_cbm_dec_wr_en && bfd_cbm_dec_rd_col == bfd_cbm_dec_wr_col))
  else $error("tkn_cbm_chk: decision column read and written in one cycle");

  a_out_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_cbm_rd_en || out_cbm_free) |-> out_busy_q || (cbm_out_valid && out_cbm_ready))
  else $error("tkn_cbm_chk: output used a slot it does not hold");

  // Slots are offered and handed over as the protocol says
  a_avail_reset :
  assert property (@(posedge clk) started && !rst_n |-> !cbm_ing_avail)
  else $error("tkn_cbm_chk: slot offered in reset");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_take |-> cbm_ing_avail)
  else $error("tkn_cbm_chk: slot taken without an offer");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_take |-> own_free_high == OWN_FREE && ing_count_q != 2'd2)
  else $error("tkn_cbm_chk: ingest given a slot that is not free");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cbm_done_valid |-> ing_count_q != '0)
  else $error("tkn_cbm_chk: ingest done without a slot");

  a_start_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_bfd_start |-> wait_valid && own_wait_head == OWN_WAIT && own_free_low == OWN_FREE &&
          !bfd_busy && !dec_busy_q)
  else $error("tkn_cbm_chk: decoder started without a waiting and a free slot");

  a_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_bfd_start && ing_cbm_take |-> free_low != free_high)
  else $error("tkn_cbm_chk: decoder and ingest given the same slot");

  a_copy_start :
  assert property (@(posedge clk) disable iff (!rst_n) cbm_bfd_copy |-> cbm_bfd_start)
  else $error("tkn_cbm_chk: copy without a start");

  a_bfd_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done |-> dec_busy_q)
  else $error("tkn_cbm_chk: decoder done without a codeword");

  // Priority: the last free slot is not given to ingest while a codeword
  // waits for an idle decoder
  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_cbm_take && wait_valid && !dec_busy_q |-> free_count >= COUNT_W'(2))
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
      head_meta
  ))
  else $error("tkn_cbm_chk: output offer dropped or changed before it was taken");

  a_out_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbm_out_valid && out_cbm_ready |-> !out_busy_q || out_cbm_free)
  else $error("tkn_cbm_chk: output took a second slot");

  c_priority_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      wait_valid && !dec_busy_q && free_count == COUNT_W'(1) && !cbm_ing_avail);

  c_copy :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_bfd_copy);

  c_recompute :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_bfd_start && !cbm_bfd_copy);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);

endmodule

bind tkn_cbm tkn_cbm_chk #(
    .SLOTS  (TKN_SLOTS),
    .SLOT_W (TKN_SLOT_W),
    .OWN_W  (OWN_W),
    .COUNT_W(COUNT_W),
    .COL_W  (TKN_COL_W),
    .META_W (META_W)
) u_cbm_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .owner_q           (owner_q),
    .ing_count_q       (ing_count_q),
    .ing_head_q        (ing_head_q),
    .ing_tail_q        (ing_tail_q),
    .ing_wr_slot       (ing_wr_slot),
    .wait_count        (wait_count_unused),
    .wait_valid        (wait_valid),
    .wait_head         (wait_head),
    .dec_busy_q        (dec_busy_q),
    .rx_slot_q         (rx_slot_q),
    .dec_slot_q        (dec_slot_q),
    .outq_q            (outq_q),
    .outq_count_q      (outq_count_q),
    .outq_count_next   (outq_count_next),
    .out_busy_q        (out_busy_q),
    .out_slot_q        (out_slot_q),
    .free_mask         (free_mask),
    .free_count        (free_count),
    .free_low          (free_low),
    .free_high         (free_high),
    .open_q            (open_q),
    .cbm_ing_avail     (cbm_ing_avail),
    .ing_cbm_take      (ing_cbm_take),
    .ing_cbm_wr_en     (ing_cbm_wr_en),
    .ing_cbm_wr_col    (ing_cbm_wr_col),
    .ing_cbm_done_valid(ing_cbm_done_valid),
    .cbm_bfd_start     (cbm_bfd_start),
    .cbm_bfd_copy      (cbm_bfd_copy),
    .bfd_busy          (bfd_busy),
    .bfd_cbm_rx_rd_en  (bfd_cbm_rx_rd_en),
    .bfd_cbm_dec_rd_en (bfd_cbm_dec_rd_en),
    .bfd_cbm_dec_wr_en (bfd_cbm_dec_wr_en),
    .bfd_cbm_dec_rd_col(bfd_cbm_dec_rd_col),
    .bfd_cbm_dec_wr_col(bfd_cbm_dec_wr_col),
    .bfd_cbm_done      (bfd_cbm_done),
    .cbm_out_valid     (cbm_out_valid),
    .out_cbm_ready     (out_cbm_ready),
    .head_meta         (head_meta),
    .out_cbm_rd_en     (out_cbm_rd_en),
    .out_cbm_free      (out_cbm_free)
);
