// Response port and dropped tracking update tests

  // Kinds of request, as the response port monitor sorts them
  localparam int RSP_HARD = 0;
  localparam int RSP_SOFT = 1;
  localparam int RSP_PROGRAM = 2;

  typedef struct {
    int tag;
    bit fail;
    int kind;
    longint unsigned offered;
    longint unsigned taken;
  } tb_rsp_take_t;

  // Responses taken at the port, in order, and the tags that have a request open
  tb_rsp_take_t rsp_takes[$];
  bit rsp_open[32];
  int rsp_kind_of[32];

  // Port state of the cycle before
  bit rsp_was_valid;
  bit rsp_was_ready;
  bit [4:0] rsp_was_tag;
  bit rsp_was_fail;
  longint unsigned rsp_offer_at;
  bit rsp_taken_before;

  // Port events the tests count
  int rsp_ready_edges;
  int rsp_alternating;
  int rsp_alternating_max;
  int rsp_low_after_take;
  int rsp_take_after_low;
  int rsp_mixed_pairs;

  // Monitor switched on by the response tests alone
  bit rsp_watch;

  // Request port: a request on offer now, and the cycle of the last one taken
  bit req_offered;
  longint unsigned req_last_taken;

  // Record write addresses: the gate, its credits and the cycles the addresses were taken
  bit record_gate;
  int record_credits;
  int record_addresses;
  longint unsigned record_address_cycles[$];

  // Sample the response, request and write address ports once a cycle
  function automatic void rsp_monitor(bit rst_n, bit rsp_valid, bit rsp_ready, bit [4:0] rsp_tag, bit rsp_fail,
                                      bit req_valid, bit req_ready, bit [4:0] req_tag, bit [1:0] req_op,
                                      bit [1:0] req_sense, bit aw_valid, bit aw_ready, bit [63:0] aw_addr);
    bit taken = rsp_valid && rsp_ready;
    if (!rsp_watch) return;
    if (!rst_n) begin
      rsp_open = '{default: 0};
      rsp_was_valid = 0;
      rsp_was_ready = 0;
      rsp_taken_before = 0;
      rsp_alternating = 0;
      return;
    end

    // Check that a waiting response stays on the port unchanged
    if (rsp_was_valid && !rsp_was_ready) begin
      if (!rsp_valid || rsp_tag != rsp_was_tag || rsp_fail != rsp_was_fail)
        tb_error($sformatf("response port: tag %0d withdrawn or changed while s_rsp_ready was low", rsp_was_tag));
    end else if (rsp_valid) begin
      rsp_offer_at = cycle;
    end

    // Take a response once per open request
    if (taken) begin
      tb_rsp_take_t take;
      if (!rsp_open[rsp_tag]) tb_error($sformatf("response port: tag %0d taken with no request open", rsp_tag));
      rsp_open[rsp_tag] = 0;
      take.tag = int'(rsp_tag);
      take.fail = rsp_fail;
      take.kind = rsp_kind_of[rsp_tag];
      take.offered = rsp_offer_at;
      take.taken = cycle;
      if (rsp_taken_before && rsp_takes.size() > 0) begin
        tb_rsp_take_t last = rsp_takes[rsp_takes.size()-1];
        if (last.kind != take.kind || last.fail != take.fail) rsp_mixed_pairs++;
      end
      if (rsp_was_valid && !rsp_was_ready) rsp_take_after_low++;
      rsp_takes.push_back(take);
    end
    if (rsp_taken_before && rsp_valid && !rsp_ready) rsp_low_after_take++;

    // Count ready edges and the longest run of cycles in which it toggled
    if (rsp_ready != rsp_was_ready) begin
      rsp_ready_edges++;
      rsp_alternating++;
      if (rsp_alternating > rsp_alternating_max) rsp_alternating_max = rsp_alternating;
    end else begin
      rsp_alternating = 0;
    end

    // Open a tag at its request
    req_offered = req_valid && !req_ready;
    if (req_valid && req_ready) req_last_taken = cycle;
    if (req_valid && req_ready) begin
      if (rsp_open[req_tag]) tb_error($sformatf("request port: tag %0d sent again before its response", req_tag));
      rsp_open[req_tag] = 1;
      rsp_kind_of[req_tag] = req_op == 1 ? RSP_PROGRAM : req_sense == 1 ? RSP_SOFT : RSP_HARD;
    end

    // Count record write addresses against the gate's credits
    if (aw_valid && aw_ready && env.sb.in_cq(aw_addr)) begin
      record_addresses++;
      record_address_cycles.push_back(cycle);
      if (record_gate) begin
        if (record_credits <= 0) tb_error("record write address taken without a credit of the gate");
        record_credits--;
      end
    end

    rsp_was_valid = rsp_valid;
    rsp_was_ready = rsp_ready;
    rsp_was_tag = rsp_tag;
    rsp_was_fail = rsp_fail;
    rsp_taken_before = taken;
  endfunction

  // Ready setting of the AXI slave for the next edge. It raises AWREADY for one cycle at a time,
  // only for an address on offer, so each raise takes exactly that address; a record address
  // needs a credit.
  function automatic int record_gate_pm(bit aw_valid, bit aw_ready, bit [63:0] aw_addr);
    if (!aw_valid || aw_ready) return 0;
    if (env.sb.in_cq(aw_addr) && record_credits <= 0) return 0;
    return 1000;
  endfunction

  class tb_rsp_tests extends tb_rec_mix_tests;

    // Ways to make the success of a repeat unfit for the tracking cache, and none
    localparam int DROP_NONE = 0;
    localparam int DROP_COMMIT_MOVE = 1;
    localparam int DROP_COMMIT_SAME = 2;
    localparam int DROP_FLUSH = 3;

    // Records written before a held response of a hard job must be taken
    localparam int HOLD_RECORDS = 32;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Requests and responses of a job so far, and the request it waits for
    function string progress(tb_job job);
      string next = job.req_cycle.size() == 0 ? "its first read not sent" :
                    job.req_cycle.size() > job.rsp_waits.size() ? "a response not yet taken" :
                    "its repeat not sent";
      tb_job holder = job_of_tag(env.rsp_held_tag);
      return $sformatf("%0d requests sent, %0d responses taken, %s (request port %s, last request taken at cycle %0d, read stream at beat %0d, %0d responses at the channel, tag %0d of job %0d held at the port for %0d cycles)",
                       job.req_cycle.size(), job.rsp_waits.size(), next, req_offered ? "offering" : "idle",
                       req_last_taken, env.chan_beat, env.chan_rsp_pending, env.rsp_held_tag,
                       holder == null ? -1 : holder.id, env.rsp_held_cycles);
    endfunction

    // Completion record of one codeword, read back from the ring
    function bit record_of(tb_job job, int index, output bit [63:0] w0, output bit [63:0] w1);
      for (int e = 0; e < cq_entries; e++) begin
        bit [63:0] word = env.mem.read64(cq_base + 64'(16 * e));
        if (word[15:0] == 16'(job.tag) && int'(word[18:16]) == index) begin
          w0 = word;
          w1 = env.mem.read64(cq_base + 64'(16 * e + 8));
          return 1;
        end
      end
      return 0;
    endfunction

    // Check the level code and offsets of a codeword's record
    function void expect_level(tb_job job, int index, int code, bit [55:0] offsets);
      bit [63:0] w0;
      bit [63:0] w1;
      if (!record_of(job, index, w0, w1)) begin
        tb_error($sformatf("job %0d cw %0d: no record in the completion ring", job.id, index));
        return;
      end
      if (int'(w1[7:0]) != code || w1[63:8] != offsets)
        tb_error($sformatf("job %0d cw %0d: LEVEL_CODE %0d offsets 0x%014h, expected %0d and 0x%014h", job.id,
                           index, w1[7:0], w1[63:8], code, offsets));
    endfunction

    // One page wins with the repeat of a retry read at entry 1 that got a FAIL, and a page of its
    // block group follows. The commit or flush lands while the FAIL response is held, and the
    // response is released only after the sweep has ended, so a tracking update of the success
    // would not meet the sweep. The next page then reads entry 0 of the walk when the update was
    // dropped, and the tracking entry's code 1 when it was written; the two sets differ.
    task dropped_page(int mode, int die, int ptype);
      int old_table[16];
      int new_table[16];
      int waited;
      bit [55:0] failed_set;
      bit [55:0] walk_set;
      bit [55:0] track_set;
      bit [55:0] expected[$];
      bit [31:0] value;
      tb_job page;
      tb_job after;
      string names[4] = '{"no commit or flush", "a commit that moves entry 1", "a commit of the same table",
                          "a flush of its die"};
      drawn.delete();
      for (int e = 0; e < 16; e++) old_table[e] = draw_offset();
      new_table = old_table;
      if (mode == DROP_COMMIT_MOVE) begin
        new_table[0] = draw_offset();
        new_table[1] = draw_offset();
        new_table[3] = old_table[1];
      end
      failed_set = common_set(old_table[1], ptype);
      tb_info($sformatf("die %0d page type %0d: the repeat of entry 1 wins after %s", die, ptype, names[mode]));

      load_retry(old_table);
      wait_sweep(4000, waited);
      reg_write("TKN_RLT_FLUSH", die);
      wait_sweep(4000, waited);

      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(die, page.row, ptype, 3, -1, F_FAIL);
      serve_at(page, 0, failed_set, noisy_image(page, 0, 5e-4));
      post(page);
      wait_requests(page, 3);
      env.chan.rsp_hold = 1;
      wait_pending(1, 20000);

      // Land the commit or flush after the read at entry 1 was sent, before its repeat
      if (mode == DROP_COMMIT_MOVE || mode == DROP_COMMIT_SAME) begin
        load_shadow(new_table);
        commit_retry();
      end else if (mode == DROP_FLUSH) begin
        reg_write("TKN_RLT_FLUSH", die);
      end
      if (mode != DROP_NONE) begin
        reg_read("TKN_RLT_FLUSH", value);
        if (!value[31]) tb_error("RLT_FLUSH not busy in the first read after the commit or flush");
        wait_sweep(4000, waited);
        tb_info($sformatf("sweep over within %0d cycles of the commit or flush", waited));
      end
      require(page.req_cycle.size() == 3, "the repeat waited for the held FAIL response");
      wait_cycles(20);
      env.chan.rsp_hold = 0;
      wait_done();
      expect_reads(page, '{56'h0, common_set(old_table[0], ptype), failed_set, failed_set});
      expect_level(page, 0, 1, failed_set);

      // The next page of the block group, after any update has been written
      wait_cycles(200);
      if (mode == DROP_NONE) begin
        walk_set = common_set(old_table[0], ptype);
        track_set = failed_set;
      end else begin
        walk_set = common_set(new_table[0], ptype);
        track_set = common_set(new_table[1], ptype);
      end
      after = image_page(die, group_row(page.row, 3), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(after, 0, walk_set, noisy_image(after, 0, 5e-4));
      serve_at(after, 0, track_set, noisy_image(after, 0, 5e-4));
      post(after);
      wait_done();
      if (after.req_offsets.size() > 1)
        tb_info($sformatf("job %0d: second read at 0x%014h, entry 0 of the walk 0x%014h, code 1 0x%014h", after.id,
                          after.req_offsets[1], walk_set, track_set));
      if (mode == DROP_NONE) begin
        expected = '{56'h0, track_set};
        expect_reads(after, expected);
        expect_level(after, 0, 1, track_set);
      end else begin
        if (after.req_offsets.size() > 1 && after.req_offsets[1] == track_set)
          tb_error($sformatf("job %0d: tracking read at code 1, so the repeat's success updated the tracking entry",
                             after.id));
        expected = '{56'h0, walk_set};
        expect_reads(after, expected);
        expect_level(after, 0, 0, walk_set);
      end
    endtask

    // The repeat of a hard re-read counts as sent with the read it repeats, so its success after a
    // retry-table commit or a flush of its die updates no tracking entry (tracking cache section
    // of the interface specification), even when the commit leaves the table as it was.
    task test_rsp_dropped_update();
      int order[$] = '{DROP_NONE, DROP_COMMIT_MOVE, DROP_COMMIT_SAME, DROP_FLUSH};
      setup(5, 8);
      engine_defaults();
      stall_cycles = 30000;
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      set_split(rr_split(8, 2, 4, 1));
      order.shuffle();
      foreach (order[i]) dropped_page(order[i], (i + int'(env.seed)) % 8, env.rng.range(0, 2));
      finish_checks();
      report_recovery();
      engine_defaults();
    endtask

    task gate_records(bit on);
      record_credits = 0;
      record_gate = on;
      if (!on) env.axi.aw_ready_pm = 1000;
    endtask

    function int take_index(int tag, int from);
      for (int i = from; i < rsp_takes.size(); i++) if (rsp_takes[i].tag == tag) return i;
      return -1;
    endfunction

    function int records_between(longint unsigned first, longint unsigned last);
      int count = 0;
      foreach (record_address_cycles[i])
        count += record_address_cycles[i] >= first && record_address_cycles[i] < last;
      return count;
    endfunction

    // Wait until a job's response is held for the given cycles, or taken. Returns the held tag or -1.
    task wait_held_or_taken(tb_job job, int response, int least, int timeout, output int tag);
      tag = -1;
      for (int waited = 0; waited < timeout && job.rsp_waits.size() <= response; waited++) begin
        @(posedge vif.clk);
        last_progress = cycle;
        if (env.rsp_held_tag >= 0 && job_of_tag(env.rsp_held_tag) == job && env.rsp_held_cycles >= least) begin
          tag = env.rsp_held_tag;
          return;
        end
      end
      if (job.rsp_waits.size() <= response)
        tb_error($sformatf("job %0d: response %0d neither held nor taken within %0d cycles, %s", job.id,
                           response + 1, timeout, progress(job)));
    endtask

    // Release record writes one at a time, the given cycles apart, until the held response is
    // taken. Returns the records written while it was held and the cycles from the last record
    // write address before its take to the take.
    task release_records(int tag, int from, int gap, int limit, output int records, output int after_record);
      int index = -1;
      int released = 0;
      records = -1;
      after_record = -1;
      while (index < 0 && released < limit) begin
        record_credits = 1;
        released++;
        for (int waited = 0; waited < gap || record_credits > 0; waited++) begin
          @(posedge vif.clk);
          last_progress = cycle;
          index = take_index(tag, from);
          if (index >= 0 || waited > 4000) break;
        end
      end
      record_credits = 0;
      if (index < 0) begin
        tb_error($sformatf("the held response of tag %0d not taken after %0d records were released", tag, released));
        return;
      end
      records = records_between(rsp_takes[index].offered, rsp_takes[index].taken);
      foreach (record_address_cycles[i])
        if (record_address_cycles[i] < rsp_takes[index].taken)
          after_record = int'(rsp_takes[index].taken - record_address_cycles[i]);
      tb_info($sformatf("tag %0d held %0d cycles and taken %0d cycles after a record write address, with %0d records written during its hold",
                        tag, int'(rsp_takes[index].taken - rsp_takes[index].offered), after_record, records));
      if (records > HOLD_RECORDS)
        tb_error($sformatf("tag %0d held while %0d records were written, above the bound of %0d", tag, records,
                           HOLD_RECORDS));
    endtask

    // A response that must not wait for the completion ring is taken while no record can be
    // written
    task expect_not_held(tb_job job, int response, int timeout, string what);
      int waited = 0;
      int records = record_addresses;
      while (job.rsp_waits.size() <= response && waited < timeout) begin
        @(posedge vif.clk);
        last_progress = cycle;
        waited++;
      end
      if (job.rsp_waits.size() <= response)
        tb_error($sformatf("job %0d: %s not taken within %0d cycles while no record could be written, %s", job.id,
                           what, timeout, progress(job)));
      else
        tb_info($sformatf("job %0d: %s waited %0d cycles for s_rsp_ready, with no record written", job.id, what,
                          job.rsp_waits[response]));
      if (record_addresses != records) tb_error("record written while the record gate had no credit");
    endtask

    // Hard job whose first read gets a FAIL and whose repeat gives up codeword 0 with a short
    // transfer and delivers codeword 1 intact last, so that the mark of codeword 1 is still on
    // its way when the response is offered
    function tb_job split_hard(int die);
      tb_job job = new_read(die, fresh_row(), env.rng.range(0, 2), 8'h03, POL_HARD);
      page_noisy(job, 5e-4);
      env.chan.add_fault(die, job.row, job.ptype, 1, -1, F_FAIL);
      env.chan.add_fault(die, job.row, job.ptype, 2, 0, F_SHORT);
      return job;
    endfunction

    // Hard job whose first read gets a FAIL and whose repeat cuts every codeword short
    function tb_job short_hard(int die, int mask);
      tb_job job = new_read(die, fresh_row(), env.rng.range(0, 2), mask, POL_HARD);
      page_noisy(job, 0.0);
      env.chan.add_fault(die, job.row, job.ptype, 1, -1, F_FAIL);
      for (int k = 0; k < 8; k++) if (mask[k]) env.chan.add_fault(die, job.row, job.ptype, 2, k, F_SHORT);
      return job;
    endfunction

    // Wait until each job has sent and had taken the given numbers of requests and responses.
    // A job that has not after the given cycles fails with the request it waits for.
    task wait_progress(tb_job jobs[$], int requests[$], int responses[$], int timeout, string what,
                       output bit done);
      int waited = 0;
      do begin
        done = 1;
        foreach (jobs[i])
          done &= jobs[i].req_cycle.size() >= requests[i] && jobs[i].rsp_waits.size() >= responses[i];
        if (!done) begin
          @(posedge vif.clk);
          last_progress = cycle;
          waited++;
        end
      end while (!done && waited < timeout);
      if (done) return;
      foreach (jobs[i])
        if (jobs[i].req_cycle.size() < requests[i] || jobs[i].rsp_waits.size() < responses[i])
          tb_error($sformatf("job %0d: %s not reached within %0d cycles, %s", jobs[i].id, what, timeout,
                             progress(jobs[i])));
    endtask

    // With the read stream held, the early jobs send their first reads and their repeats, and
    // eight hard jobs of eight codewords each then give up every codeword after two FAIL
    // responses with no record written. The batch queue is then full while the repeats of the
    // early jobs wait for their data. The fillers are posted together, and the response to be
    // held belongs to an early job, because no first read of a new job goes out at the request
    // port while the queue is full.
    task fill_queue(tb_job early[$], int requests[$], output tb_job fillers[$], output bit done);
      int records = record_addresses;
      int responses[$];
      int twice[$];
      tb_job job;
      int latency_min = env.chan.latency_min;
      int latency_max = env.chan.latency_max;
      fillers.delete();

      // Delay the first FAIL responses, so that every early first read is sent before a repeat
      // that waits for data blocks its die
      env.chan.hold_stream = 1;
      env.chan.latency_min = 400;
      env.chan.latency_max = 400;
      foreach (early[i]) begin
        post(early[i]);
        responses.push_back(requests[i] - 1);
      end
      wait_progress(early, requests, responses, 5000, "first FAIL taken and repeat sent with the read stream held",
                    done);
      env.chan.latency_min = latency_min;
      env.chan.latency_max = latency_max;
      if (!done) begin
        env.chan.hold_stream = 0;
        return;
      end

      for (int k = 0; k < 8; k++) begin
        job = failing_hard(k % 6, 8'hFF);
        fillers.push_back(job);
        twice.push_back(2);
        post(job);
      end
      wait_progress(fillers, twice, twice, 6000, "second FAIL response taken", done);
      if (record_addresses != records) tb_error("record write addresses taken while the gate had no credit");
      tb_info($sformatf("%0d hard jobs gave up 64 codewords with no record written, the read stream let go",
                        fillers.size()));
      env.chan.hold_stream = 0;
    endtask

    // Wait for the second responses of the given jobs in turn, with no record written. The
    // completion writer can take the records of the queue's oldest entry before their write
    // addresses go out, so one or two given-up responses more than eight can pass; a held one
    // before the last is let go by releasing records, and the queue is full again once it is
    // taken. The last one must be held.
    task hold_last(tb_job jobs[$], int timeout, output int tag);
      int records;
      int after_record;
      tag = -1;
      foreach (jobs[i]) begin
        wait_held_or_taken(jobs[i], 1, 500, timeout, tag);
        if (i == jobs.size() - 1) break;
        if (tag >= 0) begin
          tb_info($sformatf("job %0d: given-up response held, records released until it is taken", jobs[i].id));
          release_records(tag, rsp_takes.size(), 40, 64, records, after_record);
          tag = -1;
        end else if (jobs[i].rsp_waits.size() >= 2) begin
          tb_info($sformatf("job %0d: given-up response taken without a hold", jobs[i].id));
        end
      end
      if (tag < 0 && jobs[jobs.size()-1].rsp_waits.size() >= 2)
        tb_error($sformatf("job %0d: given-up response taken with no hold, after %0d given-up responses with no record written since the last hold",
                           jobs[jobs.size()-1].id, 8 + jobs.size() - 1));
    endtask

    // Bound of the hold on every response taken, counted in record write addresses
    function void check_hold_bound();
      int longest = 0;
      foreach (rsp_takes[i]) begin
        int records = records_between(rsp_takes[i].offered, rsp_takes[i].taken);
        if (records > longest) longest = records;
        if (records > HOLD_RECORDS)
          tb_error($sformatf("response of tag %0d offered at cycle %0d held while %0d records were written, above %0d",
                             rsp_takes[i].tag, rsp_takes[i].offered, records, HOLD_RECORDS));
      end
      tb_info($sformatf("at most %0d records written while one response waited, of %0d responses", longest,
                        rsp_takes.size()));
    endfunction

    // Release records one at a time, the given cycles apart, until every record is published.
    // A record not taken within 3,000 cycles of its credit fails the drain.
    task drain_records(int gap, int limit);
      int released = 0;
      int waited;
      while (env.sb.outstanding() > 0 && released < limit) begin
        record_credits = 1;
        released++;
        for (waited = 0; record_credits > 0 && env.sb.outstanding() > 0 && waited < 3000; waited++) hold_cycles(1);
        if (record_credits > 0 && env.sb.outstanding() > 0) break;
        hold_cycles(gap);
      end
      record_credits = 0;
      if (env.sb.outstanding() > 0)
        tb_error($sformatf("%0d records still expected after %0d were released one at a time", env.sb.outstanding(),
                           released));
    endtask

    // The held job gives up codeword 0, whose repeat is short, and gets codeword 1 delivered
    // intact on the last beats before the response, so the mark of codeword 1 is still on its
    // way when the response is offered. A hard job delivered by its repeat on the same die, and
    // an auto page in recovery, queue their responses behind it.
    task test_rsp_hold_marks();
      tb_job fillers[$];
      tb_job held;
      tb_job delivered;
      tb_job recovering;
      tb_job again;
      tb_job spares[$];
      tb_job waiting[$];
      int offsets[16];
      int tag;
      int records;
      int after_record;
      int from;
      bit done;
      stall_cycles = 30000;
      setup(5, 8);
      engine_defaults();
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      table_with(offsets, 20);
      offsets[0] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 0));
      gate_records(1);

      tb_info("two hard jobs cut short, one that gives up codeword 0 and delivers codeword 1, one delivered by its repeat and an auto page, then eight failing jobs");
      for (int i = 0; i < 2; i++) spares.push_back(short_hard(7, 8'h01 << i));
      held = split_hard(7);
      delivered = delivered_hard(7, 8'h10);
      recovering = image_page(6, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(recovering, 0, common_set(-10, 1), noisy_image(recovering, 0, 5e-4));
      fill_queue('{spares[0], spares[1], held, delivered, recovering}, '{2, 2, 2, 2, 1}, fillers, done);
      if (done) hold_last('{spares[0], spares[1], held}, 5000, tag);
      if (!done || tag < 0) begin
        drain_records(40, 600);
        gate_records(0);
        finish_checks();
        return;
      end
      tb_info($sformatf("job %0d: second response held for %0d cycles", held.id, env.rsp_held_cycles));
      hold_cycles(2000);
      require(env.rsp_held_tag == tag, "the response stayed held while no record was written");
      require(delivered.rsp_waits.size() == 1, "the response of the repeat on the same die waited at the channel");

      tb_info("records released one at a time until the held response is taken");
      from = rsp_takes.size();
      release_records(tag, from, 40, 64, records, after_record);

      // The queue is full again with the held job's entry; the repeat that delivers every codeword
      // must pass it
      expect_not_held(delivered, 1, 4000, "the response of the repeat that delivered every codeword");
      waiting.push_back(recovering);
      wait_progress(waiting, '{2}, '{1}, 6000, "recovery read sent while no record could be written", done);
      hold_cycles(3000);
      check_recovery_responses(recovering);

      // The block sends no first read while the queue is full, so this job starts once records
      // are released. The specification allows its hold but does not require it.
      tb_info("another hard job gives up two codewords, then the records are released one at a time to the end");
      again = failing_hard(3, 8'h81);
      post(again);
      drain_records(40, 600);
      gate_records(0);
      finish_checks();
      tb_info($sformatf("job %0d: second response waited %0d cycles", again.id,
                        again.rsp_waits.size() >= 2 ? again.rsp_waits[1] : -1));
      check_hold_bound();
      check_recovery_responses(recovering);
      require(held.cw[0].last_status == ST_UNCORR, "the codeword given up by the held job uncorrectable");
      require(held.cw[1].last_status == ST_CORRECTED || held.cw[1].last_status == ST_CLEAN,
              "the codeword delivered before the held response decoded");
      require(recovering.cw[0].last_status == ST_RECOVERED, "the auto page recovered at retry entry 0");
      report_responses();
      engine_defaults();
    endtask

    // Eight given-up responses of eight codewords each fill the batch queue, and the last of three
    // more, whose repeats cut their eight codewords short, is held. Clean pages behind it put their own
    // records before the completion ring while the records are released one at a time, so the
    // records of the queue's oldest entry share the ring's writes with theirs.
    task test_rsp_hold_bound();
      tb_job fillers[$];
      tb_job held;
      tb_job spares[$];
      tb_job clean;
      int tag;
      int records;
      int after_record;
      bit done;
      stall_cycles = 30000;
      setup(5, 8);
      engine_defaults();
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      gate_records(1);

      tb_info("three hard jobs whose repeats cut eight codewords short, then eight failing jobs of eight codewords");
      for (int i = 0; i < 3; i++) spares.push_back(short_hard(7, 8'hFF));
      held = spares[2];
      fill_queue(spares, '{2, 2, 2}, fillers, done);
      if (done) hold_last(spares, 14000, tag);
      if (!done || tag < 0) begin
        drain_records(20, 600);
        gate_records(0);
        finish_checks();
        return;
      end

      tb_info("clean pages behind the held response");
      for (int i = 0; i < 8; i++) begin
        clean = new_read(i % 7, fresh_row(), i % 3, 8'hFF, POL_HARD);
        page_noisy(clean, i % 2 == 0 ? 0.0 : 5e-4);
        post(clean);
      end
      hold_cycles(5000);
      require(env.rsp_held_tag == tag, "the response stayed held while no record was written");

      tb_info("records released one at a time until the held response is taken");
      release_records(tag, rsp_takes.size(), 40, 200, records, after_record);
      tb_info($sformatf("%0d records written during the hold, against the bound of %0d", records, HOLD_RECORDS));
      drain_records(20, 600);
      gate_records(0);
      finish_checks();
      check_hold_bound();
      require(seen(ST_UNCORR) == 8 * (fillers.size() + spares.size()), "every codeword of the failing hard jobs uncorrectable");
      report_responses();
      engine_defaults();
    endtask

    // One page of each kind of response: clean and corrected hard pages, a hard page delivered by
    // its repeat, a hard page given up, an auto page whose read at entry 0 gets a FAIL before
    // entry 1 recovers it, a write job and a soft job
    function void response_mix(int first_die, ref tb_job pages[$], ref tb_job recovering[$]);
      tb_job job;
      job = new_read(first_die % 8, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 0.0);
      pages.push_back(job);
      job = new_read((first_die + 1) % 8, fresh_row(), 1, 8'h5A, POL_HARD);
      page_noisy(job, 5e-4);
      pages.push_back(job);
      pages.push_back(delivered_hard((first_die + 2) % 8, 8'h06));
      pages.push_back(failing_hard((first_die + 3) % 8, 8'h01));
      job = image_page((first_die + 4) % 8, fresh_row(), 2, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, -1, F_FAIL);
      serve_at(job, 0, common_set(-10, 2), noisy_image(job, 0, 5e-4));
      pages.push_back(job);
      recovering.push_back(job);
      pages.push_back(new_write((first_die + 5) % 8, fresh_row(), 1));
      if (has_soft) pages.push_back(soft_image_job((first_die + 6) % 8, 8'h01, POL_SOFT1, 1e-3));
    endfunction

    // Hold hard-read responses at the channel and let them go in runs, until the jobs are done
    task run_in_bursts(int hold, int credit_gap, int rounds);
      int since_credit = 0;
      int round = 0;
      while ((env.sb.outstanding() > 0 || post_q.size() > 0) && round++ < rounds) begin
        env.chan.rsp_hold = 1;
        for (int i = 0; i < hold; i++) begin
          @(posedge vif.clk);
          last_progress = cycle;
          if (record_gate && ++since_credit >= credit_gap) begin
            record_credits = 1;
            since_credit = 0;
          end
        end
        env.chan.rsp_hold = 0;
        for (int i = 0; i < 40; i++) begin
          @(posedge vif.clk);
          if (record_gate && ++since_credit >= credit_gap) begin
            record_credits = 1;
            since_credit = 0;
          end
        end
      end
      env.chan.rsp_hold = 0;
      if (env.sb.outstanding() > 0 || post_q.size() > 0)
        tb_error($sformatf("%0d jobs still open after %0d runs of responses", env.sb.outstanding() + post_q.size(),
                           rounds));
    endtask

    // Responses of every kind in runs in consecutive cycles, first with the batch queue empty and
    // then with it full and records released one at a time, so that a response is held in the
    // cycle after the one before it was taken
    task test_rsp_backpressure();
      tb_job pages[$];
      tb_job recovering[$];
      tb_job fillers[$];
      tb_job spares[$];
      int offsets[16];
      int tag;
      int records;
      int after_record;
      bit done;
      stall_cycles = 30000;
      setup(5, 8);
      engine_defaults();
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      env.chan.latency_min = 4;
      env.chan.latency_max = 60;
      table_with(offsets, 20);
      offsets[0] = 30;
      offsets[1] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 0));

      tb_info("responses of every kind let go in runs, no record held back");
      for (int round = 0; round < 2; round++) begin
        response_mix(round * 3, pages, recovering);
        foreach (pages[i]) post(pages[i]);
        pages.delete();
        run_in_bursts(1500, 0, 40);
      end
      tb_info($sformatf("%0d responses taken, %0d back to back of different kinds, longest run %0d", rsp_takes.size(),
                        rsp_mixed_pairs, env.rsp_run_max));

      tb_info("the same with the batch queue full and records released one at a time");
      gate_records(1);
      for (int i = 0; i < 3; i++) spares.push_back(short_hard(7, 8'h03));
      fill_queue(spares, '{2, 2, 2}, fillers, done);

      // Let the given-up responses go back to back, so that one is held in the cycle after
      // the one before it was taken
      env.chan.rsp_hold = 1;
      for (int waited = 0; done && env.chan_rsp_pending < spares.size() && waited < 6000; waited++) hold_cycles(1);
      if (done && env.chan_rsp_pending < spares.size())
        tb_error($sformatf("%0d of %0d given-up responses at the channel after 6,000 cycles", env.chan_rsp_pending,
                           spares.size()));
      env.chan.rsp_hold = 0;
      if (done) hold_last(spares, 6000, tag);
      if (tag >= 0) release_records(tag, rsp_takes.size(), 40, 64, records, after_record);
      for (int round = 0; round < 2; round++) begin
        response_mix(round * 3 + 1, pages, recovering);
        for (int i = 0; i < 2; i++) pages.push_back(failing_hard((round + 6 + i) % 8, 8'h10 << i));
        foreach (pages[i]) post(pages[i]);
        pages.delete();
      end
      run_in_bursts(1500, 300, 80);
      gate_records(0);
      finish_checks();
      foreach (recovering[i]) begin
        check_recovery_responses(recovering[i]);
        require(recovering[i].cw[0].last_status == ST_RECOVERED, "the auto page recovered at retry entry 1");
      end
      foreach (rsp_open[t]) if (rsp_open[t]) tb_error($sformatf("tag %0d has a request with no response taken", t));
      check_hold_bound();
      tb_info($sformatf("%0d responses taken, %0d pairs back to back of different kinds, %0d held in the cycle after a take, %0d taken in the cycle after a held cycle",
                        rsp_takes.size(), rsp_mixed_pairs, rsp_low_after_take, rsp_take_after_low));
      tb_info($sformatf("s_rsp_ready changed %0d times, at most %0d cycles in a row", rsp_ready_edges,
                        rsp_alternating_max));
      require(rsp_mixed_pairs > 0, "responses of different kinds taken in consecutive cycles");
      require(rsp_low_after_take > 0, "a response held in the cycle after the one before it was taken");
      require(rsp_take_after_low > 0, "a response taken after s_rsp_ready was low");
      report_responses();
      engine_defaults();
    endtask

    // Every read tag in use at once: hard one-codeword jobs on every die, whose responses the
    // channel holds until 32 requests are open
    task test_rsp_all_tags();
      int most = 0;
      int waited = 0;
      setup(6, 8);
      engine_defaults();
      rsp_watch = 1;
      env.chan.rsp_hold = 1;
      for (int i = 0; i < 40; i++) begin
        tb_job job = new_read(i % 8, fresh_row(), int'(env.rng.below(3)), 8'h01, POL_HARD);
        cw_noisy(job, 0, 0.0);
        post(job);
      end
      while (most < 32 && waited < 400000) begin
        int open = 0;
        @(posedge vif.clk);
        waited++;
        foreach (rsp_open[t]) open += rsp_open[t];
        if (open > most) most = open;
      end
      tb_info($sformatf("at most %0d read tags in use at once, %0d cycles after the first post", most, waited));
      env.chan.rsp_hold = 0;
      finish_checks();
      rsp_watch = 0;
      require(most == 32, "every read tag in use at once");
      engine_defaults();
    endtask

    task run(string name);
      rsp_watch = name.substr(0, 7) == "top_rsp_";
      case (name)
        "top_rsp_dropped_update": test_rsp_dropped_update();
        "top_rsp_all_tags": test_rsp_all_tags();
        "top_rsp_hold_marks": test_rsp_hold_marks();
        "top_rsp_hold_bound": test_rsp_hold_bound();
        "top_rsp_backpressure": test_rsp_backpressure();
        default: super.run(name);
      endcase
    endtask
  endclass

  typedef tb_rsp_tests tb_suite;
