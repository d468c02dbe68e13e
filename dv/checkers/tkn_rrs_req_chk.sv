// Request port checker

module tkn_rrs_req_chk #(
    parameter int TAGS = 32,
    parameter int TAG_W = 5,
    parameter int REC_N = 9,
    parameter int FIELDS_W = 102,
    parameter int MASK_W = 8,
    parameter int CW_W = 3,
    parameter int FILL_W = 4,
    parameter int HOLD = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [    TAGS-1:0] rrs_tag_valid,
    input logic [   TAG_W-1:0] rrs_tag_free,
    input logic                rrs_issue,
    input logic                rrs_issue_rec,
    input logic [   REC_N-1:0] rrs_rec_valid,
    input logic                base_grant,
    input logic                base_valid,
    input logic [   REC_N-2:0] ctx_req_grant,
    input logic                soft_req_ready,
    input logic                rrs_req_slot_open,
    input logic                rrs_tag_free_found,
    input logic                m_req_valid,
    input logic                m_req_ready,
    input logic [   TAG_W-1:0] m_req_tag,
    input logic [FIELDS_W-1:0] m_req_fields,
    input logic                rsp_valid_s1,
    input logic [   TAG_W-1:0] rsp_tag_s1,
    input logic [   TAG_W-1:0] ing_rrs_tag,
    input logic                rrs_ing_tag_valid,
    input logic                s_rsp_valid,
    input logic                s_rsp_ready,
    input logic [   TAG_W-1:0] s_rsp_tag,
    input logic                s_rsp_fail,
    input logic                rsp_stall,
    input logic [  FILL_W-1:0] bat_fill_next,
    input logic [    TAGS-1:0] rrs_tag_repeat,
    input logic [  MASK_W-1:0] rrs_tag_mask      [TAGS],
    input logic [  MASK_W-1:0] rrs_tag_dlv       [TAGS],
    input logic                ing_rrs_dlv_valid,
    input logic [   TAG_W-1:0] ing_rrs_dlv_tag,
    input logic [    CW_W-1:0] ing_rrs_dlv_cw
);

  // A waiting recovery source sees each other source served once at most
  localparam int MAX_PASSED = REC_N - 1;

  logic [REC_N-1:0] rec_grant;
  int grants;

  assign rec_grant = {soft_req_ready, ctx_req_grant};

  always_comb begin
    grants = int'(base_grant);
    for (int source = 0; source < REC_N; source++) begin
      grants += int'(rec_grant[source]);
    end
  end

  // Grants to others while each recovery source waits
  int passed[REC_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < REC_N; source++) passed[source] <= 0;
    end else begin
      for (int source = 0; source < REC_N; source++) begin
        if (!rrs_rec_valid[source] || rec_grant[source]) begin
          passed[source] <= 0;
        end else if (rrs_issue_rec && passed[source] < 15) begin
          passed[source] <= passed[source] + 1;
        end
      end
    end
  end

  logic waits_in_bound;

  always_comb begin
    waits_in_bound = 1'b1;
    for (int source = 0; source < REC_N; source++) begin
      if (passed[source] > MAX_PASSED) waits_in_bound = 1'b0;
    end
  end

  // One grant per issue, to a valid source, recovery ahead of first reads and programs
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grants == int'(rrs_issue))
  else $error("tkn_rrs_req_chk: %0d grants with issue %0d", grants, rrs_issue);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_grant & ~rrs_rec_valid) == '0)
  else $error("tkn_rrs_req_chk: grant to a source that does not request");

  a_recovery_first :
  assert property (@(posedge clk) disable iff (!rst_n) base_grant |-> rrs_rec_valid == '0)
  else $error("tkn_rrs_req_chk: first read or program granted ahead of recovery");

  a_issue_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_req_slot_open && rrs_tag_free_found && (rrs_rec_valid != '0 || base_valid) |-> rrs_issue)
  else $error("tkn_rrs_req_chk: request waiting with a free tag and an open slot");

  // A request takes a free tag and keeps it until its response has been handled
  a_issue_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_issue |-> !rrs_tag_valid[rrs_tag_free])
  else $error("tkn_rrs_req_chk: request issued on tag %0d in use", rrs_tag_free);

  a_request_tag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> rrs_tag_valid[m_req_tag])
  else $error("tkn_rrs_req_chk: request offered on free tag %0d", m_req_tag);

  a_response_tag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_s1 |-> rrs_tag_valid[rsp_tag_s1])
  else $error("tkn_rrs_req_chk: response handled on free tag %0d", rsp_tag_s1);

  // The ingest lookup is registered: its result describes the tag presented
  // in the cycle before
  logic look_tag_valid_q;
  logic look_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_tag_valid_q <= 1'b0;
      look_pending_q   <= 1'b0;
    end else begin
      look_tag_valid_q <= rrs_tag_valid[ing_rrs_tag];
      look_pending_q   <= m_req_valid && m_req_tag == ing_rrs_tag;
    end
  end

  a_lookup_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_ing_tag_valid |-> look_tag_valid_q)
  else $error("tkn_rrs_req_chk: ingest lookup valid on a free tag");

  a_lookup_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_ing_tag_valid |-> !look_pending_q)
  else $error("tkn_rrs_req_chk: ingest lookup valid on a request not yet sent");

  // The request holds until the channel takes it
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(m_req_tag) && $stable(m_req_fields))
  else $error("tkn_rrs_req_chk: request dropped or changed before it was taken");

  // Fairness among recovery sources
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waits_in_bound)
  else $error("tkn_rrs_req_chk: recovery source passed over more than %0d times", MAX_PASSED);

  // A response needs a batch queue entry when it may give up a codeword: its
  // read repeats a hard job's first read and a codeword of it is undelivered
  logic [MASK_W-1:0] offer_dlv;
  logic offer_gives_up;
  logic rsp_fire;
  logic pending_push;
  logic queue_full;
  logic [TAGS-1:0] open_gives_up;
  logic [TAGS-1:0] answered;
  logic offer_waits;
  logic offer_waited_q;
  logic gives_up_q;
  logic full_q;
  logic open_q;

  assign rsp_fire = s_rsp_valid && s_rsp_ready;
  assign offer_dlv = rrs_tag_dlv[s_rsp_tag] |
      ((ing_rrs_dlv_valid && ing_rrs_dlv_tag == s_rsp_tag) ? MASK_W'(1) << ing_rrs_dlv_cw : '0);
  assign offer_gives_up = rrs_tag_repeat[s_rsp_tag] &&
      (s_rsp_fail || (rrs_tag_mask[s_rsp_tag] & ~offer_dlv) != '0);
  assign pending_push = (rsp_fire && offer_gives_up) || (rsp_valid_s1 && rsp_stall);
  assign queue_full = int'(bat_fill_next) + int'(pending_push) >= HOLD;
  assign offer_waits = s_rsp_valid && !s_rsp_ready;

  always_comb begin
    answered = '0;
    if (rsp_fire) answered[s_rsp_tag] = 1'b1;
    if (rsp_valid_s1) answered[rsp_tag_s1] = 1'b1;
    for (int tag = 0; tag < TAGS; tag++) begin
      open_gives_up[tag] = rrs_tag_valid[tag] && rrs_tag_repeat[tag] && !answered[tag] &&
          (rrs_tag_mask[tag] & ~rrs_tag_dlv[tag]) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waited_q <= 1'b0;
      gives_up_q     <= 1'b0;
      full_q         <= 1'b0;
      open_q         <= 1'b0;
    end else begin
      offer_waited_q <= offer_waits;
      gives_up_q     <= offer_gives_up;
      full_q         <= queue_full;
      open_q         <= open_gives_up != '0;
    end
  end

  // A response is held past its first cycle only while one of its own
  // codewords is undelivered and the batch queue is full. In its first cycle
  // s_rsp_ready was set before the tag was seen, so it may be low while any
  // read that may give a codeword up is open.
  a_rsp_hold_own :
  assert property (@(posedge clk) disable iff (!rst_n) offer_waits && offer_waited_q |-> gives_up_q && full_q)
  else $error("tkn_rrs_req_chk: response of tag %0d held with every codeword delivered or the batch queue not full",
              s_rsp_tag);

  a_rsp_hold_first :
  assert property (@(posedge clk) disable iff (!rst_n) offer_waits && !offer_waited_q |-> full_q && open_q)
  else $error("tkn_rrs_req_chk: response of tag %0d held in its first cycle with no read that may need the batch queue",
              s_rsp_tag);

  // The port takes no response that must wait for the batch queue, so the
  // response stage never stalls
  a_rsp_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_s1 |-> !rsp_stall)
  else $error("tkn_rrs_req_chk: response of tag %0d stalled after it was taken", rsp_tag_s1);

  c_rsp_held :
  cover property (@(posedge clk) disable iff (!rst_n) offer_waits && offer_waited_q);

  c_rsp_second_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_fire && offer_waited_q && !gives_up_q);

  c_all_tags :
  cover property (@(posedge clk) disable iff (!rst_n) rrs_tag_valid == '1);

  c_recovery_over_base :
  cover property (@(posedge clk) disable iff (!rst_n) base_valid && rrs_issue_rec);

endmodule
