// Completion publication proof harness

module tkn_reg_cq_formal (
    clk,
    rst_n,
    cq_head_write,
    cq_head_value,
    cq_clear,
    cq_resume,
    admit,
    admit_mask,
    cpl_valid,
    cpl_job,
    cpl_cw,
    inv_valid,
    inv_job,
    inv_cw,
    cq_aw_ready,
    cq_w_ready,
    cq_b_valid,
    cq_b_err
);

  `include "tkn_defs.vh"

  // Ring of 4 entries, 2 jobs in flight, codewords 0 and 1 selectable, and
  // the narrowest address that holds a ring index
  localparam int RING_LOG = 2;
  localparam int RING = 1 << RING_LOG;
  localparam int JOBS = 2;
  localparam int CWS = 2;
  localparam int POS_W = 2;
  localparam int LEFT_W = 2;
  localparam int FIRST_W = TKN_JOB_W + TKN_CW_W;
  localparam int RECORD_SHIFT = 4;
  localparam int AW = TKN_RING_IDX_W + RECORD_SHIFT + 1;

  // Entry states of the reference ring
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] ENTRY_EMPTY = 3'd0;
  localparam logic [STATE_W-1:0] ENTRY_RESERVED = 3'd1;
  localparam logic [STATE_W-1:0] ENTRY_ACCEPTED = 3'd2;
  localparam logic [STATE_W-1:0] ENTRY_ISSUED = 3'd3;
  localparam logic [STATE_W-1:0] ENTRY_WRITTEN = 3'd4;

  localparam logic [TKN_RING_IDX_W-1:0] CQ_MASK = TKN_RING_IDX_W'(RING - 1);

  input logic clk;
  input logic rst_n;
  input logic cq_head_write;
  input logic [RING_LOG-1:0] cq_head_value;
  input logic cq_clear;
  input logic cq_resume;
  input logic admit;
  input logic [CWS-1:0] admit_mask;
  input logic cpl_valid;
  input logic [TKN_JOB_W-1:0] cpl_job;
  input logic [TKN_CW_W-1:0] cpl_cw;
  input logic inv_valid;
  input logic [TKN_JOB_W-1:0] inv_job;
  input logic [TKN_CW_W-1:0] inv_cw;
  input logic cq_aw_ready;
  input logic cq_w_ready;
  input logic cq_b_valid;
  input logic cq_b_err;

  logic [TKN_RING_IDX_W-1:0] cq_tail;
  logic [TKN_RING_IDX_W-1:0] cq_resv;
  logic [TKN_RING_IDX_W-1:0] cq_free;
  logic cq_halted;
  logic cq_err_event;
  logic cq_post_event;
  logic cq_busy;
  logic jt_release;
  logic [TKN_JOB_W-1:0] cq_jt_id;
  logic [FIRST_W-1:0] jt_cq_first;
  logic [TKN_MASK_W-1:0] jt_cq_mask;
  logic [TKN_JOB_W-1:0] jt_head_id;
  logic [TKN_MASK_W-1:0] jt_head_mask;
  logic [3:0] admit_records;
  logic reg_rrs_cpl_ready;
  logic reg_inv_ready;
  logic cq_aw_valid;
  logic [AW-1:0] cq_aw_addr;
  logic [TKN_AXI_LEN_W-1:0] cq_aw_len;
  logic cq_w_valid;
  logic [TKN_AXI_DATA_W-1:0] cq_w_data;
  logic cq_w_last;
  logic cq_b_ready;
  logic reg_out_cpl_event;
  logic [3:0] reg_out_cpl_status;
  logic [TKN_CORR_W-1:0] reg_out_cpl_corr;

  // Reference ring indices, jobs and entries
  logic [RING_LOG-1:0] ref_tail;
  logic [RING_LOG-1:0] ref_resv;
  logic [RING_LOG-1:0] ref_head;
  logic [STATE_W-1:0] ref_entry[RING];
  logic [POS_W-1:0] ref_jobs;
  logic [TKN_JOB_W-1:0] ref_head_id;
  logic [CWS-1:0] ref_mask[JOBS];
  logic [RING_LOG-1:0] ref_first[JOBS];
  logic [LEFT_W-1:0] ref_left[JOBS];

  tkn_reg_cq #(
      .TKN_ADDR_W(AW)
  ) u_cq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cq_base            ('0),
      .cq_mask            (CQ_MASK),
      .cq_head            (TKN_RING_IDX_W'(ref_head)),
      .cq_clear           (cq_clear),
      .cq_resume          (cq_resume),
      .cq_tail            (cq_tail),
      .cq_resv            (cq_resv),
      .cq_free            (cq_free),
      .cq_halted          (cq_halted),
      .cq_err_event       (cq_err_event),
      .cq_post_event      (cq_post_event),
      .cq_busy            (cq_busy),
      .jt_admit           (admit),
      .jt_admit_records   (admit_records),
      .jt_head_id         (jt_head_id),
      .jt_head_mask       (jt_head_mask),
      .jt_release         (jt_release),
      .cq_jt_id           (cq_jt_id),
      .jt_cq_first        (jt_cq_first),
      .jt_cq_mask         (jt_cq_mask),
      .jt_cq_tag          ('0),
      .rrs_reg_cpl_valid  (cpl_valid),
      .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
      .rrs_reg_cpl_job    (cpl_job),
      .rrs_reg_cpl_cw     (cpl_cw),
      .rrs_reg_cpl_status (4'd0),
      .rrs_reg_cpl_flags  ('0),
      .rrs_reg_cpl_decoder(2'd0),
      .rrs_reg_cpl_corr   ('0),
      .rrs_reg_cpl_iters  ('0),
      .rrs_reg_cpl_reads  ('0),
      .rrs_reg_cpl_code   ('0),
      .rrs_reg_cpl_offsets('0),
      .reg_inv_valid      (inv_valid),
      .reg_inv_ready      (reg_inv_ready),
      .reg_inv_job        (inv_job),
      .reg_inv_cw         (inv_cw),
      .cq_aw_valid        (cq_aw_valid),
      .cq_aw_ready        (cq_aw_ready),
      .cq_aw_addr         (cq_aw_addr),
      .cq_aw_len          (cq_aw_len),
      .cq_w_valid         (cq_w_valid),
      .cq_w_ready         (cq_w_ready),
      .cq_w_data          (cq_w_data),
      .cq_w_last          (cq_w_last),
      .cq_b_valid         (cq_b_valid),
      .cq_b_ready         (cq_b_ready),
      .cq_b_err           (cq_b_err),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Records of a mask, one for an empty mask
  function automatic logic [3:0] records_of(input logic [CWS-1:0] mask);
    records_of = (mask == '0) ? 4'd1 : 4'($countones(mask));
  endfunction

  // Entry of a codeword among the job's reserved entries
  function automatic logic [RING_LOG-1:0] entry_of(input logic [RING_LOG-1:0] first,
                                                   input logic [CWS-1:0] mask,
                                                   input logic [TKN_CW_W-1:0] cw);
    logic [RING_LOG-1:0] rank;
    rank = '0;
    for (int position = 0; position < CWS; position++) begin
      if (mask[position] && TKN_CW_W'(position) < cw) rank = rank + 1'b1;
    end
    entry_of = first + rank;
  endfunction

  // Job table stub: jobs in ring order from a free starting id, looked up by
  // their distance from the head
  logic [TKN_JOB_W-1:0] lookup_offset;
  logic [POS_W-1:0] lookup_pos;

  assign lookup_offset = cq_jt_id - ref_head_id;
  assign lookup_pos = lookup_offset[POS_W-1:0];
  assign jt_head_id = ref_head_id;
  assign jt_head_mask = TKN_MASK_W'(ref_mask[0]);
  assign jt_cq_first = FIRST_W'(ref_first[lookup_pos]);
  assign jt_cq_mask = TKN_MASK_W'(ref_mask[lookup_pos]);
  assign admit_records = records_of(admit_mask);

  // Records offered by the decoders and by invalid descriptors
  logic [TKN_JOB_W-1:0] cpl_offset;
  logic [TKN_JOB_W-1:0] inv_offset;
  logic [POS_W-1:0] cpl_pos;
  logic [POS_W-1:0] inv_pos;
  logic [RING_LOG-1:0] cpl_entry;
  logic [RING_LOG-1:0] inv_entry;
  logic cpl_known;
  logic inv_known;

  assign cpl_offset = cpl_job - ref_head_id;
  assign inv_offset = inv_job - ref_head_id;
  assign cpl_pos = cpl_offset[POS_W-1:0];
  assign inv_pos = inv_offset[POS_W-1:0];
  assign cpl_entry = entry_of(ref_first[cpl_pos], ref_mask[cpl_pos], cpl_cw);
  assign inv_entry = entry_of(ref_first[inv_pos], ref_mask[inv_pos], inv_cw);
  assign cpl_known = cpl_offset < TKN_JOB_W'(ref_jobs) && cpl_cw < TKN_CW_W'(CWS) &&
      (ref_mask[cpl_pos] == '0 ? cpl_cw == '0 : ref_mask[cpl_pos][cpl_cw[0]]) &&
      ref_entry[cpl_entry] == ENTRY_RESERVED;
  assign inv_known = inv_offset < TKN_JOB_W'(ref_jobs) && inv_cw < TKN_CW_W'(CWS) &&
      (ref_mask[inv_pos] == '0 ? inv_cw == '0 : ref_mask[inv_pos][inv_cw[0]]) &&
      ref_entry[inv_entry] == ENTRY_RESERVED;

  // Handshakes
  logic take_inv;
  logic take_cpl;
  logic [RING_LOG-1:0] take_entry;
  logic aw_fire;
  logic [RING_LOG-1:0] aw_entry;
  logic w_burst;
  logic b_ok;
  logic b_fail;
  logic publish;
  logic release_head;
  logic [RING_LOG-1:0] used;
  logic [RING_LOG-1:0] room;

  assign take_inv = inv_valid && reg_inv_ready;
  assign take_cpl = cpl_valid && reg_rrs_cpl_ready;
  assign take_entry = take_inv ? inv_entry : cpl_entry;
  assign aw_fire = cq_aw_valid && cq_aw_ready;
  assign aw_entry = cq_aw_addr[RECORD_SHIFT+:RING_LOG];
  assign w_burst = cq_w_valid && cq_w_ready && cq_w_last;
  assign b_ok = cq_b_valid && !cq_b_err;
  assign b_fail = cq_b_valid && cq_b_err;
  assign publish = ref_tail != ref_resv && ref_entry[ref_tail] == ENTRY_WRITTEN;
  assign release_head = publish && ref_left[0] == LEFT_W'(1);
  assign used = ref_resv - ref_head;
  assign room = RING_LOG'(RING - 1) - used;

  // Record writes issued and not yet answered, and bursts sent for them
  logic [RING_LOG-1:0] issued[2];
  logic [1:0] issued_count;
  logic [1:0] bursts_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued[0] <= '0;
      issued[1] <= '0;
      issued_count <= '0;
      bursts_sent <= '0;
    end else begin
      if (cq_b_valid) begin
        issued[0] <= issued[1];
      end
      if (aw_fire) begin
        issued[issued_count-2'(cq_b_valid)] <= aw_entry;
      end
      issued_count <= issued_count + 2'(aw_fire) - 2'(cq_b_valid);
      bursts_sent <= bursts_sent + 2'(w_burst) - 2'(cq_b_valid);
    end
  end

  // Reference ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail <= '0;
      ref_resv <= '0;
      ref_head <= '0;
      ref_jobs <= '0;
      for (int entry = 0; entry < RING; entry++) ref_entry[entry] <= ENTRY_EMPTY;
      for (int job = 0; job < JOBS; job++) begin
        ref_mask[job]  <= '0;
        ref_first[job] <= '0;
        ref_left[job]  <= '0;
      end
    end else if (cq_clear) begin
      ref_tail <= '0;
      ref_resv <= '0;
      ref_head <= '0;
    end else begin
      // Firmware consumes published records
      if (cq_head_write) ref_head <= cq_head_value;

      // Reserve the records of an admitted job
      if (admit) begin
        ref_resv <= ref_resv + RING_LOG'(admit_records);
        for (int record = 0; record < CWS; record++) begin
          if (record < int'(admit_records)) begin
            ref_entry[ref_resv+RING_LOG'(record)] <= ENTRY_RESERVED;
          end
        end
      end

      // Follow each record through acceptance, write and response
      if (take_inv || take_cpl) ref_entry[take_entry] <= ENTRY_ACCEPTED;
      if (aw_fire) ref_entry[aw_entry] <= ENTRY_ISSUED;
      if (b_ok) ref_entry[issued[0]] <= ENTRY_WRITTEN;
      if (b_fail) ref_entry[issued[0]] <= ENTRY_ACCEPTED;

      // Publish the entry at the tail once written
      if (publish) begin
        ref_tail <= ref_tail + 1'b1;
        ref_entry[ref_tail] <= ENTRY_EMPTY;
      end

      // Jobs leave from the head after their last record
      for (int job = 0; job < JOBS; job++) begin
        if (release_head) begin
          if (job < JOBS - 1) begin
            ref_mask[job]  <= ref_mask[job+1];
            ref_first[job] <= ref_first[job+1];
            ref_left[job]  <= ref_left[job+1];
          end
        end else if (publish && job == 0) begin
          ref_left[0] <= ref_left[0] - 1'b1;
        end
        if (admit && job == int'(ref_jobs) - int'(release_head)) begin
          ref_mask[job]  <= admit_mask;
          ref_first[job] <= ref_resv;
          ref_left[job]  <= LEFT_W'(admit_records);
        end
      end
      ref_jobs <= ref_jobs + POS_W'(admit) - POS_W'(release_head);
    end
  end

  // The ring halts on a failing response until resumed
  logic ref_halted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_halted <= 1'b0;
    end else if (b_fail) begin
      ref_halted <= 1'b1;
    end else if (cq_resume) begin
      ref_halted <= 1'b0;
    end
  end

  // Job ids start anywhere, as the job table's ids wrap
  always @(posedge clk) begin
    if (rst_n && jt_release) ref_head_id <= ref_head_id + 1'b1;
  end

  // Environment: admission within the ring's room and the job limit,
  // firmware's head between its last value and the tail, each reserved
  // record offered by one source until taken, responses after their bursts,
  // and a ring cleared only while idle
  logic [RING_LOG-1:0] head_step;
  logic [RING_LOG-1:0] head_limit;

  assign head_step  = cq_head_value - ref_head;
  assign head_limit = ref_tail - ref_head;

  always @(*) begin
    if (rst_n) begin
      assume (!admit || (RING_LOG'(admit_records) <= room && ref_jobs < POS_W'(JOBS)));
      assume (!cq_head_write || head_step <= head_limit);
      assume (!cpl_valid || cpl_known);
      assume (!inv_valid || inv_known);
      assume (!(cpl_valid && inv_valid && cpl_job == inv_job && cpl_cw == inv_cw));
      assume (!cq_b_valid || bursts_sent != '0);
      assume (!cq_clear || (ref_jobs == '0 && !cq_busy && !admit && !cq_head_write));
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Indices follow the reference ring
      a_tail : assert (cq_tail == TKN_RING_IDX_W'(ref_tail));
      a_resv : assert (cq_resv == TKN_RING_IDX_W'(ref_resv));
      a_free : assert (cq_free == TKN_RING_IDX_W'(room));

      // The entry at the tail is published as soon as its record is written,
      // once, and the tail never passes an entry still to be written
      a_publish_in_order : assert (cq_post_event == publish);
      a_release_last : assert (jt_release == release_head);

      // Each write goes to the entry of an accepted record, once, and each
      // OKAY response ends the write of an issued entry
      a_write_accepted :
      assert (!aw_fire || (ref_entry[aw_entry] == ENTRY_ACCEPTED &&
                           cq_aw_addr[RECORD_SHIFT-1:0] == '0 &&
                           (cq_aw_addr >> (RECORD_SHIFT + RING_LOG)) == '0));
      a_write_len : assert (!cq_aw_valid || cq_aw_len == TKN_AXI_LEN_W'(1));
      a_response_issued : assert (!cq_b_valid || (issued_count != '0 &&
                                                   ref_entry[issued[0]] == ENTRY_ISSUED));
      a_issued_bound : assert (!aw_fire || issued_count != 2'd2 || cq_b_valid);
      a_burst_issued : assert (!cq_w_valid || issued_count > bursts_sent);

      // No record is offered while halted or while a failing response is taken
      a_halted : assert (cq_halted == ref_halted);
      a_no_offer_halted : assert (!cq_aw_valid || (!ref_halted && !b_fail));
    end
  end

  // Invariants that tie the block's own state to the reference ring, so that
  // induction closes: done bits, record slots, the write queue and the rank
  // of the next record to publish
  localparam int DONE_BITS = TKN_JOBS * TKN_CWS;
  localparam int SLOT_STATE_W = 2;
  localparam logic [SLOT_STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam logic [SLOT_STATE_W-1:0] SLOT_PENDING = 2'd1;
  localparam logic [SLOT_STATE_W-1:0] SLOT_ISSUED = 2'd2;
  localparam logic [SLOT_STATE_W-1:0] SLOT_FAILED = 2'd3;

  logic [3:0] published_first;
  logic [DONE_BITS-1:0] done_expected;
  logic [2:0] open_entries;
  logic [2:0] issued_entries;
  logic [2:0] busy_slots;
  logic [2:0] issued_slots;
  logic slots_ok;
  logic queue_ok;
  logic window_ok;
  logic jobs_ok;
  logic [1:0] queue_issued;
  logic [1:0] queue_sent;

  assign published_first = records_of(ref_mask[0]) - 4'(ref_left[0]);
  assign queue_issued = u_cq.reg_queue_issue_q - u_cq.reg_queue_resp_q;
  assign queue_sent = u_cq.reg_queue_data_q - u_cq.reg_queue_resp_q;

  always @(*) begin
    // Done bits: set exactly for the written records not yet published
    for (int index = 0; index < DONE_BITS; index++) begin
      logic [TKN_JOB_W-1:0] offset;
      logic [POS_W-1:0] pos;
      logic [3:0] rank;
      offset = TKN_JOB_W'(index / TKN_CWS) - ref_head_id;
      pos = offset[POS_W-1:0];
      rank = 4'(index % TKN_CWS);
      done_expected[index] = offset < TKN_JOB_W'(ref_jobs) && rank < records_of(ref_mask[pos]) &&
          (pos != '0 || rank >= published_first) &&
          ref_entry[ref_first[pos]+RING_LOG'(rank)] == ENTRY_WRITTEN;
    end

    // Entries between the tail and the reservation are in use, the rest empty
    window_ok = 1'b1;
    open_entries = '0;
    issued_entries = '0;
    for (int entry = 0; entry < RING; entry++) begin
      logic [RING_LOG-1:0] from_tail;
      from_tail = RING_LOG'(entry) - ref_tail;
      if ((from_tail < (ref_resv - ref_tail)) != (ref_entry[entry] != ENTRY_EMPTY)) window_ok = 1'b0;
      if (ref_entry[entry] > ENTRY_WRITTEN) window_ok = 1'b0;
      if (ref_entry[entry] == ENTRY_ACCEPTED || ref_entry[entry] == ENTRY_ISSUED) begin
        open_entries = open_entries + 1'b1;
      end
      if (ref_entry[entry] == ENTRY_ISSUED) issued_entries = issued_entries + 1'b1;
    end

    // Jobs lie back to back from the tail to the reservation
    jobs_ok = ref_jobs <= POS_W'(JOBS) && ref_tail - ref_head <= ref_resv - ref_head;
    if (ref_jobs == '0) begin
      jobs_ok = jobs_ok && ref_tail == ref_resv && u_cq.reg_publish_rank_q == '0;
    end else begin
      jobs_ok = jobs_ok && ref_left[0] != '0 && 4'(ref_left[0]) <= records_of(ref_mask[0]) &&
          ref_tail == ref_first[0] + RING_LOG'(published_first) &&
          u_cq.reg_publish_rank_q == 3'(published_first) &&
          ref_resv == ref_first[ref_jobs-1] + RING_LOG'(records_of(ref_mask[ref_jobs-1]));
      if (ref_jobs == 2'd2) begin
        jobs_ok = jobs_ok && ref_first[1] == ref_first[0] + RING_LOG'(records_of(ref_mask[0])) &&
            4'(ref_left[1]) == records_of(ref_mask[1]);
      end
    end

    // Every busy slot holds one open record of a job in flight
    slots_ok = 1'b1;
    busy_slots = '0;
    issued_slots = '0;
    for (int slot = 0; slot < 2; slot++) begin
      logic [SLOT_STATE_W-1:0] state;
      logic [TKN_JOB_W-1:0] offset;
      logic [POS_W-1:0] pos;
      logic [TKN_CW_W-1:0] rank;
      logic [RING_LOG-1:0] entry;
      state = u_cq.reg_slot_state[slot*SLOT_STATE_W+:SLOT_STATE_W];
      offset = u_cq.reg_slot_job[slot*TKN_JOB_W+:TKN_JOB_W] - ref_head_id;
      pos = offset[POS_W-1:0];
      rank = u_cq.reg_slot_rank[slot*TKN_CW_W+:TKN_CW_W];
      entry = ref_first[pos] + RING_LOG'(rank);
      if (state != SLOT_FREE) begin
        busy_slots = busy_slots + 1'b1;
        slots_ok = slots_ok && offset < TKN_JOB_W'(ref_jobs) && 4'(rank) < records_of(ref_mask[pos]) &&
            (pos != '0 || 4'(rank) >= published_first) &&
            u_cq.reg_slot_entry[slot*TKN_RING_IDX_W+:TKN_RING_IDX_W] == TKN_RING_IDX_W'(entry) &&
            ref_entry[entry] == (state == SLOT_ISSUED ? ENTRY_ISSUED : ENTRY_ACCEPTED);
      end
      if (state == SLOT_ISSUED) issued_slots = issued_slots + 1'b1;
      if (state == SLOT_FAILED) slots_ok = slots_ok && u_cq.reg_halted_q;
    end
    if (u_cq.reg_slot_state[1:0] != SLOT_FREE && u_cq.reg_slot_state[3:2] != SLOT_FREE) begin
      slots_ok = slots_ok &&
          u_cq.reg_slot_entry[0+:TKN_RING_IDX_W] != u_cq.reg_slot_entry[TKN_RING_IDX_W+:TKN_RING_IDX_W];
    end
    if (u_cq.reg_aw_valid_q) begin
      slots_ok = slots_ok &&
          u_cq.reg_slot_state[u_cq.reg_aw_slot_q*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_PENDING &&
          u_cq.reg_aw_addr_q == AW'({u_cq.reg_slot_entry[u_cq.reg_aw_slot_q*TKN_RING_IDX_W+:TKN_RING_IDX_W],
                                     4'd0});
    end

    // Issued writes queue in the order of the reference, each on an issued slot
    queue_ok = issued_count <= 2'd2 && queue_issued == issued_count && queue_sent == bursts_sent &&
        bursts_sent <= issued_count && (!u_cq.reg_beat_q || queue_sent != queue_issued) &&
        issued_slots == 3'(issued_count) &&
        (issued_count != 2'd2 || (u_cq.reg_queue_slot[0] != u_cq.reg_queue_slot[1] &&
                                  issued[0] != issued[1]));
    for (int position = 0; position < 2; position++) begin
      logic [1:0] pointer;
      logic slot;
      pointer = u_cq.reg_queue_resp_q + 2'(position);
      slot = u_cq.reg_queue_slot[pointer[0]];
      if (2'(position) < issued_count) begin
        queue_ok = queue_ok &&
            u_cq.reg_slot_state[slot*SLOT_STATE_W+:SLOT_STATE_W] == SLOT_ISSUED &&
            u_cq.reg_slot_entry[slot*TKN_RING_IDX_W+:TKN_RING_IDX_W] == TKN_RING_IDX_W'(issued[position]);
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      a_done_bits : assert (u_cq.reg_done_q == done_expected);
      a_window : assert (window_ok);
      a_jobs : assert (jobs_ok);
      a_slots : assert (slots_ok && busy_slots == open_entries);
      a_queue : assert (queue_ok && issued_entries == 3'(issued_count));
    end
  end

endmodule
