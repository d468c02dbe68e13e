// Channel controller model

module tkn_tb_chan (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_req_valid,
    output logic        m_req_ready,
    input  logic [ 4:0] m_req_tag,
    input  logic [ 1:0] m_req_op,
    input  logic [ 2:0] m_req_die,
    input  logic [23:0] m_req_row,
    input  logic [ 1:0] m_req_ptype,
    input  logic [55:0] m_req_offsets,
    input  logic [ 1:0] m_req_sense,
    input  logic [ 7:0] m_req_mask,
    output logic        s_rsp_valid,
    input  logic        s_rsp_ready,
    output logic [ 4:0] s_rsp_tag,
    output logic        s_rsp_fail,
    output logic        s_rd_tvalid,
    input  logic        s_rd_tready,
    output logic [15:0] s_rd_tdata,
    output logic        s_rd_tlast,
    output logic [ 4:0] s_rd_tid,
    output logic [ 2:0] s_rd_tuser,
    input  logic        m_wr_tvalid,
    output logic        m_wr_tready,
    input  logic [15:0] m_wr_tdata,
    input  logic        m_wr_tlast,
    input  logic [ 4:0] m_wr_tid
);
  import tkn_tb_pkg::*;

  localparam int CW_LAST = CW_WORDS - 1;

  tb_rand rng;
  tb_req reads[$];
  tb_req programs[$];
  tb_rsp responses[$];
  tb_req active;
  tb_xfer current;
  tb_rsp offered;
  longint unsigned offered_at;
  bit offered_in_batch_state;
  longint unsigned rsp_last_at;
  int rsp_run;
  int rsp_last_die;
  bit rsp_last_fail;
  bit bunch_open;
  int beat;
  bit [31:0] outstanding;
  bit hold_for_tag;
  int gap_left;
  int codewords_sent;
  int page_reads[bit [31:0]];
  longint unsigned req_since;
  bit req_waiting;
  shortint unsigned program_words[8*CW_WORDS];

  // Statistics for the tests
  int requests;
  int fail_responses;
  int stream_errors;
  int delivered;
  int tready_low_first;
  int tready_low_inside;

  // Idle cycles of the write stream inside a page while the channel is ready
  int wr_gap_now;
  int wr_gap_between_max;
  int wr_gap_inside_max;

  function automatic int busy();
    return reads.size() + programs.size() + responses.size() + (current != null ? 1 : 0);
  endfunction

  function automatic void queue_response(int tag, bit fail, bit is_program, tb_req req = null);
    tb_rsp rsp = new;
    int delay = req != null ? env.chan.rsp_delay(req.key, req.read_number) : -1;
    rsp.tag = tag;
    rsp.fail = fail;
    rsp.is_program = is_program;
    if (delay >= 0) rsp.ready_at = cycle + longint'(delay);
    else rsp.ready_at = cycle + longint'(rng.range(env.chan.rsp_latency_min, env.chan.rsp_latency_max));
    if (req != null) begin
      rsp.die = req.die;
      rsp.bunch = !is_program && req.sense == 0;
    end
    responses.push_back(rsp);
  endfunction

  // Hard-read responses ready to go, for the bunch rule
  function automatic int bunch_ready();
    int count = 0;
    foreach (responses[i]) count += responses[i].bunch && responses[i].ready_at <= cycle;
    return count;
  endfunction

  // Open a bunch when enough responses are ready or the oldest has waited long enough
  function automatic void bunch_update();
    int ready = bunch_ready();
    if (env.chan.rsp_bunch == 0 || ready == 0) begin
      bunch_open = 0;
      return;
    end
    if (!bunch_open) begin
      longint unsigned oldest = cycle;
      foreach (responses[i])
        if (responses[i].bunch && responses[i].ready_at <= cycle && responses[i].ready_at < oldest)
          oldest = responses[i].ready_at;
      bunch_open = ready >= env.chan.rsp_bunch || cycle - oldest >= longint'(env.chan.rsp_bunch_wait);
    end
  endfunction

  // Next response to offer. Without a timing hook this is the oldest one. With a hook, held
  // hard-read responses let others pass, but never one of the same die.
  function automatic tb_rsp pick_response();
    if (env.chan.rsp_bunch == 0 && !env.chan.rsp_hold)
      return responses.size() > 0 && responses[0].ready_at <= cycle ? responses[0] : null;
    foreach (responses[i]) begin
      bit earlier_die = 0;
      bit held = responses[i].bunch && (env.chan.rsp_hold || (env.chan.rsp_bunch != 0 && !bunch_open));
      for (int j = 0; j < i; j++) earlier_die |= responses[j].die == responses[i].die;
      if (responses[i].ready_at <= cycle && !held && !(responses[i].die >= 0 && earlier_die))
        return responses[i];
    end
    return null;
  endfunction

  function automatic tb_xfer new_xfer(tb_req req, int cw);
    tb_xfer xfer = new;
    xfer.req = req;
    xfer.cw = cw;
    xfer.tid = req.tag;
    xfer.tuser = cw;
    xfer.beats = CW_WORDS;
    xfer.intact = 1;
    return xfer;
  endfunction

  function automatic tb_xfer garbage_xfer(tb_req req, int index);
    tb_xfer xfer = new_xfer(req, index);
    foreach (xfer.words[i]) xfer.words[i] = 16'(rng.next());
    xfer.intact = 0;
    xfer.garbage = 1;
    return xfer;
  endfunction

  function automatic int index_outside(int mask);
    int options[$];
    for (int k = 0; k < 8; k++) if (!mask[k]) options.push_back(k);
    if (options.size() == 0) return -1;
    return options[rng.below(options.size())];
  endfunction

  // Build the codeword transfers of one read, with its planned faults
  function automatic void build(tb_req req);
    tb_fault_kind kinds[] = '{F_SHORT, F_LONG, F_BADTAG, F_BADIDX, F_EXTRA_BADTAG, F_EXTRA_BADIDX, F_REPEAT};
    for (int k = 0; k < 8; k++) begin
      if (req.mask[k]) begin
        tb_fault_kind kind = env.chan.take(req.key, req.read_number, k);
        int short_beats = env.chan.taken_beats;
        tb_xfer xfer = new_xfer(req, k);
        if (kind == F_NONE && rng.chance(env.chan.stream_err_pm)) kind = kinds[rng.below(kinds.size())];
        env.read_words(req.die, req.row, req.ptype, req.offsets, k, xfer.words, req.sense);
        if ((kind == F_BADIDX || kind == F_EXTRA_BADIDX) && index_outside(req.mask) < 0)
          kind = kind == F_BADIDX ? F_SHORT : F_REPEAT;
        case (kind)
          F_SHORT: begin
            xfer.beats = short_beats > 0 ? short_beats : rng.range(1, CW_LAST);
            xfer.intact = 0;
          end
          F_LONG: begin
            xfer.beats = CW_WORDS + rng.range(1, MAX_BEATS - CW_WORDS);
            xfer.intact = 0;
          end
          F_BADTAG: begin
            xfer.bad_tag = 1;
            xfer.intact = 0;
          end
          F_BADIDX: begin
            xfer.tuser = index_outside(req.mask);
            xfer.intact = 0;
          end
          F_EXTRA_BADTAG: begin
            tb_xfer extra = garbage_xfer(req, k);
            extra.bad_tag = 1;
            req.xfers.push_back(extra);
          end
          F_EXTRA_BADIDX: begin
            tb_xfer extra = garbage_xfer(req, index_outside(req.mask));
            req.xfers.push_back(extra);
          end
          default: begin
          end
        endcase
        if (kind != F_NONE)
          tb_debug($sformatf("channel: tag %0d cw %0d fault %s", req.tag, k, kind.name()));
        req.xfers.push_back(xfer);
        if (kind == F_REPEAT) req.xfers.push_back(garbage_xfer(req, k));
      end
    end
    req.built = 1;
  endfunction

  // First request of a die, in request order
  function automatic tb_req die_front(int die);
    foreach (reads[i]) if (reads[i].die == die) return reads[i];
    return null;
  endfunction

  function automatic void remove_read(tb_req req);
    foreach (reads[i]) begin
      if (reads[i] == req) begin
        reads.delete(i);
        return;
      end
    end
  endfunction

  // Answer failed reads that reached the front of their die
  function automatic void serve_failures();
    for (int die = 0; die < 8; die++) begin
      tb_req front = die_front(die);
      if (front != null && front.fail && front.ready_at <= cycle && front != active) begin
        queue_response(front.tag, 1, 0, front);
        remove_read(front);
      end
    end
  endfunction

  // Next codeword transfer, interleaving dies at codeword boundaries
  function automatic tb_xfer next_xfer();
    tb_req candidates[$];
    tb_req chosen;
    if (active != null && (!env.chan.interleave || rng.chance(500))) begin
      chosen = active;
    end else begin
      for (int die = 0; die < 8; die++) begin
        tb_req front = die_front(die);
        if (front != null && !front.fail && front.ready_at <= cycle) candidates.push_back(front);
      end
      if (active != null) candidates.push_back(active);
      if (candidates.size() == 0) return null;
      chosen = candidates[rng.below(candidates.size())];
    end
    if (!chosen.built) build(chosen);
    active = chosen;
    if (chosen.xfers.size() == 0) return null;
    return chosen.xfers.pop_front();
  endfunction

  // Finish a read whose transfers are all sent
  function automatic void close_read(tb_req req);
    env.last_close[req.key] = cycle;
    queue_response(req.tag, 0, 0, req);
    remove_read(req);
    if (active == req) active = null;
  endfunction

  function automatic int free_tag();
    int options[$];
    for (int t = 0; t < 32; t++) if (!outstanding[t]) options.push_back(t);
    if (options.size() == 0) return -1;
    return options[rng.below(options.size())];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      programs.delete();
      responses.delete();
      offered = null;
      bunch_open = 0;
      rsp_run = 0;
      page_reads.delete();
      active = null;
      current = null;
      beat = 0;
      outstanding = '0;
      hold_for_tag = 0;
      req_waiting = 0;
      gap_left = 0;
      m_req_ready <= 1'b0;
      s_rsp_valid <= 1'b0;
      s_rsp_tag <= '0;
      s_rsp_fail <= 1'b0;
      s_rd_tvalid <= 1'b0;
      s_rd_tdata <= '0;
      s_rd_tlast <= 1'b0;
      s_rd_tid <= '0;
      s_rd_tuser <= '0;
      m_wr_tready <= 1'b0;
      if (env != null) begin
        env.chan_busy = 0;
        env.chan_beat = 0;
        env.chan_req_waiting = 0;
        env.chan_rsp_pending = 0;
        env.chan_prog_beats = 0;
      end
    end else if (env != null) begin
      if (rng == null) rng = new(env.seed * 5 + 1);

      // Retire a response
      if (s_rsp_valid && s_rsp_ready) begin
        automatic tb_rsp rsp = offered;
        automatic int position = -1;
        foreach (responses[i]) if (position < 0 && responses[i] == rsp) position = i;
        responses.delete(position);
        rsp_run = cycle == rsp_last_at + 1 ? rsp_run + 1 : 1;
        if (rsp_run > env.rsp_run_max) env.rsp_run_max = rsp_run;
        if (cycle == rsp_last_at + 1 && rsp.fail && rsp_last_fail && rsp.die != rsp_last_die)
          env.rsp_fail_pairs++;
        if (!rsp.is_program && cycle - offered_at > longint'(env.rsp_wait_max))
          env.rsp_wait_max = int'(cycle - offered_at);
        rsp_last_at = cycle;
        rsp_last_die = rsp.die;
        rsp_last_fail = rsp.fail;
        env.rsp_taken++;
        if (env.sb.open_reads.exists(rsp.tag)) begin
          env.sb.open_reads[rsp.tag].job.rsp_waits.push_back(int'(cycle - offered_at));
          env.sb.open_reads[rsp.tag].job.rsp_batch_state.push_back(offered_in_batch_state ||
                                                                   env.sb.batch_wait_state());
        end
        outstanding[rsp.tag] = 1'b0;
        if (rsp.fail) fail_responses++;
        env.sb.on_response(rsp.tag, rsp.fail);
        last_progress = cycle;
      end

      // Note the cycle in which each request was first offered
      if (m_req_valid && !req_waiting) begin
        req_waiting = 1;
        req_since = cycle;
      end

      // Accept a request
      if (m_req_valid && m_req_ready) begin
        automatic tb_req req = new;
        req.tag = int'(m_req_tag);
        req.op = int'(m_req_op);
        req.die = int'(m_req_die);
        req.row = int'(m_req_row);
        req.ptype = int'(m_req_ptype);
        req.sense = int'(m_req_sense);
        req.mask = int'(m_req_mask);
        req.offsets = m_req_offsets;
        req.key = page_key(req.die, req.row, req.ptype);
        page_reads[req.key] = page_reads.exists(req.key) ? page_reads[req.key] + 1 : 1;
        req.read_number = page_reads[req.key];
        req.ready_at = cycle + longint'(rng.range(env.chan.latency_min, env.chan.latency_max));
        outstanding[req.tag] = 1'b1;
        requests++;
        req_waiting = 0;
        env.sb.on_request(req.tag, req.op, req.die, req.row, req.ptype, req.offsets, req.sense,
                          req.mask, req_since);
        if (req.op == 1) begin
          programs.push_back(req);
        end else begin
          req.fail = env.chan.take(req.key, req.read_number, -1) == F_FAIL ||
              rng.chance(env.chan.fail_pm) || (req.sense == 1 && rng.chance(env.chan.soft_fail_pm));
          if (req.mask == 0) req.fail = 1;
          reads.push_back(req);
        end
        tb_debug($sformatf("channel: request tag %0d op %0d die %0d row 0x%0h type %0d mask 0x%02h%s",
                           req.tag, req.op, req.die, req.row, req.ptype, req.mask,
                           req.fail ? " (will fail)" : ""));
        last_progress = cycle;
      end

      // Measure write stream gaps inside a page
      if (programs.size() > 0 && programs[0].program_beats > 0 && !m_wr_tvalid && m_wr_tready)
        wr_gap_now++;
      if (m_wr_tvalid && m_wr_tready && programs.size() > 0 && programs[0].program_beats > 0) begin
        if (programs[0].program_beats % CW_WORDS == 0) begin
          if (wr_gap_now > wr_gap_between_max) wr_gap_between_max = wr_gap_now;
        end else if (wr_gap_now > wr_gap_inside_max) begin
          wr_gap_inside_max = wr_gap_now;
        end
        env.wr_gap_between_max = wr_gap_between_max;
        env.wr_gap_inside_max = wr_gap_inside_max;
      end
      if (m_wr_tvalid && m_wr_tready) wr_gap_now = 0;

      // Collect program data
      if (m_wr_tvalid && m_wr_tready) begin
        if (programs.size() == 0) begin
          tb_error("channel write stream beat without a program request");
        end else begin
          automatic tb_req req = programs[0];
          automatic int position = req.program_beats % CW_WORDS;
          if (position == 0 && int'(m_wr_tid) != req.tag)
            tb_error($sformatf("write stream tag %0d, program tag %0d", m_wr_tid, req.tag));
          if (m_wr_tlast != (position == CW_LAST))
            tb_error($sformatf("write stream TLAST %0d on beat %0d", m_wr_tlast, position));
          env.sb.on_program_beat(req.tag, req.program_beats, m_wr_tdata);
          program_words[req.program_beats] = m_wr_tdata;
          req.program_beats++;
          if (req.program_beats == 8 * CW_WORDS) begin
            automatic bit fail = env.chan.take(req.key, req.read_number, -1) == F_FAIL;
            if (!fail) env.store_page(req.die, req.row, req.ptype, program_words);
            queue_response(req.tag, fail, 1, req);
            void'(programs.pop_front());
          end
        end
        last_progress = cycle;
      end

      // Count read stream beats
      if (s_rd_tvalid && s_rd_tready) begin
        if (beat == 0) hold_for_tag = 0;
        beat++;
        env.rd_beats_taken++;
        if (beat == current.beats) begin
          if (current.intact) begin
            delivered++;
            env.sb.on_deliver(current.tid, current.cw, current.words);
          end else begin
            stream_errors++;
            env.sb.on_stream_error();
          end
          if (current.req != null && current.req.xfers.size() == 0) close_read(current.req);
          current = null;
          beat = 0;
          if (env.chan.gap_after_last.size() != 0) begin
            gap_left = env.chan.gap_after_last[codewords_sent % env.chan.gap_after_last.size()];
            codewords_sent++;
          end
        end
        last_progress = cycle;
      end
      if (s_rd_tvalid && !s_rd_tready) begin
        if (beat == 0) tready_low_first++;
        else tready_low_inside++;
      end

      serve_failures();

      // Drive the read stream, after any planned gap
      if (!(s_rd_tvalid && !s_rd_tready) && gap_left > 0) begin
        gap_left--;
        s_rd_tvalid <= 1'b0;
      end else if (!(s_rd_tvalid && !s_rd_tready)) begin
        if (current == null && !env.chan.hold_stream && env.chan.orphans > 0) begin
          automatic int tag = free_tag();
          current = new;
          foreach (current.words[i]) current.words[i] = 16'(rng.next());
          current.beats = CW_WORDS;
          current.tid = tag < 0 ? 0 : tag;
          current.tuser = int'(rng.below(8));
          current.garbage = 1;
          hold_for_tag = 1;
          beat = 0;
          env.chan.orphans--;
          tb_debug($sformatf("channel: codeword with tag %0d, which has no read", current.tid));
        end else if (current == null && !env.chan.hold_stream) begin
          current = next_xfer();
          beat = 0;
          if (current != null && current.bad_tag) begin
            automatic int tag = free_tag();
            if (tag < 0) begin
              current.bad_tag = 0;
              current.beats = rng.range(1, CW_LAST);
            end else begin
              current.tid = tag;
              hold_for_tag = 1;
            end
          end
        end
        if (current != null && !rng.chance(env.chan.gap_pm)) begin
          automatic bit first = beat == 0;
          s_rd_tvalid <= 1'b1;
          s_rd_tdata <= beat < CW_WORDS ? current.words[beat] : 16'(rng.next());
          s_rd_tlast <= beat == current.beats - 1;
          s_rd_tid <= first || !env.chan.side_noise ? 5'(current.tid) : 5'(rng.next());
          s_rd_tuser <= first || !env.chan.side_noise ? 3'(current.tuser) : 3'(rng.next());
        end else begin
          s_rd_tvalid <= 1'b0;
        end
      end

      // Drive the response port
      bunch_update();
      if (!(s_rsp_valid && !s_rsp_ready)) begin
        automatic tb_rsp next = pick_response();
        if (next != null) begin
          s_rsp_valid <= 1'b1;
          s_rsp_tag <= 5'(next.tag);
          s_rsp_fail <= next.fail;
          offered = next;
          offered_at = cycle + 1;
          offered_in_batch_state = env.sb.batch_wait_state();
        end else begin
          s_rsp_valid <= 1'b0;
        end
      end

      env.rsp_held_tag = s_rsp_valid && !s_rsp_ready ? int'(s_rsp_tag) : -1;
      env.rsp_held_cycles = s_rsp_valid && !s_rsp_ready ? int'(cycle - offered_at) + 1 : 0;

      env.chan_busy = busy();
      env.chan_beat = current != null ? beat : 0;
      env.chan_req_waiting = req_waiting;
      env.chan_rsp_pending = responses.size();
      env.chan_prog_beats = programs.size() > 0 ? programs[0].program_beats : 0;

      m_req_ready <= !env.chan.hold_requests && !hold_for_tag && rng.chance(env.chan.req_ready_pm);
      m_wr_tready <= rng.chance(env.chan.wr_ready_pm);
    end
  end

endmodule
