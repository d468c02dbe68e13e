// Held completion tests

  class tb_hold_tests extends tb_commit_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Hard job whose first read and its repeat both get a FAIL
    function tb_job failing_hard(int die, int mask);
      tb_job job = new_read(die, fresh_row(), env.rng.range(0, 2), mask, POL_HARD);
      page_noisy(job, 0.0);
      env.chan.add_fault(die, job.row, job.ptype, 1, -1, F_FAIL);
      env.chan.add_fault(die, job.row, job.ptype, 2, -1, F_FAIL);
      return job;
    endfunction

    // Hard job whose first read gets a FAIL and whose repeat delivers every codeword
    function tb_job delivered_hard(int die, int mask);
      tb_job job = new_read(die, fresh_row(), env.rng.range(0, 2), mask, POL_HARD);
      page_noisy(job, 5e-4);
      env.chan.add_fault(die, job.row, job.ptype, 1, -1, F_FAIL);
      return job;
    endfunction

    function tb_job job_of_tag(int tag);
      if (tag < 0 || !env.sb.open_reads.exists(tag)) return null;
      return env.sb.open_reads[tag].job;
    endfunction

    // Wait until the block has held a response of a hard job for the given cycles. The hold is
    // meant, so it counts as progress for the watchdog.
    task wait_hard_held(int least, int timeout, output int tag);
      int waited = 0;
      tb_job job;
      tag = -1;
      while (waited < timeout) begin
        @(posedge vif.clk);
        waited++;
        last_progress = cycle;
        job = job_of_tag(env.rsp_held_tag);
        if (job != null && job.policy == POL_HARD && env.rsp_held_cycles >= least) begin
          tag = env.rsp_held_tag;
          return;
        end
      end
    endtask

    task hold_cycles(int count);
      repeat (count) begin
        @(posedge vif.clk);
        last_progress = cycle;
      end
    endtask

    // Cycles until a response no longer waits, or -1
    task wait_released(int tag, int timeout, output int waited);
      waited = 0;
      if (tag < 0) return;
      while (env.rsp_held_tag == tag && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.rsp_held_tag == tag) waited = -1;
    endtask

    // Responses of recovery reads of an auto page, each taken in the cycle it was offered, or in
    // the cycle after while the batch queue was full and a hard job's repeat waited for a codeword
    function void check_recovery_responses(tb_job job);
      for (int i = 1; i < job.rsp_waits.size(); i++) begin
        bit batch_state = i < job.rsp_batch_state.size() && job.rsp_batch_state[i];
        if (job.rsp_waits[i] == 1 && batch_state)
          tb_info($sformatf("job %0d: response %0d of a page in recovery waited one cycle, offered with the batch queue full and a hard job's repeat waiting for a codeword",
                            job.id, i));
        else if (job.rsp_waits[i] != 0)
          tb_error($sformatf("job %0d: response %0d of a page in recovery waited %0d cycles for s_rsp_ready%s", job.id,
                             i, job.rsp_waits[i], batch_state ? ", more than the one cycle of the batch queue state" :
                             ""));
      end
    endfunction

    // The held response, and the masks of the hard jobs whose second response was taken before it
    function void report_held(int tag, tb_job jobs[$], output int masks[$]);
      tb_job job = job_of_tag(tag);
      masks.delete();
      foreach (jobs[i]) if (jobs[i] != job && jobs[i].rsp_waits.size() >= 2) masks.push_back(jobs[i].mask);
      tb_info($sformatf("response %0d of hard job %0d (tag %0d) held for %0d cycles, after %0d second responses of the other hard jobs were taken",
                        job.rsp_waits.size() + 1, job.id, tag, env.rsp_held_cycles, masks.size()));
    endfunction

    // Halt the completion ring with an error on the record of a clean hard page
    task halt_ring(int die, output int entry);
      tb_job job;
      bit hit;
      entry = env.sb.records_expected % cq_entries;
      env.axi.add_rule(1, cq_base + 64'(16 * entry), cq_base + 64'(16 * entry + 16), 0, 1);
      job = new_read(die, fresh_row(), 0, 8'h01, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_CQ_HALTED"), tb_const("TKN_STATUS_CQ_HALTED"), 40000, hit);
      if (!hit) tb_error("completion ring did not halt after a record write error");
    endtask

    task resume_ring();
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_ERR"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_CQ_RESUME"));
    endtask

    // Cycles that the responses of repeats that delivered every codeword waited
    function void report_delivered(tb_job jobs[$]);
      foreach (jobs[i])
        if (jobs[i].rsp_waits.size() == 2)
          tb_info($sformatf("job %0d: the response of the repeat that delivered every codeword waited %0d cycles",
                            jobs[i].id, jobs[i].rsp_waits[1]));
    endfunction

    function int longest_wait(tb_job jobs[$]);
      int most = 0;
      foreach (jobs[i]) foreach (jobs[i].rsp_waits[j]) if (jobs[i].rsp_waits[j] > most) most = jobs[i].rsp_waits[j];
      return most;
    endfunction

    // Records are held back by a record write error that halts the completion ring, which is not
    // consumed either, and then by an AXI slave that takes no write address. An unconsumed ring
    // alone holds no record back, because admission reserves the entry of every record. Between
    // the two holds, as many failing jobs as the block took in the first are followed by a page
    // whose repeat delivers every codeword, and the wait of that response is reported.
    //
    // The specification requires, while completions are held back:
    // - every accepted codeword gets exactly one record, published in job order (the scoreboard
    //   pops each record against its expected codeword in ring order, checks every field, and
    //   fails a second write of an entry and any record left over at the end);
    // - after a record write error no record write is issued and CQ_TAIL stays until CQ_RESUME;
    // - a hard codeword whose first read and repeat got a FAIL completes UNCORRECTABLE with the
    //   read-failure flag and READS 2, and one whose repeat delivered it decodes as a first read;
    // - every request gets exactly one response, taken once, and no tag is reused while open;
    // - a response to a read of a page in recovery is taken in the cycle it is offered unless a
    //   response of a hard job is held ahead of it, or in the cycle after while the batch queue
    //   is full and a repeat of a hard job's first read still waits for a codeword.
    // It bounds neither how long a response of a hard job may be held nor how fast held
    // completions drain. A user expects the hold to end once records are written again, so the
    // held response of each hold must be taken within 1,000 cycles of the release, and the
    // watchdog fails the run after 30,000 cycles without a transfer.
    task test_hard_batch_full();
      tb_job hard_jobs[$];
      tb_job delivered_jobs[$];
      tb_job recovering;
      tb_job job;
      int offsets[16];
      int masks[$];
      int entry;
      int writes_before;
      int tag;
      int released;
      int uncorrectable = 0;
      bit [31:0] value;
      stall_cycles = 30000;
      setup(5, 8);
      engine_defaults();
      table_with(offsets, 20);
      offsets[0] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 0));

      tb_info("a record write error halts the completion ring at the next record");
      halt_ring(0, entry);
      consume_enable = 0;

      // Sixteen codewords that their second FAIL completes, two hard pages delivered by their
      // repeat and an auto page in recovery, none of whose records can be written
      tb_info("hard jobs whose first read and repeat fail, with the ring halted and not consumed");
      for (int i = 0; i < 12; i++) begin
        job = failing_hard(i % 8, i % 3 == 0 ? 8'h05 : 8'h01 << (i % 8));
        hard_jobs.push_back(job);
        post(job);
      end
      for (int i = 0; i < 2; i++) begin
        job = delivered_hard(4 + i, 8'h01 << i);
        hard_jobs.push_back(job);
        delivered_jobs.push_back(job);
        post(job);
      end
      recovering = image_page(6, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(recovering, 0, common_set(-10, 1), noisy_image(recovering, 0, 5e-4));
      post(recovering);

      wait_hard_held(2000, 200000, tag);
      if (tag < 0) tb_error("no response of a hard job was held while the completion ring was halted");
      else report_held(tag, hard_jobs, masks);
      writes_before = env.sb.cq_record_writes;
      hold_cycles(3000);
      if (env.sb.cq_record_writes != writes_before)
        tb_error($sformatf("%0d records written while the completion ring was halted",
                           env.sb.cq_record_writes - writes_before));
      reg_expect("TKN_CQ_TAIL", entry);
      reg_read("TKN_STATUS", value);
      tb_info($sformatf("STATUS 0x%08h after the hold, %0d of %0d records published", value, env.sb.records_done,
                        env.sb.records_expected));

      tb_info("resuming the completion ring and consuming it again");
      resume_ring();
      consume_enable = 1;
      wait_released(tag, 1000, released);
      if (tag >= 0 && released < 0) tb_error("the held response of a hard job still waits 1,000 cycles after CQ_RESUME");
      else if (tag >= 0) tb_info($sformatf("the held response was taken %0d cycles after CQ_RESUME", released));
      wait_done();
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_CQ_HALTED"));
      check_recovery_responses(recovering);
      require(recovering.cw[0].last_status == ST_RECOVERED, "the auto page recovered at retry entry 0");
      tb_info($sformatf("longest wait of a hard job's response %0d cycles", longest_wait(hard_jobs)));
      report_delivered(delivered_jobs);
      uncorrectable += 16;

      // As many failing jobs as the block took before it held a response, then a page whose
      // repeat delivers every codeword, so that its response comes with the queues as full
      tb_info($sformatf("the ring halted again, %0d failing hard jobs and then one delivered by its repeat", masks.size()));
      hard_jobs.delete();
      delivered_jobs.delete();
      halt_ring(1, entry);
      consume_enable = 0;
      foreach (masks[i]) begin
        job = failing_hard((i + 2) % 8, masks[i]);
        hard_jobs.push_back(job);
        post(job);
        uncorrectable += $countones(masks[i]);
      end
      job = delivered_hard(7, 8'h10);
      delivered_jobs.push_back(job);
      post(job);
      for (int waited = 0; waited < 40000 && job.rsp_waits.size() < 2; waited++) begin
        hold_cycles(1);
        if (env.rsp_held_tag >= 0 && job_of_tag(env.rsp_held_tag) == job && env.rsp_held_cycles >= 3000) break;
      end
      tag = job.rsp_waits.size() < 2 ? env.rsp_held_tag : -1;
      if (tag >= 0)
        tb_info($sformatf("job %0d: the response of the repeat that delivered every codeword held for %0d cycles so far",
                          job.id, env.rsp_held_cycles));
      resume_ring();
      consume_enable = 1;
      wait_released(tag, 1000, released);
      if (tag >= 0 && released < 0) tb_error("the held response of a hard job still waits 1,000 cycles after CQ_RESUME");
      else if (tag >= 0) tb_info($sformatf("the held response was taken %0d cycles after CQ_RESUME", released));
      wait_done();
      report_delivered(delivered_jobs);

      tb_info("24 failing hard jobs with the AXI slave taking no write address");
      hard_jobs.delete();
      delivered_jobs.delete();
      env.axi.aw_ready_pm = 0;
      for (int i = 0; i < 24; i++) begin
        job = failing_hard((i + 3) % 8, i % 4 == 0 ? 8'h81 : 8'h01 << (i % 8));
        hard_jobs.push_back(job);
        post(job);
        uncorrectable += $countones(job.mask);
      end
      job = delivered_hard(2, 8'h08);
      hard_jobs.push_back(job);
      delivered_jobs.push_back(job);
      post(job);
      recovering = image_page(7, fresh_row(), 2, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(recovering, 0, common_set(-10, 2), noisy_image(recovering, 0, 5e-4));
      post(recovering);
      wait_hard_held(2000, 200000, tag);
      if (tag < 0) tb_error("no response of a hard job was held while the AXI slave took no write");
      else report_held(tag, hard_jobs, masks);
      hold_cycles(2000);
      env.axi.aw_ready_pm = 1000;
      wait_released(tag, 1000, released);
      if (tag >= 0 && released < 0) tb_error("the held response of a hard job still waits 1,000 cycles after the AXI slave is ready");
      else if (tag >= 0) tb_info($sformatf("the held response was taken %0d cycles after the AXI slave became ready", released));
      finish_checks();
      check_recovery_responses(recovering);
      require(recovering.cw[0].last_status == ST_RECOVERED, "the auto page recovered at retry entry 0");
      tb_info($sformatf("longest wait of a hard job's response %0d cycles", longest_wait(hard_jobs)));
      report_delivered(delivered_jobs);
      require(seen(ST_UNCORR) == uncorrectable,
              $sformatf("the %0d codewords of hard jobs with two FAIL responses uncorrectable", uncorrectable));
      require(env.sb.cq_write_errors == 2, "two record write errors");
      engine_defaults();
    endtask

    task run(string name);
      case (name)
        "top_hard_batch_full": test_hard_batch_full();
        default: super.run(name);
      endcase
    endtask
  endclass
