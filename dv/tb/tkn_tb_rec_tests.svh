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
      begin
        tb_job job;
        bit [55:0] entry3 = common_set(-10, 0);
        tb_info("RETRY_MAX 3 with entry 1 skipped: entry 3 is past the walk");
        load_retry('{0: 10, 1: 10, 2: 12, 3: -10, default: 20});
        set_split(rr_split(3, 2, 4, 0));
        job = image_page(7, fresh_row(), 0, 8'h01, POL_AUTO, 2.6e-2);
        serve_at(job, 0, entry3, noisy_image(job, 0, 1e-3));
        post(job);
        finish_checks();
        require(job.req_offsets.size() > 3 && job.req_offsets[1] == common_set(10, 0) &&
                job.req_offsets[2] == common_set(12, 0), "retry reads at entries 0 and 2");
        require(request_at(job, entry3) < 0, "entry 3 not read, the skipped entry 1 counted toward RETRY_MAX");
      end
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
      foreach (env.sb.jobs[j]) begin
        tb_job page = env.sb.jobs[j];
        int last = -1;
        foreach (page.req_sense[r]) begin
          if (page.req_sense[r] != 1) continue;
          if ($clog2(page.req_mask[r]) < last)
            tb_error($sformatf("job %0d: soft sequence of codeword %0d after codeword %0d", page.id,
                               $clog2(page.req_mask[r]), last));
          last = $clog2(page.req_mask[r]);
        end
      end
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
      begin
        bit [31:0] lo;
        bit [31:0] hi;
        reg_read("TKN_LEARNED_LO", lo, 3);
        reg_read("TKN_LEARNED_HI", hi, 3);
        require(lo[15:8] == 0 && lo[31:24] == 0 && hi[15:8] == 0,
                "levels 2, 4 and 6, which neither page type uses, never written to the learned set");
      end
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
      commit_in_flight();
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
      tb_job middle;
      tb_job walk;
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
      for (int e = 0; e < 16; e++)
        if (job.req_offsets[5] == common_set(e == 4 ? -10 : 6 + e, 1))
          tb_error($sformatf("read 5 at retry entry %0d: the second FAIL of a retry read must end the walk", e));
      require(request_at(job, common_set(-10, 1)) < 0, "retry entry 4 never read after the walk ended");
      tb_info("FAIL on the centre read of a soft sequence in recovery");
      reg_write("TKN_RR_SPLIT", rr_split(0, 2, 2, 0));
      centre = tlc_read(1, tlc_fresh_row(1), 1, 8'h01, POL_AUTO);
      env.chan.add_fault(centre.die, centre.row, centre.ptype, 1 + 7 + 1, -1, F_FAIL);
      post(centre);
      tb_info("FAIL on the second offset read of a soft sequence in recovery");
      middle = image_page(2, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(middle.die, middle.row, middle.ptype, 1 + 7 + 3, -1, F_FAIL);
      post(middle);
      wait_done();
      tb_info("stream errors on a retry read and on its repeat: the walk goes on to the next entry");
      set_split(rr_split(3, 2, 4, 0));
      walk = image_page(3, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      for (int r = 2; r <= 3; r++) env.chan.add_fault(walk.die, walk.row, walk.ptype, r, 0, F_SHORT);
      post(walk);
      finish_checks();
      report_recovery();
      require(soft_reads_of(middle) == 3, "the soft reads ended at the FAIL, the decoder ran on two merged reads");
      require(env.sb.cnt_read_fail == 5, "five FAIL responses");
      require(centre.cw[0].last_status == ST_UNCORR || centre.cw[0].last_status == ST_CRC,
              "the codeword whose soft centre read failed did not recover");
      require(walk.req_offsets.size() > 3 && walk.req_offsets[1] == common_set(6, 1) &&
              walk.req_offsets[2] == common_set(6, 1) && walk.req_offsets[3] == common_set(7, 1),
              "retry entry 0 repeated once after its stream error, then entry 1");
    endtask

    // Reads of a codeword up to 1 + 16 + 7 under settings that would need more
    task test_recovery_caps();
      tb_job job;
      int most = 0;
      setup(5, 8);
      caps_room();
      tb_info("three pages under settings that would need more reads than the caps");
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

      // Wait for the host process to hand the jobs to the scoreboard
      while (env.sb.outstanding() == 0 && error_count < error_limit) wait_cycles(1);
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
      wait_done();
      rlt_same_entry();
      finish_checks();
      report_recovery();
      require(job.req_cycle.size() >= 2, "pages recovered under sweeps");
    endtask

    // A lookup and an update of one written entry taken in the same cycle. Flushes
    // of a die without traffic hold off both, because the cache holds off requests
    // of the other dies during a flush, so they meet when the flushes stop.
    task rlt_same_entry();
      tb_job seed;
      tb_job first;
      tb_job second;
      int offsets[16];
      int row = fresh_row();
      int meets;
      int waited = 0;
      bit [55:0] entry0;
      bit [55:0] entry2;
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[2] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 1));
      entry0 = common_set(offsets[0], 1);
      entry2 = common_set(offsets[2], 1);
      tb_info("a page of die 1 writes its tracking entry with retry entry 2");
      seed = image_page(1, row, 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(seed, 0, entry2, noisy_image(seed, 0, 1e-3));
      post(seed);
      wait_done();
      require(seed.cw[0].last_status == ST_RECOVERED, "the first page recovered at retry entry 2");

      tb_info("update to retry entry 0 and a lookup of the same entry held off by flushes of die 6");
      meets = tkn_rlt_chk_pkg::same_entry_meets;
      first = image_page(1, group_row(row, 1), 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(first, 0, entry0, noisy_image(first, 0, 1e-3));
      second = image_page(1, group_row(row, 2), 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(second, 0, entry2, noisy_image(second, 0, 1e-3));
      post(first);
      wait_requests(first, 2);
      post(second);
      // Tell the recovery model when the two meet, so that it expects the old entry
      fork
        begin
          wait (tkn_rlt_chk_pkg::same_entry_meets > meets);
          tb_info("the second page's lookup met the first page's update");
          tkn_rec_rlt_met(second.die, second.row);
        end
      join_none
      while (!tkn_rlt_chk_pkg::both_held && waited < 60000) begin
        reg_write("TKN_RLT_FLUSH", 6);
        wait_cycles(8);
        waited += 12;
      end
      wait_done();
      tb_info($sformatf("%0d lookups met an update of their entry in one cycle",
                        tkn_rlt_chk_pkg::same_entry_meets - meets));
      require(tkn_rlt_chk_pkg::same_entry_meets > meets,
              "a lookup and an update of one entry taken in one cycle");
      require(first.req_offsets.size() == 3 && first.req_offsets[1] == entry2 && first.req_offsets[2] == entry0,
              "the updating page read the tracked entry 2, then recovered at retry entry 0");
      require(second.req_offsets.size() > 1 && second.req_offsets[1] == entry2,
              "the lookup that met the update returned the old entry, retry entry 2");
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

    // Settings written well before the next page starts, so that no step can have latched the old ones
    task set_split(bit [31:0] value);
      reg_write("TKN_RR_SPLIT", value);
      wait_cycles(100);
    endtask

    // Offset set with one level changed (levels 1 to 7)
    function bit [55:0] lv(int level, int value, bit [55:0] base = 0);
      bit [55:0] set = base;
      set[8*(level-1)+:8] = 8'(value);
      return set;
    endfunction

    function int level_of(bit [55:0] set, int level);
      return int'($signed(set[8*(level-1)+:8]));
    endfunction

    // Row of the same block group that no test has used
    function int group_row(int row, int step);
      return (row & 32'hFF_0000) | ((row + step) & 32'h00_FFFF);
    endfunction

    // Image of a codeword's own sector through a binary symmetric channel
    function tb_image noisy_image(tb_job job, int index, real rber);
      tb_image image = new;
      shortint unsigned words[CW_WORDS];
      tkn_model_encode(job.cw[index].sector, job.row, index, words);
      if (rber > 0.0) void'(tkn_model_bsc(env.rng.next(), rber, words));
      image.words = words;
      return image;
    endfunction

    // Serve an image when the codeword is read at exactly this offset set
    function void serve_at(tb_job job, int index, bit [55:0] offsets, tb_image image);
      env.pages[page_key(job.die, job.row, job.ptype)].at_offsets[{3'(index), offsets}] = image;
    endfunction

    function int ones_of(tb_image image);
      int count = 0;
      foreach (image.words[i]) count += $countones(image.words[i]);
      return count;
    endfunction

    // Copy of an image whose raw ones count differs by delta
    function tb_image ones_shifted(tb_image from, int delta);
      tb_image image = new;
      int done = 0;
      int want = delta < 0 ? -delta : delta;
      image.words = from.words;
      while (done < want) begin
        int position = env.rng.range(0, CW_BITS - 1);
        if (image.words[position/16][position%16] == (delta < 0)) begin
          flip_bit(image, position);
          done++;
        end
      end
      return image;
    endfunction

    // Image page whose codewords fail every read unless an offset set serves another image
    function tb_job image_page(int die, int row, int ptype, int mask, int policy, real rber);
      tb_job job = new_read(die, row, ptype, mask, policy);
      for (int k = 0; k < 8; k++) if (mask[k]) cw_noisy(job, k, rber);
      return job;
    endfunction

    function int hard_after(tb_job job, int index);
      int count = 0;
      for (int i = index + 1; i < job.req_sense.size(); i++) count += job.req_sense[i] == 0;
      return count;
    endfunction

    function int request_at(tb_job job, bit [55:0] offsets, int sense = 0);
      foreach (job.req_offsets[i]) if (job.req_sense[i] == sense && job.req_offsets[i] == offsets) return i;
      return -1;
    endfunction

    task wait_requests(tb_job job, int count, int timeout = 400000);
      int waited = 0;
      while (job.req_cycle.size() < count && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (job.req_cycle.size() < count)
        tb_error($sformatf("job %0d made %0d requests, waited for %0d", job.id, job.req_cycle.size(), count));
    endtask

    task expect_learned(int die, bit [55:0] set, string what);
      bit [31:0] lo;
      bit [31:0] hi;
      reg_read("TKN_LEARNED_LO", lo, die);
      reg_read("TKN_LEARNED_HI", hi, die);
      if ({hi[23:0], lo} != set)
        tb_error($sformatf("LEARNED[%0d] is 0x%014h, expected 0x%014h: %s", die, {hi[23:0], lo}, set, what));
    endtask

    // The pilot succeeds on a probe: no further probe, no final read, the probe's offsets learned, code 16
    task test_recovery_pilot_success();
      tb_job pages[2];
      tb_job tracked;
      int types[2] = '{0, 2};
      int masks[2] = '{8'h03, 8'h1C};
      int pilots[2] = '{0, 2};
      int first_level[2] = '{1, 3};
      int second_level[2] = '{5, 7};
      bit [55:0] entry0 = common_set(-2, 0);
      setup(5, 8);
      set_split(rr_split(0, 2, 4, 0));
      foreach (pages[i]) begin
        pages[i] = image_page(1 + i, fresh_row(), types[i], masks[i], POL_AUTO, 1.4e-2);
        serve_at(pages[i], pilots[i], lv(first_level[i], 4), noisy_image(pages[i], pilots[i], 1e-3));
        post(pages[i]);
      end
      wait_done();
      foreach (pages[i])
        expect_learned(1 + i, lv(first_level[i], 4), "the pilot's probe learned, and no valley result");
      tb_info("a page of the first pilot's group with TRACK_EN set");
      set_split(rr_split(1, 2, 4, 1));
      tracked = image_page(1, group_row(pages[0].row, 3), 0, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(tracked, 0, entry0, noisy_image(tracked, 0, 1e-3));
      post(tracked);
      finish_checks();
      report_recovery();
      foreach (pages[i]) begin
        int success = request_at(pages[i], lv(first_level[i], 4));
        int others = $countones(masks[i]) - 1;
        require(pages[i].cw[pilots[i]].last_status == ST_RECOVERED, "the pilot recovered at a probe");
        require(success > 0 && hard_after(pages[i], success) == 0,
                "no probe and no final read after the pilot's success");
        foreach (pages[i].req_offsets[r])
          if (pages[i].req_sense[r] == 0 && level_of(pages[i].req_offsets[r], second_level[i]) != 0)
            tb_error($sformatf("page %0d: request %0d probes level %0d after the pilot succeeded", i, r,
                               second_level[i]));
        require(soft_reads_of(pages[i]) == 7 * others, "the other codewords went on to the soft step");
      end
      require(env.sb.recovered_by_code[16] == 2, "both pilots recovered with LEVEL_CODE 16");
      require(tracked.req_offsets.size() == 3 && tracked.req_offsets[1] == lv(1, 4) &&
              tracked.req_offsets[2] == entry0,
              "tracking read at code 16, the pilot's learned probe set, then retry entry 0");
    endtask

    // The valley base is the pilot's best read with the ones count of that read
    task test_recovery_valley_base();
      tb_job job;
      tb_image base_image;
      bit [55:0] e0 = lv(5, -6, lv(1, -6));
      bit [55:0] e1 = lv(5, 6, lv(1, 6));
      int first_probe;
      setup(5, 8);
      load_retry('{0: -6, 1: 6, default: 20});
      set_split(rr_split(2, 2, 4, 0));
      job = image_page(2, fresh_row(), 0, 8'h03, POL_AUTO, 2.6e-2);
      // The pilot's best read is entry 0, while the page's best read is entry 1 of codeword 1
      base_image = noisy_image(job, 0, 1.7e-2);
      serve_at(job, 0, e0, base_image);
      serve_at(job, 0, e1, ones_shifted(noisy_image(job, 0, 2.2e-2), 600));
      serve_at(job, 1, e0, noisy_image(job, 1, 2.4e-2));
      serve_at(job, 1, e1, noisy_image(job, 1, 1.3e-2));
      // Level 1 differences of 30 below and 100 above the stored base count: the lower interval
      serve_at(job, 0, lv(1, -10, e0), ones_shifted(base_image, -30));
      serve_at(job, 0, lv(1, -2, e0), ones_shifted(base_image, 100));
      tb_info($sformatf("pilot ones: base %0d, entry 1 %0d", ones_of(base_image),
                        ones_of(env.pages[page_key(job.die, job.row, job.ptype)].at_offsets[{3'd0, e1}])));
      post(job);
      finish_checks();
      report_recovery();
      first_probe = job.req_offsets.size() > 4 ? 3 : 0;
      require(job.req_offsets[first_probe] == lv(1, -10, e0) && job.req_offsets[first_probe + 1] == lv(1, -2, e0),
              "the probes go up from entry 0's set, the pilot's best");
      // Level 1: -10 + 4/2; level 5: a tie of the default reads takes the lower interval, -10 + 2
      expect_learned(2, lv(5, -8, lv(1, -8)), "valley result from the stored base ones count");
    endtask

    // The retry walk keeps room for valley search after a first-step repeat and with four probes
    task caps_room();
      tb_job track;
      tb_job pages[3];
      int types[3] = '{1, 1, 0};
      int probes[3] = '{2, 4, 4};
      int repeat_first[3] = '{1, 0, 1};
      int walk[3] = '{7, 2, 5};
      int offsets[16];
      int row = fresh_row();
      bit [55:0] entry12;
      tb_info("a tracking entry that names retry entry 12");
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[12] = -10;
      load_retry(offsets);
      set_split(rr_split(15, 2, 4, 1));
      track = image_page(5, row, 3, 8'h01, POL_AUTO, 1.4e-2);
      entry12 = common_set(-10, 3);
      serve_at(track, 0, entry12, noisy_image(track, 0, 1e-3));
      post(track);
      wait_done();
      require(track.cw[0].last_status == ST_RECOVERED, "the SLC page recovered at retry entry 12");
      foreach (pages[i]) begin
        int retries = 0;
        set_split(rr_split(8, probes[i], 4, 1));
        pages[i] = image_page(5, group_row(row, 7 + i), types[i], 8'h01, POL_AUTO, 1.4e-2);
        if (repeat_first[i]) env.chan.add_fault(pages[i].die, pages[i].row, pages[i].ptype, 1, -1, F_FAIL);
        tb_info($sformatf("page type %0d, %0d probes%s", types[i], probes[i],
                          repeat_first[i] ? ", first read repeated" : ""));
        post(pages[i]);
        wait_done();
        foreach (pages[i].req_offsets[r])
          for (int e = 0; e < 8; e++)
            if (pages[i].req_sense[r] == 0 && pages[i].req_offsets[r] == common_set(offsets[e], types[i])) retries++;
        tb_info($sformatf("%0d hard reads, %0d retry reads", hard_reads_of(pages[i]), retries));
        require(retries == walk[i], $sformatf("the walk stopped after %0d retry reads", walk[i]));
        require(hard_reads_of(pages[i]) == 17, "the first read and all 16 hard re-reads, valley search included");
      end
    endtask

    // Both probes of a level fail, a pilot not delivered intact, saturation and STEP / 2 rounding
    task test_recovery_valley_fail();
      tb_job first;
      tb_job second;
      tb_image base_image;
      tb_image default_image;
      bit [55:0] e0 = lv(5, 100, lv(1, 100));
      setup(5, 8);
      load_retry('{0: 100, default: 20});
      set_split(rr_split(1, 2, 200, 0));
      first = image_page(3, fresh_row(), 0, 8'h01, POL_AUTO, 2.2e-2);
      base_image = noisy_image(first, 0, 1.3e-2);
      serve_at(first, 0, e0, base_image);
      serve_at(first, 0, lv(1, -100, e0), ones_shifted(base_image, -300));
      serve_at(first, 0, lv(1, 127, e0), ones_shifted(base_image, 10));
      env.chan.add_fault(first.die, first.row, first.ptype, 5, -1, F_FAIL);
      env.chan.add_fault(first.die, first.row, first.ptype, 6, -1, F_FAIL);
      post(first);
      wait_done();
      require(first.req_offsets.size() > 6 && first.req_offsets[6] == lv(5, 100, lv(1, 127)),
              "final read at level 1 saturated to +127 and level 5 kept at its base after two FAILs");
      expect_learned(3, lv(5, 100, lv(1, 127)), "saturated level 1, level 5 kept");

      tb_info("pilot not delivered on one probe of a level and FAIL on the other");
      set_split(rr_split(0, 2, 7, 0));
      second = image_page(4, fresh_row(), 2, 8'h03, POL_AUTO, 2.2e-2);
      default_image = env.pages[page_key(second.die, second.row, second.ptype)].image[0];
      serve_at(second, 0, lv(7, -7), ones_shifted(default_image, -50));
      serve_at(second, 0, lv(7, 7), ones_shifted(default_image, 200));
      env.chan.add_fault(second.die, second.row, second.ptype, 2, 0, F_SHORT);
      env.chan.add_fault(second.die, second.row, second.ptype, 3, -1, F_FAIL);
      post(second);
      finish_checks();
      report_recovery();
      require(second.req_offsets.size() > 5 && second.req_offsets[5] == lv(7, -4),
              "final read with level 3 at its base and level 7 at -7 + 7 / 2");
      expect_learned(4, lv(7, -4), "level 3 kept, level 7 from the lower interval");
    endtask

    // A commit or a flush while the winning retry read is in flight leaves no tracking entry
    task commit_in_flight();
      tb_job pages[4];
      int offsets[16];
      int dies[2] = '{6, 7};
      int rows[2];
      env.chan.latency_min = 400;
      env.chan.latency_max = 500;
      set_split(rr_split(8, 2, 4, 1));
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[3] = -10;
      load_retry(offsets);
      foreach (dies[i]) begin
        bit [55:0] entry3 = common_set(offsets[3], 3);
        int waited = 0;
        rows[i] = fresh_row();
        pages[2*i] = image_page(dies[i], rows[i], 3, 8'h01, POL_AUTO, 1.4e-2);
        serve_at(pages[2*i], 0, entry3, noisy_image(pages[2*i], 0, 1e-3));
        post(pages[2*i]);
        while (request_at(pages[2*i], entry3) < 0 && waited < 400000) begin
          @(posedge vif.clk);
          waited++;
        end
        require(request_at(pages[2*i], entry3) > 0, "the retry read at entry 3 was sent");
        wait_cycles(100);
        if (i == 0) begin
          tb_info("retry-table commit while the read at entry 3 is in flight");
          offsets[3] = -12;
          load_retry(offsets);
        end else begin
          tb_info("RLT_FLUSH of the die while the read at entry 3 is in flight");
          reg_write("TKN_RLT_FLUSH", dies[i]);
        end
        wait_done();
        require(pages[2*i].cw[0].last_status == ST_RECOVERED, "the page recovered at entry 3");
        pages[2*i+1] = image_page(dies[i], group_row(rows[i], 5), 3, 8'h01, POL_AUTO, 1.4e-2);
        post(pages[2*i+1]);
        wait_done();
        require(pages[2*i+1].req_offsets.size() > 1 && pages[2*i+1].req_offsets[1] == common_set(offsets[0], 3),
                "no tracking read after the dropped update: the walk starts at entry 0");
      end
      env.chan.latency_min = 20;
      env.chan.latency_max = 120;
    endtask

    // RR_SPLIT, PAGE_LEVELS and SOFT_DELTA written while a step or a soft sequence runs
    task test_recovery_settings();
      tb_job job;
      bit [31:0] levels_reset = tb_const("TKN_PAGE_LEVELS_RESET");
      bit [55:0] e1 = lv(5, 7, lv(1, 7));
      // Entry 1's full set on the levels that valley search latched (1, 2 and 5)
      bit [55:0] base = lv(2, 7, e1);
      int offsets[16];
      int soft_first[$];
      int probes_six = 0;
      setup(5, 8);
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      load_retry(offsets);
      set_split(rr_split(4, 2, 4, 0));
      job = image_page(1, fresh_row(), 0, 8'h03, POL_AUTO, 1.8e-2);
      serve_at(job, 0, e1, noisy_image(job, 0, 1.2e-2));
      post(job);
      wait_requests(job, 3);
      wait_cycles(100);
      tb_info("PAGE_LEVELS and RR_SPLIT written during the retry walk");
      reg_write("TKN_PAGE_LEVELS", {levels_reset[31:8], 8'h13});
      set_split(rr_split(2, 2, 6, 0));
      wait_requests(job, 7);
      wait_cycles(100);
      tb_info("PAGE_LEVELS and RR_SPLIT written during valley search");
      reg_write("TKN_PAGE_LEVELS", levels_reset);
      set_split(rr_split(2, 4, 10, 0));
      while (soft_reads_of(job) == 0 && error_count < error_limit) @(posedge vif.clk);
      wait_cycles(100);
      tb_info("SOFT_DELTA written during the first soft sequence");
      reg_write("TKN_SOFT_DELTA", 32'h0010_0C06);
      finish_checks();
      report_recovery();
      for (int r = 1; r <= 4 && r < job.req_offsets.size(); r++)
        if (level_of(job.req_offsets[r], 2) != 0)
          tb_error($sformatf("retry read %0d uses level 2, which the walk did not latch", r));
      for (int r = 5; r <= 10 && r < job.req_offsets.size(); r++)
        for (int l = 1; l <= 7; l++)
          if (level_of(job.req_offsets[r], l) != level_of(base, l) &&
              (level_of(job.req_offsets[r], l) - level_of(base, l) == 6 ||
               level_of(job.req_offsets[r], l) - level_of(base, l) == -6)) probes_six++;
      require(hard_reads_of(job) == 12, "first read, four retry reads, six probes of three levels and the final read");
      require(probes_six == 6, "every probe one STEP of 6 from the base");
      foreach (job.req_sense[r]) if (job.req_sense[r] == 1 && (r == 0 || job.req_sense[r-1] == 0 ||
          job.req_mask[r] != job.req_mask[r-1])) soft_first.push_back(r);
      require(soft_first.size() == 2, "two soft sequences");
      if (soft_first.size() == 2) begin
        int centre_a = level_of(job.req_offsets[soft_first[0]], 1);
        int centre_b = level_of(job.req_offsets[soft_first[1]], 1);
        require(level_of(job.req_offsets[soft_first[0] + 1], 1) == centre_a - 2,
                "the first sequence keeps D1 = 2");
        require(level_of(job.req_offsets[soft_first[1] + 1], 1) == centre_b - 6,
                "the second sequence latched D1 = 6");
        require(level_of(job.req_offsets[soft_first[0]], 2) == 0, "the soft centre drops level 2 again");
      end
      reg_write("TKN_SOFT_DELTA", tb_const("TKN_SOFT_DELTA_RESET"));
      reg_write("TKN_RR_SPLIT", tb_const("TKN_RR_SPLIT_RESET"));
    endtask

    // Soft policies centre on a valid tracking entry only with TRACK_EN set
    task test_soft_policy_track();
      tb_job track;
      tb_job jobs[4];
      int offsets[16];
      int row = fresh_row();
      int policies[4] = '{POL_SOFT3, POL_SOFT1, POL_SOFT2, POL_SOFT3};
      bit enables[4] = '{1, 0, 1, 0};
      setup(5, 8);
      load_luts();
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[5] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 1));
      track = image_page(2, row, 3, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(track, 0, common_set(-10, 3), noisy_image(track, 0, 1e-3));
      post(track);
      wait_done();
      require(track.cw[0].last_status == ST_RECOVERED, "a tracking entry naming retry entry 5");
      foreach (jobs[i]) begin
        set_split(rr_split(8, 2, 4, enables[i]));
        jobs[i] = image_page(2, group_row(row, 3 + i), i % 3, 8'h01, policies[i], 2.5e-2);
        set_lut(jobs[i], i);
        post(jobs[i]);
        wait_done();
        require(jobs[i].req_offsets.size() > 0 && jobs[i].req_sense[0] == 1 &&
                jobs[i].req_offsets[0] == (enables[i] ? common_set(-10, i % 3) : 56'd0),
                enables[i] ? "centred on the tracking entry with TRACK_EN set" :
                "centred on the default levels with TRACK_EN clear");
      end
      finish_checks();
      report_recovery();
      reg_write("TKN_RR_SPLIT", tb_const("TKN_RR_SPLIT_RESET"));
    endtask

    // Used levels of a page type as a mask over an offset set
    function bit [55:0] level_bits(int ptype);
      return common_set(-1, ptype);
    endfunction

    function int first_soft(tb_job job);
      foreach (job.req_sense[i]) if (job.req_sense[i] == 1) return i;
      return -1;
    endfunction

    task read_contexts(output int count);
      bit [31:0] status;
      reg_read("TKN_STATUS", status);
      count = int'((status & tb_const("TKN_STATUS_RCTX_MASK")) >> tb_const("TKN_STATUS_RCTX_SHIFT"));
    endtask

    // Probes of each level one at a time in increasing offset order, with four and with two probes
    task test_recovery_probe_order();
      tb_job pages[2];
      int types[2] = '{0, 2};
      int probes[2] = '{4, 2};
      setup(5, 8);
      foreach (pages[i]) begin
        set_split(rr_split(0, probes[i], 4, 0));
        pages[i] = image_page(1 + i, fresh_row(), types[i], 8'h01, POL_AUTO, 2.6e-2);
        post(pages[i]);
        wait_done();
      end
      finish_checks();
      report_recovery();
      foreach (pages[i]) begin
        bit [55:0] want[$];
        bit [55:0] levels = level_bits(types[i]);
        for (int l = 1; l <= 7; l++) begin
          if (levels[8*(l-1)] == 1'b0) continue;
          for (int m = -probes[i] / 2; m <= probes[i] / 2; m++) if (m != 0) want.push_back(lv(l, 4 * m));
        end
        tb_info($sformatf("page type %0d: %0d probes expected", types[i], want.size()));
        require(pages[i].req_offsets.size() > want.size(), "every probe of the page was sent");
        foreach (want[r])
          if (r + 1 < pages[i].req_offsets.size() && pages[i].req_offsets[r + 1] != want[r])
            tb_error($sformatf("page type %0d: probe %0d at 0x%014h, expected 0x%014h", types[i], r,
                               pages[i].req_offsets[r + 1], want[r]));
      end
    endtask

    // Reads of equal syndrome weight: the earliest is the valley base and the soft centre
    task test_recovery_base_tie();
      tb_job job;
      tb_job cut;
      bit [55:0] e0 = lv(5, -6, lv(1, -6));
      bit [55:0] e1 = lv(5, 6, lv(1, 6));
      int centre;
      setup(5, 8);
      load_retry('{0: -6, 1: 6, default: 20});
      set_split(rr_split(2, 2, 4, 0));
      tb_info("the pilot reads the same image at the default levels and at entries 0 and 1");
      job = image_page(3, fresh_row(), 0, 8'h01, POL_AUTO, 2.6e-2);
      post(job);
      wait_done();
      require(job.req_offsets.size() > 4 && job.req_offsets[1] == e0 && job.req_offsets[2] == e1,
              "retry reads at entries 0 and 1");
      require(job.req_offsets.size() > 4 && job.req_offsets[3] == lv(1, -4) && job.req_offsets[4] == lv(1, 4),
              "probes around the default levels, the earliest of three reads with equal weight");

      tb_info("the pilot ends the search, and codeword 1 takes the earliest of its equal reads as centre");
      cut = image_page(4, fresh_row(), 0, 8'h03, POL_AUTO, 2.6e-2);
      serve_at(cut, 0, lv(1, -4), noisy_image(cut, 0, 1e-3));
      post(cut);
      finish_checks();
      report_recovery();
      centre = first_soft(cut);
      require(cut.cw[0].last_status == ST_RECOVERED, "the pilot recovered at the first probe");
      require(centre > 0 && cut.req_mask[centre] == 8'h02 && cut.req_offsets[centre] == 0,
              "codeword 1 centred on its first read at the default levels");
    endtask

    // A success on the first-step repeat leaves the tracking entry as it was
    task test_recovery_repeat_track();
      tb_job seed;
      tb_job repeated;
      tb_job after;
      int offsets[16];
      int row = fresh_row();
      bit [55:0] entry3 = common_set(-10, 3);
      setup(5, 8);
      for (int e = 0; e < 16; e++) offsets[e] = 6 + e;
      offsets[3] = -10;
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 1));
      tb_info("a page that writes the tracking entry with retry entry 3");
      seed = image_page(4, row, 3, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(seed, 0, entry3, noisy_image(seed, 0, 1e-3));
      post(seed);
      wait_done();
      require(seed.cw[0].last_status == ST_RECOVERED, "the first page recovered at retry entry 3");
      tb_info("a page of the same group whose first read fails and whose repeat succeeds");
      repeated = new_read(4, group_row(row, 3), 3, 8'h01, POL_AUTO);
      cw_noisy(repeated, 0, 1e-3);
      env.chan.add_fault(repeated.die, repeated.row, repeated.ptype, 1, -1, F_FAIL);
      post(repeated);
      wait_done();
      require(repeated.req_offsets.size() == 2 && repeated.req_offsets[1] == 0,
              "the first read repeated at the default levels");
      require(repeated.cw[0].last_status == ST_CORRECTED || repeated.cw[0].last_status == ST_CLEAN,
              "the repeat completed as a first-step read");
      after = image_page(4, group_row(row, 6), 3, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(after, 0, entry3, noisy_image(after, 0, 1e-3));
      post(after);
      finish_checks();
      report_recovery();
      require(after.req_offsets.size() > 1 && after.req_offsets[1] == entry3,
              "the next page's tracking read still at retry entry 3");
    endtask

    // Soft centre of a codeword without a delivered read: the pilot's best read, else the default levels
    task test_recovery_soft_centre();
      tb_job job;
      tb_job lone;
      bit [55:0] e0 = lv(5, -6, lv(1, -6));
      int centre;
      setup(5, 8);
      load_retry('{0: -6, default: 20});
      set_split(rr_split(1, 2, 4, 0));
      tb_info("codeword 1 never delivered intact on a hard read, the pilot ends valley search");
      job = image_page(5, fresh_row(), 0, 8'h03, POL_AUTO, 2.6e-2);
      serve_at(job, 0, e0, noisy_image(job, 0, 1.7e-2));
      serve_at(job, 0, lv(1, -10, e0), noisy_image(job, 0, 1e-3));
      for (int r = 1; r <= 5; r++) env.chan.add_fault(job.die, job.row, job.ptype, r, 1, F_SHORT);
      post(job);
      wait_done();
      centre = first_soft(job);
      require(job.req_offsets.size() > 4 && job.req_offsets[4] == lv(1, -10, e0),
              "the first probe around entry 0, the pilot's best read");
      require(job.cw[0].last_status == ST_RECOVERED, "the pilot recovered at the probe");
      require(centre > 0 && job.req_mask[centre] == 8'h02 && job.req_offsets[centre] == e0,
              "codeword 1 centred on the pilot's best read at entry 0");

      tb_info("a lone codeword never delivered intact: valley search skipped, default centre");
      set_split(rr_split(0, 2, 4, 0));
      lone = image_page(6, fresh_row(), 1, 8'h01, POL_AUTO, 2.6e-2);
      for (int r = 1; r <= 2; r++) env.chan.add_fault(lone.die, lone.row, lone.ptype, r, 0, F_SHORT);
      post(lone);
      finish_checks();
      report_recovery();
      centre = first_soft(lone);
      require(centre == 2 && lone.req_offsets[centre] == 0, "no valley search, soft centre at the default levels");
    endtask

    // Responses that arrive after the page's last record
    task test_recovery_late_response();
      tb_job job;
      tb_job hard;
      bit [55:0] entry0 = common_set(-10, 1);
      int late;
      int held = 0;
      int busy;
      int waited = 0;
      setup(5, 8);
      load_retry('{0: -10, default: 20});
      set_split(rr_split(4, 2, 4, 0));
      tb_info("both codewords recover at retry entry 0, whose response comes 30,000 cycles late");
      job = image_page(2, fresh_row(), 1, 8'h03, POL_AUTO, 1.4e-2);
      for (int k = 0; k < 2; k++) serve_at(job, k, entry0, noisy_image(job, k, 1e-3));
      env.chan.add_rsp_delay(job.die, job.row, job.ptype, 2, 30000);
      late = env.sb.late_responses;
      post(job);
      while (!job.done && waited < 200000) begin
        wait_cycles(100);
        waited += 100;
      end
      require(job.done, "the page's last record written");
      require(env.sb.late_responses == late, "the records came before the response");
      while (env.sb.late_responses == late && waited < 400000) begin
        read_contexts(busy);
        if (busy != 0) held++;
        wait_cycles(100);
        waited += 100;
      end
      require(env.sb.late_responses == late + 1, "the response arrived after the last record");
      tb_info($sformatf("a recovery context busy at %0d of the checks before the response", held));
      require(held > 100, "the page kept its recovery context until the response");
      wait_cycles(200);
      read_contexts(busy);
      require(busy == 0, "the context free after the response");

      tb_info("a page of policy hard whose response comes after its record");
      hard = new_read(3, fresh_row(), 0, 8'h01, POL_HARD);
      cw_noisy(hard, 0, 1e-3);
      env.chan.add_rsp_delay(hard.die, hard.row, hard.ptype, 1, 20000);
      post(hard);
      wait_done();
      require(env.sb.open_reads.num() == 1, "the hard page's record written before its response");
      while (env.sb.open_reads.num() != 0 && waited < 400000) begin
        wait_cycles(100);
        waited += 100;
      end
      finish_checks();
      report_recovery();
      require(job.cw[0].last_status == ST_RECOVERED && job.cw[1].last_status == ST_RECOVERED,
              "both codewords recovered at entry 0");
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
        "top_recovery_pilot_success": test_recovery_pilot_success();
        "top_recovery_valley_base": test_recovery_valley_base();
        "top_recovery_valley_fail": test_recovery_valley_fail();
        "top_recovery_settings": test_recovery_settings();
        "top_soft_policy_track": test_soft_policy_track();
        "top_recovery_probe_order": test_recovery_probe_order();
        "top_recovery_base_tie": test_recovery_base_tie();
        "top_recovery_repeat_track": test_recovery_repeat_track();
        "top_recovery_soft_centre": test_recovery_soft_centre();
        "top_recovery_late_response": test_recovery_late_response();
        default: super.run(name);
      endcase
    endtask
  endclass
