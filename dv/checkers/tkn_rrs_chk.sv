// Recovery sequencer checker

module tkn_rrs_chk (
    clk,
    rst_n,
    reg_rrs_job_valid,
    rrs_reg_job_ready,
    reg_rrs_job_id,
    reg_rrs_job_mask,
    reg_rrs_job_write,
    m_req_valid,
    m_req_ready,
    m_req_tag,
    m_req_op,
    m_req_die,
    m_req_row,
    m_req_ptype,
    m_req_offsets,
    m_req_sense,
    m_req_mask,
    req_job,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_tag,
    s_rsp_fail,
    ing_rrs_tag,
    rrs_ing_tag_valid,
    rrs_ing_tag_mask,
    rrs_ing_tag_dlv,
    rrs_ing_tag_sense,
    ing_rrs_dlv_valid,
    ing_rrs_dlv_tag,
    ing_rrs_dlv_cw,
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_tag,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    rrs_reg_cpl_valid,
    reg_rrs_cpl_ready,
    rrs_reg_cpl_job,
    rrs_reg_cpl_cw,
    rrs_reg_cpl_status,
    rrs_reg_cpl_flags,
    rrs_reg_cpl_decoder,
    rrs_reg_cpl_corr,
    rrs_reg_cpl_iters,
    rrs_reg_cpl_reads,
    rrs_reg_cpl_code,
    rrs_reg_cpl_offsets,
    rrs_reg_busy,
    rrs_read_sent,
    rrs_read_fail,
    soft_lad_done_valid,
    hold_valid,
    lad_soft_valid,
    soft_lad_ready,
    lad_soft_ctx,
    lad_soft_cw,
    rsp_gives_up
);

