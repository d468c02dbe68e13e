// Request port proof properties

module tkn_rrs_req_props (
    clk,
    rst_n,
    rrs_tag_valid,
    rrs_tag_free,
    rrs_issue,
    rrs_issue_rec,
    rrs_rec_valid,
    base_grant,
    base_valid,
    ctx_req_grant,
    soft_req_ready,
    rrs_req_slot_open,
    rrs_tag_free_found,
    m_req_valid,
    m_req_ready,
    m_req_tag,
    m_req_fields,
    rsp_valid_s1,
    rsp_tag_s1,
    ing_rrs_tag,
    rrs_ing_tag_valid,
    rsp_entry,
    table_entry,
    rsp_fail_s1,
    rsp_marked_s1,
    table_mask,
    table_dlv,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_fail,
    rsp_stall,
    bat_fill_next,
    offer_repeat,
    offer_mask,
    offer_dlv
);

  localparam int TAGS = 32;
  localparam int TAG_W = 5;
  localparam int REC_N = 2;
  localparam int FIELDS_W = 102;

  // A waiting recovery source sees each other source served once at most
  localparam logic [3:0] MAX_PASSED = 4'(REC_N - 1);

  input logic clk;
  input logic rst_n;
  input logic [TAGS-1:0] rrs_tag_valid;
  input logic [TAG_W-1:0] rrs_tag_free;
  input logic rrs_issue;
  input logic rrs_issue_rec;
  input logic [REC_N-1:0] rrs_rec_valid;
  input logic base_grant;
  input logic base_valid;
  input logic [REC_N-2:0] ctx_req_grant;
  input logic soft_req_ready;
  input logic rrs_req_slot_open;
  input logic rrs_tag_free_found;
  input logic m_req_valid;
  input logic m_req_ready;
  input logic [TAG_W-1:0] m_req_tag;
  input logic [FIELDS_W-1:0] m_req_fields;
  input logic rsp_valid_s1;
  input logic [TAG_W-1:0] rsp_tag_s1;
  input logic [TAG_W-1:0] ing_rrs_tag;
  input logic rrs_ing_tag_valid;
  input logic [17:0] rsp_entry;
  input logic [17:0] table_entry;
  input logic rsp_fail_s1;
  input logic [7:0] rsp_marked_s1;
  input logic [7:0] table_mask;
  input logic [7:0] table_dlv;
  input logic s_rsp_valid;
  input logic s_rsp_ready;
  input logic s_rsp_fail;
  input logic rsp_stall;
  input logic [3:0] bat_fill_next;
  input logic offer_repeat;
  input logic [7:0] offer_mask;
  input logic [7:0] offer_dlv;

  logic [REC_N-1:0] rec_grant;
  logic [3:0] grants;
  logic offer_q;
  logic [FIELDS_W-1:0] offer_fields_q;
  logic [TAG_W-1:0] offer_tag_q;
  logic look_tag_valid_q;
  logic look_pending_q;
  logic offer_gives_up;
  logic queue_full;
  logic offer_waits;
  logic offer_waited_q;
  logic gives_up_q;
  logic full_q;

  // A response held past its first cycle may give up one of its own
  // codewords, and the batch queue is full
  assign offer_gives_up = offer_repeat && (s_rsp_fail || (offer_mask & ~offer_dlv) != 8'd0);
  assign queue_full = ({1'b0, bat_fill_next} + 5'((s_rsp_valid && s_rsp_ready && offer_gives_up) ||
                                                  (rsp_valid_s1 && rsp_stall))) >= 5'd8;
  assign offer_waits = s_rsp_valid && !s_rsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waited_q <= 1'b0;
      gives_up_q <= 1'b0;
      full_q <= 1'b0;
    end else begin
      offer_waited_q <= offer_waits;
      gives_up_q <= offer_gives_up;
      full_q <= queue_full;
    end
  end

  assign rec_grant = {soft_req_ready, ctx_req_grant};

  always @(*) begin
    grants = 4'(base_grant);
    for (int source = 0; source < REC_N; source++) begin
      grants = grants + 4'(rec_grant[source]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      offer_fields_q <= '0;
      offer_tag_q <= '0;
    end else begin
      offer_q <= m_req_valid && !m_req_ready;
      offer_fields_q <= m_req_fields;
      offer_tag_q <= m_req_tag;
    end
  end

  // The ingest lookup result describes the tag presented one cycle before
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_tag_valid_q <= 1'b0;
      look_pending_q <= 1'b0;
    end else begin
      look_tag_valid_q <= rrs_tag_valid[ing_rrs_tag];
      look_pending_q <= m_req_valid && m_req_tag == ing_rrs_tag;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One grant per cycle, to a valid source, recovery ahead of first
      // reads and programs
      a_one_grant : assert (grants == 4'(rrs_issue));
      a_grant_valid : assert ((rec_grant & ~rrs_rec_valid) == '0);
      a_recovery_first : assert (!base_grant || rrs_rec_valid == '0);
      a_issue_when_open :
      assert (!(rrs_req_slot_open && rrs_tag_free_found &&
                                    (rrs_rec_valid != '0 || base_valid)) || rrs_issue);

      // A request takes a free tag and keeps it until its response has been
      // handled
      a_issue_free_tag : assert (!rrs_issue || !rrs_tag_valid[rrs_tag_free]);
      a_request_tag_valid : assert (!m_req_valid || rrs_tag_valid[m_req_tag]);
      a_response_tag_valid : assert (!rsp_valid_s1 || rrs_tag_valid[rsp_tag_s1]);
      a_lookup_valid : assert (!rrs_ing_tag_valid || look_tag_valid_q);
      a_lookup_not_pending : assert (!rrs_ing_tag_valid || !look_pending_q);

      // The entry registered with the response's tag equals the table's
      a_rsp_entry_copy : assert (rsp_entry == table_entry);
      a_rsp_marks_copy : assert (rsp_marked_s1 == (rsp_fail_s1 ? 8'd0 : (table_mask & table_dlv)));

      // A response is held past its first cycle only for its own codeword. The
      // stall of the response stage is an input here; the checker of the
      // request port asserts that it never comes.
      a_rsp_hold_own :
      assert (!(offer_waits && offer_waited_q && !(rsp_valid_s1 && rsp_stall)) || (gives_up_q && full_q));

      // The request holds until the channel takes it
      a_request_hold :
      assert (!offer_q || (m_req_valid && m_req_tag == offer_tag_q &&
                                            m_req_fields == offer_fields_q));
    end
  end

  // A recovery source that stays valid is served before any other is
  // served twice
  for (genvar source = 0; source < REC_N; source++) begin : g_source
    logic [3:0] passed;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed <= '0;
      end else if (!rrs_rec_valid[source] || rec_grant[source]) begin
        passed <= '0;
      end else if (rrs_issue_rec && passed != 4'hf) begin
        passed <= passed + 4'd1;
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_wait_bound : assert (passed <= MAX_PASSED);
      end
    end
  end

endmodule

bind tkn_rrs_req tkn_rrs_req_props u_req_props (
    .clk(clk),
    .rst_n(rst_n),
    .rrs_tag_valid(rrs_tag_valid),
    .rrs_tag_free(rrs_tag_free),
    .rrs_issue(rrs_issue),
    .rrs_issue_rec(rrs_issue_rec),
    .rrs_rec_valid({soft_req_valid, rec_valid}),
    .base_grant(base_grant),
    .base_valid(base_valid),
    .ctx_req_grant(rec_grant),
    .soft_req_ready(soft_req_ready),
    .rrs_req_slot_open(rrs_req_slot_open),
    .rrs_tag_free_found(rrs_tag_free_found),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_tag(m_req_tag),
    .m_req_fields({
      m_req_op, m_req_die, m_req_row, m_req_ptype, m_req_offsets, m_req_sense, m_req_mask, req_job
    }),
    .rsp_valid_s1(rsp_valid_s1),
    .rsp_tag_s1(rsp_tag_s1),
    .ing_rrs_tag(ing_rrs_tag),
    .rrs_ing_tag_valid(rrs_ing_tag_valid),
    .rsp_entry({rsp_owner_s1, rsp_owner_idx_s1, rsp_job_s1, rsp_mask_s1}),
    .table_entry({
      rrs_tag_owner[rsp_tag_s1], rrs_tag_owner_idx[rsp_tag_s1], rrs_tag_job[rsp_tag_s1], rrs_tag_mask[rsp_tag_s1]
    }),
    .rsp_fail_s1(rsp_fail_s1),
    .rsp_marked_s1(rsp_marked_s1),
    .table_mask(rrs_tag_mask[rsp_tag_s1]),
    .table_dlv(rrs_tag_dlv[rsp_tag_s1]),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_rsp_fail(s_rsp_fail),
    .rsp_stall(rsp_stall),
    .bat_fill_next(bat_fill_next),
    .offer_repeat(rrs_tag_repeat[s_rsp_tag]),
    .offer_mask(rrs_tag_mask[s_rsp_tag]),
    .offer_dlv(rrs_tag_dlv[s_rsp_tag] |
               ((ing_rrs_dlv_valid && ing_rrs_dlv_tag == s_rsp_tag) ? 8'd1 << ing_rrs_dlv_cw : 8'd0))
);
