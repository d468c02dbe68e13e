// Retry-table commit tests

  class tb_commit_tests extends tb_engine_tests;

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

    // One page whose walk reads entry 0 and then compares a run of entries,
    // with the commit landing the given number of cycles after the response of
    // the read at entry 0 (none when negative). That response is held back
    // until the read's outcome is long known, so it is the event that starts
    // the comparisons. Returns the cycles from that response to the next read.
    task scan_page(int old_table[16], int new_table[16], int pick_old, int pick_new, int ptype,
                   int die, int land, output int delay, output bit took_new);
      tb_job page;
      int taken;
      int landed = -1;
      longint unsigned anchor;
      bit [55:0] set_old = common_set(old_table[pick_old], ptype);
      bit [55:0] set_new = common_set(new_table[pick_new], ptype);
      load_retry(old_table);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, set_old, noisy_image(page, 0, 5e-4));
      serve_at(page, 0, set_new, noisy_image(page, 0, 5e-4));
      env.chan.add_rsp_delay(die, page.row, ptype, 2, 3000);
      post(page);
      wait_requests(page, 2);
      if (land >= 0) load_shadow(new_table);
      taken = env.rsp_taken;
      wait_response_taken(taken, 20000);
      anchor = cycle;

      // Land the commit: its access phase ends land cycles after the response
      if (land >= 0) begin
        if (land > 2) wait_cycles(land - 2);
        commit_retry();
        landed = int'(cycle - anchor);
      end
      wait_done();

      delay = page.req_cycle.size() > 2 ? int'(page.req_cycle[2] - anchor) : -1;
      took_new = page.req_offsets.size() > 2 && page.req_offsets[2] == set_new;
      tb_info($sformatf("job %0d: commit %0d cycles after the response, read at entry %0d sent after %0d cycles (%s table)",
                        page.id, landed, took_new ? pick_new : pick_old, delay,
                        took_new ? "new" : "old"));
      require(page.req_offsets.size() == 3 && page.req_offsets[1] == common_set(old_table[0], ptype),
              "first read, entry 0 and one more retry read");
      if (page.req_offsets.size() > 2 && page.req_offsets[2] != set_old && page.req_offsets[2] != set_new)
        tb_error($sformatf("job %0d: retry read at 0x%014h, neither entry %0d of the old table nor entry %0d of the new",
                           page.id, page.req_offsets[2], pick_old, pick_new));
      if (repeated_sets(page) != 0) tb_error($sformatf("job %0d: the walk read a tried set again", page.id));
      // The sequencer sees the commit a cycle after its access phase, and the
      // cycle counts here are known to one cycle; the model times it exactly
      if (land >= 0 && delay >= landed + 3 && !took_new)
        tb_error($sformatf("job %0d: read sent %0d cycles after the commit on the old table", page.id, delay - landed));
      if (land >= 0 && delay >= 0 && delay < landed && took_new)
        tb_error($sformatf("job %0d: read sent before the commit on the new table", page.id));
      if (land < 0 && took_new) tb_error($sformatf("job %0d: new table read without a commit", page.id));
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
      scan_page(old_table, new_table, pick_old, pick_new, ptype, 0, -1, calibration, took_new);
      require(calibration > 0, "the read after the comparisons was sent");

      // Offsets around the send of that read, then drawn up to it and on to 136 cycles
      for (int d = calibration - 2; d <= calibration + 2; d++) if (d >= 2) lands.push_back(d);
      for (int i = 0; i < 12; i++) lands.push_back(env.rng.range(2, calibration + 8));
      late = calibration + 9 > 136 ? calibration + 40 : 136;
      for (int i = 0; i < 4; i++) lands.push_back(env.rng.range(calibration + 9, late));
      foreach (lands[i]) begin
        tb_info($sformatf("page %0d of %0d: commit %0d cycles after the response", i + 1, lands.size(), lands[i]));
        scan_page(old_table, new_table, pick_old, pick_new, ptype, (i + 1) % 8, lands[i], delay, took_new);
        if (took_new) new_reads++;
        else old_reads++;
      end
      finish_checks();
      report_recovery();
      tb_info($sformatf("%0d reads on the new table, %0d on the old; without a commit the read followed the response by %0d cycles",
                        new_reads, old_reads, calibration));
      require(new_reads > 0 && old_reads > 0, "commits landed both before and after the read was sent");
      engine_defaults();
    endtask

    // One page whose walk spans two or three commits, each landing while a
    // read is in flight. With A to G the common offsets below, the parity rule
    // gives the walk the reads 0, A, C, A, B (two commits) and 0, A, C, A, C, E
    // (three commits); the page recovers at the last one.
    task parity_page(int commits, int die, int ptype);
      int a = -4;
      int b = 10;
      int c = 8;
      int d = -12;
      int e = 14;
      int f = -20;
      int g = 22;
      int tables[4][16];
      int expected[$];
      tb_job page;
      for (int t = 0; t < 4; t++) for (int i = 0; i < 16; i++) tables[t][i] = 40 + 2 * i;

      // Entry 1 equals entry 0 as it was read; entry 2 is read
      tables[0][0] = a;
      tables[1][0] = b;
      tables[1][1] = a;
      tables[1][2] = c;

      // Two commits after entry 0 and one after entry 2: entry 0 stands for d, entry 2 for c
      tables[2] = tables[1];
      tables[2][0] = d;
      tables[2][2] = e;
      tables[2][3] = d;
      tables[2][4] = c;
      tables[2][5] = a;
      tables[2][6] = b;

      // Three after entry 0 (d), two after entry 2 (g) and one after entry 5 (a)
      tables[3] = tables[2];
      tables[3][0] = f;
      tables[3][2] = g;
      tables[3][6] = d;
      tables[3][7] = g;
      tables[3][8] = a;
      tables[3][9] = c;
      tables[3][10] = e;
      if (commits == 2) expected = '{0, a, c, a, b};
      else expected = '{0, a, c, a, c, e};

      tb_info($sformatf("a walk over %0d commits on die %0d, page type %0d", commits, die, ptype));
      load_retry(tables[0]);
      page = image_page(die, fresh_row(), ptype, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(page, 0, common_set(expected[expected.size() - 1], ptype), noisy_image(page, 0, 5e-4));
      post(page);

      // Commit k while the k-th retry read is in flight
      for (int k = 1; k <= commits; k++) begin
        wait_requests(page, k + 1);
        wait_cycles(50);
        tb_info($sformatf("commit %0d while retry read %0d is in flight", k, k));
        load_retry(tables[k]);
        require(page.req_cycle.size() == k + 1, "the commit landed before the next read was sent");
      end
      wait_done();

      foreach (expected[i]) begin
        if (i >= page.req_offsets.size()) begin
          tb_error($sformatf("job %0d: %0d requests, expected %0d", page.id, page.req_offsets.size(), expected.size()));
          break;
        end
        if (page.req_offsets[i] != common_set(expected[i], ptype))
          tb_error($sformatf("job %0d: request %0d at 0x%014h, expected common offset %0d", page.id, i,
                             page.req_offsets[i], expected[i]));
      end
      require(page.req_offsets.size() == expected.size(), "no read after the expected ones");
      require(page.cw[0].last_status == ST_RECOVERED, "the page recovered at the last read");
    endtask

    // Two and three commits within one page's recovery
    task test_commit_parity();
      setup(5, 8);
      engine_defaults();
      set_split(rr_split(12, 2, 4, 0));
      parity_page(2, 2, 1);
      parity_page(3, 5, 0);
      finish_checks();
      report_recovery();
      engine_defaults();
    endtask

    // Landing of a commit around a FAIL repeat: none, a number of cycles from the FAIL response,
    // while the repeat waits behind another job's first read that the channel holds at the
    // request port, or while the repeat itself is held there
    localparam int LAND_NONE = 0;
    localparam int LAND_AFTER_RESPONSE = 1;
    localparam int LAND_BEHIND_FIRST_READ = 2;
    localparam int LAND_REPEAT_OFFERED = 3;

    // Land value that stands for no commit
    localparam int LAND_NONE_CYCLE = -1000;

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

    task run(string name);
      case (name)
        "top_commit_scan": test_commit_scan();
        "top_commit_parity": test_commit_parity();
        "top_commit_repeat": test_commit_repeat();
        "top_commit_track_repeat": test_commit_track_repeat();
        default: super.run(name);
      endcase
    endtask
  endclass
