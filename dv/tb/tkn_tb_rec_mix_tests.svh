// Mixed recovery traffic tests

  import "DPI-C" function int tkn_rec_steps(input int job);

  class tb_rec_mix_tests extends tb_ring_edge_tests;

    // Steps of the recovery model, as bits of tkn_rec_steps
    localparam int STEP_TRACK = 32'h004;
    localparam int STEP_WALK = 32'h008;
    localparam int STEP_VALLEY = 32'h070;
    localparam int STEP_SOFT = 32'h300;

    bit disturb_run;
    int disturb_procs;
    int max_in_recovery;
    int max_contexts_busy;
    int landed_track;
    int landed_walk;
    int landed_valley;
    int landed_soft;
    int retry_commits;
    int llr_commits;
    int flushes;
    int setting_writes;
    int mix_rows[8];
    bit mix_rows_valid[8];
    tb_job wave_pages[$];

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    function bit job_done(tb_job job);
      for (int k = 0; k < 8; k++) if (job.mask[k] && !job.cw[k].completed) return 0;
      return 1;
    endfunction

    // Pages that hold a recovery context: a policy auto page from its first failing codeword, a
    // soft-policy page from the fetch of its descriptor, so that one waiting for the soft decoder
    // counts, each until its last record is written and its last read answered
    function int pages_in_recovery();
      int count = 0;
      foreach (env.sb.jobs[j]) begin
        tb_job job = env.sb.jobs[j];
        if (job.op != OP_READ || !job.rec) continue;
        if (tkn_rec_in_context(job.id) != 0 && (job.policy == POL_AUTO || job.fetch_ok)) count++;
      end
      return count > 8 ? 8 : count;
    endfunction

    // Count the steps that a table or setting change lands in
    function void note_landing();
      foreach (env.sb.jobs[j]) begin
        int steps;
        if (env.sb.jobs[j].op != OP_READ || tkn_rec_in_recovery(env.sb.jobs[j].id) == 0) continue;
        steps = tkn_rec_steps(env.sb.jobs[j].id);
        landed_track += (steps & STEP_TRACK) != 0;
        landed_walk += (steps & STEP_WALK) != 0;
        landed_valley += (steps & STEP_VALLEY) != 0;
        landed_soft += (steps & STEP_SOFT) != 0;
      end
    endfunction

    // Retry table with one entry near the valley of a drifted part
    task mix_retry_table();
      int offsets[16];
      int good = int'(env.rng.below(10));
      for (int e = 0; e < 16; e++) offsets[e] = env.rng.chance(300) ? -env.rng.range(2, 14) : env.rng.range(4, 20);
      offsets[good] = -env.rng.range(8, 12);
      load_retry(offsets);
      retry_commits++;
    endtask

    function bit [31:0] mix_split();
      return rr_split(env.rng.range(1, 8), env.rng.chance(500) ? 4 : 2, env.rng.range(3, 8),
                      env.rng.chance(850));
    endfunction

    function bit [31:0] mix_delta();
      return {8'h00, 8'(env.rng.range(6, 12)), 8'(env.rng.range(3, 5)), 8'(env.rng.range(1, 2))};
    endfunction

    // Table and setting changes at random gaps while pages recover
    task disturber(int gap_min, int gap_max);
      disturb_procs++;
      while (disturb_run) begin
        int gap = env.rng.range(gap_min, gap_max);
        for (int i = 0; i < gap && disturb_run; i++) @(posedge vif.clk);
        if (!disturb_run) break;
        note_landing();
        case (env.rng.below(8))
          0, 1, 2: begin
            tb_info("disturb: retry-table commit");
            mix_retry_table();
          end
          3: begin
            int die = int'(env.rng.below(8));
            tb_info($sformatf("disturb: RLT_FLUSH of die %0d", die));
            reg_write("TKN_RLT_FLUSH", die);
            flushes++;
          end
          4, 5: begin
            int table_index = int'(env.rng.below(8));
            int source = int'(env.rng.below(8));
            tb_info($sformatf("disturb: LLR table %0d takes table %0d, committed", table_index, source));
            reg_write("TKN_LLR", lut_word(source), table_index);
            reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
            llr_commits++;
          end
          6: begin
            bit [31:0] split = mix_split();
            tb_info($sformatf("disturb: RR_SPLIT 0x%08h", split));
            reg_write("TKN_RR_SPLIT", split);
            setting_writes++;
          end
          default: begin
            bit [31:0] delta = mix_delta();
            tb_info($sformatf("disturb: SOFT_DELTA 0x%08h", delta));
            reg_write("TKN_SOFT_DELTA", delta);
            setting_writes++;
          end
        endcase
      end
      disturb_procs--;
    endtask

    task monitor_recovery();
      int polls = 0;
      disturb_procs++;
      while (disturb_run) begin
        int count;
        wait_cycles(16);
        count = pages_in_recovery();
        if (count > max_in_recovery) begin
          max_in_recovery = count;
          tb_info($sformatf("%0d pages in recovery at once", count));
        end

        // Read the design's own count of busy contexts now and then
        if (++polls % 32 == 0) begin
          bit [31:0] status;
          int busy;
          reg_read("TKN_STATUS", status);
          busy = int'(status[19:16]);
          if (busy > 8) tb_error($sformatf("STATUS reports %0d recovery contexts busy", busy));
          if (busy > max_contexts_busy) max_contexts_busy = busy;
        end
      end
      disturb_procs--;
    endtask

    task start_disturb(int gap_min, int gap_max);
      disturb_run = 1;
      fork
        disturber(gap_min, gap_max);
        monitor_recovery();
      join_none
      @(posedge vif.clk);
    endtask

    task stop_disturb();
      disturb_run = 0;
      while (disturb_procs != 0) @(posedge vif.clk);
    endtask

    // Drifted part, random ladder settings, a faulty channel and a slow AXI slave
    task mix_setup();
      real retention = 1.8 + 0.1 * real'(env.rng.below(6));
      max_cycles = 6_000_000;
      setup(6, 9);
      load_luts();
      tlc_drift(retention, real'(env.rng.below(60)));
      reg_write("TKN_RR_SPLIT", rr_split(env.rng.range(2, 8), env.rng.chance(500) ? 4 : 2,
                                         env.rng.range(3, 8), 1));
      reg_write("TKN_SOFT_DELTA", mix_delta());
      mix_retry_table();
      env.chan.fail_pm = env.rng.range(10, 30);
      env.chan.stream_err_pm = env.rng.range(5, 20);
      env.chan.gap_pm = env.rng.range(0, 60);
      env.axi.w_ready_pm = env.rng.range(300, 700);
      env.axi.aw_ready_pm = env.rng.range(300, 800);
      env.axi.b_latency_max = env.rng.range(40, 160);
      consume_delay_max = env.rng.range(0, 2000);
      tb_info($sformatf("retention %0.1f, RR_SPLIT 0x%08h, FAIL %0d, stream errors %0d, W ready %0d, AW ready %0d, B latency up to %0d",
                        retention, tkn_model_get_reg(int'(reg_addr("TKN_RR_SPLIT"))), env.chan.fail_pm,
                        env.chan.stream_err_pm, env.axi.w_ready_pm, env.axi.aw_ready_pm,
                        env.axi.b_latency_max));
      foreach (mix_rows_valid[d]) mix_rows_valid[d] = 0;
    endtask

    // One page per die, each on its own block group or on the group of the die's last page
    function void mix_wave(int wave);
      int dies[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      int policies[$];
      policies = '{POL_AUTO, POL_AUTO, POL_AUTO, POL_AUTO, POL_SOFT1, POL_SOFT2, POL_SOFT3, POL_AUTO};
      wave_pages.delete();
      dies.shuffle();
      policies.shuffle();
      for (int i = 0; i < 8; i++) begin
        tb_job job;
        int die = dies[i];
        int row;
        int mask = env.rng.chance(300) ? 8'hFF : int'(env.rng.below(255)) + 1;
        // Keep soft-policy pages to one or two codewords, since one soft decoder serves all dies
        if (policies[i] != POL_AUTO) mask = (1 << env.rng.below(8)) | (env.rng.chance(500) ? 1 << env.rng.below(8) : 0);
        if (mix_rows_valid[die] && env.rng.chance(500)) row = same_group_row(die, mix_rows[die], env.rng.range(1, 200));
        else row = tlc_fresh_row(die);
        mix_rows[die] = row;
        mix_rows_valid[die] = 1;
        job = tlc_read(die, row, int'(env.rng.below(3)), mask, policies[i]);
        set_lut(job, int'(env.rng.below(8)));
        wave_pages.push_back(job);
        post(job);
        tb_info($sformatf("job %0d: die %0d row 0x%0h type %0d mask 0x%02h policy %0d", job.id, die, row, job.ptype,
                          mask, policies[i]));
        if (env.rng.chance(250)) begin
          int hard_die = int'(env.rng.below(8));
          job = tlc_read(hard_die, tlc_fresh_row(hard_die), int'(env.rng.below(3)), int'(env.rng.below(255)) + 1,
                         POL_HARD);
          post(job);
        end
      end
      tb_info($sformatf("wave %0d posted", wave));
    endfunction

    // Wait until all but a few pages of a wave have completed
    task wait_wave(tb_job pages[$], int left, int timeout);
      int waited = 0;
      int open;
      do begin
        wait_cycles(100);
        waited += 100;
        open = 0;
        foreach (pages[i]) open += !job_done(pages[i]);
      end while (open > left && waited < timeout && error_count < error_limit);
    endtask

    function void report_mix();
      tb_info($sformatf("most pages in recovery at once %0d (STATUS read up to %0d contexts busy); %0d retry commits, %0d LLR commits, %0d flushes, %0d setting writes",
                        max_in_recovery, max_contexts_busy, retry_commits, llr_commits, flushes, setting_writes));
      tb_info($sformatf("changes landed on pages in the tracking step %0d, retry walk %0d, valley search %0d, soft sequence %0d",
                        landed_track, landed_walk, landed_valley, landed_soft));
      report_recovery();
    endfunction

    function void require_mix();
      require(max_in_recovery == 8, "eight pages in recovery at once");
      require(landed_walk > 0, "a table or setting change during a retry walk");
      require(landed_valley > 0, "a table or setting change during valley search");
      require(landed_soft > 0, "a table or setting change during a soft sequence");
    endfunction

    // Pages of every policy on all dies, with table, flush and setting changes during their steps
    task test_recovery_mix_tables();
      mix_setup();
      start_disturb(1500, 5000);
      for (int w = 0; w < 4; w++) begin
        mix_wave(w);
        wait_wave(wave_pages, 3, 1500000);
      end
      wait_done();
      stop_disturb();
      finish_checks();
      report_mix();
      require_mix();
      require(retry_commits >= 3 && llr_commits >= 1 && flushes >= 1, "commits, LLR commits and flushes during traffic");
    endtask

    // The same traffic while the completion ring is halted twice, with hard jobs whose responses are held
    task test_recovery_mix_ring();
      int writes_before;
      bit [31:0] tail_before;
      bit [31:0] value;
      mix_setup();
      start_disturb(2000, 6000);
      for (int w = 0; w < 4; w++) begin
        mix_wave(w);
        if (w == 1 || w == 3) begin
          int hold = env.rng.range(4000, 12000);
          int waited = 0;
          bit hit;
          while ((post_q.size() > 0 || pages_in_recovery() < 6) && waited < 300000) begin
            wait_cycles(16);
            waited += 16;
          end

          // Fail the next record write, whichever entry it is for
          tb_info($sformatf("halting the completion ring with %0d pages in recovery", pages_in_recovery()));
          env.axi.add_rule(1, cq_base, cq_base + 64'(16 * cq_entries), 0, 1);
          poll_reg("TKN_STATUS", tb_const("TKN_STATUS_CQ_HALTED"), tb_const("TKN_STATUS_CQ_HALTED"), 400000, hit);
          if (!hit) tb_error("completion ring did not halt after a record write error");
          consume_enable = 0;
          for (int i = 0; i < 10; i++) post(failing_hard(int'(env.rng.below(8)), 8'h01 << env.rng.below(8)));
          hold_cycles(500);
          writes_before = env.sb.cq_record_writes;
          reg_read("TKN_CQ_TAIL", tail_before);
          hold_cycles(hold);
          if (env.sb.cq_record_writes != writes_before)
            tb_error($sformatf("%0d records written while the completion ring was halted",
                               env.sb.cq_record_writes - writes_before));
          reg_expect("TKN_CQ_TAIL", tail_before);
          reg_read("TKN_STATUS", value);
          tb_info($sformatf("STATUS 0x%08h after %0d cycles halted, %0d pages in recovery, %0d of %0d records published",
                            value, hold, pages_in_recovery(), env.sb.records_done, env.sb.records_expected));
          resume_ring();
          consume_enable = 1;
        end
        wait_wave(wave_pages, 3, 1500000);
      end
      wait_done();
      stop_disturb();
      finish_checks();
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_CQ_HALTED"));
      report_mix();
      require_mix();
    endtask

    task run(string name);
      case (name)
        "top_recovery_mix_tables": test_recovery_mix_tables();
        "top_recovery_mix_ring": test_recovery_mix_ring();
        default: super.run(name);
      endcase
    endtask
  endclass

