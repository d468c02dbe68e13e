// Register unit checker

module tkn_reg_chk #(
    parameter int TKN_ADDR_W = 40
) (
    input logic clk,
    input logic rst_n,

    // AXI master
    input logic [3:0] m_axi_awid,
    input logic [TKN_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [7:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_arid,
    input logic [TKN_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rready,

    // APB
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pready_flop,

    // Admission
    input logic reg_rrs_job_valid,
    input logic rrs_reg_job_ready,
    input logic [4:0] reg_rrs_job_id,
    input logic reg_rrs_job_write,
    input logic [2:0] reg_rrs_job_die,
    input logic [23:0] reg_rrs_job_row,
    input logic [1:0] reg_rrs_job_ptype,
    input logic [7:0] reg_rrs_job_mask,
    input logic [3:0] reg_rrs_job_policy,
    input logic [2:0] reg_rrs_job_lut,

    // Completion requests
    input logic rrs_reg_cpl_valid,
    input logic reg_rrs_cpl_ready,
    input logic [4:0] rrs_reg_cpl_job,
    input logic [2:0] rrs_reg_cpl_cw,
    input logic [3:0] rrs_reg_cpl_status,
    input logic [4:0] rrs_reg_cpl_flags,
    input logic [55:0] rrs_reg_cpl_offsets,
    input logic [7:0] rrs_reg_cpl_code,

    // Output unit clients
    input logic out_reg_ar_valid,
    input logic reg_out_ar_ready,
    input logic [TKN_ADDR_W-1:0] out_reg_ar_addr,
    input logic [3:0] out_reg_ar_len,
    input logic reg_out_r_valid,
    input logic out_reg_r_ready,
    input logic [63:0] reg_out_r_data,
    input logic reg_out_r_err,
    input logic reg_out_r_last,
    input logic out_reg_aw_valid,
    input logic reg_out_aw_ready,
    input logic [TKN_ADDR_W-1:0] out_reg_aw_addr,
    input logic [3:0] out_reg_aw_len,
    input logic out_reg_w_valid,
    input logic reg_out_w_ready,
    input logic [63:0] out_reg_w_data,
    input logic out_reg_w_last,
    input logic reg_out_b_valid,
    input logic out_reg_b_ready,
    input logic reg_out_b_err,

    // Soft-information builder client
    input logic sfb_reg_ar_valid,
    input logic reg_sfb_ar_ready,
    input logic [TKN_ADDR_W-1:0] sfb_reg_ar_addr,
    input logic [3:0] sfb_reg_ar_len,
    input logic reg_sfb_r_valid,
    input logic sfb_reg_r_ready,
    input logic [63:0] reg_sfb_r_data,
    input logic reg_sfb_r_err,
    input logic reg_sfb_r_last,
    input logic sfb_reg_aw_valid,
    input logic reg_sfb_aw_ready,
    input logic [TKN_ADDR_W-1:0] sfb_reg_aw_addr,
    input logic [3:0] sfb_reg_aw_len,
    input logic sfb_reg_w_valid,
    input logic reg_sfb_w_ready,
    input logic [63:0] sfb_reg_w_data,
    input logic sfb_reg_w_last,
    input logic reg_sfb_b_valid,
    input logic sfb_reg_b_ready,
    input logic reg_sfb_b_err,

    // Statistics and settings
    input logic [14:0] rrs_reg_cpl_corr,
    input logic reg_out_cpl_event,
    input logic [895:0] reg_retry_act,
    input logic reg_retry_commit,
    input logic reg_retry_commit_pending,
    input logic rrs_retry_commit_take,

    // Internal
    input logic [2:0] arb_ar_valid,
    input logic [2:0] arb_ar_ready,
    input logic [3*TKN_ADDR_W-1:0] arb_ar_addr,
    input logic [11:0] arb_ar_len,
    input logic [2:0] arb_aw_valid,
    input logic [2:0] arb_aw_ready,
    input logic [3*TKN_ADDR_W-1:0] arb_aw_addr,
    input logic [11:0] arb_aw_len,
    input logic [2:0] arb_w_valid,
    input logic [2:0] arb_w_ready,
    input logic [191:0] arb_w_data,
    input logic [2:0] arb_w_last,
    input logic jt_admit,
    input logic [4:0] jt_alloc_id,
    input logic [7:0] jt_admit_mask,
    input logic [3:0] jt_admit_records,
    input logic jt_release,
    input logic [4:0] jt_head_id,
    input logic [5:0] jt_jobs,
    input logic inv_valid,
    input logic inv_ready,
    input logic [4:0] inv_job,
    input logic [2:0] inv_cw,
    input logic [11:0] cq_tail,
    input logic [11:0] cq_resv,
    input logic [11:0] cq_mask,
    input logic cq_clear,
    input logic cq_post_event,
    input logic cq_resume,
    input logic cq_halted,
    input logic record_loaded,
    input logic record_fail,
    input logic [2:0] jq_state,
    input logic jq_halted,
    input logic jq_busy,
    input logic jq_fetch_end,
    input logic [11:0] jq_fetch,
    input logic jq_err_event,
    input logic record_ok,
    input logic [7:0] record_index,
    input logic [255:0] record_done
);

  localparam int JOBS = 32;
  localparam int MAX_BEATS = 16;
  localparam logic [3:0] RECORD_ID = 4'd4;
  localparam logic [2:0] JQ_IDLE = 3'd0;
  localparam logic [2:0] JQ_HOLD = 3'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Offer and accept nothing in reset
  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n && started) begin
      a_reset_quiet :
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready &&
              !m_axi_bready && !pready && !reg_rrs_job_valid && !reg_rrs_cpl_ready &&
              !reg_out_ar_ready && !reg_out_aw_ready && !reg_out_w_ready && !reg_out_r_valid &&
              !reg_out_b_valid && !reg_sfb_ar_ready && !reg_sfb_aw_ready && !reg_sfb_w_ready &&
              !reg_sfb_r_valid && !reg_sfb_b_valid && !reg_out_cpl_event && !reg_retry_commit);
    end
  end

  // Hold AXI payloads while valid waits
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  // Check the burst shape
  a_aw_shape :
  assert property (m_axi_awvalid |->
                   m_axi_awlen < MAX_BEATS && m_axi_awaddr[2:0] == 3'd0 &&
                   ({1'b0, m_axi_awaddr[11:3]} + {2'b00, m_axi_awlen}) < 10'd512 &&
                   m_axi_awsize == 3'd3 && m_axi_awburst == 2'd1 && m_axi_awcache == 4'b0011);
  a_ar_shape :
  assert property (m_axi_arvalid |->
                   m_axi_arlen < MAX_BEATS && m_axi_araddr[2:0] == 3'd0 &&
                   ({1'b0, m_axi_araddr[11:3]} + {2'b00, m_axi_arlen}) < 10'd512 &&
                   m_axi_arsize == 3'd3 && m_axi_arburst == 2'd1 && m_axi_arcache == 4'b0011);
  a_w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb == 8'hFF);

  // Match each write burst's WLAST to its AWLEN, bursts in order
  int unsigned aw_lens [$];
  int unsigned w_counts[$];
  int unsigned w_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_counts.delete();
      w_beats = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lens.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats = w_beats + 1;
        a_w_overrun : assert (w_beats <= MAX_BEATS);
        if (m_axi_wlast) begin
          w_counts.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lens.size() > 0 && w_counts.size() > 0) begin
        a_wlast_beat :
        assert (aw_lens[0] == w_counts[0])
        else $error("write burst of %0d beats for AWLEN+1 = %0d", w_counts[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_counts.pop_front());
      end
    end
  end

  // Check internal handshakes by the AXI rules
  a_job_stable :
  assert property (reg_rrs_job_valid && !rrs_reg_job_ready |=> reg_rrs_job_valid && $stable(
      {reg_rrs_job_id, reg_rrs_job_write,
                                                reg_rrs_job_die, reg_rrs_job_row,
                                                reg_rrs_job_ptype, reg_rrs_job_mask,
                                                reg_rrs_job_policy, reg_rrs_job_lut}
  ));
  a_cpl_stable :
  assert property (rrs_reg_cpl_valid && !reg_rrs_cpl_ready |=> rrs_reg_cpl_valid && $stable(
      {rrs_reg_cpl_job, rrs_reg_cpl_cw,
                                                rrs_reg_cpl_status, rrs_reg_cpl_flags,
                                                rrs_reg_cpl_code, rrs_reg_cpl_offsets}
  ));
  a_inv_stable :
  assert property (inv_valid && !inv_ready |=> inv_valid && $stable({inv_job, inv_cw}));
  a_out_r_stable :
  assert property (reg_out_r_valid && !out_reg_r_ready |=> reg_out_r_valid && $stable(
      {reg_out_r_data, reg_out_r_err, reg_out_r_last}
  ));
  a_out_b_stable :
  assert property (reg_out_b_valid && !out_reg_b_ready |=> reg_out_b_valid && $stable(
      reg_out_b_err
  ));
  a_out_ar_stable :
  assert property (out_reg_ar_valid && !reg_out_ar_ready |=> out_reg_ar_valid && $stable(
      {out_reg_ar_addr, out_reg_ar_len}
  ));
  a_out_aw_stable :
  assert property (out_reg_aw_valid && !reg_out_aw_ready |=> out_reg_aw_valid && $stable(
      {out_reg_aw_addr, out_reg_aw_len}
  ));
  a_out_w_stable :
  assert property (out_reg_w_valid && !reg_out_w_ready |=> out_reg_w_valid && $stable(
      {out_reg_w_data, out_reg_w_last}
  ));
  a_out_aw_shape :
  assert property (out_reg_aw_valid |->
                   out_reg_aw_addr[2:0] == 3'd0 &&
                   ({1'b0, out_reg_aw_addr[11:3]} + {6'd0, out_reg_aw_len}) < 10'd512);
  a_sfb_r_stable :
  assert property (reg_sfb_r_valid && !sfb_reg_r_ready |=> reg_sfb_r_valid && $stable(
      {reg_sfb_r_data, reg_sfb_r_err, reg_sfb_r_last}
  ));
  a_sfb_b_stable :
  assert property (reg_sfb_b_valid && !sfb_reg_b_ready |=> reg_sfb_b_valid && $stable(
      reg_sfb_b_err
  ));
  a_sfb_ar_stable :
  assert property (sfb_reg_ar_valid && !reg_sfb_ar_ready |=> sfb_reg_ar_valid && $stable(
      {sfb_reg_ar_addr, sfb_reg_ar_len}
  ));
  a_sfb_aw_stable :
  assert property (sfb_reg_aw_valid && !reg_sfb_aw_ready |=> sfb_reg_aw_valid && $stable(
      {sfb_reg_aw_addr, sfb_reg_aw_len}
  ));
  a_sfb_w_stable :
  assert property (sfb_reg_w_valid && !reg_sfb_w_ready |=> sfb_reg_w_valid && $stable(
      {sfb_reg_w_data, sfb_reg_w_last}
  ));
  a_sfb_aw_shape :
  assert property (sfb_reg_aw_valid |->
                   sfb_reg_aw_addr[2:0] == 3'd0 &&
                   ({1'b0, sfb_reg_aw_addr[11:3]} + {6'd0, sfb_reg_aw_len}) < 10'd512);
  a_sfb_ar_shape :
  assert property (sfb_reg_ar_valid |->
                   sfb_reg_ar_addr[2:0] == 3'd0 &&
                   ({1'b0, sfb_reg_ar_addr[11:3]} + {6'd0, sfb_reg_ar_len}) < 10'd512);

  // A record carries corrected bits only for a successful decode, never more
  // than the bits of a codeword; the statistics store relies on both
  a_cpl_status_range :
  assert property (rrs_reg_cpl_valid |-> rrs_reg_cpl_status <= 4'd5);
  a_cpl_corr_range :
  assert property (rrs_reg_cpl_valid |-> int'(rrs_reg_cpl_corr) <= 18560);
  a_cpl_corr_decoded :
  assert property (rrs_reg_cpl_valid && rrs_reg_cpl_status != 4'd1 && rrs_reg_cpl_status != 4'd2
                   |-> rrs_reg_cpl_corr == '0);

  // Count each record in the cycle after CQ_TAIL passes it
  a_count_at_publication :
  assert property (reg_out_cpl_event == $past(cq_post_event));

  // The active retry table changes only with its commit pulse
  a_retry_commit :
  assert property (!reg_retry_commit |-> $stable(reg_retry_act));

  a_out_ar_shape :
  assert property (out_reg_ar_valid |->
                   out_reg_ar_addr[2:0] == 3'd0 &&
                   ({1'b0, out_reg_ar_addr[11:3]} + {6'd0, out_reg_ar_len}) < 10'd512);

  // Hold a pending retry commit until the sequencer takes it, then pulse
  // the commit in the next cycle
  logic [11:0] apb_offset;
  logic apb_done;
  logic commit_write;
  logic retry_window;
  logic remote_window;

  assign apb_offset = {paddr[11:2], 2'b00};
  assign apb_done = psel && penable && pready;
  assign retry_window = apb_offset >= 12'h100 && apb_offset < 12'h180;
  assign remote_window = (apb_offset >= 12'h2C0 && apb_offset < 12'h300) ||
      (apb_offset >= 12'h300 && apb_offset < 12'h338) ||
      (apb_offset >= 12'h380 && apb_offset < 12'h3C0);
  assign commit_write = apb_done && pwrite && apb_offset == 12'h1A0;

  a_pending_held :
  assert property (reg_retry_commit_pending && !rrs_retry_commit_take |=> reg_retry_commit_pending);
  a_pending_taken :
  assert property (reg_retry_commit_pending && rrs_retry_commit_take |=>
                   !reg_retry_commit_pending && reg_retry_commit);
  a_pending_rises :
  assert property (!reg_retry_commit_pending ##1 reg_retry_commit_pending |-> $past(commit_write));
  a_commit_after_take :
  assert property (reg_retry_commit |-> $past(reg_retry_commit_pending && rrs_retry_commit_take));

  // Never complete a write to the retry shadow while a commit is pending
  a_retry_write_held :
  assert property (apb_done && pwrite && retry_window |-> !reg_retry_commit_pending);

  // Drive PREADY from its register, high for one cycle, only inside an
  // access that has been selected since the cycle before
  a_pready_flop :
  assert property (pready == pready_flop);
  a_pready_one_cycle :
  assert property (pready |=> !pready);
  a_pready_selected :
  assert property (pready |-> $past(psel));

  // Answer a remote range after exactly two wait states, a register of this
  // unit with none
  a_remote_waits :
  assert property (apb_done && remote_window |->
                   $past(psel && !pready, 1) && $past(psel && !pready, 2) &&
                   $past(psel && !pready, 3));
  a_remote_not_early :
  assert property (psel && !penable && remote_window |=> !pready ##1 !pready ##1 pready);
  a_local_no_wait :
  assert property (psel && !penable && !remote_window && !(pwrite && retry_window &&
                   reg_retry_commit_pending) |=> pready);

  // Pass every address and data beat of the output unit and the soft
  // builder through their skid buffers once and in order, at most two held
  localparam int SKID_W = 65 + TKN_ADDR_W + 4;
  typedef logic [SKID_W-1:0] skid_beat_t;
  skid_beat_t skid_q[6][$];
  logic [5:0] skid_in_fire;
  logic [5:0] skid_out_fire;
  skid_beat_t skid_in_beat[6];
  skid_beat_t skid_out_beat[6];

  always_comb begin
    for (int client = 1; client < 3; client++) begin
      automatic int base = 3 * (client - 1);
      skid_out_fire[base] = arb_ar_valid[client] && arb_ar_ready[client];
      skid_out_beat[base] = SKID_W'({arb_ar_addr[client*TKN_ADDR_W+:TKN_ADDR_W],
                                     arb_ar_len[client*4+:4]});
      skid_out_fire[base+1] = arb_aw_valid[client] && arb_aw_ready[client];
      skid_out_beat[base+1] = SKID_W'({arb_aw_addr[client*TKN_ADDR_W+:TKN_ADDR_W],
                                       arb_aw_len[client*4+:4]});
      skid_out_fire[base+2] = arb_w_valid[client] && arb_w_ready[client];
      skid_out_beat[base+2] = SKID_W'({arb_w_data[client*64+:64], arb_w_last[client]});
    end
    skid_in_fire[0] = out_reg_ar_valid && reg_out_ar_ready;
    skid_in_beat[0] = SKID_W'({out_reg_ar_addr, out_reg_ar_len});
    skid_in_fire[1] = out_reg_aw_valid && reg_out_aw_ready;
    skid_in_beat[1] = SKID_W'({out_reg_aw_addr, out_reg_aw_len});
    skid_in_fire[2] = out_reg_w_valid && reg_out_w_ready;
    skid_in_beat[2] = SKID_W'({out_reg_w_data, out_reg_w_last});
    skid_in_fire[3] = sfb_reg_ar_valid && reg_sfb_ar_ready;
    skid_in_beat[3] = SKID_W'({sfb_reg_ar_addr, sfb_reg_ar_len});
    skid_in_fire[4] = sfb_reg_aw_valid && reg_sfb_aw_ready;
    skid_in_beat[4] = SKID_W'({sfb_reg_aw_addr, sfb_reg_aw_len});
    skid_in_fire[5] = sfb_reg_w_valid && reg_sfb_w_ready;
    skid_in_beat[5] = SKID_W'({sfb_reg_w_data, sfb_reg_w_last});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < 6; channel++) skid_q[channel].delete();
    end else begin
      for (int channel = 0; channel < 6; channel++) begin
        if (skid_out_fire[channel]) begin
          a_skid_no_extra :
          assert (skid_q[channel].size() > 0)
          else $error("skid buffer %0d passed on a beat it never took", channel);
          if (skid_q[channel].size() > 0) begin
            a_skid_in_order :
            assert (skid_q[channel][0] == skid_out_beat[channel])
            else $error("skid buffer %0d passed on a beat out of order or changed", channel);
            void'(skid_q[channel].pop_front());
          end
        end
        if (skid_in_fire[channel]) skid_q[channel].push_back(skid_in_beat[channel]);
        a_skid_depth :
        assert (skid_q[channel].size() <= 2)
        else $error("skid buffer %0d holds %0d beats", channel, skid_q[channel].size());
      end
    end
  end

  // Issue no completion record address after an error response to a record
  // write is taken at the port, until CTRL.CQ_RESUME. No record is offered
  // to the arbiter from that response until the ring has halted on it.
  logic record_b_fail;
  logic record_fail_q;
  logic aw_waiting_q;
  logic aw_new;
  int unsigned fails_buffered;

  assign record_b_fail = m_axi_bvalid && m_axi_bready && m_axi_bresp[1] && m_axi_bid == RECORD_ID;
  assign aw_new = m_axi_awvalid && !aw_waiting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_fail_q <= 1'b0;
      aw_waiting_q  <= 1'b0;
      fails_buffered <= 0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      fails_buffered <= fails_buffered + int'(record_b_fail) - int'(record_fail);
      if (record_b_fail) begin
        record_fail_q <= 1'b1;
      end else if (cq_resume) begin
        record_fail_q <= 1'b0;
      end
    end
  end

  a_record_after_fail :
  assert property (aw_new && m_axi_awid == RECORD_ID |-> !record_fail_q)
  else $error("completion record address 0x%0h issued after a failed record write", m_axi_awaddr);
  a_record_fail_buffered :
  assert property (fails_buffered <= 2);
  a_record_fail_taken :
  assert property (record_fail |-> fails_buffered != 0);
  a_record_offer_held :
  assert property (arb_aw_valid[0] |-> !cq_halted && !record_b_fail && fails_buffered == 0);

  c_record_held_at_port :
  cover property (record_b_fail && record_loaded);

  // Halt the job ring at a descriptor with more records than the completion
  // ring holds, as on a fetch error, and keep nothing for it while halted
  a_jq_halt_idle :
  assert property (jq_halted |-> jq_state == JQ_IDLE);
  a_jq_halt_quiet :
  assert property (jq_halted && jt_jobs == '0 |-> !jq_busy);
  a_jq_hold_fits :
  assert property (jq_state == JQ_HOLD |-> 12'(jt_admit_records) <= cq_mask);
  a_jq_oversize_halt :
  assert property (jq_fetch_end && 12'(jt_admit_records) > cq_mask |->
                   jq_err_event ##1 (jq_halted && jq_fetch == $past(jq_fetch)));

  c_jq_oversize :
  cover property (jq_fetch_end && 12'(jt_admit_records) > cq_mask);

  // Admit only free job-table entries and release only held ones
  logic [JOBS-1:0] held;
  logic [JOBS-1:0][7:0] expected;
  logic [JOBS-1:0][7:0] seen;
  int unsigned reserved;

  a_admit_free :
  assert property (jt_admit |-> !held[jt_alloc_id]);
  a_release_held :
  assert property (jt_release |-> held[jt_head_id]);
  a_job_count :
  assert property (jt_jobs == $countones(held));
  a_job_is_admit :
  assert property (reg_rrs_job_valid && rrs_reg_job_ready |-> jt_admit &&
                   reg_rrs_job_id == jt_alloc_id);

  // Keep CQ_TAIL behind CQ_RESV
  a_tail_behind :
  assert property (cq_post_event |-> reserved != 0);
  a_resv_window :
  assert property (!cq_clear |-> ((cq_resv - cq_tail) & cq_mask) == (reserved & cq_mask));
  a_window_bound :
  assert property (reserved <= JOBS * 8);

  // Expect exactly one record per reserved entry, and one successful write of it
  logic take_rrs;
  logic take_inv;

  assign take_rrs = rrs_reg_cpl_valid && reg_rrs_cpl_ready;
  assign take_inv = inv_valid && inv_ready;

  a_one_source :
  assert property (!(take_rrs && take_inv));
  a_rrs_record :
  assert property (take_rrs |-> held[rrs_reg_cpl_job] &&
                   expected[rrs_reg_cpl_job][rrs_reg_cpl_cw] &&
                   !seen[rrs_reg_cpl_job][rrs_reg_cpl_cw]);
  a_inv_record :
  assert property (take_inv |-> held[inv_job] && expected[inv_job][inv_cw] &&
                   !seen[inv_job][inv_cw]);
  a_record_once :
  assert property (record_ok |-> !record_done[record_index]);
  a_release_complete :
  assert property (jt_release |-> seen[jt_head_id] == expected[jt_head_id]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      expected <= '0;
      seen <= '0;
      reserved <= 0;
    end else begin
      if (jt_admit) begin
        held[jt_alloc_id] <= 1'b1;
        expected[jt_alloc_id] <= (jt_admit_mask == 8'd0) ? 8'd1 : jt_admit_mask;
        seen[jt_alloc_id] <= 8'd0;
      end
      if (jt_release) begin
        held[jt_head_id] <= 1'b0;
      end
      if (take_rrs) begin
        seen[rrs_reg_cpl_job][rrs_reg_cpl_cw] <= 1'b1;
      end
      if (take_inv) begin
        seen[inv_job][inv_cw] <= 1'b1;
      end
      if (cq_clear) begin
        reserved <= 0;
      end else begin
        reserved <= reserved + (jt_admit ? int'(jt_admit_records) : 0) - (cq_post_event ? 1 : 0);
      end
    end
  end

endmodule

bind tkn_reg tkn_reg_chk #(
    .TKN_ADDR_W(TKN_ADDR_W)
) u_tkn_reg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rready       (m_axi_rready),
    .paddr              (paddr),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pready             (pready),
    .pready_flop        (u_apb.reg_pready_q),
    .reg_rrs_job_valid  (reg_rrs_job_valid),
    .rrs_reg_job_ready  (rrs_reg_job_ready),
    .reg_rrs_job_id     (reg_rrs_job_id),
    .reg_rrs_job_write  (reg_rrs_job_write),
    .reg_rrs_job_die    (reg_rrs_job_die),
    .reg_rrs_job_row    (reg_rrs_job_row),
    .reg_rrs_job_ptype  (reg_rrs_job_ptype),
    .reg_rrs_job_mask   (reg_rrs_job_mask),
    .reg_rrs_job_policy (reg_rrs_job_policy),
    .reg_rrs_job_lut    (reg_rrs_job_lut),
    .rrs_reg_cpl_valid  (rrs_reg_cpl_valid),
    .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
    .rrs_reg_cpl_job    (rrs_reg_cpl_job),
    .rrs_reg_cpl_cw     (rrs_reg_cpl_cw),
    .rrs_reg_cpl_status (rrs_reg_cpl_status),
    .rrs_reg_cpl_flags  (rrs_reg_cpl_flags),
    .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets),
    .rrs_reg_cpl_code   (rrs_reg_cpl_code),
    .out_reg_ar_valid   (out_reg_ar_valid),
    .reg_out_ar_ready   (reg_out_ar_ready),
    .out_reg_ar_addr    (out_reg_ar_addr),
    .out_reg_ar_len     (out_reg_ar_len),
    .reg_out_r_valid    (reg_out_r_valid),
    .out_reg_r_ready    (out_reg_r_ready),
    .reg_out_r_data     (reg_out_r_data),
    .reg_out_r_err      (reg_out_r_err),
    .reg_out_r_last     (reg_out_r_last),
    .out_reg_aw_valid   (out_reg_aw_valid),
    .reg_out_aw_ready   (reg_out_aw_ready),
    .out_reg_aw_addr    (out_reg_aw_addr),
    .out_reg_aw_len     (out_reg_aw_len),
    .out_reg_w_valid    (out_reg_w_valid),
    .reg_out_w_ready    (reg_out_w_ready),
    .out_reg_w_data     (out_reg_w_data),
    .out_reg_w_last     (out_reg_w_last),
    .reg_out_b_valid    (reg_out_b_valid),
    .out_reg_b_ready    (out_reg_b_ready),
    .reg_out_b_err      (reg_out_b_err),
    .sfb_reg_ar_valid   (sfb_reg_ar_valid),
    .reg_sfb_ar_ready   (reg_sfb_ar_ready),
    .sfb_reg_ar_addr    (sfb_reg_ar_addr),
    .sfb_reg_ar_len     (sfb_reg_ar_len),
    .reg_sfb_r_valid    (reg_sfb_r_valid),
    .sfb_reg_r_ready    (sfb_reg_r_ready),
    .reg_sfb_r_data     (reg_sfb_r_data),
    .reg_sfb_r_err      (reg_sfb_r_err),
    .reg_sfb_r_last     (reg_sfb_r_last),
    .sfb_reg_aw_valid   (sfb_reg_aw_valid),
    .reg_sfb_aw_ready   (reg_sfb_aw_ready),
    .sfb_reg_aw_addr    (sfb_reg_aw_addr),
    .sfb_reg_aw_len     (sfb_reg_aw_len),
    .sfb_reg_w_valid    (sfb_reg_w_valid),
    .reg_sfb_w_ready    (reg_sfb_w_ready),
    .sfb_reg_w_data     (sfb_reg_w_data),
    .sfb_reg_w_last     (sfb_reg_w_last),
    .reg_sfb_b_valid    (reg_sfb_b_valid),
    .sfb_reg_b_ready    (sfb_reg_b_ready),
    .reg_sfb_b_err      (reg_sfb_b_err),
    .rrs_reg_cpl_corr   (rrs_reg_cpl_corr),
    .reg_out_cpl_event  (reg_out_cpl_event),
    .reg_retry_act      (u_tables.reg_retry_act_q),
    .reg_retry_commit   (reg_retry_commit),
    .reg_retry_commit_pending(reg_retry_commit_pending),
    .rrs_retry_commit_take(rrs_retry_commit_take),
    .arb_ar_valid       (u_axi.reg_arb_ar_valid),
    .arb_ar_ready       (u_axi.reg_arb_ar_ready),
    .arb_ar_addr        (u_axi.reg_arb_ar_addr),
    .arb_ar_len         (u_axi.reg_arb_ar_len),
    .arb_aw_valid       (u_axi.reg_arb_aw_valid),
    .arb_aw_ready       (u_axi.reg_arb_aw_ready),
    .arb_aw_addr        (u_axi.reg_arb_aw_addr),
    .arb_aw_len         (u_axi.reg_arb_aw_len),
    .arb_w_valid        (u_axi.reg_arb_w_valid),
    .arb_w_ready        (u_axi.reg_arb_w_ready),
    .arb_w_data         (u_axi.reg_arb_w_data),
    .arb_w_last         (u_axi.reg_arb_w_last),
    .jt_admit           (jt_admit),
    .jt_alloc_id        (jt_alloc_id),
    .jt_admit_mask      (jt_admit_mask),
    .jt_admit_records   (jt_admit_records),
    .jt_release         (jt_release),
    .jt_head_id         (jt_head_id),
    .jt_jobs            (jt_jobs),
    .inv_valid          (reg_inv_valid),
    .inv_ready          (reg_inv_ready),
    .inv_job            (reg_inv_job),
    .inv_cw             (reg_inv_cw),
    .cq_tail            (cq_tail),
    .cq_resv            (cq_resv),
    .cq_mask            (cq_mask),
    .cq_clear           (cq_clear),
    .cq_post_event      (cq_post_event),
    .cq_resume          (cq_resume),
    .cq_halted          (cq_halted),
    .record_loaded      (u_cq.reg_aw_valid_q),
    .record_fail        (u_cq.reg_resp_fail),
    .jq_state           (u_jq.reg_state_q),
    .jq_halted          (jq_halted),
    .jq_busy            (jq_busy),
    .jq_fetch_end       (u_jq.reg_fetch_end),
    .jq_fetch           (jq_fetch),
    .jq_err_event       (jq_err_event),
    .record_ok          (u_cq.reg_resp_ok),
    .record_index       (u_cq.reg_resp_index),
    .record_done        (u_cq.reg_done_q)
);