`include "tkn_defs.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam int READ_CAP = 1 + 16 + 7;
  localparam longint PULSE_LAG = 2;

  input logic clk;
  input logic rst_n;
  input logic reg_rrs_job_valid;
  input logic rrs_reg_job_ready;
  input logic [TKN_JOB_W-1:0] reg_rrs_job_id;
  input logic [TKN_MASK_W-1:0] reg_rrs_job_mask;
  input logic reg_rrs_job_write;
  input logic m_req_valid;
  input logic m_req_ready;
  input logic [TKN_TAG_W-1:0] m_req_tag;
  input logic [1:0] m_req_op;
  input logic [TKN_DIE_W-1:0] m_req_die;
  input logic [TKN_ROW_W-1:0] m_req_row;
  input logic [TKN_PTYPE_W-1:0] m_req_ptype;
  input logic [TKN_OFFSETS_W-1:0] m_req_offsets;
  input logic [1:0] m_req_sense;
  input logic [TKN_MASK_W-1:0] m_req_mask;
  input logic [TKN_JOB_W-1:0] req_job;
  input logic s_rsp_valid;
  input logic s_rsp_ready;
  input logic [TKN_TAG_W-1:0] s_rsp_tag;
  input logic s_rsp_fail;
  input logic [TKN_TAG_W-1:0] ing_rrs_tag;
  input logic rrs_ing_tag_valid;
  input logic [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  input logic [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  input logic [1:0] rrs_ing_tag_sense;
  input logic ing_rrs_dlv_valid;
  input logic [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  input logic [TKN_CW_W-1:0] ing_rrs_dlv_cw;
  input logic out_rrs_res_valid;
  input logic rrs_out_res_ready;
  input logic [TKN_RES_W-1:0] out_rrs_res_kind;
  input logic [TKN_JOB_W-1:0] out_rrs_res_job;
  input logic [TKN_CW_W-1:0] out_rrs_res_cw;
  input logic [TKN_TAG_W-1:0] out_rrs_res_tag;
  input logic [TKN_CODE_W-1:0] out_rrs_res_code;
  input logic [TKN_ITER_W-1:0] out_rrs_res_iters;
  input logic [TKN_CORR_W-1:0] out_rrs_res_corr;
  input logic out_rrs_res_decoded;
  input logic out_rrs_res_bus_err;
  input logic rrs_reg_cpl_valid;
  input logic reg_rrs_cpl_ready;
  input logic [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  input logic [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  input logic [3:0] rrs_reg_cpl_status;
  input logic [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  input logic [1:0] rrs_reg_cpl_decoder;
  input logic [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  input logic [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  input logic [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  input logic [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  input logic [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;
  input logic rrs_reg_busy;
  input logic rrs_read_sent;
  input logic rrs_read_fail;
  input logic soft_lad_done_valid;
  input logic hold_valid;
  input logic lad_soft_valid;
  input logic soft_lad_ready;
  input logic [CTX_W-1:0] lad_soft_ctx;
  input logic [TKN_CW_W-1:0] lad_soft_cw;
  input logic rsp_gives_up;

  logic job_fire;
  logic req_fire;
  logic rsp_fire;
  logic res_fire;
  logic cpl_fire;

  // Requests sent and not yet answered, as seen at the ports
  logic [TKN_TAGS-1:0] outstanding;
  logic [TKN_TAGS-1:0] closed_last;
  logic [TKN_MASK_W-1:0] sent_mask[TKN_TAGS];
  logic [1:0] sent_sense[TKN_TAGS];
  logic [TKN_MASK_W-1:0] seen_dlv[TKN_TAGS];

  // Codewords admitted and not yet completed
  logic [TKN_MASK_W-1:0] pending[TKN_JOBS];
  logic job_write[TKN_JOBS];

  // Reads of every codeword since its admission, hard and soft
  int unsigned hard_reads[TKN_JOBS][TKN_CWS];
  int unsigned soft_reads[TKN_JOBS][TKN_CWS];
  logic caps_ok;
  logic cpl_reads_ok;

  // Event counts for the statistics pulses
  int unsigned req_count;
  int unsigned sent_count;
  int unsigned fail_rsp_count;
  int unsigned fail_pulse_count;
  longint req_lag;
  longint fail_lag;

  logic dlv_known;
  logic cpl_record_legal;

  assign job_fire = reg_rrs_job_valid && rrs_reg_job_ready;
  assign req_fire = m_req_valid && m_req_ready;
  assign rsp_fire = s_rsp_valid && s_rsp_ready;
  assign res_fire = out_rrs_res_valid && rrs_out_res_ready;
  assign cpl_fire = rrs_reg_cpl_valid && reg_rrs_cpl_ready;

  // Track tags, deliveries and pending codewords
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      closed_last <= '0;
      for (int tag = 0; tag < TKN_TAGS; tag++) begin
        sent_mask[tag]  <= '0;
        sent_sense[tag] <= '0;
        seen_dlv[tag]   <= '0;
      end
      for (int job = 0; job < TKN_JOBS; job++) begin
        pending[job] <= '0;
        job_write[job] <= 1'b0;
        for (int cw = 0; cw < TKN_CWS; cw++) begin
          hard_reads[job][cw] <= 0;
          soft_reads[job][cw] <= 0;
        end
      end
      req_count <= 0;
      sent_count <= 0;
      fail_rsp_count <= 0;
      fail_pulse_count <= 0;
    end else begin
      closed_last <= '0;
      if (ing_rrs_dlv_valid) begin
        seen_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw] <= 1'b1;
      end
      if (rsp_fire) begin
        outstanding[s_rsp_tag] <= 1'b0;
        closed_last[s_rsp_tag] <= 1'b1;
      end
      if (req_fire) begin
        outstanding[m_req_tag] <= 1'b1;
        sent_mask[m_req_tag]   <= m_req_mask;
        sent_sense[m_req_tag]  <= m_req_sense;
        seen_dlv[m_req_tag]    <= '0;
      end
      if (cpl_fire) begin
        pending[rrs_reg_cpl_job][rrs_reg_cpl_cw] <= 1'b0;
      end
      if (req_fire && m_req_op == TKN_REQ_OP_READ) begin
        for (int cw = 0; cw < TKN_CWS; cw++) begin
          if (m_req_mask[cw] && m_req_sense == TKN_SENSE_SOFT) begin
            soft_reads[req_job][cw] <= soft_reads[req_job][cw] + 1;
          end else if (m_req_mask[cw]) begin
            hard_reads[req_job][cw] <= hard_reads[req_job][cw] + 1;
          end
        end
      end
      if (job_fire) begin
        pending[reg_rrs_job_id] <= reg_rrs_job_mask;
        job_write[reg_rrs_job_id] <= reg_rrs_job_write;
        for (int cw = 0; cw < TKN_CWS; cw++) begin
          hard_reads[reg_rrs_job_id][cw] <= 0;
          soft_reads[reg_rrs_job_id][cw] <= 0;
        end
      end
      req_count <= req_count + int'(req_fire && m_req_op == TKN_REQ_OP_READ);
      sent_count <= sent_count + int'(rrs_read_sent);
      fail_rsp_count <= fail_rsp_count + int'(rsp_fire && s_rsp_fail);
      fail_pulse_count <= fail_pulse_count + int'(rrs_read_fail);
    end
  end

  // Pulses outstanding, counting this cycle's events
  assign req_lag = longint'(req_count) + longint'(req_fire && m_req_op == TKN_REQ_OP_READ) -
      longint'(sent_count) -
      longint'(rrs_read_sent);
  assign fail_lag = longint'(fail_rsp_count) + longint'(rsp_fire && s_rsp_fail) -
      longint'(fail_pulse_count) - longint'(rrs_read_fail);

  // A delivery belongs to a codeword of an open read, or of one answered in the previous cycle
  assign dlv_known = (outstanding[ing_rrs_dlv_tag] || closed_last[ing_rrs_dlv_tag]) &&
      sent_mask[ing_rrs_dlv_tag][ing_rrs_dlv_cw] && !seen_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw];

  // Caps of a read about to be sent: first read plus 16 hard re-reads, 7 soft reads, 24 in all
  always_comb begin
    caps_ok = 1'b1;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      if (m_req_mask[cw] && m_req_op == TKN_REQ_OP_READ) begin
        if (m_req_sense == TKN_SENSE_SOFT) begin
          if (soft_reads[req_job][cw] + 1 > TKN_SOFT_READS_MAX) caps_ok = 1'b0;
        end else begin
          if (hard_reads[req_job][cw] + 1 > 1 + TKN_HARD_REREADS_MAX) caps_ok = 1'b0;
        end
        if (hard_reads[req_job][cw] + soft_reads[req_job][cw] + 1 > READ_CAP) caps_ok = 1'b0;
      end
    end
  end

  // READS counts every read request whose mask included the codeword; 1 for a program
  assign cpl_reads_ok = job_write[rrs_reg_cpl_job] ? (rrs_reg_cpl_reads == 5'd1) :
      (int'(rrs_reg_cpl_reads) ==
       int'(hard_reads[rrs_reg_cpl_job][rrs_reg_cpl_cw] + soft_reads[rrs_reg_cpl_job][rrs_reg_cpl_cw]));

  // Completion record fields allowed by the status table
  always_comb begin
    cpl_record_legal = 1'b1;
    if (rrs_reg_cpl_status > TKN_ST_CRC_MISMATCH) cpl_record_legal = 1'b0;
    if (int'(rrs_reg_cpl_reads) > READ_CAP) cpl_record_legal = 1'b0;
    if (int'(rrs_reg_cpl_iters) > TKN_LSD_MAX_ITERS) cpl_record_legal = 1'b0;
    if (rrs_reg_cpl_decoder == 2'd3) cpl_record_legal = 1'b0;
    case (rrs_reg_cpl_status)
      TKN_ST_CLEAN: begin
        if (rrs_reg_cpl_corr != '0 || rrs_reg_cpl_decoder != TKN_DEC_NONE) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_iters != '0) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_reads == '0 || int'(rrs_reg_cpl_reads) > 2) cpl_record_legal = 1'b0;
        if ((rrs_reg_cpl_code == TKN_CODE_NONE) != job_write[rrs_reg_cpl_job]) cpl_record_legal = 1'b0;
      end
      TKN_ST_CORRECTED: begin
        if (rrs_reg_cpl_decoder != TKN_DEC_BF) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_reads == '0 || int'(rrs_reg_cpl_reads) > 2) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_code == TKN_CODE_NONE) cpl_record_legal = 1'b0;
      end
      TKN_ST_RECOVERED: begin
        if (rrs_reg_cpl_code == TKN_CODE_NONE) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_decoder != TKN_DEC_LSD && rrs_reg_cpl_flags[TKN_FL_STATS_MISSING]) begin
          cpl_record_legal = 1'b0;
        end
      end
      TKN_ST_ERASED: begin
        if (rrs_reg_cpl_corr != '0 || rrs_reg_cpl_decoder != TKN_DEC_NONE) cpl_record_legal = 1'b0;
        if (rrs_reg_cpl_reads == '0 || rrs_reg_cpl_code == TKN_CODE_NONE) cpl_record_legal = 1'b0;
      end
      default: begin
        if (rrs_reg_cpl_corr != '0 || rrs_reg_cpl_code != TKN_CODE_NONE) cpl_record_legal = 1'b0;
      end
    endcase

    // Flags: read failure only on failures, invalid only on write jobs, statistics only on soft success
    if (rrs_reg_cpl_flags[TKN_FL_READ_FAIL] && rrs_reg_cpl_status != TKN_ST_UNCORR &&
        rrs_reg_cpl_status != TKN_ST_CRC_MISMATCH) begin
      cpl_record_legal = 1'b0;
    end
    if (rrs_reg_cpl_flags[TKN_FL_INVALID] &&
        (!job_write[rrs_reg_cpl_job] || rrs_reg_cpl_status != TKN_ST_UNCORR)) begin
      cpl_record_legal = 1'b0;
    end
    if (rrs_reg_cpl_flags[TKN_FL_STATS_MISSING] && rrs_reg_cpl_status != TKN_ST_RECOVERED) begin
      cpl_record_legal = 1'b0;
    end
    if (rrs_reg_cpl_flags[TKN_FL_UNSUPPORTED] &&
        (rrs_reg_cpl_status != TKN_ST_UNCORR || rrs_reg_cpl_reads != '0)) begin
      cpl_record_legal = 1'b0;
    end
    if (rrs_reg_cpl_reads == '0 && !rrs_reg_cpl_flags[TKN_FL_UNSUPPORTED]) cpl_record_legal = 1'b0;
    if ((rrs_reg_cpl_code == TKN_CODE_NONE || rrs_reg_cpl_code == TKN_CODE_DEFAULT) &&
        rrs_reg_cpl_offsets != '0) begin
      cpl_record_legal = 1'b0;
    end
    if (job_write[rrs_reg_cpl_job] &&
        (rrs_reg_cpl_code != TKN_CODE_NONE || rrs_reg_cpl_decoder != TKN_DEC_NONE ||
         (rrs_reg_cpl_status != TKN_ST_CLEAN && rrs_reg_cpl_status != TKN_ST_UNCORR))) begin
      cpl_record_legal = 1'b0;
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Nothing is offered or accepted in reset
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |-> !m_req_valid && !s_rsp_ready && !rrs_reg_cpl_valid)
  else $error("tkn_rrs_chk: request, response or completion port open in reset");

  // Request port
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      {m_req_tag, m_req_op, m_req_die, m_req_row, m_req_ptype, m_req_offsets, m_req_sense, m_req_mask}
  ))
  else $error("tkn_rrs_chk: request dropped or changed before it was taken");

  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !outstanding[m_req_tag])
  else $error("tkn_rrs_chk: tag %0d sent while outstanding", m_req_tag);

  // Read caps: no codeword over 1 + 16 hard reads, 7 soft reads or 24 reads in all
  a_read_caps :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> caps_ok)
  else $error("tkn_rrs_chk: read of job %0d mask %h sense %0d exceeds a codeword's cap", req_job,
              m_req_mask, m_req_sense);

  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid |-> m_req_mask != '0 &&
          ((m_req_op == TKN_REQ_OP_READ && m_req_sense == TKN_SENSE_HARD) ||
           (m_req_op == TKN_REQ_OP_READ && m_req_sense == TKN_SENSE_SOFT &&
            $onehot(m_req_mask)) ||
           (m_req_op == TKN_REQ_OP_PROGRAM && m_req_sense == TKN_SENSE_PROGRAM &&
            m_req_mask == 8'hFF && m_req_offsets == '0)))
  else $error("tkn_rrs_chk: request with illegal op %0d, sense %0d or mask %h", m_req_op,
              m_req_sense, m_req_mask);

  // Response port (channel side)
  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> outstanding[s_rsp_tag])
  else $error("tkn_rrs_chk: response for tag %0d with no request outstanding", s_rsp_tag);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rsp_valid && !s_rsp_ready |=> s_rsp_valid && $stable({s_rsp_tag, s_rsp_fail}))
  else $error("tkn_rrs_chk: response dropped or changed before it was taken");

  // Tag lookup and delivery marks. The lookup is registered, so its result
  // is checked against the tag's state in the cycle the tag was presented.
  logic look_read_q;
  logic look_program_q;
  logic [TKN_TAG_W-1:0] look_tag_q;
  logic [TKN_MASK_W-1:0] look_mask_q;
  logic [1:0] look_sense_q;
  logic [TKN_MASK_W-1:0] look_dlv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_read_q <= 1'b0;
      look_program_q <= 1'b0;
      look_tag_q <= '0;
      look_mask_q <= '0;
      look_sense_q <= '0;
      look_dlv_q <= '0;
    end else begin
      look_read_q <= outstanding[ing_rrs_tag] && sent_sense[ing_rrs_tag] != TKN_SENSE_PROGRAM;
      look_program_q <= outstanding[ing_rrs_tag] && sent_sense[ing_rrs_tag] == TKN_SENSE_PROGRAM;
      look_tag_q <= ing_rrs_tag;
      look_mask_q <= sent_mask[ing_rrs_tag];
      look_sense_q <= sent_sense[ing_rrs_tag];
      look_dlv_q <= seen_dlv[ing_rrs_tag];
    end
  end

  a_lookup_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_read_q |-> rrs_ing_tag_valid && rrs_ing_tag_mask == look_mask_q &&
          rrs_ing_tag_sense == look_sense_q && rrs_ing_tag_dlv == look_dlv_q)
  else $error("tkn_rrs_chk: lookup of outstanding tag %0d disagrees with the request", look_tag_q);

  a_lookup_program :
  assert property (@(posedge clk) disable iff (!rst_n) look_program_q |-> !rrs_ing_tag_valid)
  else $error("tkn_rrs_chk: lookup of program tag %0d valid", look_tag_q);

  a_dlv_known :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rrs_dlv_valid |-> dlv_known)
  else $error("tkn_rrs_chk: delivery of tag %0d codeword %0d not open", ing_rrs_dlv_tag,
              ing_rrs_dlv_cw);

  // Statistics pulses: one per request sent and one per FAIL response
  a_read_sent_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) req_lag >= 0 && req_lag <= PULSE_LAG)
  else $error("tkn_rrs_chk: read-sent pulses and request handshakes differ by %0d", req_lag);

  a_read_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fail_lag >= 0 && fail_lag <= PULSE_LAG)
  else $error("tkn_rrs_chk: read-fail pulses and FAIL responses differ by %0d", fail_lag);

  // Busy while a request is open
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding != '0 || m_req_valid) |-> rrs_reg_busy)
  else $error("tkn_rrs_chk: not busy with a request open");

  // Admission (register unit side)
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rrs_job_valid && !rrs_reg_job_ready |=> reg_rrs_job_valid && $stable(
      {reg_rrs_job_id, reg_rrs_job_mask}
  ))
  else $error("tkn_rrs_chk: admission dropped or changed before it was taken");

  a_job_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> reg_rrs_job_mask != '0 && pending[reg_rrs_job_id] == '0)
  else $error("tkn_rrs_chk: job %0d admitted with codewords still pending", reg_rrs_job_id);

  // Outcomes (output unit side)
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && !rrs_out_res_ready |=> out_rrs_res_valid && $stable(
      {out_rrs_res_kind, out_rrs_res_job, out_rrs_res_cw, out_rrs_res_tag, out_rrs_res_code,
       out_rrs_res_iters, out_rrs_res_corr, out_rrs_res_decoded, out_rrs_res_bus_err}
  ))
  else $error("tkn_rrs_chk: outcome dropped or changed before it was taken");

  a_res_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_fire |-> pending[out_rrs_res_job][out_rrs_res_cw])
  else $error("tkn_rrs_chk: outcome for job %0d codeword %0d that is not pending", out_rrs_res_job,
              out_rrs_res_cw);

  // Completion requests: stable, one per admitted codeword, legal fields
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_reg_cpl_valid && !reg_rrs_cpl_ready |=> rrs_reg_cpl_valid && $stable(
      {rrs_reg_cpl_job, rrs_reg_cpl_cw, rrs_reg_cpl_status, rrs_reg_cpl_flags, rrs_reg_cpl_decoder,
       rrs_reg_cpl_corr, rrs_reg_cpl_iters, rrs_reg_cpl_reads, rrs_reg_cpl_code, rrs_reg_cpl_offsets}
  ))
  else $error("tkn_rrs_chk: completion dropped or changed before it was taken");

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_fire |-> pending[rrs_reg_cpl_job][rrs_reg_cpl_cw])
  else $error("tkn_rrs_chk: completion for job %0d codeword %0d not admitted or already sent",
              rrs_reg_cpl_job, rrs_reg_cpl_cw);

  a_cpl_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_reg_cpl_valid |-> cpl_record_legal)
  else $error("tkn_rrs_chk: completion with fields the status does not allow (status %0d)",
              rrs_reg_cpl_status);

  a_cpl_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_reg_cpl_valid |-> cpl_reads_ok)
  else $error("tkn_rrs_chk: job %0d codeword %0d completes with READS %0d, %0d reads were sent",
              rrs_reg_cpl_job, rrs_reg_cpl_cw, rrs_reg_cpl_reads,
              hard_reads[rrs_reg_cpl_job][rrs_reg_cpl_cw] + soft_reads[rrs_reg_cpl_job][rrs_reg_cpl_cw]);

  // An ended soft sequence is held until its record is taken, and the next one
  // starts only after that
  a_soft_hold :
  assert property (@(posedge clk) disable iff (!rst_n) soft_lad_done_valid |-> !hold_valid)
  else $error("tkn_rrs_chk: soft sequence ended while the previous record was held");

  a_lad_soft_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lad_soft_valid && !soft_lad_ready |=> lad_soft_valid && $stable({lad_soft_ctx, lad_soft_cw}))
  else $error("tkn_rrs_chk: soft sequence start withdrawn or changed before it was taken");

  c_tags_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == '1);

  c_late_dlv :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_rrs_dlv_valid && closed_last[ing_rrs_dlv_tag]);

  c_fail :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_fire && s_rsp_fail);

  // A response that would give a codeword up held at the port
  cov_hold_given_up :
  cover property (@(posedge clk) disable iff (!rst_n) s_rsp_valid && !s_rsp_ready && rsp_gives_up);

endmodule

bind tkn_rrs tkn_rrs_chk #(
    .CONTEXTS(CONTEXTS)
) u_rrs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_rrs_job_valid  (reg_rrs_job_valid),
    .rrs_reg_job_ready  (rrs_reg_job_ready),
    .reg_rrs_job_id     (reg_rrs_job_id),
    .reg_rrs_job_mask   (reg_rrs_job_mask),
    .reg_rrs_job_write  (reg_rrs_job_write),
    .m_req_valid        (m_req_valid),
    .m_req_ready        (m_req_ready),
    .m_req_tag          (m_req_tag),
    .m_req_op           (m_req_op),
    .m_req_die          (m_req_die),
    .m_req_row          (m_req_row),
    .m_req_ptype        (m_req_ptype),
    .m_req_offsets      (m_req_offsets),
    .m_req_sense        (m_req_sense),
    .m_req_mask         (m_req_mask),
    .req_job            (rrs_req_job),
    .s_rsp_valid        (s_rsp_valid),
    .s_rsp_ready        (s_rsp_ready),
    .s_rsp_tag          (s_rsp_tag),
    .s_rsp_fail         (s_rsp_fail),
    .ing_rrs_tag        (ing_rrs_tag),
    .rrs_ing_tag_valid  (rrs_ing_tag_valid),
    .rrs_ing_tag_mask   (rrs_ing_tag_mask),
    .rrs_ing_tag_dlv    (rrs_ing_tag_dlv),
    .rrs_ing_tag_sense  (rrs_ing_tag_sense),
    .ing_rrs_dlv_valid  (ing_rrs_dlv_valid),
    .ing_rrs_dlv_tag    (ing_rrs_dlv_tag),
    .ing_rrs_dlv_cw     (ing_rrs_dlv_cw),
    .out_rrs_res_valid  (out_rrs_res_valid),
    .rrs_out_res_ready  (rrs_out_res_ready),
    .out_rrs_res_kind   (out_rrs_res_kind),
    .out_rrs_res_job    (out_rrs_res_job),
    .out_rrs_res_cw     (out_rrs_res_cw),
    .out_rrs_res_tag    (out_rrs_res_tag),
    .out_rrs_res_code   (out_rrs_res_code),
    .out_rrs_res_iters  (out_rrs_res_iters),
    .out_rrs_res_corr   (out_rrs_res_corr),
    .out_rrs_res_decoded(out_rrs_res_decoded),
    .out_rrs_res_bus_err(out_rrs_res_bus_err),
    .rrs_reg_cpl_valid  (rrs_reg_cpl_valid),
    .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
    .rrs_reg_cpl_job    (rrs_reg_cpl_job),
    .rrs_reg_cpl_cw     (rrs_reg_cpl_cw),
    .rrs_reg_cpl_status (rrs_reg_cpl_status),
    .rrs_reg_cpl_flags  (rrs_reg_cpl_flags),
    .rrs_reg_cpl_decoder(rrs_reg_cpl_decoder),
    .rrs_reg_cpl_corr   (rrs_reg_cpl_corr),
    .rrs_reg_cpl_iters  (rrs_reg_cpl_iters),
    .rrs_reg_cpl_reads  (rrs_reg_cpl_reads),
    .rrs_reg_cpl_code   (rrs_reg_cpl_code),
    .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets),
    .rrs_reg_busy       (rrs_reg_busy),
    .rrs_read_sent      (rrs_read_sent),
    .rrs_read_fail      (rrs_read_fail),
    .soft_lad_done_valid(u_lad.u_softq.soft_lad_done_valid),
    .hold_valid         (u_lad.rrs_end_valid),
    .lad_soft_valid     (u_lad.u_softq.lad_soft_valid),
    .soft_lad_ready     (u_lad.u_softq.soft_lad_ready),
    .lad_soft_ctx       (u_lad.rrs_softq_head),
    .lad_soft_cw        (u_lad.u_softq.rrs_head_cw),
    .rsp_gives_up       (u_req.rrs_take_risk)
);

// Recovery engine checker: service bound, queue overflow, ladder reads
module tkn_rrs_eng_chk (
    clk,
    rst_n,
    alloc_push,
    alloc_valid,
    alloc_take,
    rsp_valid,
    rsp_ctx,
    res_valid,
    res_ctx,
    lu_valid,
    lu_ctx,
    tbl_valid,
    tbl_ctx,
    end_valid,
    end_ctx,
    res_cpl,
    ev_take,
    wr_valid,
    ev_s2,
    ctx_s2,
    ctx_ctrl_all,
    ctrl_s2,
    ctrl_n,
    data_n,
    rsp_push,
    rspq_ready,
    req_push,
    reqq_ready,
    tbl_push,
    tblq_ready,
    lu_push,
    luq_ready,
    soft_push,
    softq_ready,
    cpl_push,
    cpl_valid,
    cpl_take,
    lu_resp,
    out_res_valid,
    tblq_valid
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam int WAIT_N = RRS_REQ_RUN + CONTEXTS + 1;

  input logic clk;
  input logic rst_n;
  input logic alloc_push;
  input logic alloc_valid;
  input logic alloc_take;
  input logic rsp_valid;
  input logic [CTX_W-1:0] rsp_ctx;
  input logic res_valid;
  input logic [CTX_W-1:0] res_ctx;
  input logic lu_valid;
  input logic [CTX_W-1:0] lu_ctx;
  input logic tbl_valid;
  input logic [CTX_W-1:0] tbl_ctx;
  input logic end_valid;
  input logic [CTX_W-1:0] end_ctx;
  input logic res_cpl;
  input logic [RRS_REQ_END:0] ev_take;
  input logic wr_valid;
  input logic [3:0] ev_s2;
  input logic [CTX_W-1:0] ctx_s2;
  input logic [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input logic [RC_W-1:0] ctrl_s2;
  input logic [RC_W-1:0] ctrl_n;
  input logic [RD_W-1:0] data_n;
  input logic rsp_push;
  input logic rspq_ready;
  input logic req_push;
  input logic reqq_ready;
  input logic tbl_push;
  input logic tblq_ready;
  input logic lu_push;
  input logic luq_ready;
  input logic soft_push;
  input logic softq_ready;
  input logic cpl_push;
  input logic cpl_valid;
  input logic cpl_take;
  input logic lu_resp;
  input logic out_res_valid;
  input logic tblq_valid;

  // Requesters: the allocation, five event sources and one run bit per context
  logic [WAIT_N-1:0] waiting;
  logic [WAIT_N-1:0] served;
  logic [WAIT_N-1:0] completing;
  int unsigned wait_cycles[WAIT_N];
  int unsigned longest_wait;
  logic cpl_held;
  logic [CONTEXTS-1:0] run_bits;
  logic [RRS_STATE_W-1:0] state_of[CONTEXTS];
  logic any_waiting;
  logic room_ok;
  logic [TKN_MASK_W-1:0] new_mask;
  logic [RRS_KIND_W-1:0] new_kind;
  logic [TKN_CW_W-1:0] new_pilot;
  logic [TKN_MASK_W-1:0] new_fail;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      run_bits[ctx] = ctx_ctrl_all[ctx*RC_W+RC_RUN] && ctx_ctrl_all[ctx*RC_W+RC_BUSY];
      state_of[ctx] = ctx_ctrl_all[ctx*RC_W+RC_STATE+:RRS_STATE_W];
    end
    waiting = {run_bits, end_valid, tbl_valid, lu_valid, res_valid, rsp_valid, alloc_valid};
    served = '0;
    served[0] = alloc_take;
    for (int source = 0; source <= RRS_REQ_END; source++) served[source+1] = ev_take[source];
    completing = '0;
    completing[RRS_REQ_RES+1] = res_cpl;
    completing[RRS_REQ_END+1] = 1'b1;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      served[RRS_REQ_RUN+1+ctx] = wr_valid && (ev_s2 == RRS_REQ_RUN[3:0]) && (ctx_s2 == ctx[CTX_W-1:0]);
      completing[RRS_REQ_RUN+1+ctx] = (state_of[ctx] == RRS_ST_FINAL);
    end
  end

  // Every other event is served within the bound; one that may complete a codeword
  // does not count the cycles in which the completion register is full
  assign cpl_held = cpl_valid;
  assign any_waiting = |waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < WAIT_N; source++) wait_cycles[source] <= 0;
      longest_wait <= 0;
    end else begin
      for (int source = 0; source < WAIT_N; source++) begin
        if (!waiting[source] || served[source]) wait_cycles[source] <= 0;
        else if (!(completing[source] && cpl_held)) wait_cycles[source] <= wait_cycles[source] + 1;
        if (wait_cycles[source] > longest_wait) longest_wait <= wait_cycles[source];
      end
    end
  end

  final $display("tkn_rrs_eng_chk: longest wait of an event %0d cycles, bound %0d", longest_wait,
                 RRS_SERVICE_BOUND);

  // Random initial state is cleared at the first clock edge in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  generate
    for (genvar source = 0; source < WAIT_N; source++) begin : g_bound
      a_service_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[source] <= RRS_SERVICE_BOUND)
      else $error("tkn_rrs_eng_chk: requester %0d waited %0d cycles", source, wait_cycles[source]);
    end
  endgenerate

  // No event source or side queue is pushed while it is full
  a_alloc_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_push |-> !alloc_valid)
  else $error("tkn_rrs_eng_chk: allocation pushed while one waits");

  a_rsp_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> rspq_ready)
  else $error("tkn_rrs_eng_chk: response queue full");

  a_req_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && req_push |-> reqq_ready)
  else $error("tkn_rrs_eng_chk: request queue full");

  a_table_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && tbl_push |-> tblq_ready)
  else $error("tkn_rrs_eng_chk: table queue full");

  a_lookup_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && lu_push |-> luq_ready)
  else $error("tkn_rrs_eng_chk: lookup queue full");

  a_soft_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && soft_push |-> softq_ready)
  else $error("tkn_rrs_eng_chk: soft queue full");

  a_cpl_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && cpl_push |-> !cpl_valid)
  else $error("tkn_rrs_eng_chk: completion pushed while the register is full");

  a_lookup_result_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) lu_resp |-> !lu_valid)
  else $error("tkn_rrs_eng_chk: lookup result while the last one waits");

  // Reads the engine starts: caps, the pilot of valley search, no repeated probe
  always_comb begin
    new_mask  = data_n[RD_RD_MASK+:TKN_MASK_W];
    new_kind  = ctrl_n[RC_KIND+:RRS_KIND_W];
    new_pilot = data_n[RD_PILOT+:TKN_CW_W];
    new_fail  = ctrl_n[RC_FAIL+:TKN_MASK_W];
    room_ok   = 1'b1;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      if (new_mask[cw] && int'(ctrl_s2[RC_READS+cw*TKN_READS_W+:TKN_READS_W]) > TKN_HARD_REREADS_MAX) begin
        room_ok = 1'b0;
      end
    end
  end

  a_ctx_cap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && req_push |-> room_ok)
  else $error("tkn_rrs_eng_chk: hard read of mask %h past a codeword's cap", new_mask);

  a_pilot_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && req_push && (new_kind == RRS_KIND_PROBE || (new_kind == RRS_KIND_FINAL && !ctrl_n[RC_ATT])) |->
          new_fail[new_pilot] && new_mask[new_pilot])
  else $error("tkn_rrs_eng_chk: valley read of mask %h after pilot %0d succeeded", new_mask, new_pilot);

  a_probe_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && req_push && new_kind == RRS_KIND_PROBE |-> !ctrl_n[RC_ATT])
  else $error("tkn_rrs_eng_chk: probe repeated");

  // Events of two contexts arriving in one cycle
  cov_engine_two_contexts :
  cover property (@(posedge clk) disable iff (!rst_n)
      ($rose(rsp_valid) && $rose(res_valid) && rsp_ctx != res_ctx) ||
      ($rose(res_valid) && $rose(tbl_valid) && res_ctx != tbl_ctx) ||
      ($rose(res_valid) && $rose(lu_valid) && res_ctx != lu_ctx) ||
      ($rose(rsp_valid) && $rose(tbl_valid) && rsp_ctx != tbl_ctx) ||
      ($rose(res_valid) && $rose(end_valid) && res_ctx != end_ctx));

  // A context asks for a table or lookup result only with no read in flight,
  // so no outcome of its own can arrive while it waits for one
  a_engine_no_outcome_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> !(state_of[res_ctx] == RRS_ST_TABLE || state_of[res_ctx] == RRS_ST_LOOKUP))
  else $error("tkn_rrs_eng_chk: outcome of context %0d while it waits for a table or lookup result", res_ctx);

  // Each event queue full with the next event waiting behind it
  cov_engine_full_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_take);

  cov_engine_full_rsp :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && !ev_take[RRS_REQ_RSP]);

  cov_engine_full_res :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !ev_take[RRS_REQ_RES] && out_res_valid);

  cov_engine_full_lu :
  cover property (@(posedge clk) disable iff (!rst_n) lu_valid && !ev_take[RRS_REQ_LU]);

  cov_engine_full_tbl :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_valid && !ev_take[RRS_REQ_TBL] && tblq_valid);

  cov_engine_full_end :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && !ev_take[RRS_REQ_END]);

  // Reset asserted with events queued
  cov_engine_reset_queued :
  cover property (@(posedge clk) started && !rst_n && $past(rst_n) && $past(any_waiting));

endmodule

bind tkn_rrs_lad tkn_rrs_eng_chk #(
    .CONTEXTS(CONTEXTS)
) u_rrs_eng_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_push   (alloc_push),
    .alloc_valid  (rrs_alloc_valid),
    .alloc_take   (rrs_alloc_take),
    .rsp_valid    (rrs_rspq_valid),
    .rsp_ctx      (rrs_rspq_ctx),
    .res_valid    (rrs_res_v && rrs_res_hit && !rrs_res_soft),
    .res_ctx      (rrs_res_idx),
    .lu_valid     (rrs_lu_valid),
    .lu_ctx       (rrs_lu_ctx),
    .tbl_valid    (rrs_tbl_valid),
    .tbl_ctx      (rrs_tbl_ctx),
    .end_valid    (rrs_end_valid),
    .end_ctx      (rrs_end_ctx),
    .res_cpl      ((rrs_res_kind == TKN_RES_WRITTEN) || (rrs_res_kind == TKN_RES_ERASED)),
    .ev_take      (rrs_ev_take),
    .wr_valid     (rrs_wr_valid),
    .ev_s2        (rrs_ev_s2),
    .ctx_s2       (rrs_ctx_s2),
    .ctx_ctrl_all (rrs_ctx_ctrl_all),
    .ctrl_s2      (rrs_ctrl_s2),
    .ctrl_n       (rrs_ctrl_n),
    .data_n       (rrs_data_n),
    .rsp_push     (rsp_valid),
    .rspq_ready   (rrs_rspq_ready),
    .req_push     (rrs_req_push),
    .reqq_ready   (u_reqq.rrs_in_ready),
    .tbl_push     (rrs_tbl_push),
    .tblq_ready   (rrs_tblq_ready),
    .lu_push      (rrs_lu_push),
    .luq_ready    (u_track.rrs_luq_ready),
    .soft_push    (rrs_soft_push),
    .softq_ready  (u_softq.rrs_in_ready),
    .cpl_push     (rrs_cpl_push),
    .cpl_valid    (cpl_valid),
    .cpl_take     (cpl_take),
    .lu_resp      (rlt_rrs_lu_resp),
    .out_res_valid(out_rrs_res_valid),
    .tblq_valid   (rrs_tblq_valid)
);

// Learned-set read port: the word selected in one cycle is in the register in the next
module tkn_rrs_learned_chk (
    clk,
    rst_n,
    learned,
    learned_idx,
    learned_data
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [TKN_LEARNED_ALL_W-1:0] learned;
  input logic [TKN_DIE_W:0] learned_idx;
  input logic [31:0] learned_data;

  logic [TKN_OFFSETS_W-1:0] set_q;
  logic hi_q;
  logic known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    set_q <= learned[learned_idx[TKN_DIE_W:1]*TKN_OFFSETS_W+:TKN_OFFSETS_W];
    hi_q  <= learned_idx[0];
  end

  a_learned_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_q |-> learned_data == (hi_q ? {8'd0, set_q[55:32]} : set_q[31:0]))
  else $error("tkn_rrs_learned_chk: learned word 0x%08h, expected 0x%08h", learned_data,
              hi_q ? {8'd0, set_q[55:32]} : set_q[31:0]);

endmodule

bind tkn_rrs tkn_rrs_learned_chk u_rrs_learned_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .learned     (rrs_reg_learned),
    .learned_idx (reg_rrs_learned_idx),
    .learned_data(rrs_reg_learned_data)
);

// Learned-set, walk-scan and commit checker of the retry-table unit
module tkn_rrs_table_chk (
    clk,
    rst_n,
    learn_write,
    die,
    level_mask,
    valley_set,
    probe_write,
    probe_die,
    probe_mask,
    probe_set,
    learned,
    rd_en,
    rd_store,
    rd_idx,
    rd_data,
    commit_pending,
    commit_take,
    op_valid,
    op_start,
    op_kind,
    op_ctx,
    op_code,
    op_tried_count,
    op_retry_max,
    op_trk,
    op_set,
    op_mask,
    eng,
    tbl_valid,
    done,
    tbl_found,
    tbl_index,
    tbl_offsets
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam logic [1:0] OP_SCAN = 2'd1;
  localparam logic [1:0] ENG_IDLE = 2'd0;

  input logic clk;
  input logic rst_n;
  input logic learn_write;
  input logic [TKN_DIE_W-1:0] die;
  input logic [TKN_OFFSETS_W-1:0] level_mask;
  input logic [TKN_OFFSETS_W-1:0] valley_set;
  input logic probe_write;
  input logic [TKN_DIE_W-1:0] probe_die;
  input logic [TKN_OFFSETS_W-1:0] probe_mask;
  input logic [TKN_OFFSETS_W-1:0] probe_set;
  input logic [TKN_LEARNED_ALL_W-1:0] learned;
  input logic rd_en;
  input logic rd_store;
  input logic [3:0] rd_idx;
  input logic [TKN_OFFSETS_W-1:0] rd_data;
  input logic commit_pending;
  input logic commit_take;
  input logic op_valid;
  input logic op_start;
  input logic [1:0] op_kind;
  input logic [CTX_W-1:0] op_ctx;
  input logic [4:0] op_code;
  input logic [3:0] op_tried_count;
  input logic [3:0] op_retry_max;
  input logic op_trk;
  input logic [TKN_OFFSETS_W-1:0] op_set;
  input logic [TKN_OFFSETS_W-1:0] op_mask;
  input logic [1:0] eng;
  input logic tbl_valid;
  input logic done;
  input logic tbl_found;
  input logic [3:0] tbl_index;
  input logic [TKN_OFFSETS_W-1:0] tbl_offsets;

  logic write_q;
  logic probe_q;
  logic [TKN_DIE_W-1:0] die_q;
  logic [TKN_OFFSETS_W-1:0] mask_q;
  logic [TKN_OFFSETS_W-1:0] set_q;
  logic [TKN_DIE_W-1:0] probe_die_q;
  logic [TKN_OFFSETS_W-1:0] probe_mask_q;
  logic [TKN_OFFSETS_W-1:0] probe_set_q;
  logic [TKN_LEARNED_ALL_W-1:0] learned_q;
  logic [TKN_LEARNED_ALL_W-1:0] learned_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      probe_q <= 1'b0;
    end else begin
      write_q <= learn_write;
      probe_q <= probe_write;
    end
  end

  always_ff @(posedge clk) begin
    die_q        <= die;
    mask_q       <= level_mask;
    set_q        <= valley_set;
    probe_die_q  <= probe_die;
    probe_mask_q <= probe_mask;
    probe_set_q  <= probe_set;
    learned_q    <= learned;
  end

  // Apply the valley result, then the probe success, each on its page type's levels
  always_comb begin
    learned_exp = learned_q;
    if (write_q) begin
      learned_exp[die_q*TKN_OFFSETS_W+:TKN_OFFSETS_W] =
          (learned_exp[die_q*TKN_OFFSETS_W+:TKN_OFFSETS_W] & ~mask_q) | (set_q & mask_q);
    end
    if (probe_q) begin
      learned_exp[probe_die_q*TKN_OFFSETS_W+:TKN_OFFSETS_W] =
          (learned_exp[probe_die_q*TKN_OFFSETS_W+:TKN_OFFSETS_W] & ~probe_mask_q) | (probe_set_q & probe_mask_q);
    end
  end

  // The learned sets change only by a valley result or a probe success, and only on
  // the levels of its page type
  a_learned_writes :
  assert property (@(posedge clk) disable iff (!rst_n) learned == learned_exp)
  else $error("tkn_rrs_table_chk: learned sets 0x%0h, expected 0x%0h after valley write %0d (die %0d) and probe write %0d (die %0d)",
              learned, learned_exp, write_q, die_q, probe_q, probe_die_q);

  cov_probe_learned :
  cover property (@(posedge clk) disable iff (!rst_n) probe_write);

  // Operation in progress, from its start to its result, and the waits around it
  logic op_open;
  int op_cycles;
  int pending_cycles;
  int ready_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open <= 1'b0;
      op_cycles <= 0;
      pending_cycles <= 0;
      ready_cycles <= 0;
    end else begin
      if (op_start) begin
        op_open <= 1'b1;
        op_cycles <= 1;
      end else if (done) begin
        op_open <= 1'b0;
      end else if (op_open) begin
        op_cycles <= op_cycles + 1;
      end
      pending_cycles <= (commit_pending && !commit_take) ? pending_cycles + 1 : 0;
      ready_cycles <= ((eng == ENG_IDLE) && op_valid && !tbl_valid && !op_start) ? ready_cycles + 1 : 0;
    end
  end

  // A commit is taken only between two operations, so every operation reads one table
  a_take_between_ops :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> !op_open && (eng == ENG_IDLE))
  else $error("tkn_rrs_table_chk: commit taken while a table operation runs");

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> commit_pending)
  else $error("tkn_rrs_table_chk: commit taken with none pending");

  // Commit bound: a pending commit is taken within the bound, one operation at most
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_cycles <= RRS_COMMIT_TAKE_BOUND)
  else $error("tkn_rrs_table_chk: retry commit pending for %0d cycles without a take, bound %0d",
              pending_cycles, RRS_COMMIT_TAKE_BOUND);

  a_op_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !op_open || (op_cycles <= RRS_TABLE_OP_BOUND))
  else $error("tkn_rrs_table_chk: table operation running for %0d cycles, bound %0d", op_cycles,
              RRS_TABLE_OP_BOUND);

  // Walk progress: an operation that can start waits for at most one commit
  a_walk_progress :
  assert property (@(posedge clk) disable iff (!rst_n) ready_cycles <= 2)
  else $error("tkn_rrs_table_chk: table operation ready for %0d cycles without starting", ready_cycles);

  cov_take_after_scan :
  cover property (@(posedge clk) disable iff (!rst_n) commit_take && (pending_cycles > 8));

  // Walk scan: the entries it read from the table, the tried sets of the context as
  // earlier scans chose them, and the result the rule gives on them
  logic scan_open;
  logic [CTX_W-1:0] scan_ctx;
  logic [4:0] scan_code;
  logic [3:0] scan_max;
  logic [3:0] scan_count;
  logic scan_trk;
  logic [TKN_OFFSETS_W-1:0] scan_set;
  logic [TKN_OFFSETS_W-1:0] scan_mask;
  logic rd_q;
  logic rd_store_q;
  logic [3:0] rd_idx_q;
  logic [TKN_RETRY_ENTRIES-1:0] have_act;
  logic [TKN_OFFSETS_W-1:0] image_act[TKN_RETRY_ENTRIES];
  logic [TKN_OFFSETS_W-1:0] tried_sets[CONTEXTS][RRS_TRIED_DEPTH];
  logic exp_found;
  logic [3:0] exp_index;
  logic [TKN_OFFSETS_W-1:0] exp_offsets;
  logic exp_missing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_open <= 1'b0;
      rd_q <= 1'b0;
      have_act <= '0;
    end else begin
      rd_q <= rd_en && scan_open;
      if (op_start) begin
        scan_open <= (op_kind == OP_SCAN);
        have_act <= '0;
      end else if (done) begin
        scan_open <= 1'b0;
      end
      if (rd_q && !rd_store_q && scan_open && !op_start) have_act[rd_idx_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    rd_store_q <= rd_store;
    rd_idx_q <= rd_idx;
    if (rd_q && !rd_store_q) image_act[rd_idx_q] <= rd_data;
    if (op_start) begin
      scan_ctx <= op_ctx;
      scan_code <= op_code;
      scan_max <= op_retry_max;
      scan_count <= op_tried_count;
      scan_trk <= op_trk;
      scan_set <= op_set;
      scan_mask <= op_mask;
    end
  end

  // The result needs every entry up to the chosen one, compared on the walk's levels
  // with the default set, the tracking set and every tried set of the context. The
  // data of the result's cycle is counted as read.
  always_comb begin
    logic [TKN_RETRY_ENTRIES-1:0] have_a;
    logic [TKN_OFFSETS_W-1:0] value_a[TKN_RETRY_ENTRIES];
    logic skip;
    logic stop;
    have_a = have_act;
    skip = 1'b0;
    for (int entry = 0; entry < TKN_RETRY_ENTRIES; entry++) value_a[entry] = image_act[entry];
    if (rd_q && !rd_store_q) begin
      have_a[rd_idx_q] = 1'b1;
      value_a[rd_idx_q] = rd_data;
    end
    exp_found = 1'b0;
    exp_index = 4'd0;
    exp_offsets = '0;
    exp_missing = 1'b0;
    stop = 1'b0;
    for (int cand = 0; cand < TKN_RETRY_ENTRIES; cand++) begin
      if (!stop && !scan_code[4] && cand >= int'(scan_code) && cand < int'(scan_max)) begin
        if (!have_a[cand]) begin
          exp_missing = 1'b1;
          stop = 1'b1;
        end else begin
          skip = ((value_a[cand] & scan_mask) == '0) ||
              (scan_trk && ((value_a[cand] & scan_mask) == (scan_set & scan_mask)));
          for (int slot = 0; slot < RRS_TRIED_DEPTH; slot++) begin
            if (slot < int'(scan_count) && ((tried_sets[scan_ctx][slot] & scan_mask) == (value_a[cand] & scan_mask))) begin
              skip = 1'b1;
            end
          end
          if (!skip) begin
            exp_found = 1'b1;
            exp_index = 4'(cand);
            exp_offsets = value_a[cand];
            stop = 1'b1;
          end
        end
      end
    end
  end

  logic check_q;
  logic exp_found_q;
  logic [3:0] exp_index_q;
  logic [TKN_OFFSETS_W-1:0] exp_offsets_q;
  logic exp_missing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= scan_open && done;
    end
  end

  always_ff @(posedge clk) begin
    exp_found_q <= exp_found;
    exp_index_q <= exp_index;
    exp_offsets_q <= exp_offsets;
    exp_missing_q <= exp_missing;
    if (check_q && tbl_found && (int'(scan_count) < RRS_TRIED_DEPTH)) tried_sets[scan_ctx][scan_count] <= tbl_offsets;
  end

  a_scan_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> !exp_missing_q && (tbl_found == exp_found_q) &&
          (!exp_found_q || ((tbl_index == exp_index_q) && (tbl_offsets == exp_offsets_q))))
  else $error("tkn_rrs_table_chk: scan from entry %0d gave found %0d entry %0d, expected found %0d entry %0d%s",
              scan_code, tbl_found, tbl_index, exp_found_q, exp_index_q,
              exp_missing_q ? " (an entry it needed was not read)" : "");

  // Every retry read of a walk has a tried-set slot
  a_tried_depth :
  assert property (@(posedge clk) disable iff (!rst_n) check_q && tbl_found |-> int'(scan_count) < RRS_TRIED_DEPTH)
  else $error("tkn_rrs_table_chk: scan chose an entry with %0d tried sets kept, %0d slots", scan_count,
              RRS_TRIED_DEPTH);

endmodule

bind tkn_rrs_table tkn_rrs_table_chk #(
    .CONTEXTS(CONTEXTS)
) u_rrs_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .learn_write   ((rrs_eng == 2'd1) && (rrs_op == 2'd2)),
    .die           (rrs_die),
    .level_mask    (rrs_level_mask),
    .valley_set    (rrs_op_set),
    .probe_write   (learn_valid),
    .probe_die     (learn_die),
    .probe_mask    (rrs_learn_mask),
    .probe_set     (learn_set),
    .learned       (rrs_reg_learned),
    .rd_en         (rrs_rd_en),
    .rd_store      (rrs_rd_store),
    .rd_idx        (rrs_rd_idx),
    .rd_data       (reg_retry_rd_data),
    .commit_pending(reg_retry_commit_pending),
    .commit_take   (rrs_retry_commit_take),
    .op_valid      (op_valid),
    .op_start      (rrs_start),
    .op_kind       (op_kind),
    .op_ctx        (op_ctx),
    .op_code       (op_code),
    .op_tried_count(op_tried_count),
    .op_retry_max  (op_retry_max),
    .op_trk        (op_trk),
    .op_set        (op_set),
    .op_mask       (rrs_op_mask),
    .eng           (rrs_eng),
    .tbl_valid     (tbl_valid),
    .done          (tbl_done),
    .tbl_found     (tbl_found),
    .tbl_index     (tbl_index),
    .tbl_offsets   (tbl_offsets)
);

// Soft centre: a codeword centred on a best read gets the full set of the best read,
// whatever commits came since
module tkn_rrs_centre_chk (
    clk,
    rst_n,
    tbl_take,
    tbl_ctx,
    tbl_offsets,
    best_push,
    best_ctx,
    best_cw,
    first_alloc,
    first_ctx,
    soft_start,
    soft_ctx,
    soft_cw,
    soft_offsets,
    ctx_ctrl_all,
    ctx_data_all
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  input logic clk;
  input logic rst_n;
  input logic tbl_take;
  input logic [CTX_W-1:0] tbl_ctx;
  input logic [TKN_OFFSETS_W-1:0] tbl_offsets;
  input logic best_push;
  input logic [CTX_W-1:0] best_ctx;
  input logic [TKN_CW_W-1:0] best_cw;
  input logic first_alloc;
  input logic [CTX_W-1:0] first_ctx;
  input logic soft_start;
  input logic [CTX_W-1:0] soft_ctx;
  input logic [TKN_CW_W-1:0] soft_cw;
  input logic [TKN_OFFSETS_W-1:0] soft_offsets;
  input logic [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input logic [CONTEXTS*RD_W-1:0] ctx_data_all;

  logic [TKN_OFFSETS_W-1:0] full[CONTEXTS];
  logic [TKN_OFFSETS_W-1:0] best[CONTEXTS][TKN_CWS];

  // Last table result of each context, and the full set of each best read. A context
  // takes table results only between reads, so the last one of a tracking or retry read
  // is its own.
  always_ff @(posedge clk) begin
    if (tbl_take) full[tbl_ctx] <= tbl_offsets;
    // A page that leaves its first step brings its first reads as its best reads
    if (first_alloc) begin
      for (int cw = 0; cw < TKN_CWS; cw++) best[first_ctx][cw] <= '0;
    end
    if (best_push) begin
      // Only the first read counts as the default set, whatever the others sent
      best[best_ctx][best_cw] <= (ctx_ctrl_all[best_ctx*RC_W+RC_KIND+:RRS_KIND_W] == RRS_KIND_FIRST) ?
          '0 : full[best_ctx];
    end
  end

  logic centre_fixed;
  logic [TKN_MASK_W-1:0] best_known;
  logic [TKN_CW_W-1:0] pilot;
  logic [TKN_CW_W-1:0] centre_cw;

  assign centre_fixed = ctx_ctrl_all[soft_ctx*RC_W+RC_CENTRE_FIXED];
  assign best_known = ctx_ctrl_all[soft_ctx*RC_W+RC_BEST_KNOWN+:TKN_MASK_W];
  assign pilot = ctx_data_all[soft_ctx*RD_W+RD_PILOT+:TKN_CW_W];
  assign centre_cw = best_known[soft_cw] ? soft_cw : pilot;

  a_soft_centre :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_start && !centre_fixed && best_known[centre_cw] |-> soft_offsets == best[soft_ctx][centre_cw])
  else $error("tkn_rrs_centre_chk: soft sequence of context %0d codeword %0d centred on %h, its best read was %h",
              soft_ctx, soft_cw, soft_offsets, best[soft_ctx][centre_cw]);

  cov_soft_centre_best :
  cover property (@(posedge clk) disable iff (!rst_n) soft_start && !centre_fixed && best_known[centre_cw]);

endmodule

bind tkn_rrs_lad tkn_rrs_centre_chk #(
    .CONTEXTS(CONTEXTS)
) u_rrs_centre_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tbl_take    (rrs_ev_take[RRS_REQ_TBL]),
    .tbl_ctx     (rrs_tbl_ctx),
    .tbl_offsets (rrs_tbl_offsets),
    .best_push   (rrs_wr_valid && rrs_best_push),
    .best_ctx    (rrs_ctx_s2),
    .best_cw     (rrs_res_cw),
    .first_alloc (rrs_wr_valid && (rrs_ev_s2 == RRS_EV_ALLOC) && rrs_alloc_first),
    .first_ctx   (rrs_ctx_s2),
    .soft_start  (rrs_soft_start),
    .soft_ctx    (rrs_softq_head),
    .soft_cw     (u_softq.rrs_head_cw),
    .soft_offsets(rrs_ctx_data_all[rrs_softq_head*RD_W+RD_WORK+:TKN_OFFSETS_W]),
    .ctx_ctrl_all(rrs_ctx_ctrl_all),
    .ctx_data_all(rrs_ctx_data_all)
);

// Retry reads offered with the set their scan chose
module tkn_rrs_offer_chk (
    clk,
    rst_n,
    tbl_take,
    tbl_ctx,
    tbl_offsets,
    rec_grant,
    rec_ctx,
    rec_offsets,
    ctx_ctrl_all,
    ctx_data_all
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;

  localparam int CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  input logic clk;
  input logic rst_n;
  input logic tbl_take;
  input logic [CTX_W-1:0] tbl_ctx;
  input logic [TKN_OFFSETS_W-1:0] tbl_offsets;
  input logic rec_grant;
  input logic [CTX_W-1:0] rec_ctx;
  input logic [TKN_OFFSETS_W-1:0] rec_offsets;
  input logic [CONTEXTS*RC_W-1:0] ctx_ctrl_all;
  input logic [CONTEXTS*RD_W-1:0] ctx_data_all;

  logic first_retry;
  logic [3:0] entry;
  logic [TKN_OFFSETS_W-1:0] step_mask;
  logic [TKN_OFFSETS_W-1:0] chosen[CONTEXTS];

  always_comb begin
    first_retry = (ctx_ctrl_all[rec_ctx*RC_W+RC_KIND+:RRS_KIND_W] == RRS_KIND_RETRY) &&
        !ctx_ctrl_all[rec_ctx*RC_W+RC_ATT];
    entry = ctx_data_all[rec_ctx*RD_W+RD_RETRY_E+:4];
    for (int level = 0; level < TKN_LEVELS; level++) begin
      step_mask[level*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{ctx_data_all[rec_ctx*RD_W+RD_LEVELS+level]}};
    end
  end

  // Offsets of each context's last table result, as the table unit compared them
  always_ff @(posedge clk) begin
    if (tbl_take) chosen[tbl_ctx] <= tbl_offsets;
  end

  // A walk read sends the set that its scan read, on the walk's levels, whatever commits
  // were taken after the scan
  a_offer_scan_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_grant && first_retry |-> rec_offsets == (chosen[rec_ctx] & step_mask))
  else $error("tkn_rrs_offer_chk: retry read of context %0d at entry %0d offered with 0x%014h, its scan gave 0x%014h",
              rec_ctx, entry, rec_offsets, chosen[rec_ctx]);

  cov_offer_walk_read :
  cover property (@(posedge clk) disable iff (!rst_n) rec_grant && first_retry);

  // Set of each context's last read that was not a repeat
  logic repeat_read;
  logic [TKN_OFFSETS_W-1:0] last_offsets[CONTEXTS];

  always_comb begin
    repeat_read = ctx_ctrl_all[rec_ctx*RC_W+RC_ATT] &&
        (ctx_ctrl_all[rec_ctx*RC_W+RC_KIND+:RRS_KIND_W] inside {RRS_KIND_TRACK, RRS_KIND_RETRY, RRS_KIND_FINAL});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry_index = 0; entry_index < CONTEXTS; entry_index++) last_offsets[entry_index] <= '0;
    end else if (rec_grant && !ctx_ctrl_all[rec_ctx*RC_W+RC_ATT]) begin
      last_offsets[rec_ctx] <= rec_offsets;
    end
  end

  // A repeat after a FAIL sends the set of the read it repeats, whatever commits came between
  a_offer_repeat_set :
  assert property (@(posedge clk) disable iff (!rst_n) rec_grant && repeat_read |-> rec_offsets == last_offsets[rec_ctx])
  else $error("tkn_rrs_offer_chk: repeat of context %0d offered with 0x%014h, its read went out with 0x%014h",
              rec_ctx, rec_offsets, last_offsets[rec_ctx]);

endmodule

bind tkn_rrs_lad tkn_rrs_offer_chk #(
    .CONTEXTS(CONTEXTS)
) u_rrs_offer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tbl_take    (rrs_ev_take[RRS_REQ_TBL]),
    .tbl_ctx     (rrs_tbl_ctx),
    .tbl_offsets (rrs_tbl_offsets),
    .rec_grant   (rec_grant),
    .rec_ctx     (rec_ctx),
    .rec_offsets (rec_offsets),
    .ctx_ctrl_all(rrs_ctx_ctrl_all),
    .ctx_data_all(rrs_ctx_data_all)
);

// Holds of a hard job's response
module tkn_rrs_hard_chk (
    clk,
    rst_n,
    rsp_here,
    rsp_stall,
    rsp_mask,
    rsp_dlv,
    rsp_marked,
    repeat_used,
    repeat_needed,
    repeat_in_ready,
    batch_in_ready,
    rsp_job,
    step_repeat
);

`include "tkn_defs.vh"

  parameter int JOBS = TKN_JOBS;

  input logic clk;
  input logic rst_n;
  input logic rsp_here;
  input logic rsp_stall;
  input logic [TKN_MASK_W-1:0] rsp_mask;
  input logic [TKN_MASK_W-1:0] rsp_dlv;
  input logic [TKN_MASK_W-1:0] rsp_marked;
  input logic [TKN_MASK_W-1:0] repeat_used;
  input logic repeat_needed;
  input logic repeat_in_ready;
  input logic batch_in_ready;
  input logic [TKN_JOB_W-1:0] rsp_job;
  input logic [JOBS*TKN_CWS-1:0] step_repeat;

  logic [TKN_MASK_W-1:0] repeat_lookup;

  always_comb begin
    for (int cw = 0; cw < TKN_CWS; cw++) repeat_lookup[cw] = step_repeat[int'(rsp_job)*TKN_CWS+cw];
  end

  // The registered repeat bits equal the lookup of the response's job in every cycle
  a_repeat_copy :
  assert property (@(posedge clk) disable iff (!rst_n) repeat_used == repeat_lookup)
  else $error("tkn_rrs_hard_chk: repeat bits %h of job %0d registered, %h in the table", repeat_used,
              rsp_job, repeat_lookup);

  // One repeat per job at most waits, so the 32-entry repeat queue never holds a response
  a_repeat_queue_open :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_here && repeat_needed |-> repeat_in_ready)
  else $error("tkn_rrs_hard_chk: response held on a full repeat queue");

  // A response waits only for the full batch queue, with a codeword given up or marked
  // only in this cycle
  a_hold_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_stall |-> !batch_in_ready &&
          ((|(rsp_mask & ~rsp_dlv & repeat_used)) || (rsp_dlv != rsp_marked)))
  else $error("tkn_rrs_hard_chk: response held with mask %h, delivered %h, marked %h, repeats %h", rsp_mask,
              rsp_dlv, rsp_marked, repeat_used);

