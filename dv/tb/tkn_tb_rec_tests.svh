// Recovery ladder and tracking cache tests

  class tb_rec_tests extends tb_soft_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    function bit [31:0] rr_split(int retry_max, int probes, int step, bit track);
      return 32'(retry_max & 15) | (32'(probes & 7) << 8) | (32'(step & 255) << 16) | (32'(track) << 24);
    endfunction

    // Retry table with one common offset per entry, then committed
    task load_retry(int offsets[16]);
      for (int e = 0; e < 16; e++) begin
        bit [7:0] value = 8'(offsets[e]);
        reg_write("TKN_RETRY_LO", {value, value, value, value}, e);
        reg_write("TKN_RETRY_HI", {8'h00, value, value, value}, e);
      end
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_RETRY"));
    endtask

    // Every entry bad for a part that has lost charge, except the one given
    task retry_with_good(int good, int good_offset = -10);
      int offsets[16];
      for (int e = 0; e < 16; e++) offsets[e] = e == good ? good_offset : 6 + e;
      load_retry(offsets);
    endtask

    // One offset on every level that a page type uses, as a request carries it
    function bit [55:0] common_set(int offset, int ptype);
      bit [55:0] set = 0;
      bit [31:0] levels = tkn_model_get_reg(int'(reg_addr("TKN_PAGE_LEVELS")));
      for (int l = 0; l < 7; l++) if (levels[8*ptype+l]) set[8*l+:8] = 8'(offset);
      return set;
    endfunction

    function tb_job tlc_read(int die, int row, int ptype, int mask, int policy);
      return new_read(die, row, ptype, mask, policy);
    endfunction

    // Row in the same block group as another, programmed in the cell model
    function int same_group_row(int die, int row, int step);
      int other = (row & 32'hFF_0000) | ((row + step) & 32'h00_FFFF);
      tlc_row(die, other);
      return other;
    endfunction

    function int hard_reads_of(tb_job job);
      int count = 0;
      foreach (job.req_sense[i]) count += job.req_sense[i] == 0;
      return count;
    endfunction

    function void report_recovery();
      string text = "";
      for (int c = 0; c < 256; c++)
        if (env.sb.recovered_by_code[c] != 0) text = {text, $sformatf(" code %0d: %0d", c, env.sb.recovered_by_code[c])};
      tb_info($sformatf("recovered codewords by level code:%s", text == "" ? " none" : text));
      report_soft();
    endfunction

    // Recovery that succeeds at the tracking read
    task test_recovery_track();
      tb_job first;
      tb_job second;
      tb_job other;
      int row;
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(3);
      row = tlc_fresh_row(2);
      first = tlc_read(2, row, 1, 8'h0F, POL_AUTO);
      post(first);
      wait_done();
      require(env.sb.recovered_by_code[3] >= 1, "the first page recovered at retry entry 3");
      tb_info("a second page of the same die and block group");
      second = tlc_read(2, same_group_row(2, row, 5), 1, 8'hF0, POL_AUTO);
      post(second);
      other = tlc_read(3, tlc_fresh_row(3), 1, 8'h03, POL_AUTO);
      post(other);
      finish_checks();
      report_recovery();
      require(second.req_offsets.size() >= 2 && second.req_offsets[1] == common_set(-10, 1),
              "the second page's first re-read at the tracked set");
      require(env.sb.recovered_by_code[3] >= 5, "codewords of the second page recovered by the tracking read");
    endtask

    // Recovery that succeeds at retry entry k, with entries equal to a tried set skipped
    task test_recovery_retry();
      int goods[3] = '{0, 6, 13};
      setup(5, 8);
      tlc_drift(2.0);
      reg_write("TKN_RR_SPLIT", rr_split(15, 2, 4, 1));
      foreach (goods[i]) begin
        int offsets[16];
        tb_job job;
        for (int e = 0; e < 16; e++) offsets[e] = 6 + (e % 4) * 2;
        offsets[goods[i]] = -10;
        // Entry 1 equals the default set and entry 2 equals entry 0, so both are skipped
        if (goods[i] != 1) offsets[1] = 0;
        if (goods[i] > 2) offsets[2] = offsets[0];
        load_retry(offsets);
        job = tlc_read(4 + i, tlc_fresh_row(4 + i), i % 3, 8'h3C, POL_AUTO);
        post(job);
        wait_done();
        require(env.sb.recovered_by_code[goods[i]] >= 1,
                $sformatf("a codeword recovered at retry entry %0d", goods[i]));
      end
      finish_checks();
      report_recovery();
    endtask

    // Valley search on every page type
    task test_recovery_valley();
      int types[4] = '{0, 1, 2, 3};
      setup(5, 8);
      load_retry('{default: 8});
      foreach (types[i]) begin
        tb_job job;
        int row = fresh_row();
        if (types[i] == 3) begin
          tlc_drift(4.0);
          reg_write("TKN_RR_SPLIT", rr_split(2, 4, 16, 1));
          slc_page(i, row);
        end else begin
          tlc_drift(2.5);
          reg_write("TKN_RR_SPLIT", rr_split(2, 4, 8, 1));
          tlc_row(i, row);
        end
        job = tlc_read(i, row, types[i], 8'h0F, POL_AUTO);
        post(job);
        wait_done();
        tb_info($sformatf("page type %0d: %0d codewords recovered at the valley set", types[i],
                          env.sb.recovered_by_code[16]));
      end
      finish_checks();
      report_recovery();
      require(seen(ST_RECOVERED) >= 12, "at least 12 codewords recovered by valley search or after it");
      require(env.sb.recovered_by_code[16] >= 1, "a codeword recovered at the valley set");
    endtask

    // Program an SLC page in the cell model
    function void slc_page(int die, int row);
      shortint unsigned page_words[8*CW_WORDS];
      bit [31:0] key = page_key(die, row, 3);
      env.pages[key] = new;
      for (int k = 0; k < 8; k++) begin
        byte unsigned sector[SECTOR_BYTES];
        shortint unsigned words[CW_WORDS];
        tkn_model_make_sector(env.rng.next(), sector);
        tkn_model_encode(sector, row, k, words);
        for (int w = 0; w < CW_WORDS; w++) page_words[k*CW_WORDS+w] = words[w];
        env.pages[key].sector[k] = sector;
        env.pages[key].have_sector[k] = 1;
      end
      tkn_model_tlc_program(die, row, 3, page_words);
      env.pages[key].die = die;
      env.pages[key].row = row;
      env.pages[key].ptype = 3;
      env.pages[key].tlc = 1;
    endfunction

    // Recovery that needs the soft decode
    task test_recovery_soft();
      tb_job job;
      setup(5, 8);
      tlc_drift(2.0);
      reg_write("TKN_RR_SPLIT", rr_split(0, 2, 2, 0));
      for (int i = 0; i < 2; i++) begin
        job = tlc_read(i, tlc_fresh_row(i), 1, i == 0 ? 8'h0F : 8'h90, POL_AUTO);
        post(job);
      end
      finish_checks();
      report_recovery();
      require(env.sb.soft_ok_seen >= 4, "at least four codewords recovered by the soft decoder");
    endtask

    // A stale tracking entry: the walk does not repeat its set, and valley search still runs
    task test_recovery_stale_track();
      tb_job first;
      tb_job stale;
      int row;
      int repeats = 0;
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(5);
      row = tlc_fresh_row(1);
      first = tlc_read(1, row, 1, 8'h01, POL_AUTO);
      post(first);
      wait_done();
      require(env.sb.recovered_by_code[5] == 1, "the first page recovered at retry entry 5");
      tb_info("more charge loss makes the tracked set stale");
      tlc_drift(3.2);
      stale = tlc_read(1, same_group_row(1, row, 9), 1, 8'h03, POL_AUTO);
      post(stale);
      finish_checks();
      report_recovery();
      // The tracking read and the retry walk are requests 1 to 8
      for (int i = 2; i < 9 && i < stale.req_offsets.size(); i++)
        for (int j = 1; j < i; j++)
          if (stale.req_offsets[i] == stale.req_offsets[j]) repeats++;
      if (repeats != 0) tb_error($sformatf("%0d re-reads repeat a set tried before", repeats));
      require(stale.req_offsets.size() > 1 && stale.req_offsets[1] == common_set(-10, 1),
              "the stale tracking read at the set of retry entry 5");
      require(hard_reads_of(stale) == 16, "tracking, seven retry entries, six probes and the valley read");
    endtask

    // Two pages of one die in recovery at once, with different valley results
    task test_recovery_two_pages();
      tb_job pages[2];
      int types[2] = '{0, 2};
      setup(5, 8);
      tlc_drift(2.5);
      load_retry('{default: 8});
      reg_write("TKN_RR_SPLIT", rr_split(2, 4, 8, 1));
      foreach (pages[i]) begin
        pages[i] = tlc_read(3, tlc_fresh_row(3), types[i], 8'h33, POL_AUTO);
        post(pages[i]);
      end
      finish_checks();
      report_recovery();
      require(pages[0].req_cycle[pages[0].req_cycle.size() - 1] > pages[1].req_cycle[1] &&
              pages[1].req_cycle[pages[1].req_cycle.size() - 1] > pages[0].req_cycle[1],
              "the two pages in recovery at the same time");
      require(seen(ST_RECOVERED) >= 6, "codewords of both pages recovered in or after valley search");
    endtask

    // A retry-table commit during a walk, and a commit and a learned-set change during a soft sequence
    task test_recovery_commit();
      tb_job walk;
      tb_job soft_page;
      tb_job other;
      int offsets[16];
      longint unsigned soft_first;
      longint unsigned soft_last;
      longint unsigned other_final;
      int waited = 0;
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(-1);
      walk = tlc_read(2, tlc_fresh_row(2), 1, 8'h0F, POL_AUTO);
      post(walk);
      while (walk.req_cycle.size() < 3 && waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      tb_info("committing a retry table in the middle of the walk");
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[6] = -10;
      load_retry(offsets);
      wait_done();
      require(env.sb.recovered_by_code[6] >= 1, "a codeword recovered at the newly committed entry 6");

      tb_info("a commit and a learned-set change during a soft sequence");
      reg_write("TKN_RR_SPLIT", rr_split(0, 2, 2, 0));
      soft_page = tlc_read(4, tlc_fresh_row(4), 1, 8'h0F, POL_AUTO);
      post(soft_page);
      waited = 0;
      while (soft_reads_of(soft_page) == 0 && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      other = tlc_read(4, tlc_fresh_row(4), 0, 8'h01, POL_AUTO);
      post(other);
      wait_cycles(2000);
      offsets[6] = 12;
      offsets[9] = -12;
      load_retry(offsets);
      finish_checks();
      report_recovery();
      soft_first = 0;
      soft_last = 0;
      foreach (soft_page.req_sense[i]) begin
        if (soft_page.req_sense[i] == 1 && soft_first == 0) soft_first = soft_page.req_cycle[i];
        if (soft_page.req_sense[i] == 1) soft_last = soft_page.req_cycle[i];
      end
      other_final = 0;
      foreach (other.req_sense[i]) if (other.req_sense[i] == 0) other_final = other.req_cycle[i];
      require(other_final > soft_first && other_final < soft_last,
              "the other page's valley read, which writes the learned set, fell inside the soft sequence");
    endtask

    // FAIL responses on re-reads: one repeated, two that move the ladder on, one on a soft centre
    task test_recovery_read_fail();
      tb_job job;
      tb_job centre;
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(4);
      reg_write("TKN_RR_SPLIT", rr_split(8, 2, 4, 0));
      job = tlc_read(0, tlc_fresh_row(0), 1, 8'h0F, POL_AUTO);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, -1, F_FAIL);
      env.chan.add_fault(job.die, job.row, job.ptype, 4, -1, F_FAIL);
      env.chan.add_fault(job.die, job.row, job.ptype, 5, -1, F_FAIL);
      post(job);
      wait_done();
      require(job.req_offsets.size() > 5 && job.req_offsets[1] == job.req_offsets[2],
              "the failed re-read repeated at the same set");
      require(job.req_offsets[3] == job.req_offsets[4], "the second failed re-read repeated once");
      require(job.req_offsets[5] != job.req_offsets[4], "the ladder moved on after the second FAIL");
      tb_info("FAIL on the centre read of a soft sequence in recovery");
      reg_write("TKN_RR_SPLIT", rr_split(0, 2, 2, 0));
      centre = tlc_read(1, tlc_fresh_row(1), 1, 8'h01, POL_AUTO);
      env.chan.add_fault(centre.die, centre.row, centre.ptype, 1 + 7 + 1, -1, F_FAIL);
      post(centre);
      finish_checks();
      report_recovery();
      require(env.sb.cnt_read_fail == 4, "four FAIL responses");
      require(centre.cw[0].last_status == ST_UNCORR || centre.cw[0].last_status == ST_CRC,
              "the codeword whose soft centre read failed did not recover");
    endtask

    // Reads of a codeword up to 1 + 16 + 7 under settings that would need more
    task test_recovery_caps();
      tb_job job;
      int most = 0;
      setup(5, 8);
      tlc_drift(2.6);
      retry_with_good(-1);
      reg_write("TKN_RR_SPLIT", rr_split(15, 4, 3, 1));
      for (int i = 0; i < 3; i++) begin
        job = tlc_read(i, tlc_fresh_row(i), 1, 8'h03, POL_AUTO);
        if (i == 0) env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
        if (i == 1) env.chan.add_fault(job.die, job.row, job.ptype, 1, 1, F_SHORT);
        post(job);
      end
      finish_checks();
      report_recovery();
      foreach (env.sb.jobs[j])
        for (int k = 0; k < 8; k++)
          if (env.sb.jobs[j].cw[k] != null && env.sb.jobs[j].cw[k].reads > most) most = env.sb.jobs[j].cw[k].reads;
      tb_info($sformatf("most reads of one codeword: %0d", most));
      require(most >= 22, "a codeword read close to the cap of 24");
    endtask

    // A codeword in recovery while later codewords and the next jobs finish
    task test_recovery_order();
      tb_job slow;
      tb_job later[3];
      setup(5, 8);
      slow = new_read(0, fresh_row(), 1, 8'hFF, POL_AUTO);
      cw_noisy(slow, 0, 1.4e-2);
      for (int k = 1; k < 8; k++) cw_noisy(slow, k, 5e-4);
      post(slow);
      foreach (later[i]) begin
        later[i] = new_read(1 + i, fresh_row(), i % 3, 8'h0F, i == 1 ? POL_AUTO : POL_HARD);
        page_noisy(later[i], 1e-3);
        post(later[i]);
      end
      finish_checks();
      report_recovery();
      require(later[2].cw[3].record_cycle < slow.cw[0].record_cycle,
              "later jobs' records written before the recovering codeword's record");
      require(slow.cw[7].record_cycle < slow.cw[0].record_cycle,
              "later codewords of the page written before the recovering codeword");
    endtask

    // All eight recovery contexts busy while more pages fail
    task test_recovery_contexts_busy();
      tb_job job;
      bit [31:0] status;
      int busy;
      int most = 0;
      setup(5, 8);
      env.chan.latency_min = 100;
      env.chan.latency_max = 400;
      for (int p = 0; p < 12; p++) begin
        job = new_read(p % 8, fresh_row(), p % 3, 8'h03, POL_AUTO);
        cw_noisy(job, 0, 1.4e-2);
        cw_noisy(job, 1, p % 2 == 0 ? 0.0 : 1.4e-2);
        post(job);
      end
      while (env.sb.outstanding() > 0 && error_count < error_limit) begin
        wait_cycles(200);
        last_progress = cycle;
        reg_read("TKN_STATUS", status);
        busy = int'((status & tb_const("TKN_STATUS_RCTX_MASK")) >> tb_const("TKN_STATUS_RCTX_SHIFT"));
        if (busy > 8) tb_error($sformatf("STATUS shows %0d recovery contexts busy", busy));
        if (busy > most) most = busy;
      end
      finish_checks();
      report_recovery();
      tb_info($sformatf("at most %0d recovery contexts busy", most));
      require(most == 8, "all eight recovery contexts busy");
    endtask

    // All-erased pages under auto
    task test_recovery_erased();
      tb_job job;
      int zeros[8] = '{0, 0, 5, 64, 127, 128, 129, 300};
      setup(5, 8);
      job = new_read(0, fresh_row(), 1, 8'hFF, POL_AUTO);
      for (int k = 0; k < 8; k++) cw_erased(job, k, 0);
      post(job);
      job = new_read(1, fresh_row(), 2, 8'hFF, POL_AUTO);
      foreach (zeros[k]) cw_erased(job, k, zeros[k]);
      post(job);
      finish_checks();
      report_recovery();
      require(seen(ST_ERASED) >= 8 + 6, "at least 14 erased codewords");
    endtask

    // Decodes to a valid wrong codeword during recovery, caught by the CRC
    task test_recovery_wrong_codeword();
      tb_job job;
      setup(5, 8);
      job = new_read(0, fresh_row(), 1, 8'h0F, POL_AUTO);
      cw_noisy(job, 0, 0.0, 1);
      cw_noisy(job, 1, 1e-3, 1);
      cw_noisy(job, 2, 6e-3, 1);
      cw_noisy(job, 3, 1e-3);
      post(job);
      finish_checks();
      report_recovery();
      require(seen(ST_CRC) >= 2, "at least two CRC mismatches at the end of recovery");
    endtask

    // Tracking sweeps under traffic, with lookups and updates meeting on one entry
    task test_rlt_sweeps();
      tb_job job;
      int row;
      bit hit;
      setup(6, 9);
      tlc_drift(2.0);
      retry_with_good(2);
      row = tlc_fresh_row(0);
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 4; i++) begin
          job = tlc_read(0, same_group_row(0, row, 16 * round + i + 1), 1, 8'h03, POL_AUTO);
          post(job);
          wait_cycles(int'(env.rng.range(500, 6000)));
          case ((round + i) % 3)
            0: reg_write("TKN_RLT_FLUSH", 0);
            1: reg_write("TKN_RLT_AGE_NOW", 1);
            default: load_retry('{2: -10, default: 8});
          endcase
        end
      end
      wait_done();
      tb_info("flush of an idle cache, then a page on the flushed die");
      reg_write("TKN_RLT_FLUSH", 0);
      poll_reg("TKN_RLT_FLUSH", tb_const("TKN_RLT_FLUSH_BUSY"), 0, 20000, hit);
      if (!hit) tb_error("RLT_FLUSH stayed busy");
      wait_cycles(5000);
      job = tlc_read(0, same_group_row(0, row, 200), 1, 8'h01, POL_AUTO);
      post(job);
      wait_done();
      tb_info("periodic aging");
      reg_write("TKN_RLT_AGE", 3000);
      for (int i = 0; i < 3; i++) begin
        job = tlc_read(0, same_group_row(0, row, 300 + i), 1, 8'h01, POL_AUTO);
        post(job);
        wait_cycles(2500);
      end
      reg_write("TKN_RLT_AGE", 0);
      finish_checks();
      report_recovery();
      require(job.req_cycle.size() >= 2, "pages recovered under sweeps");
    endtask

    // Reset while pages are in recovery, with an access in the first cycle after it
    task test_recovery_reset();
      tb_job job;
      int waited = 0;
      bit any;
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(7);
      for (int i = 0; i < 6; i++) begin
        job = tlc_read(i, tlc_fresh_row(i), i % 3, 8'h0F, POL_AUTO);
        post(job);
      end
      do begin
        @(posedge vif.clk);
        waited++;
        any = 0;
        foreach (env.sb.jobs[j]) any |= tkn_rec_in_recovery(env.sb.jobs[j].id) != 0;
      end while (!any && waited < 400000);
      require(any, "a page in recovery before the reset");
      wait_cycles(3000);
      stop_host();
      tb_info("reset with pages in recovery");
      reset_with_access();
      after_reset();
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(7);
      for (int i = 0; i < 3; i++) begin
        job = tlc_read(i, tlc_fresh_row(i), 1, 8'h03, POL_AUTO);
        post(job);
      end
      finish_checks();
      report_recovery();
      require(env.sb.recovered_by_code[7] >= 2, "recovery after the reset");
    endtask

    // Random policies, settings and drift on fixed seeds
    task test_recovery_random();
      tb_job job;
      int jobs = 16;
      real retention = 1.0 + 0.1 * real'(env.rng.below(16));
      setup(6, 9);
      load_luts();
      tlc_drift(retention, real'(env.rng.below(80)));
      reg_write("TKN_RR_SPLIT", rr_split(env.rng.range(0, 10), env.rng.chance(500) ? 4 : 2,
                                         env.rng.range(2, 10), env.rng.chance(700)));
      reg_write("TKN_SOFT_DELTA", {8'h00, 8'(env.rng.range(6, 12)), 8'(env.rng.range(3, 5)), 8'(env.rng.range(1, 2))});
      env.chan.fail_pm = env.rng.range(0, 30);
      env.chan.stream_err_pm = env.rng.range(0, 20);
      env.chan.gap_pm = env.rng.range(0, 80);
      env.axi.w_ready_pm = env.rng.range(400, 1000);
      env.axi.b_latency_max = env.rng.range(1, 60);
      tb_info($sformatf("retention %0.1f, RR_SPLIT 0x%08h, FAIL %0d, stream errors %0d", retention,
                        tkn_model_get_reg(int'(reg_addr("TKN_RR_SPLIT"))), env.chan.fail_pm, env.chan.stream_err_pm));
      for (int i = 0; i < jobs; i++) begin
        int die = int'(env.rng.below(8));
        int policy = env.rng.chance(500) ? POL_AUTO : env.rng.chance(400) ? POL_HARD :
            POL_SOFT1 + int'(env.rng.below(3));
        int mask = env.rng.chance(300) ? 8'hFF : int'(env.rng.below(255)) + 1;
        job = tlc_read(die, tlc_fresh_row(die), int'(env.rng.below(3)), mask, policy);
        set_lut(job, int'(env.rng.below(8)));
        post(job);
        if (env.rng.chance(150)) tlc_drift(retention + 0.1 * real'(env.rng.below(6)));
      end
      finish_checks();
      report_recovery();
    endtask

    // Builds without the tracking cache
    task test_rlt0_ladder();
      tb_job first;
      tb_job second;
      int row;
      if (has_rlt != 0) tb_error("top_rlt0_ladder needs the TKN_RLT=0 build");
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(3);
      row = tlc_fresh_row(2);
      first = tlc_read(2, row, 1, 8'h0F, POL_AUTO);
      post(first);
      wait_done();
      second = tlc_read(2, same_group_row(2, row, 3), 1, 8'h0F, POL_AUTO);
      post(second);
      finish_checks();
      report_recovery();
      require(second.req_offsets.size() >= 5 && second.req_offsets[1] == common_set(6, 1),
              "no tracking read after a success on the same block group");
      require(env.sb.recovered_by_code[3] >= 6, "both pages recovered by the retry walk");
    endtask

    task test_rlt0_regs();
      bit [31:0] value;
      if (has_rlt != 0) tb_error("top_rlt0_regs needs the TKN_RLT=0 build");
      check_reset_values();
      reg_write("TKN_RLT_CFG", 5);
      reg_expect("TKN_RLT_CFG", 5);
      reg_write("TKN_RLT_AGE", 1000);
      reg_expect("TKN_RLT_AGE", 1000);
      for (int d = 0; d < 8; d++) begin
        reg_write("TKN_RLT_FLUSH", d);
        reg_read("TKN_RLT_FLUSH", value);
        if (value[31]) tb_error("RLT_FLUSH busy in a build without the tracking cache");
      end
      reg_write("TKN_RLT_AGE_NOW", 1);
      reg_expect("TKN_RLT_AGE_NOW", 0);
      reg_write("TKN_RLT_AGE", 0);
      reg_write("TKN_RLT_CFG", tb_const("TKN_RLT_CFG_RESET"));
      setup(5, 8);
      tlc_drift(2.0);
      retry_with_good(1);
      for (int i = 0; i < 3; i++) begin
        tb_job job = tlc_read(i, tlc_fresh_row(i), i, 8'h05, POL_AUTO);
        post(job);
        reg_write("TKN_RLT_FLUSH", i);
      end
      finish_checks();
      report_recovery();
    endtask

    // Builds without the soft decoder
    task test_soft0_ladder();
      tb_job job;
      if (has_soft != 0) tb_error("top_soft0_ladder needs the TKN_SOFT=0 build");
      setup(5, 8);
      tlc_drift(2.5);
      load_retry('{default: 8});
      reg_write("TKN_RR_SPLIT", rr_split(2, 4, 8, 1));
      for (int i = 0; i < 3; i++) begin
        job = tlc_read(i, tlc_fresh_row(i), i, 8'h0F, POL_AUTO);
        post(job);
      end
      job = new_read(3, fresh_row(), 1, 8'h03, POL_AUTO);
      cw_noisy(job, 0, 1.4e-2);
      cw_noisy(job, 1, 1e-3);
      post(job);
      finish_checks();
      report_recovery();
      require(env.sb.soft_seen == 0, "no soft decode in this build");
      require(env.sb.recovered_by_code[16] >= 4, "codewords recovered at the valley set");
      require(job.cw[0].last_status == ST_UNCORR, "a codeword that fails every hard step ends uncorrectable");
    endtask

    task test_soft0_policies();
      tb_job job;
      if (has_soft != 0) tb_error("top_soft0_policies needs the TKN_SOFT=0 build");
      setup(5, 8);
      for (int i = 0; i < 9; i++) begin
        job = new_read(i % 8, fresh_row(), i % 4, 8'h01 << i % 8 | 8'h80 >> (i % 3), POL_SOFT1 + i % 3);
        set_lut(job, i % 8);
        post(job);
        job = new_read((i + 3) % 8, fresh_row(), i % 3, 8'hFF, i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, 1e-3 * real'(i % 3));
        post(job);
      end
      finish_checks();
      require(env.sb.flags_seen[3] >= 9, "soft policy codewords completed with the unsupported flag");
      require(seen(ST_UNCORR, 0) >= 9, "unsupported codewords with ITERS 0");
    endtask

    task test_soft0_regs();
      bit [31:0] build;
      if (has_soft != 0) tb_error("top_soft0_regs needs the TKN_SOFT=0 build");
      check_reset_values();
      reg_read("TKN_BUILD", build);
      if (build[0]) tb_error("BUILD.SOFT set in the TKN_SOFT=0 build");
      load_luts();
      reg_write("TKN_SOFT_DELTA", 32'h0010_0804);
      reg_expect("TKN_SOFT_DELTA", 32'h0010_0804);
      reg_write("TKN_STATS_CLEAR", 3);
      setup(5, 8);
      for (int i = 0; i < 2; i++) begin
        tb_job job = new_read(i, fresh_row(), 1, 8'hFF, POL_AUTO);
        page_noisy(job, 2e-3);
        post(job);
      end
      finish_checks();
      for (int b = 0; b < 8; b++) begin
        reg_expect("TKN_BIN_BITS", 0, b);
        reg_expect("TKN_BIN_FLIPS", 0, b);
      end
      reg_expect("TKN_CNT_SOFT_DECODES", 0);
      reg_expect("TKN_CNT_SOFT_ITERS", 0);
    endtask

    task run(string name);
      case (name)
        "top_recovery_track": test_recovery_track();
        "top_recovery_retry": test_recovery_retry();
        "top_recovery_valley": test_recovery_valley();
        "top_recovery_soft": test_recovery_soft();
        "top_recovery_stale_track": test_recovery_stale_track();
        "top_recovery_two_pages": test_recovery_two_pages();
        "top_recovery_commit": test_recovery_commit();
        "top_recovery_read_fail": test_recovery_read_fail();
        "top_recovery_caps": test_recovery_caps();
        "top_recovery_order": test_recovery_order();
        "top_recovery_contexts_busy": test_recovery_contexts_busy();
        "top_recovery_erased": test_recovery_erased();
        "top_recovery_wrong_codeword": test_recovery_wrong_codeword();
        "top_rlt_sweeps": test_rlt_sweeps();
        "top_recovery_reset": test_recovery_reset();
        "top_recovery_random": test_recovery_random();
        "top_rlt0_ladder": test_rlt0_ladder();
        "top_rlt0_regs": test_rlt0_regs();
        "top_soft0_ladder": test_soft0_ladder();
        "top_soft0_policies": test_soft0_policies();
        "top_soft0_regs": test_soft0_regs();
        default: super.run(name);
      endcase
    endtask
  endclass
