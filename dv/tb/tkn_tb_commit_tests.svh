// Retry-table commit tests

  class tb_commit_tests extends tb_engine_tests;

    // Land value that stands for no commit
    localparam int LAND_NONE_CYCLE = -1000;

    // Offsets drawn so far for the tables of one test
    int drawn[$];

    // Sets of entry 0 before and after the commit of the last repeat page, and the cycles from
    // the FAIL response at which commits landed
    bit [55:0] repeat_failed_set;
    bit [55:0] repeat_moved_set;
    bit repeat_landed[int];

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Shadow retry table with one common offset per entry, not committed
    task load_shadow(int offsets[16]);
      for (int e = 0; e < 16; e++) begin
        bit [7:0] value = 8'(offsets[e]);
        reg_write("TKN_RETRY_LO", {value, value, value, value}, e);
        reg_write("TKN_RETRY_HI", {8'h00, value, value, value}, e);
      end
    endtask

    task commit_retry();
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_RETRY"));
    endtask

    // Access phases with PREADY low, counted while a test watches them
    bit apb_watch;
    int apb_wait_cycles;

    task watch_apb_waits();
      while (apb_watch) begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.psel && vif.penable && !vif.pready) apb_wait_cycles++;
      end
    endtask

    task start_apb_watch();
      apb_watch = 1;
      fork
        watch_apb_waits();
      join_none
    endtask

    // Commits polled to their take, how many a read saw pending, and the slowest take
    int polled_commits;
    int polled_pending;
    int take_worst;

    // Write a retry commit and read TABLE_COMMIT until bit 0 shows it taken. The take lies between
    // the setup cycle of the last read that saw it pending and that of the first that did not, and
    // the recovery model is told so. Returns the cycle in which the write's access phase ended and
    // the cycles from then to the first read that saw the commit taken.
    task commit_and_poll(output longint unsigned written, output int took);
      bit [31:0] value;
      longint unsigned pending_at;
      longint unsigned setup_at;
      int bound = tkn_rec_commit_bound();
      commit_retry();
      written = cycle;
      pending_at = written;
      do begin
        setup_at = cycle;
        reg_read("TKN_TABLE_COMMIT", value);
        if (value[0]) pending_at = setup_at;
      end while (value[0] && cycle <= written + longint'(bound) + 64);
      took = int'(setup_at - written);
      polled_commits++;
      if (pending_at != written) polled_pending++;
      if (took > take_worst) take_worst = took;
      if (value[0]) tb_error($sformatf("retry commit still pending %0d cycles after its write", int'(cycle - written)));
      else if (took > bound + 2)
        tb_error($sformatf("retry commit taken %0d cycles after its write, the bound is %0d", took, bound));
      tkn_rec_time(longint'(cycle));
      tkn_rec_retry_taken(longint'(pending_at) - 2, longint'(setup_at) + 2);
    endtask

    // Read RLT_FLUSH until no sweep runs or waits
    task wait_sweep(int timeout, output int waited);
      bit [31:0] value;
      waited = 0;
      do begin
        reg_read("TKN_RLT_FLUSH", value);
        waited += 2;
      end while (value[31] && waited < timeout);
      if (value[31]) tb_error($sformatf("RLT_FLUSH still busy %0d cycles after the sweep began", waited));
    endtask

    function void report_takes();
      tb_info($sformatf("%0d retry commits polled to their take, %0d seen pending by a read, slowest take seen %0d cycles after its write (bound %0d)",
                        polled_commits, polled_pending, take_worst, tkn_rec_commit_bound()));
    endfunction

    // Even offset from -60 to 60, not 0 and not drawn before
    function int draw_offset();
      forever begin
        int value = 2 * env.rng.range(-30, 30);
        bit used = value == 0;
        foreach (drawn[i]) used |= drawn[i] == value;
        if (!used) begin
          drawn.push_back(value);
          return value;
        end
      end
    endfunction

    // Hard reads that repeat a set read before by the same page
    function int repeated_sets(tb_job job);
      int count = 0;
      for (int i = 1; i < job.req_offsets.size(); i++)
        for (int j = 0; j < i; j++)
          if (job.req_sense[i] == 0 && job.req_sense[j] == 0 && job.req_offsets[i] == job.req_offsets[j]) begin
            count++;
            break;
          end
      return count;
    endfunction

    task wait_response_taken(int taken, int timeout);
      int waited = 0;
      while (env.rsp_taken == taken && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.rsp_taken == taken) tb_error($sformatf("no response taken within %0d cycles", timeout));
    endtask

    // Tables before and after the commit of the scan test. Entry 0 is read on
    // the table before. Both tables then hold a run of entries equal to the
    // first read or to entry 0 as it was read, ended by an untried entry, so
    // the walk's comparisons after a read at entry 0 are long in both. The
    // table after holds another set at entry 0, which is never read, and the
    // same set again as its untried entry: a walk that compares with entry 0 as
    // the active table holds it reads entry 1 again and skips the untried one.
    function void scan_tables(output int old_table[16], output int new_table[16], output int pick_old,
                              output int pick_new);
      int read_first;
      int moved;
      int fresh;
      drawn.delete();
      read_first = draw_offset();
      moved = draw_offset();
      fresh = draw_offset();
      pick_old = env.rng.range(9, 14);
      do pick_new = env.rng.range(6, 14); while (pick_new == pick_old);
      old_table[0] = read_first;
      new_table[0] = moved;
      old_table[1] = read_first;
      new_table[1] = read_first;
      for (int e = 2; e < 16; e++) begin
        old_table[e] = e < pick_old ? (env.rng.chance(500) ? 0 : read_first) : draw_offset();
        new_table[e] = e < pick_new ? (env.rng.chance(500) ? 0 : read_first) : draw_offset();
      end
      old_table[pick_old] = fresh;
      new_table[pick_new] = moved;
    endfunction

    // One page whose walk reads entry 0 and then compares a run of entries, with the commit written
    // the given number of cycles after the response of the read at entry 0 (before it when
    // negative, none at LAND_NONE_CYCLE). That response is held back until the read's outcome is
    // long known, so it is the event that starts the comparisons. A commit is taken only between
    // two operations of the table unit, so the scan compares on one table throughout and is never
    // restarted: it reads the new table only when the commit was taken before it began, and the
    // read follows the response as soon as without a commit. Returns the cycles from that response
    // to the next read.
    task scan_page(int old_table[16], int new_table[16], int pick_old, int pick_new, int ptype,
                   int die, int land, int calibration, output int delay, output bit took_new);
      tb_job page;
      int taken;
      int took = 0;
      int landed = LAND_NONE_CYCLE;
      int taken_at = LAND_NONE_CYCLE;
      int allowance;
      longint unsigned anchor;
      longint unsigned written;
      bit [55:0] set_old = common_set(old_table[pick_old], ptype);
      bit [55:0] set_new = common_set(new_table[pick_new], ptype);
      load_retry(old_table);
      wait_cycles(tkn_rec_commit_bound() + 8);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, set_old, noisy_image(page, 0, 5e-4));
      serve_at(page, 0, set_new, noisy_image(page, 0, 5e-4));
      env.chan.add_rsp_delay(die, page.row, ptype, 2, 3000);
      post(page);
      wait_requests(page, 2);
      if (land != LAND_NONE_CYCLE) load_shadow(new_table);
      taken = env.rsp_taken;

      // A commit while the read at entry 0 is in flight, with no scan of the page running
      if (land != LAND_NONE_CYCLE && land < 0) begin
        commit_and_poll(written, took);
        wait_response_taken(taken, 20000);
        anchor = cycle;
        landed = int'(written) - int'(anchor);
        taken_at = landed + took;
      end else begin
        wait_response_taken(taken, 20000);
        anchor = cycle;
      end

      // Land the commit: its access phase ends land cycles after the response
      if (land != LAND_NONE_CYCLE && land >= 0) begin
        if (land > 2) wait_cycles(land - 2);
        commit_and_poll(written, took);
        landed = int'(written - anchor);
        taken_at = landed + took;
      end
      wait_done();

      delay = page.req_cycle.size() > 2 ? int'(page.req_cycle[2] - anchor) : -1;
      took_new = page.req_offsets.size() > 2 && page.req_offsets[2] == set_new;
      tb_info($sformatf("job %0d: commit written %0d and seen taken %0d cycles after the response, read at entry %0d sent after %0d cycles (%s table)",
                        page.id, landed, taken_at, took_new ? pick_new : pick_old, delay, took_new ? "new" : "old"));
      require(page.req_offsets.size() == 3 && page.req_offsets[1] == common_set(old_table[0], ptype),
              "first read, entry 0 and one more retry read");
      if (page.req_offsets.size() > 2 && page.req_offsets[2] != set_old && page.req_offsets[2] != set_new)
        tb_error($sformatf("job %0d: retry read at 0x%014h, neither entry %0d of the old table nor entry %0d of the new",
                           page.id, page.req_offsets[2], pick_old, pick_new));
      if (repeated_sets(page) != 0) tb_error($sformatf("job %0d: the walk read a tried set again", page.id));
      if (land == LAND_NONE_CYCLE && took_new) tb_error($sformatf("job %0d: new table read without a commit", page.id));
      if (land != LAND_NONE_CYCLE && delay >= 0 && delay < landed && took_new)
        tb_error($sformatf("job %0d: read sent before the commit on the new table", page.id));
      if (land != LAND_NONE_CYCLE && land < 0 && !took_new)
        tb_error($sformatf("job %0d: the commit was taken before the response, and the scan read the old table", page.id));

      // No restart: the comparisons take as long as without a commit, plus one take
      allowance = 8 + (pick_new > pick_old ? 4 * (pick_new - pick_old) : 0);
      if (calibration > 0 && delay > calibration + allowance)
        tb_error($sformatf("job %0d: read sent %0d cycles after the response, %0d without a commit; the scan was restarted or held",
                           page.id, delay, calibration));
      require(page.cw[0].last_status == ST_RECOVERED, "the page recovered at the read after the comparisons");
    endtask

    // Commits landing at drawn cycles of the walk's comparisons after entry 0
    task test_commit_scan();
      int old_table[16];
      int new_table[16];
      int pick_old;
      int pick_new;
      int ptype;
      int lands[$];
      int calibration;
      int late;
      int delay;
      bit took_new;
      int old_reads = 0;
      int new_reads = 0;
      setup(5, 8);
      engine_defaults();
      env.chan.req_ready_pm = 1000;
      set_split(rr_split(15, 2, 4, 0));
      scan_tables(old_table, new_table, pick_old, pick_new);
      ptype = env.rng.range(0, 2);
      tb_info($sformatf("page type %0d, old table %p with entry %0d untried, new table %p with entry %0d untried",
                        ptype, old_table, pick_old, new_table, pick_new));

      tb_info("a page without a commit, to measure the comparisons");
      scan_page(old_table, new_table, pick_old, pick_new, ptype, 0, LAND_NONE_CYCLE, 0, calibration, took_new);
      require(calibration > 0, "the read after the comparisons was sent");

      // Before the response, around the send of that read, then drawn up to it and on to 136 cycles
      lands.push_back(-env.rng.range(200, 1000));
      lands.push_back(-env.rng.range(20, 150));
      for (int d = calibration - 2; d <= calibration + 2; d++) if (d >= 0) lands.push_back(d);
      for (int i = 0; i < 12; i++) lands.push_back(env.rng.range(0, calibration + 8));
      late = calibration + 9 > 136 ? calibration + 40 : 136;
      for (int i = 0; i < 4; i++) lands.push_back(env.rng.range(calibration + 9, late));
      foreach (lands[i]) begin
        tb_info($sformatf("page %0d of %0d: commit %0d cycles after the response", i + 1, lands.size(), lands[i]));
        scan_page(old_table, new_table, pick_old, pick_new, ptype, (i + 1) % 8, lands[i], calibration, delay, took_new);
        if (took_new) new_reads++;
        else old_reads++;
      end
      finish_checks();
      report_recovery();
      report_takes();
      tb_info($sformatf("%0d reads on the new table, %0d on the old; without a commit the read followed the response by %0d cycles",
                        new_reads, old_reads, calibration));
      require(new_reads > 0 && old_reads > 0, "commits landed both before and after the scan began");
      engine_defaults();
    endtask

    // One page whose walk spans two or three commits, each landing while a read is in flight, so
    // that no scan of the page runs and each is taken at once. With A to G the common offsets
    // below, every tried set stays the set its read used, so the walk reads 0, A, C, D, B (two
    // commits) and 0, A, C, D, G, E (three commits); the page recovers at the last one. With
    // scan_late set, the second commit is written just after the response of the read at entry 2
    // instead, while the next scan may be running: that scan then reads either table, and only on
    // the table before does it read entry 3 (offset 46) instead of D.
    task parity_page(int commits, int die, int ptype, bit scan_late = 0);
      int a = -4;
      int b = 10;
      int c = 8;
      int d = -12;
      int e = 14;
      int f = -20;
      int g = 22;
      int tables[4][16];
      int expected[$];
      int other[$];
      bit [55:0] seen[$];
      bit match_expected;
      bit match_other;
      tb_job page;
      for (int t = 0; t < 4; t++) for (int i = 0; i < 16; i++) tables[t][i] = 40 + 2 * i;

      // Entry 1 equals entry 0 as it was read; entry 2 is read
      tables[0][0] = a;
      tables[1][0] = b;
      tables[1][1] = a;
      tables[1][2] = c;

      // Entry 3 holds d, never read, and entries 4 to 6 hold c, a and b
      tables[2] = tables[1];
      tables[2][0] = d;
      tables[2][2] = e;
      tables[2][3] = d;
      tables[2][4] = c;
      tables[2][5] = a;
      tables[2][6] = b;

      // Entries 4 to 6 hold sets already read, entry 7 an untried g, and 8 to 10 a, c and e
      tables[3] = tables[2];
      tables[3][0] = f;
      tables[3][2] = g;
      tables[3][6] = d;
      tables[3][7] = g;
      tables[3][8] = a;
      tables[3][9] = c;
      tables[3][10] = e;
      if (commits == 2) expected = '{0, a, c, d, b};
      else expected = '{0, a, c, d, g, e};
      other = '{0, a, c, 46, b};

      tb_info($sformatf("a walk over %0d commits on die %0d, page type %0d%s", commits, die, ptype,
                        scan_late ? ", the second just after a response" : ""));
      load_retry(tables[0]);
      wait_cycles(tkn_rec_commit_bound() + 8);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, common_set(b, ptype), noisy_image(page, 0, 5e-4));
      if (commits == 3) serve_at(page, 0, common_set(e, ptype), noisy_image(page, 0, 5e-4));
      if (scan_late) env.chan.add_rsp_delay(die, page.row, ptype, 3, 2000);
      post(page);

      // Commit k while the k-th retry read is in flight, or just after its response
      for (int k = 1; k <= commits; k++) begin
        longint unsigned written;
        int took;
        int taken;
        wait_requests(page, k + 1);
        if (scan_late && k == 2) begin
          load_shadow(tables[k]);
          taken = env.rsp_taken;
          wait_response_taken(taken, 20000);
          tb_info($sformatf("commit %0d just after the response of retry read %0d", k, k));
        end else begin
          wait_cycles(50);
          tb_info($sformatf("commit %0d while retry read %0d is in flight", k, k));
          load_shadow(tables[k]);
          require(page.req_cycle.size() == k + 1, "the commit landed before the next read was sent");
        end
        commit_and_poll(written, took);
      end
      wait_done();

      foreach (page.req_offsets[i]) seen.push_back(page.req_offsets[i]);
      match_expected = seen.size() == expected.size();
      foreach (expected[i]) if (i < seen.size() && seen[i] != common_set(expected[i], ptype)) match_expected = 0;
      match_other = scan_late && seen.size() == other.size();
      foreach (other[i]) if (i < seen.size() && seen[i] != common_set(other[i], ptype)) match_other = 0;
      if (!match_expected && !match_other)
        foreach (seen[i])
          tb_error($sformatf("job %0d: request %0d at 0x%014h, expected common offset %0d", page.id, i, seen[i],
                             i < expected.size() ? expected[i] : 0));
      if (scan_late) tb_info($sformatf("job %0d: the scan after the response read the %s table", page.id,
                                       match_other ? "earlier" : "committed"));
      if (repeated_sets(page) != 0) tb_error($sformatf("job %0d: the walk read a tried set again", page.id));
      require(page.cw[0].last_status == ST_RECOVERED, "the page recovered at the last read");
    endtask

    // Two and three commits within one page's recovery
    task test_commit_parity();
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(12, 2, 4, 0));
      parity_page(2, 2, 1);
      parity_page(3, 5, 0);
      parity_page(2, 6, 2, 1);
      parity_page(2, 7, 1, 1);
      finish_checks();
      report_recovery();
      report_takes();
      engine_defaults();
    endtask

    // Landing of a commit around a FAIL repeat: none, a number of cycles from the FAIL response,
    // while the repeat waits behind another job's first read that the channel holds at the
    // request port, or while the repeat itself is held there
    localparam int LAND_NONE = 0;
    localparam int LAND_AFTER_RESPONSE = 1;
    localparam int LAND_BEHIND_FIRST_READ = 2;
    localparam int LAND_REPEAT_OFFERED = 3;

    // How the repeat ends: it recovers the codeword, it is delivered and fails to decode so the
    // walk goes on, or it gets a FAIL too so valley search starts
    localparam int REPEAT_RECOVERS = 0;
    localparam int REPEAT_DECODE_FAILS = 1;
    localparam int REPEAT_FAILS = 2;

    function int first_level(int ptype);
      bit [31:0] levels = tkn_model_get_reg(int'(reg_addr("TKN_PAGE_LEVELS")));
      for (int l = 0; l < 7; l++) if (levels[8*ptype+l]) return l + 1;
      return 1;
    endfunction

    task wait_offer(int timeout);
      int waited = 0;
      while (!env.chan_req_waiting && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!env.chan_req_waiting) tb_error($sformatf("no request offered within %0d cycles", timeout));
    endtask

    // Hold the FAIL response of a page's read, load the new shadow table and land its commit as
    // asked. Returns the cycle in which the response was taken and the last cycle of the commit's
    // access phase (0 without a commit).
    task land_commit(tb_job page, int read_number, int new_table[16], int landing, int land,
                     output longint unsigned anchor, output longint unsigned committed);
      int taken;
      tb_job blocker;
      anchor = 0;
      committed = 0;
      wait_requests(page, read_number);
      env.chan.rsp_hold = 1;
      if (landing != LAND_NONE) load_shadow(new_table);
      wait_pending(1, 20000);
      taken = env.rsp_taken;

      // Release the response, which is taken two cycles later, and commit around it
      if (landing == LAND_NONE || landing == LAND_AFTER_RESPONSE) begin
        fork
          begin
            if (landing == LAND_AFTER_RESPONSE) begin
              wait_cycles(land > 0 ? land : 0);
              commit_retry();
              committed = cycle;
            end
          end
          begin
            wait_cycles(land < 0 ? -land : 0);
            env.chan.rsp_hold = 0;
            wait_response_taken(taken, 2000);
            anchor = cycle;
          end
        join
      end

      // Hold another job's first read at the request port, so that the repeat queues behind it
      if (landing == LAND_BEHIND_FIRST_READ) begin
        env.chan.hold_requests = 1;
        blocker = new_read((page.die + 4) % 8, fresh_row(), (page.ptype + 1) % 3, 8'h01, POL_HARD);
        cw_noisy(blocker, 0, 0.0);
        post(blocker);
        wait_offer(20000);
        env.chan.rsp_hold = 0;
        wait_response_taken(taken, 2000);
        anchor = cycle;
        wait_cycles(land);
        commit_retry();
        committed = cycle;
        wait_cycles(40);
        require(page.req_cycle.size() == read_number, "the repeat waited behind the held first read");
        env.chan.hold_requests = 0;
      end

      // Hold the repeat itself at the request port
      if (landing == LAND_REPEAT_OFFERED) begin
        env.chan.hold_requests = 1;
        env.chan.rsp_hold = 0;
        wait_response_taken(taken, 2000);
        anchor = cycle;
        wait_offer(2000);
        wait_cycles(land);
        commit_retry();
        committed = cycle;
        wait_cycles(40);
        env.chan.hold_requests = 0;
      end
    endtask

    // Requests of a page against the expected offset sets, and its single codeword recovered
    function void expect_reads(tb_job page, bit [55:0] expected[$]);
      foreach (expected[i]) begin
        if (i >= page.req_offsets.size()) begin
          tb_error($sformatf("job %0d: %0d requests, expected %0d", page.id, page.req_offsets.size(), expected.size()));
          break;
        end
        if (page.req_offsets[i] != expected[i])
          tb_error($sformatf("job %0d: request %0d at 0x%014h, expected 0x%014h", page.id, i, page.req_offsets[i],
                             expected[i]));
      end
      if (page.req_offsets.size() > expected.size())
        tb_error($sformatf("job %0d: %0d requests, expected %0d", page.id, page.req_offsets.size(), expected.size()));
      if (page.cw[0].last_status != ST_RECOVERED)
        tb_error($sformatf("job %0d: %s, expected RECOVERED", page.id, status_name(page.cw[0].last_status)));
    endfunction

    // Tables of the repeat test. Entries before the given one are read and fail, the entry itself
    // gets the FAIL, and the entry after it holds the same set, which the walk skips as long as
    // the failed read's set stays the tried set of its entry. A moving commit puts an untried set
    // into the failing entry and the good set two entries on; otherwise the commit changes entry
    // 9 alone and the good set is two entries on in both tables.
    function void repeat_tables(int entry, bit moved, output int old_table[16], output int new_table[16]);
      drawn.delete();
      for (int e = 0; e < 16; e++) old_table[e] = draw_offset();
      old_table[entry+1] = old_table[entry];
      new_table = old_table;
      if (moved) begin
        new_table[entry] = draw_offset();
        new_table[entry+2] = draw_offset();
      end else begin
        new_table[9] = draw_offset();
      end
    endfunction

    // One page whose retry read at the given entry gets a FAIL, with a commit landing while the
    // repeat of that read is pending. Returns the cycles from the FAIL response to the repeat's
    // acceptance.
    task repeat_page(int outcome, int entry, bit moved, int landing, int land, int die, int ptype,
                     output int window, output tb_job page);
      int old_table[16];
      int new_table[16];
      int landed;
      bit [55:0] failed_set;
      bit [55:0] good_set;
      bit [55:0] expected[$];
      longint unsigned anchor;
      longint unsigned committed;
      string names[3] = '{"recovers", "fails to decode", "gets a FAIL"};
      string commit_text;
      repeat_tables(entry, moved, old_table, new_table);
      failed_set = common_set(old_table[entry], ptype);
      good_set = common_set(new_table[entry+2], ptype);
      repeat_failed_set = failed_set;
      repeat_moved_set = common_set(new_table[entry], ptype);
      load_retry(old_table);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(die, page.row, ptype, entry + 2, -1, F_FAIL);
      expected = '{56'h0};
      for (int e = 0; e < entry; e++) expected.push_back(common_set(old_table[e], ptype));
      expected.push_back(failed_set);
      expected.push_back(failed_set);
      case (outcome)
        REPEAT_RECOVERS: serve_at(page, 0, failed_set, noisy_image(page, 0, 5e-4));
        REPEAT_DECODE_FAILS: begin
          serve_at(page, 0, good_set, noisy_image(page, 0, 5e-4));
          expected.push_back(good_set);
        end
        default: begin
          env.chan.add_fault(die, page.row, ptype, entry + 3, -1, F_FAIL);
          serve_at(page, 0, lv(first_level(ptype), -4), noisy_image(page, 0, 5e-4));
          expected.push_back(lv(first_level(ptype), -4));
        end
      endcase
      post(page);
      land_commit(page, entry + 2, new_table, landing, land, anchor, committed);
      wait_done();

      window = page.req_cycle.size() > entry + 2 ? int'(page.req_cycle[entry+2] - anchor) : -1;
      landed = committed != 0 ? int'(committed) - int'(anchor) : 0;
      if (landing == LAND_AFTER_RESPONSE) repeat_landed[landed] = 1;
      if (landing == LAND_NONE) commit_text = "no commit";
      else if (moved) commit_text = $sformatf("moving commit %0d cycles after the response", landed);
      else commit_text = $sformatf("commit of entry 9 %0d cycles after the response", landed);
      tb_info($sformatf("job %0d: FAIL at entry %0d, repeat %s, %s, repeat taken %0d cycles after the FAIL response",
                        page.id, entry, names[outcome], commit_text, window));
      expect_reads(page, expected);
    endtask

    // A page recovers at retry entry 0 and writes its tracking entry, then a page of its block
    // group gets a FAIL on the tracking read at that entry. The commit before the repeat moves
    // the failed set to entry 1 and puts an untried set into entry 0. The repeat reads the failed
    // set again, and the walk reads entry 0, skips entry 1 and reads entry 2 of the new table.
    task track_repeat_page(int land, int die, int ptype, output int window);
      int old_table[16];
      int new_table[16];
      int landed;
      bit [55:0] failed_set;
      tb_job seed;
      tb_job page;
      longint unsigned anchor;
      longint unsigned committed;
      drawn.delete();
      for (int e = 0; e < 16; e++) old_table[e] = draw_offset();
      new_table = old_table;
      new_table[0] = draw_offset();
      new_table[1] = old_table[0];
      new_table[2] = draw_offset();
      failed_set = common_set(old_table[0], ptype);
      load_retry(old_table);
      reg_write("TKN_RLT_FLUSH", die);

      seed = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(seed, 0, failed_set, noisy_image(seed, 0, 5e-4));
      post(seed);
      wait_done();
      expect_reads(seed, '{56'h0, failed_set});

      page = image_page(die, group_row(seed.row, 3), ptype, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(die, page.row, ptype, 2, -1, F_FAIL);
      serve_at(page, 0, common_set(new_table[2], ptype), noisy_image(page, 0, 5e-4));
      serve_at(page, 0, common_set(old_table[2], ptype), noisy_image(page, 0, 5e-4));
      post(page);
      if (land == LAND_NONE_CYCLE) land_commit(page, 2, new_table, LAND_NONE, 0, anchor, committed);
      else land_commit(page, 2, new_table, LAND_AFTER_RESPONSE, land, anchor, committed);
      wait_done();
      window = page.req_cycle.size() > 2 ? int'(page.req_cycle[2] - anchor) : -1;
      landed = committed != 0 ? int'(committed) - int'(anchor) : 0;
      if (committed != 0) repeat_landed[landed] = 1;
      tb_info($sformatf("job %0d: tracking read at entry 0 failed, %s, repeat taken %0d cycles after the FAIL response",
                        page.id, committed == 0 ? "no commit" : $sformatf("commit %0d cycles after the response", landed),
                        window));
      if (committed == 0) expect_reads(page, '{56'h0, failed_set, failed_set, common_set(old_table[1], ptype),
                                               common_set(old_table[2], ptype)});
      else expect_reads(page, '{56'h0, failed_set, failed_set, common_set(new_table[0], ptype),
                                 common_set(new_table[2], ptype)});
    endtask

    // Commits landing while a FAIL repeat of a retry read waits. The specification has the
    // repeat send the offsets of the failed read, whatever commits land before it, and that set
    // stays the tried set of its entry; the recovery model and the explicit reads below check
    // both. A success of that repeat writes no tracking entry when a commit came after the read
    // it repeats was sent, because the entry's code may then name other offsets; the recovery
    // model checks where the next page of its block group then reads.
    task test_commit_repeat();
      tb_job page;
      tb_job after;
      int window;
      int calibration;
      int lands[$];
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(8, 2, 4, 0));

      // Answer at once, so that a released response is taken two cycles later
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;

      tb_info("a page without a commit, to measure the wait from the FAIL response to the repeat");
      repeat_page(REPEAT_RECOVERS, 0, 1, LAND_NONE, 0, 0, 1, calibration, page);
      require(calibration > 0, "the repeat was sent");

      // Every cycle from before the FAIL response to past the repeat, with each ending of the
      // repeat and each kind of commit in turn, the FAIL at entry 0 or 1
      for (int d = -3; d <= calibration + 3; d++) lands.push_back(d);
      foreach (lands[i]) begin
        tb_info($sformatf("page %0d of %0d: commit %0d cycles from the FAIL response", i + 1, lands.size(), lands[i]));
        repeat_page(i % 3, (i / 6) % 2, (i / 3) % 2 == 0, LAND_AFTER_RESPONSE, lands[i], (i + 1) % 8,
                    env.rng.range(0, 2), window, page);
      end
      // Land again where a concurrent register access moved the commit by a cycle
      for (int d = -1; d <= calibration + 1; d++)
        for (int tries = 0; tries < 3 && !repeat_landed.exists(d); tries++)
          repeat_page(tries, 0, 1, LAND_AFTER_RESPONSE, d, 4, env.rng.range(0, 2), window, page);
      for (int d = -1; d <= calibration + 1; d++)
        if (!repeat_landed.exists(d)) tb_error($sformatf("no commit landed %0d cycles after the FAIL response", d));

      tb_info("commits while the repeat waits behind a held first read, and while the repeat is held");
      repeat_page(REPEAT_DECODE_FAILS, 1, 1, LAND_BEHIND_FIRST_READ, 20, 1, 0, window, page);
      repeat_page(REPEAT_FAILS, 0, 0, LAND_BEHIND_FIRST_READ, 200, 2, 2, window, page);
      repeat_page(REPEAT_FAILS, 1, 1, LAND_REPEAT_OFFERED, 10, 3, 1, window, page);

      // The last page wins at entry 0 with a set that the commit before its repeat moved out of
      // that entry, so its tracking update is dropped; a page of its block group follows
      set_split(rr_split(8, 2, 4, 0));
      repeat_page(REPEAT_RECOVERS, 0, 1, LAND_BEHIND_FIRST_READ, 100, 5, 0, window, page);
      tb_info("a page of the same block group, which finds no tracking entry from the repeat's success");
      set_split(rr_split(8, 2, 4, 1));
      after = image_page(page.die, group_row(page.row, 3), page.ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(after, 0, repeat_failed_set, noisy_image(after, 0, 5e-4));
      serve_at(after, 0, repeat_moved_set, noisy_image(after, 0, 5e-4));
      post(after);
      finish_checks();
      report_recovery();
      if (after.req_offsets.size() > 1)
        tb_info($sformatf("its second read went out at 0x%014h, the repeat had won at 0x%014h", after.req_offsets[1],
                          page.req_offsets[2]));
      engine_defaults();
    endtask

    // Commits landing while the FAIL repeat of a tracking read that names a retry entry waits.
    // The specification's repeat rule has the repeat send the failed read's offsets whatever
    // commits land before it, as for a retry read, and the walk skips every set already tried
    // for the page, the failed one included. Its rule for commits in flight has requests sent
    // after a commit use the new table; the recovery model takes the repeat rule, which is also
    // what a user expects of a repeat after a read failure.
    task test_commit_track_repeat();
      int window;
      int calibration;
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(8, 2, 4, 1));
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      repeat_landed.delete();

      tb_info("a tracking read that fails with no commit, to measure the wait to its repeat");
      track_repeat_page(LAND_NONE_CYCLE, 0, 1, calibration);
      require(calibration > 0, "the repeat was sent");
      for (int d = -3; d <= calibration + 1; d++) begin
        tb_info($sformatf("commit %0d cycles from the FAIL response of the tracking read", d));
        track_repeat_page(d, (d + 4) % 8, (d + 3) % 3, window);
      end
      for (int d = -1; d < calibration; d++)
        for (int tries = 0; tries < 2 && !repeat_landed.exists(d); tries++)
          track_repeat_page(d, (d + 4) % 8, tries, window);
      for (int d = -1; d < calibration; d++)
        if (!repeat_landed.exists(d)) tb_error($sformatf("no commit landed %0d cycles after the FAIL response", d));
      finish_checks();
      report_recovery();
      engine_defaults();
    endtask

    // Image of a codeword on which bit flipping fails, at the given error rate
    function tb_image failing_image(tb_job job, int index, real rber);
      for (int attempt = 0; attempt < 50; attempt++) begin
        tb_image image = noisy_image(job, index, rber);
        int info[8];
        byte unsigned decoded[SECTOR_BYTES];
        if (tkn_model_read_outcome(image.words, job.row, index, decoded, info) == 3) return image;
      end
      tb_error($sformatf("no image at RBER %0.1e on which bit flipping fails", rber));
      return noisy_image(job, index, rber);
    endfunction

    // A page of the middle type makes its best read at retry entry 0, reads entry 1, and gets a
    // FAIL on entry 2 and on its repeat, which ends the walk with no room left for valley search
    // (four probes a level). The retry table is then committed the given number of times, each
    // time with a new entry 0, before the page's first soft read: while the FAIL response of the
    // repeat is held, or, with busy set, while a soft3 page of another die holds the soft decoder.
    // The soft sequence is centred on the set of the best read as it was read.
    task centre_page(int commits, bit busy, int die);
      int entries[16];
      int soft_index = -1;
      bit [55:0] best;
      tb_job page;
      tb_job holder;
      longint unsigned first_written = 0;
      longint unsigned last_taken = 0;
      drawn.delete();
      for (int e = 0; e < 16; e++) entries[e] = draw_offset();
      load_retry(entries);
      wait_cycles(tkn_rec_commit_bound() + 8);
      best = common_set(entries[0], 1);
      tb_info($sformatf("die %0d: best read at entry 0 (offset %0d), then %0d commits %s", die, entries[0], commits,
                        busy ? "while another page holds the soft decoder" : "while the last FAIL response is held"));

      if (busy) begin
        holder = image_page((die + 1) % 8, fresh_row(), 1, 8'h01, POL_SOFT3, 1.4e-2);
        post(holder);
        wait_requests(holder, 1);
      end
      page = image_page(die, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, best, failing_image(page, 0, 6e-3));
      env.chan.add_fault(die, page.row, 1, 4, -1, F_FAIL);
      env.chan.add_fault(die, page.row, 1, 5, -1, F_FAIL);
      post(page);
      wait_requests(page, 5);
      if (busy) begin
        wait_cycles(800);
        require(holder.req_cycle.size() < 7 || !holder.cw[0].completed, "the soft3 page still holds the soft decoder");
      end else begin
        env.chan.rsp_hold = 1;
        wait_pending(1, 20000);
      end

      // Commit a new entry 0, and other entries, the given number of times
      for (int k = 0; k < commits; k++) begin
        longint unsigned written;
        int took;
        entries[0] = draw_offset();
        entries[env.rng.range(1, 15)] = draw_offset();
        load_shadow(entries);
        commit_and_poll(written, took);
        if (k == 0) first_written = written;
        last_taken = written + longint'(took);
      end
      require(page.req_cycle.size() == 5, "the page made no soft read while the commits landed");
      env.chan.rsp_hold = 0;
      wait_done();

      foreach (page.req_sense[i]) if (soft_index < 0 && page.req_sense[i] == 1) soft_index = i;
      require(page.req_cycle.size() > 1 && page.req_cycle[1] < first_written, "the best read was sent before the commits");
      if (soft_index < 0) begin
        tb_error($sformatf("job %0d: no soft read", page.id));
        return;
      end
      require(page.req_cycle[soft_index] > last_taken, "the first soft read was sent after the last commit was taken");
      tb_info($sformatf("job %0d: first soft read at 0x%014h, best read 0x%014h, entry 0 now 0x%014h", page.id,
                        page.req_offsets[soft_index], best, common_set(entries[0], 1)));
      if (page.req_offsets[soft_index] != best)
        tb_error($sformatf("job %0d: soft sequence centred on 0x%014h after %0d commits, the best read was at 0x%014h",
                           page.id, page.req_offsets[soft_index], commits, best));
    endtask

    // Odd and even numbers of commits between a best read and the first soft read
    task test_commit_soft_centre();
      max_cycles = 4_000_000;
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(8, 4, 4, 0));
      centre_page(1, 0, 0);
      centre_page(2, 0, 2);
      centre_page(2, 1, 4);
      centre_page(3, 1, 6);
      finish_checks();
      report_recovery();
      report_takes();
      require(has_soft != 0, "a build with the soft decoder");
      engine_defaults();
    endtask

    // Commit storm: the shadow table changed and committed every 32 to 64 cycles while eight
    // pages recover. A shadow write waits while a commit is pending, so the end of the first
    // write after a commit that is not polled bounds its take.
    localparam int STORM_AIM = 20000;
    bit storm_run;
    bit storm_busy;
    int storm_table[16];
    int storm_commits;
    int storm_held;
    int storm_held_worst;
    int storm_withheld;
    longint unsigned storm_cycles_all;

    // Keep the first page's winning set out of the table until the storm has
    // run STORM_AIM cycles with every page in recovery. Records publish in job
    // order, so a first page that wins at its first retry read would end the
    // count for all eight.
    function int storm_draw(int pool[$]);
      int value;
      do value = pool[env.rng.below(pool.size())];
      while (storm_cycles_all < longint'(STORM_AIM) && value == storm_withheld);
      return value;
    endfunction

    task storm_driver(int pool[$]);
      longint unsigned written = cycle;
      bit unpolled = 0;
      int bound = tkn_rec_commit_bound();
      storm_busy = 1;
      while (storm_run) begin
        int gap = env.rng.range(32, 64);
        int changes = env.rng.range(1, 3);
        while (cycle < written + longint'(gap)) @(posedge vif.clk);
        for (int i = 0; i < changes; i++) begin
          int entry = int'(env.rng.below(16));
          int value;
          bit [7:0] v;
          int waits;
          do value = storm_draw(pool); while (value == storm_table[entry]);
          storm_table[entry] = value;
          v = 8'(value);
          waits = apb_wait_cycles;
          reg_write("TKN_RETRY_LO", {v, v, v, v}, entry);
          if (i == 0 && unpolled) begin
            int held = apb_wait_cycles - waits;
            tkn_rec_time(longint'(cycle));
            tkn_rec_retry_taken(longint'(written) - 2, longint'(cycle) + 2);
            if (held > 0) begin
              storm_held++;
              if (held > storm_held_worst) storm_held_worst = held;
              if (cycle > written + longint'(bound) + 4)
                tb_error($sformatf("shadow write held until %0d cycles after the retry commit, the bound is %0d",
                                   int'(cycle - written), bound));
            end
          end
          reg_write("TKN_RETRY_HI", {8'h00, v, v, v}, entry);
        end
        unpolled = env.rng.chance(500);
        if (unpolled) begin
          commit_retry();
          written = cycle;
        end else begin
          int took;
          commit_and_poll(written, took);
        end
        storm_commits++;
      end
      storm_busy = 0;
    endtask

    task storm_monitor(tb_job pages[$]);
      while (storm_run) begin
        int count = 0;
        @(posedge vif.clk);
        foreach (pages[i]) count += tkn_rec_in_context(pages[i].id) != 0;
        if (count == pages.size()) storm_cycles_all++;
      end
    endtask

    function bit page_done(tb_job job);
      for (int k = 0; k < 8; k++) if (job.mask[k] && !job.cw[k].completed) return 0;
      return 1;
    endfunction

    task test_commit_storm();
      int pool[$] = '{-14, -10, -6, -2, 2, 6, 10, 14, 18, 22};
      tb_job pages[$];
      longint unsigned start;
      int waited = 0;
      int open;
      max_cycles = 6_000_000;
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(15, 2, 4, 0));
      storm_withheld = pool[env.rng.below(pool.size())];
      foreach (storm_table[e]) storm_table[e] = storm_draw(pool);
      load_retry(storm_table);
      wait_cycles(tkn_rec_commit_bound() + 8);

      // Eight pages, one per die, each of which succeeds at one set of the pool alone
      for (int d = 0; d < 8; d++) begin
        int ptype = env.rng.range(0, 2);
        int mask = env.rng.chance(400) ? 8'h03 : 8'h01;
        int good = d == 0 ? storm_withheld : pool[env.rng.below(pool.size())];
        tb_job page = image_page(d, fresh_row(), ptype, mask, POL_AUTO, 1.4e-2);
        serve_at(page, 0, common_set(good, ptype), noisy_image(page, 0, 5e-4));
        tb_info($sformatf("job %0d: die %0d page type %0d mask 0x%02h, succeeds at common offset %0d", page.id, d,
                          ptype, mask, good));
        pages.push_back(page);
        post(page);
      end

      // Start the storm once every page is in recovery
      do begin
        wait_cycles(16);
        waited += 16;
        open = 0;
        foreach (pages[i]) open += tkn_rec_in_context(pages[i].id) != 0;
      end while (open < 8 && waited < 200000);
      require(open == 8, "all eight pages in recovery before the storm");
      tb_info("commit storm starts");
      start_apb_watch();
      storm_run = 1;
      start = cycle;
      fork
        storm_driver(pool);
        storm_monitor(pages);
      join_none

      // Run for at least 20,000 cycles, and on while any page recovers
      do begin
        wait_cycles(100);
        open = 0;
        foreach (pages[i]) open += !page_done(pages[i]);
      end while ((open > 0 || cycle < start + 20000) && cycle < start + 2_000_000 && error_count < error_limit);
      storm_run = 0;
      while (storm_busy) @(posedge vif.clk);
      apb_watch = 0;
      tb_info($sformatf("commit storm ends after %0d cycles and %0d commits", int'(cycle - start), storm_commits));

      finish_checks();
      report_recovery();
      report_takes();
      tb_info($sformatf("%0d cycles of the storm with all eight pages in recovery; %0d shadow writes held by a pending commit, the longest %0d cycles",
                        storm_cycles_all, storm_held, storm_held_worst));

      // Every codeword within the read caps
      foreach (pages[i]) begin
        tb_job page = pages[i];
        for (int k = 0; k < 8; k++) begin
          int hard_reads = -1;
          int soft_reads = 0;
          if (!page.mask[k]) continue;
          foreach (page.req_mask[r]) begin
            if (!page.req_mask[r][k]) continue;
            if (page.req_sense[r] == 1) soft_reads++;
            else hard_reads++;
          end
          tb_info($sformatf("job %0d cw %0d: %s after %0d hard re-reads and %0d soft reads", page.id, k,
                            status_name(page.cw[k].last_status), hard_reads, soft_reads));
          if (hard_reads > 16 || soft_reads > 7)
            tb_error($sformatf("job %0d cw %0d: %0d hard re-reads and %0d soft reads, past the caps", page.id, k, hard_reads,
                               soft_reads));
        end
        if (!page_done(page)) tb_error($sformatf("job %0d did not complete", page.id));
      end
      require(storm_cycles_all >= longint'(STORM_AIM), "at least 20,000 cycles of the storm with all eight pages in recovery");
      require(polled_commits >= 20, "twenty commits polled to their take");
      require(polled_pending + storm_held > 0, "a commit seen pending");
      engine_defaults();
    endtask

    // A page whose walk compares a long run of entries after its read at entry 0, with a commit
    // written the given number of cycles after that read's response, and entry 15 of the shadow
    // written right behind it. That write waits while the commit is pending, and the commit takes
    // entry 15 as it was when the commit was written. With check_first set, TABLE_COMMIT is read
    // between the two writes.
    task pending_page(int old_table[16], int new_table[16], int pick_old, int pick_new, int ptype, int die,
                      int land, bit check_first, output bit seen_pending, output int held);
      tb_job page;
      int taken;
      int took;
      longint unsigned anchor;
      longint unsigned written;
      longint unsigned first_written;
      int waits;
      bit [7:0] later = 8'(-100 - die);
      bit [31:0] value;
      seen_pending = 0;
      held = 0;
      load_retry(old_table);
      wait_cycles(tkn_rec_commit_bound() + 8);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, common_set(old_table[pick_old], ptype), noisy_image(page, 0, 5e-4));
      serve_at(page, 0, common_set(new_table[pick_new], ptype), noisy_image(page, 0, 5e-4));
      env.chan.add_rsp_delay(die, page.row, ptype, 2, 3000);
      post(page);
      wait_requests(page, 2);
      load_shadow(new_table);
      taken = env.rsp_taken;
      wait_response_taken(taken, 20000);
      anchor = cycle;
      if (land > 2) wait_cycles(land - 2);

      // Commit, then write the shadow behind it
      commit_retry();
      written = cycle;
      first_written = written;
      if (check_first) begin
        reg_read("TKN_TABLE_COMMIT", value);
        seen_pending = value[0];
      end
      waits = apb_wait_cycles;
      reg_write("TKN_RETRY_LO", {later, later, later, later}, 15);
      held = apb_wait_cycles - waits;
      if (held > 0) seen_pending = 1;
      tkn_rec_time(longint'(cycle));
      tkn_rec_retry_taken(longint'(written) - 2, longint'(cycle) + 2);
      if (cycle > written + longint'(tkn_rec_commit_bound()) + 4)
        tb_error($sformatf("job %0d: shadow write held until %0d cycles after the commit, the bound is %0d", page.id,
                           int'(cycle - written), tkn_rec_commit_bound()));

      // The write ended once the commit was taken, and the commit has the shadow of its write
      reg_read("TKN_TABLE_COMMIT", value);
      if (value[0]) tb_error($sformatf("job %0d: commit still pending after a shadow write that waited for it", page.id));
      reg_expect("TKN_RETRY_ACT_LO", {4{8'(new_table[15])}}, 15);
      reg_expect("TKN_RETRY_LO", {4{later}}, 15);
      reg_write("TKN_RETRY_HI", {8'h00, later, later, later}, 15);
      commit_and_poll(written, took);
      reg_expect("TKN_RETRY_ACT_LO", {4{later}}, 15);
      reg_expect("TKN_RETRY_ACT_HI", {8'h00, later, later, later}, 15);
      wait_done();
      tb_info($sformatf("job %0d: commit %0d cycles after the response, %s, shadow write held %0d cycles; reads %p, entry %0d of the old table 0x%014h, entry %0d of the new 0x%014h",
                        page.id, int'(first_written - anchor), seen_pending ? "seen pending" : "not seen pending", held,
                        page.req_offsets, pick_old, common_set(old_table[pick_old], ptype), pick_new,
                        common_set(new_table[pick_new], ptype)));
      require(page.cw[0].last_status == ST_RECOVERED, "the page recovered");
    endtask

    // Shadow writes while a retry commit is pending
    task test_commit_pending_write();
      int old_table[16];
      int new_table[16];
      int pick_old;
      int pick_new;
      int ptype;
      int pending = 0;
      int held_worst = 0;
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(15, 2, 4, 0));
      scan_tables(old_table, new_table, pick_old, pick_new);
      old_table[15] = 60;
      new_table[15] = 58;
      ptype = env.rng.range(0, 2);
      start_apb_watch();
      for (int land = 0; land <= 80; land += 4) begin
        bit seen;
        int held;
        pending_page(old_table, new_table, pick_old, pick_new, ptype, (land / 4) % 8, land, (land / 4) % 2, seen, held);
        pending += seen;
        if (held > held_worst) held_worst = held;
      end
      finish_checks();
      report_recovery();
      report_takes();
      apb_watch = 0;
      tb_info($sformatf("%0d of 21 commits seen pending, shadow writes held up to %0d cycles", pending, held_worst));
      require(pending > 0, "a shadow write or a read while the commit was pending");
      engine_defaults();
    endtask

    // A page wins with the repeat of its retry read at entry 0 after a commit that put the default
    // levels into entry 0, so its tracking update is dropped, and a page of its block group
    // follows. Its walk skips entry 0, which equals its first read, and reads entry 1, while a
    // tracking entry that named entry 0 would have sent a tracking read at the default levels
    // first, so the two are told apart at the request port.
    task test_commit_dropped_track();
      int old_table[16];
      int new_table[16];
      int waited;
      bit [55:0] failed_set;
      bit [55:0] walk_set;
      tb_job page;
      tb_job after;
      longint unsigned written;
      int took;
      int die;
      int ptype;
      setup(5, 8);
      engine_defaults();
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      set_split(rr_split(8, 2, 4, 1));
      die = int'(env.rng.below(8));
      ptype = env.rng.range(0, 2);
      drawn.delete();
      for (int e = 0; e < 16; e++) old_table[e] = draw_offset();
      new_table = old_table;
      new_table[0] = 0;
      new_table[1] = draw_offset();
      failed_set = common_set(old_table[0], ptype);
      walk_set = common_set(new_table[1], ptype);
      load_retry(old_table);
      wait_cycles(tkn_rec_commit_bound() + 8);
      reg_write("TKN_RLT_FLUSH", die);
      wait_sweep(4000, waited);

      // The read at entry 0 gets a FAIL, the commit lands while it is held, and the repeat wins
      tb_info($sformatf("die %0d page type %0d: the repeat of entry 0 wins after a commit that puts the default levels into entry 0",
                        die, ptype));
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      env.chan.add_fault(die, page.row, ptype, 2, -1, F_FAIL);
      serve_at(page, 0, failed_set, noisy_image(page, 0, 5e-4));
      post(page);
      wait_requests(page, 2);
      env.chan.rsp_hold = 1;
      wait_pending(1, 20000);
      load_shadow(new_table);
      commit_and_poll(written, took);
      wait_sweep(4000, waited);
      require(page.req_cycle.size() == 2, "the repeat waited for the held FAIL response");
      env.chan.rsp_hold = 0;
      wait_done();
      expect_reads(page, '{56'h0, failed_set, failed_set});

      // The next page of the block group, after any update has been written
      wait_cycles(1000);
      after = image_page(die, group_row(page.row, 3), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(after, 0, walk_set, noisy_image(after, 0, 5e-4));
      post(after);
      wait_done();
      if (after.req_offsets.size() > 1)
        tb_info($sformatf("job %0d: second read at 0x%014h, entry 1 of the walk 0x%014h, the repeat won at 0x%014h",
                          after.id, after.req_offsets[1], walk_set, failed_set));
      if (after.req_offsets.size() > 1 && after.req_offsets[1] == 0)
        tb_error($sformatf("job %0d: tracking read at the default levels, entry 0 of the table, so the repeat's success updated the tracking entry",
                           after.id));
      expect_reads(after, '{56'h0, walk_set});
      finish_checks();
      report_recovery();
      engine_defaults();
    endtask

    task run(string name);
      case (name)
        "top_commit_scan": test_commit_scan();
        "top_commit_parity": test_commit_parity();
        "top_commit_repeat": test_commit_repeat();
        "top_commit_track_repeat": test_commit_track_repeat();
        "top_commit_soft_centre": test_commit_soft_centre();
        "top_commit_storm": test_commit_storm();
        "top_commit_pending_write": test_commit_pending_write();
        "top_commit_dropped_track": test_commit_dropped_track();
        default: super.run(name);
      endcase
    endtask
  endclass