endmodule

bind tkn_rrs_hard tkn_rrs_hard_chk #(
    .JOBS(JOBS)
) u_rrs_hard_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rsp_here       (rrs_rsp_here),
    .rsp_stall      (rsp_stall),
    .rsp_mask       (rsp_mask_s1),
    .rsp_dlv        (rsp_dlv_s1),
    .rsp_marked     (rsp_marked_s1),
    .repeat_used    (rrs_rsp_repeat_used),
    .repeat_needed  (rrs_rsp_may_repeat),
    .repeat_in_ready(rrs_repeat_in_ready),
    .batch_in_ready (rrs_batch_in_ready),
    .rsp_job        (rsp_job_s1),
    .step_repeat    (rrs_step_repeat)
);

// First steps of auto pages, which hold a first-step entry and no context
module tkn_rrs_first_chk (
    clk,
    rst_n,
    first_push,
    first_room,
    mv_valid,
    mv_push,
    ctx_free_found,
    rctx_busy,
    res_keep,
    res_page_hit,
    rsp_give_up,
    rsp_page_hit,
    head_waits,
    soft_push,
    soft_room,
    soft_alloc,
    page_push,
    page_free_hot,
    page_ready,
    mv_page
);

`include "tkn_defs.vh"
`include "tkn_rrs_ctx.vh"

  parameter int CONTEXTS = TKN_RCTX;
  parameter int JOBS = TKN_JOBS;

  localparam int PAGES = JOBS - CONTEXTS;
  localparam int PAGE_W = (PAGES > 1) ? $clog2(PAGES) : 1;

  input logic clk;
  input logic rst_n;
  input logic first_push;
  input logic first_room;
  input logic mv_valid;
  input logic mv_push;
  input logic ctx_free_found;
  input logic [3:0] rctx_busy;
  input logic res_keep;
  input logic res_page_hit;
  input logic rsp_give_up;
  input logic rsp_page_hit;
  input logic head_waits;
  input logic soft_push;
  input logic soft_room;
  input logic soft_alloc;
  input logic page_push;
  input logic [PAGES-1:0] page_free_hot;
  input logic [PAGES-1:0] page_ready;
  input logic [PAGE_W-1:0] mv_page;

  // Order of each entry's first read
  int unsigned order[PAGES];
  int unsigned next_order;
  logic move_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_order <= 0;
    end else if (page_push) begin
      for (int page = 0; page < PAGES; page++)
        if (page_free_hot[page]) order[page] <= next_order;
      next_order <= next_order + 1;
    end
  end

  always_comb begin
    move_oldest = page_ready[mv_page];
    for (int page = 0; page < PAGES; page++) begin
      if (page_ready[page] && (order[page] < order[mv_page])) move_oldest = 1'b0;
    end
  end

  // An auto first read waits for an entry only while a context is free, so it never
  // waits for a recovery to end. A page moving to a context still holds its entry
  // and counts as busy, so that cycle is left out.
  a_entry_no_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) head_waits |-> (int'(rctx_busy) < CONTEXTS))
  else $error("tkn_rrs_first_chk: first read waits for an entry while every context is busy");

  // Pages whose first step has failed take contexts in the order of their first reads
  a_move_order :
  assert property (@(posedge clk) disable iff (!rst_n) mv_push |-> move_oldest)
  else $error("tkn_rrs_first_chk: context given to a page ahead of an older waiting page");

  // A soft job takes a context only while no page waits for one
  a_soft_after_pages :
  assert property (@(posedge clk) disable iff (!rst_n) soft_alloc |-> !mv_valid)
  else $error("tkn_rrs_first_chk: soft job took a context while a page waits for one");

  // The soft queue holds every job in flight
  a_soft_room :
  assert property (@(posedge clk) disable iff (!rst_n) soft_push |-> soft_room)
  else $error("tkn_rrs_first_chk: soft job pushed into a full queue");

  // A first read of an auto job takes an entry, never a context
  a_first_room :
  assert property (@(posedge clk) disable iff (!rst_n) first_push |-> first_room)
  else $error("tkn_rrs_first_chk: first read sent with every first-step entry held");

  // A page takes a context only once its first step has ended with a failing codeword
  a_move_ended :
  assert property (@(posedge clk) disable iff (!rst_n) mv_push |-> mv_valid)
  else $error("tkn_rrs_first_chk: context allocated to a page still in its first step");

  // Every failing outcome and every codeword given up in a first step has its entry
  a_keep_entry :
  assert property (@(posedge clk) disable iff (!rst_n) res_keep |-> res_page_hit)
  else $error("tkn_rrs_first_chk: failing first-step outcome without an entry");

  a_give_up_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_give_up |-> rsp_page_hit)
  else $error("tkn_rrs_first_chk: codeword given up in a first step without an entry");

  // A first read sent while every context is in use, and a page waiting for a context
  cov_first_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) first_push && (int'(rctx_busy) == CONTEXTS));

  cov_page_waits :
  cover property (@(posedge clk) disable iff (!rst_n) mv_valid && !ctx_free_found);

  // A soft job queued while every context is busy, and an entry wait
  cov_soft_waits :
  cover property (@(posedge clk) disable iff (!rst_n) soft_push && (int'(rctx_busy) == CONTEXTS));

  cov_entry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) head_waits);

endmodule

bind tkn_rrs tkn_rrs_first_chk #(
    .CONTEXTS(CONTEXTS),
    .JOBS(JOBS)
) u_rrs_first_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .first_push    (rrs_first_push),
    .first_room    (rrs_first_room),
    .mv_valid      (rrs_mv_valid),
    .mv_push       (rrs_mv_push),
    .ctx_free_found(rrs_ctx_free_found),
    .rctx_busy     (rrs_reg_rctx_busy),
    .res_keep      (u_hard.rrs_res_keep),
    .res_page_hit  (u_hard.rrs_res_page_hit),
    .rsp_give_up   (u_hard.rrs_rsp_go && u_hard.rrs_rsp_auto && (|u_hard.rrs_rsp_given_up)),
    .rsp_page_hit  (u_hard.rrs_rsp_page_hit),
    .head_waits    (rrs_first_out_valid && rrs_jt_match && rrs_head_auto && !rrs_first_room &&
                    !u_lad.rrs_alloc_valid),
    .soft_push     (rrs_soft_push),
    .soft_room     (rrs_soft_in_ready),
    .soft_alloc    (rrs_soft_alloc),
    .page_push     (rrs_first_push),
    .page_free_hot (u_hard.rrs_page_free_hot),
    .page_ready    (u_hard.rrs_ready_q),
    .mv_page       (u_hard.rrs_mv_page)
);

