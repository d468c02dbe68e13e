// Retry-table commit tests

  class tb_commit_tests extends tb_engine_tests;

    // Offsets drawn so far for the tables of one test
    int drawn[$];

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

    task run(string name);
      case (name)
        "top_commit_scan": test_commit_scan();
        "top_commit_parity": test_commit_parity();
        default: super.run(name);
      endcase
    endtask
  endclass

  typedef tb_commit_tests tb_suite;
