// Recovery engine tests

  class tb_engine_tests extends tb_write_tests;

    // Cycles that a response of a page in recovery may wait for s_rsp_ready, by the
    // specification's service bound
    int response_bound = 0;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Put the channel and AXI settings these tests change back to their defaults
    function void engine_defaults();
      env.chan.rsp_bunch = 0;
      env.chan.rsp_bunch_wait = 4000;
      env.chan.rsp_hold = 0;
      env.chan.late.delete();
      env.chan.soft_fail_pm = 0;
      env.chan.hold_requests = 0;
      env.chan.latency_min = 20;
      env.chan.latency_max = 120;
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 6;
      env.axi.w_ready_pm = 1000;
      env.axi.b_latency_max = 8;
    endfunction

    function void report_responses();
      tb_info($sformatf("responses: %0d taken, longest run in consecutive cycles %0d, FAIL pairs of two dies back to back %0d, longest wait for s_rsp_ready %0d cycles",
                        env.rsp_taken, env.rsp_run_max, env.rsp_fail_pairs, env.rsp_wait_max));
    endfunction

    function void table_with(output int offsets[16], input int first);
      for (int e = 0; e < 16; e++) offsets[e] = first + e;
    endfunction

    // Image that bit flipping corrects in at least the given number of iterations
    function tb_image slow_success(tb_job job, int index, int least_iters);
      for (int attempt = 0; attempt < 400; attempt++) begin
        tb_image image = noisy_image(job, index, 2e-3 + 2e-4 * real'(env.rng.below(30)));
        int info[8];
        byte unsigned decoded[SECTOR_BYTES];
        int kind = tkn_model_read_outcome(image.words, job.row, index, decoded, info);
        if (kind == 2 && info[1] != 0 && info[2] >= least_iters) begin
          tb_info($sformatf("job %0d cw %0d: bit flipping corrects the served image in %0d iterations", job.id,
                            index, info[2]));
          return image;
        end
      end
      tb_error($sformatf("no image that bit flipping corrects in %0d or more iterations", least_iters));
      return noisy_image(job, index, 0.0);
    endfunction

    task wait_pending(int count, int timeout);
      int waited = 0;
      while (env.chan_rsp_pending < count && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.chan_rsp_pending < count)
        tb_error($sformatf("only %0d of %0d responses held after %0d cycles", env.chan_rsp_pending, count, timeout));
    endtask

    task wait_taken(int count, int timeout);
      int waited = 0;
      while (env.rsp_taken < count && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.rsp_taken < count) tb_error($sformatf("only %0d of %0d responses taken", env.rsp_taken, count));
    endtask

    // Two pages whose hard-read responses go out in pairs, FAIL pairs among them, and an
    // erased outcome behind a success while output is slow
    task test_engine_same_cycle();
      tb_job pages[2];
      int offsets[16];
      setup(5, 8);
      table_with(offsets, 20);
      offsets[2] = -10;
      load_retry(offsets);
      set_split(rr_split(4, 2, 4, 1));
      env.chan.rsp_bunch = 2;
      env.chan.rsp_bunch_wait = 6000;
      env.axi.w_ready_pm = 150;
      tb_info("two pages on dies 0 and 1 whose hard-read responses are sent in pairs");
      foreach (pages[i]) begin
        pages[i] = image_page(i, fresh_row(), 1, 8'h1F, POL_AUTO, 1.4e-2);
        env.chan.add_fault(i, pages[i].row, 1, 2, -1, F_FAIL);
        env.chan.add_fault(i, pages[i].row, 1, 6, -1, F_FAIL);
      end

      // Successes, erased codewords and codewords that fail every hard read
      cw_noisy(pages[0], 0, 0.0);
      cw_noisy(pages[0], 2, 0.0);
      serve_at(pages[0], 1, common_set(-10, 1), noisy_image(pages[0], 1, 1e-3));
      cw_erased(pages[1], 0, 3);
      cw_noisy(pages[1], 1, 0.0);
      cw_erased(pages[1], 3, 0);
      serve_at(pages[1], 2, common_set(-10, 1), noisy_image(pages[1], 2, 1e-3));
      foreach (pages[i]) post(pages[i]);
      wait_cycles(40000);
      env.axi.w_ready_pm = 1000;
      finish_checks();
      report_recovery();
      report_responses();
      require(env.rsp_fail_pairs >= 1, "FAIL responses of both pages sent in consecutive cycles");
      require(pages[0].cw[1].last_status == ST_RECOVERED && pages[1].cw[2].last_status == ST_RECOVERED,
              "a codeword of each page recovered at retry entry 2");
      require(seen(ST_ERASED) == 2, "two erased codewords");
      engine_defaults();
    endtask

    // Responses placed around the outcomes of their reads, so that outcomes and responses meet
    // in every order around the tracking lookup and the retry-table operations; then a response
    // that comes long after both codewords of its read succeeded, with a job waiting for a context
    task test_engine_wait_table();
      tb_job seed;
      tb_job pages[3];
      tb_job late;
      tb_job fill[7];
      tb_job waiting;
      int offsets[16];
      int row;
      int measured = 0;
      int slot = 0;
      setup(5, 8);
      retry_with_good(5);
      set_split(rr_split(8, 2, 4, 1));
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      row = fresh_row();
      tb_info("a tracking entry that names retry entry 5");
      seed = image_page(2, row, 3, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(seed, 0, common_set(-10, 3), noisy_image(seed, 0, 1e-3));
      post(seed);
      wait_done();
      require(seed.cw[0].last_status == ST_RECOVERED, "the first page recovered at retry entry 5");

      tb_info("pages of the same block group, each response placed near the outcome of its read");
      foreach (pages[i]) begin
        pages[i] = image_page(2, group_row(row, 3 + i), 3, 8'h01, POL_AUTO, 1.4e-2);
        post(pages[i]);
        if (i == 0) begin
          wait_requests(pages[0], 2);
          measured = int'(pages[0].req_cycle[1] - env.last_close[page_key(2, pages[0].row, 3)]);
          tb_info($sformatf("the tracking read follows the first read's last beat by %0d cycles", measured));
        end

        // Offsets from 4 cycles after to 28 cycles before the measured point
        for (int n = i == 0 ? 2 : 1; n <= 24; n++) begin
          int delay = measured + 4 - slot % 33;
          env.chan.add_rsp_delay(2, pages[i].row, 3, n, delay < 0 ? 0 : delay);
          slot++;
        end
        wait_done();
      end

      tb_info("a late response after both codewords of its read succeeded, with a job waiting for the context");
      env.chan.late.delete();
      env.chan.rsp_latency_max = 6;
      set_split(rr_split(8, 2, 4, 0));
      table_with(offsets, 20);
      offsets[0] = -10;
      load_retry(offsets);
      late = image_page(0, fresh_row(), 1, 8'h03, POL_AUTO, 1.4e-2);
      for (int k = 0; k < 2; k++) serve_at(late, k, common_set(-10, 1), noisy_image(late, k, 1e-3));
      env.chan.add_rsp_delay(0, late.row, 1, 2, 2500);
      post(late);
      foreach (fill[i]) begin
        fill[i] = image_page(1 + i, fresh_row(), i % 3, 8'h01, POL_AUTO, 1.4e-2);
        post(fill[i]);
      end
      waiting = image_page(0, fresh_row(), 2, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(waiting, 0, common_set(-10, 2), noisy_image(waiting, 0, 1e-3));
      post(waiting);
      finish_checks();
      report_recovery();
      report_responses();
      require(late.cw[0].last_status == ST_RECOVERED && late.cw[1].last_status == ST_RECOVERED &&
              late.req_cycle.size() == 2, "both codewords of the late page recovered by its first re-read");
      require(waiting.cw[0].last_status == ST_RECOVERED, "the waiting page recovered at retry entry 0");
      engine_defaults();
    endtask

    // Eight pages in recovery whose responses are released eight at a time with slow output,
    // more jobs admitted while every context is busy, and soft reads that fail at once
    task test_engine_queues_full();
      tb_job pages[8];
      tb_job extra[3];
      tb_job quick[8];
      int offsets[16];
      int taken;
      bit [31:0] status;
      setup(5, 8);
      table_with(offsets, 20);
      offsets[1] = -10;
      load_retry(offsets);
      set_split(rr_split(3, 2, 4, 1));
      env.chan.latency_min = 1;
      env.chan.latency_max = 4;
      env.chan.rsp_latency_max = 0;
      env.chan.rsp_bunch = 8;
      env.chan.rsp_bunch_wait = 60000;
      env.chan.soft_fail_pm = 250;
      env.axi.w_ready_pm = 300;
      env.axi.b_latency_max = 40;
      tb_info("eight pages in recovery on eight dies, their responses released eight at a time");
      foreach (pages[i]) begin
        pages[i] = image_page(i, fresh_row(), i % 3, 8'h03, POL_AUTO, 1.4e-2);
        cw_noisy(pages[i], 1, 0.0);
        if (i % 2 == 0) serve_at(pages[i], 0, common_set(-10, i % 3), noisy_image(pages[i], 0, 1e-3));
        env.chan.add_fault(i, pages[i].row, i % 3, 2, -1, F_FAIL);
        post(pages[i]);
      end

      // First reads, the FAIL round and the repeats go out eight at a time
      wait_taken(24, 400000);
      env.chan.rsp_bunch = 0;

      // Post the other jobs only now, while the eight pages still hold every context. An auto
      // job's first read waits for no context, so its response would otherwise join the bunches.
      tb_info("a soft3 job, two auto jobs and a write job admitted while every context is busy");
      extra[0] = image_page(3, fresh_row(), 1, 8'h01, POL_SOFT3, 1.4e-2);
      extra[1] = image_page(5, fresh_row(), 0, 8'h01, POL_AUTO, 1.4e-2);
      extra[2] = image_page(6, fresh_row(), 2, 8'h01, POL_AUTO, 1.4e-2);
      serve_at(extra[1], 0, common_set(-10, 0), noisy_image(extra[1], 0, 1e-3));
      serve_at(extra[2], 0, common_set(-10, 2), noisy_image(extra[2], 0, 1e-3));
      foreach (extra[i]) post(extra[i]);
      post(new_write(7, fresh_row(), 1));
      wait_posted();
      reg_read("TKN_STATUS", status);
      tb_info($sformatf("STATUS 0x%08h after JQ_TAIL (%0d recovery contexts busy)", status, status[19:16]));
      wait_done();
      report_responses();
      require(env.rsp_run_max >= 8, "eight responses taken in eight consecutive cycles");
      require(env.rsp_wait_max <= response_bound,
              $sformatf("every response taken within %0d cycles of its offer", response_bound));
      require(env.rsp_fail_pairs >= 7, "eight FAIL responses of eight dies back to back");
      foreach (pages[i])
        if (i % 2 == 0) require(pages[i].cw[0].last_status == ST_RECOVERED, "even pages recovered at retry entry 1");

      tb_info("the same bursts with the AXI slave always ready, measuring how long a response waits");
      env.axi.w_ready_pm = 1000;
      env.axi.b_latency_max = 8;
      env.rsp_wait_max = 0;
      env.chan.soft_fail_pm = 0;
      env.chan.rsp_bunch = 8;
      taken = env.rsp_taken;
      foreach (quick[i]) begin
        quick[i] = image_page(i, fresh_row(), i % 3, 8'h01, POL_AUTO, 1.4e-2);
        serve_at(quick[i], 0, common_set(-10, i % 3), noisy_image(quick[i], 0, 1e-3));
        env.chan.add_fault(i, quick[i].row, i % 3, 2, -1, F_FAIL);
        post(quick[i]);
      end
      wait_taken(taken + 24, 400000);
      env.chan.rsp_bunch = 0;
      finish_checks();
      report_recovery();
      report_responses();
      require(env.rsp_wait_max <= response_bound,
              $sformatf("every response taken within %0d cycles of its offer", response_bound));
      foreach (quick[i]) require(quick[i].cw[0].last_status == ST_RECOVERED, "quick pages recovered at retry entry 1");
      engine_defaults();
    endtask

    // Reset while a burst of responses is being taken, then an access in the first cycle after
    // it and a clean job
    task test_engine_reset_queued();
      tb_job job;
      tb_job pages[$];
      int offsets[16];
      int taken;
      int ready;
      int waited;
      for (int round = 0; round < 2; round++) begin
        setup(5, 8);
        table_with(offsets, 20);
        load_retry(offsets);
        set_split(rr_split(3, 2, 4, 1));
        env.chan.latency_min = 1;
        env.chan.latency_max = 4;
        env.axi.w_ready_pm = 200;
        for (int i = 0; i < 6; i++) begin
          job = image_page(i, fresh_row(), i % 3, 8'h03, POL_AUTO, 1.4e-2);
          cw_noisy(job, 1, 0.0);
          post(job);
          pages.push_back(job);
        end
        // Hold responses only once every page has left its first step and sent a re-read,
        // because a first step runs without a context and its events never reach the engine
        waited = 0;
        do begin
          ready = 0;
          foreach (pages[i]) ready += pages[i].req_cycle.size() >= 2;
          if (ready < 6) @(posedge vif.clk);
          waited++;
        end while (ready < 6 && waited < 200000);
        pages.delete();
        env.chan.rsp_hold = 1;
        wait_pending(6, 200000);
        stop_host();
        taken = env.rsp_taken;
        tb_info($sformatf("releasing %0d held responses, reset after %0d of them", env.chan_rsp_pending, round + 1));
        env.chan.rsp_hold = 0;
        wait_taken(taken + round + 1, 1000);
        if (round == 0) @(posedge vif.clk);
        reset_with_access();
        after_reset();
        engine_defaults();
      end
      setup(5, 8);
      tb_info("a clean job after the resets");
      job = new_read(3, fresh_row(), 1, 8'hFF, POL_AUTO);
      page_noisy(job, 0.0);
      post(job);
      finish_checks();
      require(seen(ST_CLEAN) == 8, "eight clean codewords after the resets");
    endtask

    // A commit in the walk that makes a later entry equal to a set read before
    task test_engine_commit_walk();
      tb_job walk;
      int offsets[16];
      int repeats = 0;
      setup(5, 8);
      tb_info("a commit in the walk that makes entry 1 equal to the set read at entry 0");
      table_with(offsets, 20);
      offsets[0] = -4;
      load_retry(offsets);
      set_split(rr_split(6, 2, 4, 0));
      walk = image_page(7, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
      post(walk);
      wait_requests(walk, 2);
      wait_cycles(50);
      offsets[0] = 6;
      offsets[1] = -4;
      load_retry(offsets);
      finish_checks();
      report_recovery();
      for (int i = 2; i < 8 && i < walk.req_offsets.size(); i++)
        for (int j = 1; j < i; j++)
          if (walk.req_sense[i] == 0 && walk.req_offsets[i] == walk.req_offsets[j]) repeats++;
      if (repeats != 0) tb_error($sformatf("%0d retry reads repeat a set read before", repeats));
      require(walk.req_offsets.size() > 2 && walk.req_offsets[1] == common_set(-4, 1) &&
              walk.req_offsets[2] == common_set(22, 1), "entry 1 skipped after the commit, entry 2 read next");
    endtask

    // A commit after the pilot's best retry read, and a flush while tracking updates wait
    task test_engine_commit();
      tb_job seed;
      tb_job tracked;
      tb_job mover;
      int row;
      tb_job base;
      tb_job first;
      tb_job second;
      tb_job after;
      int offsets[16];
      int waited = 0;
      longint unsigned closed;
      setup(5, 8);
      tb_info("a commit between the pilot's best read at entry 3 and valley start");
      table_with(offsets, 20);
      offsets[3] = -10;
      load_retry(offsets);
      set_split(rr_split(4, 2, 4, 0));
      base = image_page(3, fresh_row(), 0, 8'h01, POL_AUTO, 2.6e-2);
      serve_at(base, 0, common_set(-10, 0), noisy_image(base, 0, 1.7e-2));
      post(base);
      wait_requests(base, 5);
      wait_cycles(100);
      offsets[3] = 40;
      load_retry(offsets);
      wait_done();
      require(base.req_offsets.size() > 5 && (level_of(base.req_offsets[5], 1) == -14 ||
              level_of(base.req_offsets[5], 1) == -6), "the first probe one STEP from the set read at entry 3");

      if (has_rlt != 0) begin
        tb_info("a best read at the learned set while another page of the die moves the learned set");
        table_with(offsets, 20);
        load_retry(offsets);
        set_split(rr_split(0, 2, 8, 1));
        row = fresh_row();
        seed = image_page(3, row, 0, 8'h01, POL_AUTO, 2.6e-2);
        serve_at(seed, 0, lv(5, -4, lv(1, -4)), noisy_image(seed, 0, 1e-3));
        post(seed);
        wait_done();
        require(seed.cw[0].last_status == ST_RECOVERED, "the first page recovered at its valley read");
        expect_learned(3, lv(5, -4, lv(1, -4)), "valley result of equal ones counts at STEP 8");
        set_split(rr_split(10, 2, 4, 1));
        tracked = image_page(3, group_row(row, 3), 0, 8'h01, POL_AUTO, 2.6e-2);
        serve_at(tracked, 0, lv(5, -4, lv(1, -4)), noisy_image(tracked, 0, 1.7e-2));
        post(tracked);
        wait_requests(tracked, 2);
        set_split(rr_split(0, 2, 4, 1));
        mover = image_page(3, (row + 32'h1_0000) & 32'hFF_FFFF, 0, 8'h01, POL_AUTO, 2.6e-2);
        post(mover);
        wait_done();
        require(tracked.req_offsets[1] == lv(5, -4, lv(1, -4)), "the tracking read at the learned set");
        require(request_at(mover, lv(5, -2, lv(1, -2))) > 0, "the other page's valley read moved the learned set");
        require(request_at(tracked, lv(5, -4, lv(1, -8))) > 0 || request_at(tracked, lv(5, -4, lv(1, 0))) > 0,
                "probes of level 1 around the learned set as the tracking read saw it");

        tb_info("RLT_FLUSH while two tracking updates of one entry wait behind an aging sweep");
        table_with(offsets, 20);
        offsets[0] = -10;
        load_retry(offsets);
        set_split(rr_split(8, 2, 4, 1));
        first = image_page(2, fresh_row(), 1, 8'h01, POL_AUTO, 1.4e-2);
        second = image_page(2, group_row(first.row, 2), 1, 8'h01, POL_AUTO, 1.4e-2);
        serve_at(first, 0, common_set(-10, 1), slow_success(first, 0, 7));
        serve_at(second, 0, common_set(-10, 1), noisy_image(second, 0, 0.0));
        post(first);
        post(second);
        wait_requests(first, 2);
        while (env.last_close[page_key(2, first.row, 1)] < first.req_cycle[1] && waited < 400000) begin
          @(posedge vif.clk);
          waited++;
        end
        closed = env.last_close[page_key(2, first.row, 1)];
        wait_cycles(1100);
        reg_write("TKN_RLT_AGE_NOW", 1);
        waited = 0;
        while (second.cw[0].writes == 0 && waited < 400000) begin
          @(posedge vif.clk);
          waited++;
        end
        reg_write("TKN_RLT_FLUSH", 2);
        tb_info($sformatf("aging tick 1100 cycles and flush %0d cycles after the first page's winning read ended",
                          cycle - closed));
        wait_done();
        require(first.cw[0].last_status == ST_RECOVERED && second.cw[0].last_status == ST_RECOVERED,
                "both pages recovered at retry entry 0");
        after = image_page(2, group_row(first.row, 5), 1, 8'h01, POL_AUTO, 1.4e-2);
        serve_at(after, 0, common_set(-10, 1), noisy_image(after, 0, 1e-3));
        post(after);
      end
      finish_checks();
      report_recovery();
    endtask

    // A commit while the channel holds recovery requests back
    task test_engine_commit_queued();
      tb_job held[3];
      int offsets[16];
      setup(5, 8);
      tb_info("three pages in the retry walk, their next requests held back across a commit");
      table_with(offsets, 20);
      load_retry(offsets);
      set_split(rr_split(8, 2, 4, 0));
      foreach (held[i]) begin
        held[i] = image_page(4 + i, fresh_row(), i, 8'h01, POL_AUTO, 1.4e-2);
        post(held[i]);
      end
      foreach (held[i]) wait_requests(held[i], 3);
      env.chan.hold_requests = 1;
      wait_cycles(6000);
      table_with(offsets, 30);
      load_retry(offsets);
      wait_cycles(300);
      env.chan.hold_requests = 0;
      finish_checks();
      report_recovery();
      engine_defaults();
    endtask

    task run(string name);
      case (name)
        "top_engine_same_cycle": test_engine_same_cycle();
        "top_engine_wait_table": test_engine_wait_table();
        "top_engine_queues_full": test_engine_queues_full();
        "top_soft0_engine_queues_full": test_engine_queues_full();
        "top_rlt0_engine_queues_full": test_engine_queues_full();
        "top_engine_reset_queued": test_engine_reset_queued();
        "top_rlt0_engine_reset_queued": test_engine_reset_queued();
        "top_engine_commit": test_engine_commit();
        "top_engine_commit_walk": test_engine_commit_walk();
        "top_engine_commit_queued": test_engine_commit_queued();
        default: super.run(name);
      endcase
    endtask
  endclass