// Entry of the response's tag, registered with the tag
module tkn_rrs_rsp_chk (
    clk,
    rst_n,
    rsp_tag,
    rsp_fail,
    rsp_owner,
    rsp_owner_idx,
    rsp_job,
    rsp_mask,
    rsp_marked,
    rsp_dlv,
    table_owner,
    table_owner_idx,
    table_job,
    table_mask,
    table_dlv,
    dlv_valid,
    dlv_tag,
    dlv_cw
);

`include "tkn_defs.vh"

  parameter int TAGS = TKN_TAGS;

  localparam int TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;

  input logic clk;
  input logic rst_n;
  input logic [TAG_W-1:0] rsp_tag;
  input logic rsp_fail;
  input logic [1:0] rsp_owner;
  input logic [2:0] rsp_owner_idx;
  input logic [TKN_JOB_W-1:0] rsp_job;
  input logic [TKN_MASK_W-1:0] rsp_mask;
  input logic [TKN_MASK_W-1:0] rsp_marked;
  input logic [TKN_MASK_W-1:0] rsp_dlv;
  input logic [1:0] table_owner;
  input logic [2:0] table_owner_idx;
  input logic [TKN_JOB_W-1:0] table_job;
  input logic [TKN_MASK_W-1:0] table_mask;
  input logic [TKN_MASK_W-1:0] table_dlv;
  input logic dlv_valid;
  input logic [TAG_W-1:0] dlv_tag;
  input logic [TKN_CW_W-1:0] dlv_cw;

  logic [TKN_MASK_W-1:0] table_marked;
  logic [TKN_MASK_W-1:0] table_bypass;

  // Compute the lookup that the registered entry replaces
  assign table_marked = rsp_fail ? '0 : (table_mask & table_dlv);
  assign table_bypass = (dlv_valid && dlv_tag == rsp_tag) ? (TKN_MASK_W'(1) << dlv_cw) : '0;

  // Equal to the table in every cycle, whether a response is held or not
  a_rsp_entry_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_owner == table_owner && rsp_owner_idx == table_owner_idx && rsp_job == table_job &&
          rsp_mask == table_mask)
  else $error("tkn_rrs_rsp_chk: entry of tag %0d registered as owner %0d/%0d job %0d mask %h, table %0d/%0d %0d %h",
              rsp_tag, rsp_owner, rsp_owner_idx, rsp_job, rsp_mask, table_owner, table_owner_idx, table_job,
              table_mask);

  a_rsp_marks_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_marked == table_marked)
  else $error("tkn_rrs_rsp_chk: marks of tag %0d registered as %h, table gives %h", rsp_tag, rsp_marked,
              table_marked);

  a_rsp_dlv_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dlv == (rsp_fail ? '0 : (table_mask & (table_dlv | table_bypass))))
  else $error("tkn_rrs_rsp_chk: delivered %h for tag %0d, table and bypass give %h", rsp_dlv, rsp_tag,
              rsp_fail ? '0 : (table_mask & (table_dlv | table_bypass)));

  cov_mark_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) table_bypass != '0 && rsp_marked != rsp_dlv);

endmodule

bind tkn_rrs_req tkn_rrs_rsp_chk #(
    .TAGS(TAGS)
) u_rrs_rsp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rsp_tag        (rsp_tag_s1),
    .rsp_fail       (rsp_fail_s1),
    .rsp_owner      (rsp_owner_s1),
    .rsp_owner_idx  (rsp_owner_idx_s1),
    .rsp_job        (rsp_job_s1),
    .rsp_mask       (rsp_mask_s1),
    .rsp_marked     (rsp_marked_s1),
    .rsp_dlv        (rsp_dlv_s1),
    .table_owner    (rrs_tag_owner[rsp_tag_s1]),
    .table_owner_idx(rrs_tag_owner_idx[rsp_tag_s1]),
    .table_job      (rrs_tag_job[rsp_tag_s1]),
    .table_mask     (rrs_tag_mask[rsp_tag_s1]),
    .table_dlv      (rrs_tag_dlv[rsp_tag_s1]),
    .dlv_valid      (ing_rrs_dlv_valid),
    .dlv_tag        (ing_rrs_dlv_tag),
    .dlv_cw         (ing_rrs_dlv_cw)
);

// Soft working set against the soft reads that ingest forwards
module tkn_rrs_soft_chk (
    clk,
    rst_n,
    sws_valid,
    sws_ready,
    sws_release,
    conv_valid,
    conv_ready,
    ing_start,
    ing_end,
    ing_busy
);

  localparam int MERGE_CYCLES = 4;

  input logic clk;
  input logic rst_n;
  input logic sws_valid;
  input logic sws_ready;
  input logic sws_release;
  input logic conv_valid;
  input logic conv_ready;
  input logic ing_start;
  input logic ing_end;
  input logic ing_busy;

  logic held_q;
  logic open_q;
  int unsigned since_end_q;

  // Follow the set and the forwarded read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      open_q      <= 1'b0;
      since_end_q <= MERGE_CYCLES;
    end else begin
      if (sws_valid && sws_ready) held_q <= 1'b1;
      else if (sws_release || (conv_valid && conv_ready)) held_q <= 1'b0;
      if (ing_start) open_q <= 1'b1;
      else if (ing_end) open_q <= 1'b0;
      if (ing_end) since_end_q <= 1;
      else if (since_end_q < MERGE_CYCLES) since_end_q <= since_end_q + 1;
    end
  end

  // The set is released only after ingest has ended every soft read and the
  // builder has written the last merged column
  a_release_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      sws_release |-> !open_q && !ing_start && !ing_end && (since_end_q >= MERGE_CYCLES))
  else $error("tkn_rrs_soft_chk: set released with a soft read open %0d or ended %0d cycles before",
              open_q, since_end_q);

  // The set is freed or converted only after a cycle in which ingest held no
  // soft beat. The checker of tkn_ing shows that the flag is up from the
  // first beat of every forwarded soft read in the skid buffer to its end.
  a_release_ing_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sws_release |-> !$past(ing_busy))
  else $error("tkn_rrs_soft_chk: set released while ingest held a beat of a soft read");

  a_conv_ing_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_valid && !$past(conv_valid) |-> !$past(ing_busy))
  else $error("tkn_rrs_soft_chk: conversion requested while ingest held a beat of a soft read");

  // The conversion is requested only after the end of every soft read
  a_conv_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_valid |-> !open_q && !ing_start && !ing_end)
  else $error("tkn_rrs_soft_chk: conversion requested while a soft read is open");

  // Every forwarded soft read starts and ends while the sequence holds the set
  a_read_in_set :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_start || ing_end) |-> held_q)
  else $error("tkn_rrs_soft_chk: soft read forwarded outside the working set of the sequence");

  cov_release_after_end :
  cover property (@(posedge clk) disable iff (!rst_n) sws_release && (since_end_q == MERGE_CYCLES) && held_q);

endmodule

bind tkn_rrs_soft tkn_rrs_soft_chk u_rrs_soft_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sws_valid  (rrs_cbm_sws_valid),
    .sws_ready  (cbm_rrs_sws_ready),
    .sws_release(rrs_cbm_sws_release),
    .conv_valid (rrs_sfb_conv_valid),
    .conv_ready (sfb_rrs_conv_ready),
    .ing_start  (ing_sfb_start),
    .ing_end    (ing_sfb_end),
    .ing_busy   (ing_rrs_soft_busy)
);
