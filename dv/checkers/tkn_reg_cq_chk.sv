// Completion publication checker

module tkn_reg_cq_chk #(
    parameter int AW = 40,
    parameter int IDX_W = 12,
    parameter int JOB_W = 5,
    parameter int CW_W = 3,
    parameter int MASK_W = 8,
    parameter int FIRST_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [     AW-1:0] cq_base,
    input logic [  IDX_W-1:0] cq_mask,
    input logic               cq_clear,
    input logic               cq_resume,
    input logic               cq_halted,
    input logic [  IDX_W-1:0] cq_tail,
    input logic [  IDX_W-1:0] cq_resv,
    input logic               cq_post_event,
    input logic               jt_admit,
    input logic [        3:0] jt_admit_records,
    input logic [  JOB_W-1:0] jt_head_id,
    input logic               jt_release,
    input logic [  JOB_W-1:0] cq_jt_id,
    input logic [FIRST_W-1:0] jt_cq_first,
    input logic [ MASK_W-1:0] jt_cq_mask,
    input logic               rrs_reg_cpl_valid,
    input logic               reg_rrs_cpl_ready,
    input logic [   CW_W-1:0] rrs_reg_cpl_cw,
    input logic               reg_inv_valid,
    input logic               reg_inv_ready,
    input logic [   CW_W-1:0] reg_inv_cw,
    input logic               record_loaded,
    input logic               cq_aw_valid,
    input logic               cq_aw_ready,
    input logic [     AW-1:0] cq_aw_addr,
    input logic               cq_w_valid,
    input logic               cq_w_ready,
    input logic               cq_w_last,
    input logic               cq_b_valid,
    input logic               cq_b_err
);

  localparam int ENTRIES = 1 << IDX_W;
  localparam int JOBS = 1 << JOB_W;
  localparam int RECORD_SHIFT = 4;

  // Entry states of the shadow ring
  typedef enum logic [2:0] {
    ENTRY_EMPTY,
    ENTRY_RESERVED,
    ENTRY_ACCEPTED,
    ENTRY_ISSUED,
    ENTRY_WRITTEN
  } entry_state_t;

  entry_state_t entry_state[ENTRIES];
  logic [IDX_W-1:0] ref_tail;
  logic [IDX_W-1:0] ref_resv;
  logic [JOB_W-1:0] ref_alloc_id;
  logic [IDX_W-1:0] job_first[JOBS];
  logic [3:0] job_left[JOBS];
  logic [IDX_W-1:0] issued[$];
  int bursts_sent;

  // Handshakes and the entries they name
  logic take;
  logic [CW_W-1:0] take_cw;
  logic [CW_W-1:0] take_rank;
  logic [IDX_W-1:0] take_entry;
  logic aw_fire;
  logic [AW-1:0] aw_offset;
  logic [IDX_W-1:0] aw_entry;
  logic [IDX_W-1:0] resp_entry;
  logic publish;

  assign take = (reg_inv_valid && reg_inv_ready) || (rrs_reg_cpl_valid && reg_rrs_cpl_ready);
  assign take_cw = reg_inv_valid ? reg_inv_cw : rrs_reg_cpl_cw;
  assign aw_fire = cq_aw_valid && cq_aw_ready;
  assign aw_offset = cq_aw_addr - cq_base;
  assign aw_entry = IDX_W'(aw_offset >> RECORD_SHIFT) & cq_mask;
  assign resp_entry = (issued.size() != 0) ? issued[0] : '0;
  assign publish = ref_tail != ref_resv && entry_state[ref_tail] == ENTRY_WRITTEN;

  // Rank of the codeword among the job's selected codewords
  always_comb begin
    take_rank = '0;
    for (int position = 0; position < MASK_W; position++) begin
      if (jt_cq_mask[position] && CW_W'(position) < take_cw) take_rank = take_rank + 1'b1;
    end
  end

  assign take_entry = (job_first[cq_jt_id] + IDX_W'(take_rank)) & cq_mask;

  // Follow every reserved entry through acceptance, write, response and publication
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) entry_state[entry] <= ENTRY_EMPTY;
      ref_tail <= '0;
      ref_resv <= '0;
      ref_alloc_id <= '0;
      issued.delete();
      bursts_sent <= 0;
    end else if (cq_clear) begin
      for (int entry = 0; entry < ENTRIES; entry++) entry_state[entry] <= ENTRY_EMPTY;
      ref_tail <= '0;
      ref_resv <= '0;
    end else begin
      if (jt_admit) begin
        for (int record = 0; record < int'(jt_admit_records); record++) begin
          entry_state[(ref_resv+IDX_W'(record))&cq_mask] <= ENTRY_RESERVED;
        end
        job_first[ref_alloc_id] <= ref_resv;
        job_left[ref_alloc_id] <= jt_admit_records;
        ref_resv <= (ref_resv + IDX_W'(jt_admit_records)) & cq_mask;
        ref_alloc_id <= ref_alloc_id + 1'b1;
      end
      if (take) entry_state[take_entry] <= ENTRY_ACCEPTED;
      if (aw_fire) entry_state[aw_entry] <= ENTRY_ISSUED;
      if (cq_b_valid) begin
        entry_state[resp_entry] <= cq_b_err ? ENTRY_ACCEPTED : ENTRY_WRITTEN;
        void'(issued.pop_front());
      end
      if (aw_fire) issued.push_back(aw_entry);
      bursts_sent <= bursts_sent + int'(cq_w_valid && cq_w_ready && cq_w_last) - int'(cq_b_valid);
      if (publish) begin
        entry_state[ref_tail] <= ENTRY_EMPTY;
        ref_tail <= (ref_tail + 1'b1) & cq_mask;
        job_left[jt_head_id] <= job_left[jt_head_id] - 1'b1;
      end
    end
  end

  // Indices follow the shadow ring
  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n) cq_tail == ref_tail)
  else $error("tkn_reg_cq_chk: CQ_TAIL %0d, shadow %0d", cq_tail, ref_tail);

  a_resv :
  assert property (@(posedge clk) disable iff (!rst_n) cq_resv == ref_resv)
  else $error("tkn_reg_cq_chk: CQ_RESV %0d, shadow %0d", cq_resv, ref_resv);

  // A record is accepted once, into an entry its job reserved
  a_accept_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> entry_state[take_entry] == ENTRY_RESERVED &&
      jt_cq_first == FIRST_W'(job_first[cq_jt_id]))
  else $error("tkn_reg_cq_chk: record for entry %0d not reserved", take_entry);

  // Each write goes to an accepted entry, and each response ends an issued write
  a_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> entry_state[aw_entry] == ENTRY_ACCEPTED && aw_offset[RECORD_SHIFT-1:0] == '0)
  else $error("tkn_reg_cq_chk: record write to entry %0d that holds no accepted record", aw_entry);

  a_response_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_b_valid |-> issued.size() != 0 && entry_state[resp_entry] == ENTRY_ISSUED)
  else $error("tkn_reg_cq_chk: write response without an issued record");

  a_burst_issued :
  assert property (@(posedge clk) disable iff (!rst_n) cq_w_valid |-> issued.size() > bursts_sent)
  else $error("tkn_reg_cq_chk: record data before its address");

  // The entry at the tail is published as soon as its record is written,
  // once, in job order, and the job leaves after its last record
  a_publish_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cq_post_event == publish)
  else $error("tkn_reg_cq_chk: CQ_TAIL publication %0d, shadow %0d", cq_post_event, publish);

  a_release_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      jt_release == (publish && job_left[jt_head_id] == 4'd1))
  else $error("tkn_reg_cq_chk: job %0d released before or after its last record", jt_head_id);

  // Halt on a failing record write until resumed, and offer no record to
  // the arbiter while halted or while the failing response is taken
  logic fail_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_seen <= 1'b0;
    end else if (cq_b_valid && cq_b_err) begin
      fail_seen <= 1'b1;
    end else if (cq_resume) begin
      fail_seen <= 1'b0;
    end
  end

  a_halt_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) cq_halted == fail_seen)
  else $error("tkn_reg_cq_chk: CQ_HALTED %0d, shadow %0d", cq_halted, fail_seen);

  a_no_offer_halted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_aw_valid |-> !fail_seen && !(cq_b_valid && cq_b_err))
  else $error("tkn_reg_cq_chk: record offered while the ring is halted");

  c_offer_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) record_loaded && !cq_aw_valid);

  c_publish_behind :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_b_valid && !cq_b_err && resp_entry != ref_tail);

  c_resume :
  cover property (@(posedge clk) disable iff (!rst_n) cq_b_valid && cq_b_err);

endmodule

bind tkn_reg_cq tkn_reg_cq_chk #(
    .AW     (AW),
    .IDX_W  (IDX_W),
    .JOB_W  (TKN_JOB_W),
    .CW_W   (TKN_CW_W),
    .MASK_W (TKN_MASK_W),
    .FIRST_W(FIRST_W)
) u_reg_cq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cq_base          (cq_base),
    .cq_mask          (cq_mask),
    .cq_clear         (cq_clear),
    .cq_resume        (cq_resume),
    .cq_halted        (cq_halted),
    .cq_tail          (cq_tail),
    .cq_resv          (cq_resv),
    .cq_post_event    (cq_post_event),
    .jt_admit         (jt_admit),
    .jt_admit_records (jt_admit_records),
    .jt_head_id       (jt_head_id),
    .jt_release       (jt_release),
    .cq_jt_id         (cq_jt_id),
    .jt_cq_first      (jt_cq_first),
    .jt_cq_mask       (jt_cq_mask),
    .rrs_reg_cpl_valid(rrs_reg_cpl_valid),
    .reg_rrs_cpl_ready(reg_rrs_cpl_ready),
    .rrs_reg_cpl_cw   (rrs_reg_cpl_cw),
    .reg_inv_valid    (reg_inv_valid),
    .reg_inv_ready    (reg_inv_ready),
    .reg_inv_cw       (reg_inv_cw),
    .record_loaded    (reg_aw_valid_q),
    .cq_aw_valid      (cq_aw_valid),
    .cq_aw_ready      (cq_aw_ready),
    .cq_aw_addr       (cq_aw_addr),
    .cq_w_valid       (cq_w_valid),
    .cq_w_ready       (cq_w_ready),
    .cq_w_last        (cq_w_last),
    .cq_b_valid       (cq_b_valid),
    .cq_b_err         (cq_b_err)
);
