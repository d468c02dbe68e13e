// Top-level tests

  class tb_tests extends tb_host;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    bit stalls_on;

    // Hold AXI write data back for part of every period
    task write_stalls(int period, int stall, int ready_pm);
      while (stalls_on) begin
        env.axi.w_ready_pm = 0;
        wait_cycles(stall);
        env.axi.w_ready_pm = ready_pm;
        wait_cycles(period - stall);
      end
    endtask

    function void require(bit condition, string what);
      if (!condition) tb_error($sformatf("test did not reach its aim: %s", what));
    endfunction

    function int seen(int status, int iters = -1);
      int total = 0;
      if (iters >= 0) return env.sb.iters_seen[status][iters];
      for (int i = 0; i < 32; i++) total += env.sb.iters_seen[status][i];
      return total;
    endfunction

    // Wait until a register field takes a value, with a time-out
    task poll_reg(input string name, input bit [31:0] mask, input bit [31:0] value,
                            input int timeout, output bit hit);
      bit [31:0] current;
      int waited = 0;
      hit = 0;
      while (waited < timeout) begin
        reg_read(name, current);
        if ((current & mask) == value) begin
          hit = 1;
          return;
        end
        wait_cycles(100);
        waited += 100;
        last_progress = cycle;
      end
    endtask

    task wait_records(input int count, input int timeout);
      int waited = 0;
      while (env.sb.records_done < count && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.sb.records_done < count)
        tb_error($sformatf("only %0d of %0d completions after %0d cycles", env.sb.records_done,
                           count, timeout));
    endtask

    task wait_posted();
      while (post_q.size() != 0) @(posedge vif.clk);
      wait_cycles(2);
    endtask

    // Clean pages under both hard-read policies, after the register checks
    task test_clean_page();
      tb_job job;
      check_reset_values();
      check_register_access();
      setup(5, 8);
      job = new_read(0, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      job = new_read(3, fresh_row(), 2, 8'hFF, POL_AUTO);
      page_noisy(job, 0.0);
      post(job);
      job = new_read(7, 24'hFF_FFFF, 1, 8'h81, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      job = new_read(5, 24'h00_0000, 3, 8'h18, POL_AUTO);
      page_noisy(job, 0.0);
      post(job);
      finish_checks();
      require(seen(ST_CLEAN) == 20, "20 clean completions");
    endtask

    // Corrected pages, then a changed threshold table
    task test_corrected_page();
      tb_job job;
      real rates[] = '{1e-3, 1.5e-3, 2e-3, 2.5e-3};
      setup(5, 8);
      foreach (rates[i]) begin
        job = new_read(i, fresh_row(), i % 3, 8'hFF, i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, rates[i]);
        post(job);
      end
      wait_done();
      tb_info("changing the bit-flipping threshold table");
      reg_write("TKN_BF_THR", 32'h0003_0040, 0);
      reg_write("TKN_BF_THR", 32'h0004_0100, 1);
      reg_write("TKN_BF_THR", 32'h0004_07FF, 2);
      for (int i = 0; i < 2; i++) begin
        job = new_read(4 + i, fresh_row(), 1, 8'hFF, POL_HARD);
        page_noisy(job, 2e-3);
        post(job);
      end
      finish_checks();
      require(seen(ST_CORRECTED) >= 30, "at least 30 corrected codewords");
    endtask

    // Decoder failures complete as uncorrectable without data
    task test_hard_fail();
      tb_job job;
      setup(5, 8);
      job = new_read(1, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1.5e-2);
      post(job);
      job = new_read(2, fresh_row(), 2, 8'hFF, POL_AUTO);
      for (int k = 0; k < 8; k++) cw_noisy(job, k, k % 2 == 0 ? 1.5e-2 : 1e-3);
      post(job);
      finish_checks();
      require(seen(ST_UNCORR, 8) >= 8, "the hard page's codewords uncorrectable after 8 iterations");
      require(seen(ST_UNCORR) + seen(ST_RECOVERED) >= 12, "the auto page's failing codewords through the ladder");
    endtask

    // Erased codewords around the erase threshold
    task test_erased_page();
      tb_job job;
      int zeros_a[] = '{0, 1, 64, 127, 128, 129, 200, 0};
      setup(5, 8);
      job = new_read(0, fresh_row(), 1, 8'hFF, POL_HARD);
      foreach (zeros_a[k]) cw_erased(job, k, zeros_a[k]);
      post(job);
      job = new_read(1, fresh_row(), 0, 8'hFF, POL_AUTO);
      for (int k = 0; k < 8; k++) cw_erased(job, k, 0);
      post(job);
      wait_done();
      tb_info("lowering the erase threshold to 16");
      reg_write("TKN_ERASE_THR", 16);
      job = new_read(2, fresh_row(), 2, 8'hF3, POL_HARD);
      cw_erased(job, 0, 16);
      cw_erased(job, 1, 17);
      cw_erased(job, 4, 3);
      cw_noisy(job, 5, 1e-3);
      cw_erased(job, 6, 15);
      cw_noisy(job, 7, 0.0);
      post(job);
      finish_checks();
      require(seen(ST_ERASED) == 6 + 8 + 3, "17 erased codewords");
    endtask

    // Valid codewords whose CRC does not match
    task test_wrong_codeword_crc();
      tb_job job;
      setup(5, 8);
      for (int p = 0; p < 2; p++) begin
        job = new_read(p, fresh_row(), p, 8'hFF, p == 0 ? POL_HARD : POL_AUTO);
        cw_noisy(job, 0, 0.0, 1);
        cw_flips(job, 1, 12, 0, CW_BITS - 1, 1);
        cw_flips(job, 2, 3, 0, 4000, 1);
        cw_noisy(job, 3, 2e-3, 1);
        cw_noisy(job, 4, 0.0);
        cw_noisy(job, 5, 2e-3);
        cw_flips(job, 6, 40, 0, CW_BITS - 1, 1);
        cw_noisy(job, 7, 0.0, 1);
        post(job);
      end
      finish_checks();
      require(seen(ST_CRC) >= 10, "at least 10 CRC mismatches");
      require(env.sb.iters_seen[ST_CRC][0] >= 2, "CRC mismatches on clean reads");
      require(seen(ST_CRC) - env.sb.iters_seen[ST_CRC][0] >= 4, "CRC mismatches after decoding");
    endtask

    // Every stream error, on first reads and on repeats
    task test_stream_errors();
      tb_job job;
      bit [31:0] value;
      setup(5, 8);
      env.chan.gap_pm = 40;

      job = new_read(1, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 0, F_SHORT);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 2, F_LONG);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 4, F_BADTAG);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 6, F_REPEAT);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 7, F_EXTRA_BADTAG);
      post(job);

      job = new_read(2, fresh_row(), 1, 8'h5A, POL_AUTO);
      page_noisy(job, 2e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 1, F_BADIDX);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 3, F_EXTRA_BADIDX);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 6, F_REPEAT);
      post(job);

      job = new_read(3, fresh_row(), 2, 8'h28, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 3, F_SHORT);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 5, F_LONG);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, 3, F_BADTAG);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, 5, F_SHORT);
      post(job);

      job = new_read(4, fresh_row(), 0, 8'h81, POL_HARD);
      page_noisy(job, 0.0);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 0, F_EXTRA_BADIDX);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 7, F_SHORT);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, 7, F_EXTRA_BADTAG);
      post(job);

      finish_checks();
      require(env.sb.cnt_stream_err == 15, "15 discarded codewords");
      require(env.sb.iters_seen[ST_UNCORR][0] == 2, "two codewords failing both first-step reads");

      tb_info("checking the stream error interrupt");
      reg_read("TKN_IRQ_STATUS", value);
      if (!value[3]) tb_error($sformatf("IRQ_STATUS 0x%02h without STREAM_ERR", value));
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_STREAM_ERR"));
      wait_cycles(2);
      if (vif.irq !== 1'b1) tb_error("vif.irq low with STREAM_ERR pending and enabled");
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_STREAM_ERR"));
      reg_read("TKN_IRQ_STATUS", value);
      if (value[3]) tb_error("STREAM_ERR not cleared by writing 1");
      wait_cycles(2);
      if (vif.irq !== 1'b0) tb_error("vif.irq high after STREAM_ERR was cleared");
    endtask

    // FAIL responses on first reads and repeats
    task test_read_fail_cap();
      tb_job job;
      setup(5, 8);

      job = new_read(0, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 2e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      post(job);

      job = new_read(1, fresh_row(), 1, 8'h0F, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, -1, F_FAIL);
      post(job);

      job = new_read(2, fresh_row(), 2, 8'hF0, POL_AUTO);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, -1, F_FAIL);
      post(job);

      job = new_read(3, fresh_row(), 0, 8'h3C, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 2, F_SHORT);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, -1, F_FAIL);
      post(job);

      job = new_read(4, fresh_row(), 1, 8'h81, POL_AUTO);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      env.chan.add_fault(job.die, job.row, job.ptype, 2, 0, F_LONG);
      post(job);

      job = new_read(5, fresh_row(), 2, 8'h03, POL_HARD);
      cw_noisy(job, 0, 1.5e-2);
      cw_noisy(job, 1, 0.0);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      post(job);

      finish_checks();
      require(env.sb.cnt_read_fail == 8, "eight FAIL responses");
      require(env.sb.iters_seen[ST_UNCORR][0] == 5, "five codewords of hard pages failing both first-step reads");
      require(seen(ST_RECOVERED) == 5, "five codewords of auto pages recovered after failing both first-step reads");
    endtask

    // AXI error responses on every transfer kind
    task test_axi_errors();
      tb_job job;
      tb_job halted;
      tb_job later;
      bit hit;
      bit [31:0] value;
      int entry;
      int writes_before;
      setup(5, 8);

      tb_info("descriptor fetch error");
      job = new_read(0, fresh_row(), 0, 8'h0F, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      wait_posted();
      env.axi.add_rule(0, jq_base + 64'(32 * jq_tail), jq_base + 64'(32 * jq_tail + 32), 0, 1);
      halted = new_read(1, fresh_row(), 1, 8'hFF, POL_HARD);
      page_noisy(halted, 0.0);
      post(halted);
      later = new_read(2, fresh_row(), 2, 8'h11, POL_AUTO);
      page_noisy(later, 0.0);
      post(later);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_JQ_HALTED"), tb_const("TKN_STATUS_JQ_HALTED"), 20000,
               hit);
      if (!hit) tb_error("job ring did not halt after a descriptor fetch error");
      reg_read("TKN_IRQ_STATUS", value);
      if (!value[1]) tb_error($sformatf("IRQ_STATUS 0x%02h without JQ_ERR", value));
      reg_expect("TKN_JQ_FETCH", halted.ring_index);
      wait_records(4, 40000);
      wait_cycles(2000);
      if (halted.started || later.started) tb_error("jobs ran while the job ring was halted");
      if (env.sb.records_done != 4) tb_error("completion for a job behind the fetch error");
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_JQ_ERR"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_JQ_RESUME"));
      reg_expect("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      wait_done();
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_JQ_HALTED"));

      tb_info("descriptor re-read error");
      job = new_read(3, fresh_row(), 0, 8'h0F, POL_HARD);
      page_noisy(job, 0.0);
      env.axi.add_rule(0, jq_base + 64'(32 * jq_tail), jq_base + 64'(32 * jq_tail + 32), 1, 1);
      post(job);
      wait_done();
      require(job.cw[0].reread_err || job.cw[1].reread_err || job.cw[2].reread_err ||
              job.cw[3].reread_err, "a codeword completed after a re-read error");

      tb_info("data and metadata write errors");
      job = new_read(4, fresh_row(), 1, 8'hFF, POL_AUTO);
      page_noisy(job, 0.0);
      env.axi.add_rule(1, job.data_addr + 3 * DATA_BYTES, job.data_addr + 4 * DATA_BYTES, 0, 1);
      env.axi.add_rule(1, job.meta_addr + 5 * META_BYTES, job.meta_addr + 6 * META_BYTES, 0, 1);
      post(job);
      wait_done();
      require(env.sb.data_write_errors == 2, "two buffer write errors");

      tb_info("completion write error");
      entry = (env.sb.records_expected + 2) % cq_entries;
      env.axi.add_rule(1, cq_base + 64'(16 * entry), cq_base + 64'(16 * entry + 16), 0, 1);
      job = new_read(5, fresh_row(), 2, 8'hFF, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      job = new_read(6, fresh_row(), 0, 8'h03, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_CQ_HALTED"), tb_const("TKN_STATUS_CQ_HALTED"), 40000,
               hit);
      if (!hit) tb_error("completion ring did not halt after a record write error");
      reg_read("TKN_IRQ_STATUS", value);
      if (!value[2]) tb_error($sformatf("IRQ_STATUS 0x%02h without CQ_ERR", value));
      wait_cycles(200);
      writes_before = env.sb.cq_record_writes;
      wait_cycles(4000);
      if (env.sb.cq_record_writes != writes_before)
        tb_error($sformatf("%0d records written while the completion ring was halted",
                           env.sb.cq_record_writes - writes_before));
      reg_expect("TKN_CQ_TAIL", entry);
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_ERR"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_CQ_RESUME"));
      wait_done();
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_CQ_HALTED"));
      finish_checks();
      require(env.sb.cq_write_errors == 1, "one record write error");
    endtask

    // Invalid descriptors between valid ones
    task test_invalid_desc();
      tb_job job;
      setup(5, 8);
      job = new_read(0, fresh_row(), 0, 8'h11, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);

      job = new_read(1, fresh_row(), 0, 8'h0F, POL_HARD);
      job.desc[0][7:0] = 8'd0;
      post(job);
      job = new_read(1, fresh_row(), 0, 8'h01, POL_HARD);
      job.desc[0][7:0] = 8'd3;
      post(job);
      job = new_read(2, fresh_row(), 1, 8'h02, POL_HARD);
      job.desc[0][59:56] = 4'd5;
      post(job);
      job = new_read(2, fresh_row(), 1, 8'h30, POL_HARD);
      job.desc[0][59:56] = 4'd15;
      post(job);
      job = new_read(3, fresh_row(), 2, 8'h00, POL_AUTO);
      post(job);
      job = new_read(3, fresh_row(), 2, 8'h0F, POL_AUTO);
      job.desc[0][7:0] = 8'(OP_WRITE);
      post(job);

      job = new_read(4, fresh_row(), 0, 8'h33, POL_HARD);
      page_noisy(job, 0.0);
      post(job);

      job = new_read(5, fresh_row(), 0, 8'h01, POL_HARD);
      job.desc[2] = job.desc[2] + 4;
      post(job);
      job = new_read(5, fresh_row(), 0, 8'h80, POL_HARD);
      job.desc[3] = job.desc[3] + 2;
      post(job);
      job = new_read(6, fresh_row(), 1, 8'h04, POL_HARD);
      job.desc[2][addr_w] = 1'b1;
      post(job);
      job = new_read(6, fresh_row(), 1, 8'h08, POL_HARD);
      job.desc[3][63] = 1'b1;
      post(job);

      // Reserved descriptor fields are ignored
      job = new_read(7, fresh_row(), 2, 8'h42, POL_AUTO);
      page_noisy(job, 1e-3);
      job.desc[0][15:11] = 5'h1F;
      job.desc[0][47:42] = 6'h2A;
      job.desc[0][63] = 1'b1;
      job.desc[1][63:16] = 48'hABCD_1234_5678;
      post(job);
      finish_checks();
      require(env.sb.flags_seen[2] == 4 + 1 + 1 + 2 + 1 + 4 + 1 + 1 + 1 + 1, "17 invalid completions");
    endtask

    // Small rings that wrap many times
    task test_ring_wrap();
      tb_job job;
      setup(2, 4);
      consume_delay_max = 120;
      for (int i = 0; i < 30; i++) begin
        int mask = 0;
        while (mask == 0) mask = int'(env.rng.below(256)) & int'(env.rng.below(256));
        job = new_read(i % 8, fresh_row(), i % 4, mask, i % 3 == 0 ? POL_AUTO : POL_HARD);
        page_noisy(job, i % 5 == 0 ? 0.0 : 1.5e-3);
        post(job);
      end
      finish_checks();
      require(env.sb.records_done > 3 * cq_entries, "completion ring wrapped three times");
    endtask

    // Admission stops while the completion ring has no room
    task test_cq_full();
      tb_job jobs[5];
      int masks[5] = '{8'h0F, 8'hFF, 8'h0F, 8'h03, 8'hFF};
      bit hit;
      bit [31:0] fetch;
      setup(5, 4);
      consume_enable = 0;
      foreach (masks[i]) begin
        jobs[i] = new_read(i, fresh_row(), i % 3, masks[i], POL_HARD);
        page_noisy(jobs[i], 1e-3);
        post(jobs[i]);
      end
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 12, 60000, hit);
      if (!hit) tb_error("the first two jobs did not publish 12 records");
      wait_cycles(3000);
      reg_expect("TKN_CQ_RESV", 12);
      reg_expect("TKN_CQ_TAIL", 12);
      reg_expect("TKN_JQ_HEAD", 2);
      reg_read("TKN_JQ_FETCH", fetch);
      tb_info($sformatf("stalled on a full completion ring with JQ_FETCH %0d", fetch));
      if (fetch != 2 && fetch != 3) tb_error($sformatf("JQ_FETCH %0d while the third job waits", fetch));
      if (jobs[2].started) tb_error("job admitted without room in the completion ring");

      tb_info("consuming five records");
      consume(5);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 2, 60000, hit);
      if (!hit) tb_error("the third and fourth jobs did not complete");
      wait_cycles(3000);
      reg_expect("TKN_CQ_RESV", 2);
      if (jobs[4].started) tb_error("job admitted without room in the completion ring");

      tb_info("consuming the rest");
      consume_enable = 1;
      finish_checks();
    endtask

    // 32 jobs in flight while the request port is held
    task test_jobs_in_flight();
      tb_job job;
      bit [31:0] status;
      int jobs_seen;
      int most = 0;
      setup(6, 8);
      env.chan.hold_requests = 1;
      for (int i = 0; i < 40; i++) begin
        job = new_read(i % 8, fresh_row(), i % 3, 1 << (i % 8), i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, 1e-3);
        post(job);
      end
      for (int poll = 0; poll < 100 && most < 32; poll++) begin
        wait_cycles(300);
        last_progress = cycle;
        reg_read("TKN_STATUS", status);
        jobs_seen = int'((status & tb_const("TKN_STATUS_JOBS_MASK")) >> tb_const("TKN_STATUS_JOBS_SHIFT"));
        if (jobs_seen > most) most = jobs_seen;
      end
      tb_info($sformatf("%0d jobs in flight with the request port held", most));
      if (most != 32) tb_error($sformatf("STATUS shows at most %0d jobs in flight, expected 32", most));
      wait_cycles(3000);
      last_progress = cycle;
      reg_expect("TKN_STATUS", 32 << tb_const("TKN_STATUS_JOBS_SHIFT"), 0, tb_const("TKN_STATUS_JOBS_MASK"));
      reg_expect("TKN_JQ_FETCH", 32);
      env.chan.hold_requests = 0;
      while (env.sb.outstanding() > 0 && error_count < error_limit) begin
        wait_cycles(500);
        reg_read("TKN_STATUS", status);
        jobs_seen = int'((status & tb_const("TKN_STATUS_JOBS_MASK")) >> tb_const("TKN_STATUS_JOBS_SHIFT"));
        if (jobs_seen > 32) tb_error($sformatf("%0d jobs in flight", jobs_seen));
      end
      finish_checks();
    endtask

    // Drain under traffic, then resume
    task test_drain();
      tb_job jobs[16];
      bit hit;
      bit [31:0] fetch;
      bit [31:0] value;
      int started;
      setup(5, 8);
      env.chan.latency_min = 1500;
      env.chan.latency_max = 3000;
      foreach (jobs[i]) begin
        jobs[i] = new_read(i % 8, fresh_row(), i % 3, 8'h03 << (i % 7), POL_HARD);
        page_noisy(jobs[i], 1e-3);
        post(jobs[i]);
      end
      started = 0;
      while (started < 3) begin
        @(posedge vif.clk);
        started = 0;
        foreach (jobs[i]) started += jobs[i].started;
      end
      tb_info("setting CTRL.DRAIN");
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_DRAIN"));
      poll_reg("TKN_IRQ_STATUS", tb_const("TKN_IRQ_DRAINED"), tb_const("TKN_IRQ_DRAINED"), 200000, hit);
      if (!hit) tb_error("DRAINED never set");
      reg_read("TKN_JQ_FETCH", fetch);
      tb_info($sformatf("drained with JQ_FETCH %0d", fetch));
      env.sb.block_from_id = int'(fetch);
      reg_read("TKN_STATUS", value);
      if (!value[0] || (value & tb_const("TKN_STATUS_JOBS_MASK")) != 0)
        tb_error($sformatf("STATUS 0x%08h after DRAINED", value));
      begin
        bit [31:0] tail;
        bit [31:0] reserved;
        reg_read("TKN_CQ_TAIL", tail);
        reg_read("TKN_CQ_RESV", reserved);
        if (tail != reserved) tb_error($sformatf("drained with CQ_TAIL %0d behind CQ_RESV %0d", tail, reserved));
      end
      wait_cycles(1000);
      foreach (jobs[i]) begin
        if (i < int'(fetch) && jobs[i].records_left != 0)
          tb_error($sformatf("job %0d fetched before the drain but not completed", i));
        if (i >= int'(fetch) && jobs[i].started) tb_error($sformatf("job %0d started after the drain", i));
      end
      wait_cycles(3000);
      reg_expect("TKN_JQ_FETCH", fetch);
      reg_expect("TKN_STATUS", 1, 0, 1);
      tb_info("clearing CTRL.DRAIN");
      env.sb.block_from_id = -1;
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_DRAINED"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      finish_checks();
      require(fetch >= 3 && fetch < 16, "drain took effect in mid-traffic");
    endtask

    // Host beats offered in the first cycle after the next reset, and the
    // edges after release on which the first stream beats were taken
    bit [64:0] release_beats[$];
    int rd_first_edge;
    int host_first_edge;

    task watch_release();
      int rd_before = env.rd_beats_taken;
      int host_before = env.host_taken;
      rd_first_edge = -1;
      host_first_edge = -1;
      for (int edge_count = 1; edge_count <= 20000; edge_count++) begin
        @(posedge vif.clk);
        @(negedge vif.clk);
        if (!vif.rst_n) return;
        if (rd_first_edge < 0 && env.rd_beats_taken != rd_before) rd_first_edge = edge_count;
        if (host_first_edge < 0 && env.host_taken != host_before) host_first_edge = edge_count;
        if (rd_first_edge >= 0 && host_first_edge >= 0) return;
      end
    endtask

    // Reset in mid-traffic with an access in the first cycle after it
    task reset_with_access(int cycles_low = 6, bit ring_check = 1);
      bit [31:0] id_value = tb_const("TKN_ID_VALUE");
      #(1.0 + 0.5 * real'(env.rng.below(10)));
      vif.rst_n = 1'b0;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      repeat (cycles_low) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      foreach (release_beats[i]) env.host_beats.push_back(release_beats[i]);
      release_beats.delete();
      fork
        watch_release();
      join_none
      vif.paddr = reg_addr("TKN_STATUS");
      vif.pwrite = 1'b0;
      vif.pstrb = 4'h0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      @(posedge vif.clk);
      if (vif.pready !== 1'b0) tb_error("PREADY high on the first edge after reset");
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      if (vif.pready !== 1'b0) tb_error("PREADY high on the second edge after reset");
      @(posedge vif.clk);
      if (vif.pready !== 1'b0) tb_error("PREADY high on the third edge after reset");
      @(posedge vif.clk);
      if (vif.pready !== 1'b1) begin
        int edges = 4;
        while (vif.pready !== 1'b1 && edges < 50) begin
          @(posedge vif.clk);
          edges++;
        end
        tb_error($sformatf("first APB access after reset completed on edge %0d, not on edge 4", edges));
      end
      if (vif.prdata[0] !== 1'b1)
        tb_error($sformatf("STATUS read 0x%08h in the first access, IDLE expected", vif.prdata));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      @(posedge vif.clk);
      // Ring configuration written in the next access must take
      if (ring_check) begin
        reg_write("TKN_JQ_SIZE", 32'd3);
        reg_expect("TKN_JQ_SIZE", 32'd3, 0, 32'hF);
        reg_write("TKN_JQ_SIZE", 32'd0);
      end
      reg_expect("TKN_ID", id_value);
    endtask

    task traffic(input int pages, input real rber);
      tb_job job;
      for (int i = 0; i < pages; i++) begin
        job = new_read(i % 8, fresh_row(), i % 3, 8'hFF, i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, rber);
        post(job);
      end
    endtask

    task after_reset(bit keep_host = 0, bit check_values = 1);
      env.sb.clear();
      env.sb.scratch = 0;
      env.sb.soft_owner = null;
      post_q.delete();
      env.chan.faults.delete();
      env.axi.rules.delete();
      if (!keep_host) env.host_beats.delete();
      if (tkn_model_init(code_path) != 0) tb_error("reference model reload failed");
      tkn_rec_reset(has_soft, has_rlt);
      if (check_values) check_reset_values();
    endtask

    // Wait for a condition on the bus models, with a time-out
    task wait_for_stream(int timeout);
      int waited = 0;
      while (env.chan_beat <= 100 && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.chan_beat <= 100) tb_error("no codeword in flight to reset into");
    endtask

    task wait_for_write(int timeout);
      int waited = 0;
      while (env.axi_write_pending == 0 && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.axi_write_pending == 0) tb_error("no AXI write in flight to reset into");
    endtask

    task test_reset_traffic();
      setup(5, 8);
      env.chan.gap_pm = 20;
      traffic(12, 1e-3);
      wait_records(6, 200000);
      stop_host();
      wait_for_stream(100000);
      tb_info("reset in the middle of a codeword");
      reset_with_access();
      after_reset();

      setup(5, 8);
      env.axi.w_ready_pm = 300;
      traffic(8, 0.0);
      wait_records(5, 200000);
      stop_host();
      wait_for_write(100000);
      tb_info("reset in the middle of an AXI write");
      reset_with_access();
      after_reset();

      setup(5, 8);
      env.axi.w_ready_pm = 1000;
      traffic(3, 2e-3);
      finish_checks();
    endtask

    // Bus model states that a reset can be aimed at
    function int bus_state(string name);
      case (name)
        "read": return env.axi_read_pending;
        "response": return env.axi_b_pending;
        "request": return int'(env.chan_req_waiting);
        "channel response": return env.chan_rsp_pending;
        "program": return env.chan_prog_beats;
        "host": return env.host_taken;
        "read-back": return env.sb.soft_owner != null ? env.sb.soft_owner.soft_rb_beats : 0;
        "stream": return env.chan_beat;
        "decoding":
        return int'(env.sb.soft_owner != null && env.sb.soft_owner.soft_spill_beats >= 870 &&
                    env.sb.soft_owner.soft_rb_beats == 0);
        default: begin
          tb_error($sformatf("no bus state named %s", name));
          return 0;
        end
      endcase
    endfunction

    // Wait for a bus model state to reset into, with a time-out
    task wait_state(string what, string name, int least, int timeout);
      int waited = 0;
      while (bus_state(name) < least && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
      if (bus_state(name) < least) tb_error($sformatf("no %s to reset into after %0d cycles", what, timeout));
      else tb_info($sformatf("reset with %s", what));
    endtask

    // End a reset phase and start the next one on a fresh ring
    task reset_phase(int cycles_low = 6);
      stop_host();
      reset_with_access(cycles_low);
      after_reset();
      setup(5, 8);
    endtask

    // Transfers offered in the first cycle after a reset in mid-traffic: a
    // codeword whose tag has no read, the first host beat of a write job and an
    // APB read; each waits for its ready and is taken exactly once
    task test_reset_first_cycle();
      tb_job write_job;
      tb_job job;
      setup(5, 8);
      env.chan.gap_pm = 0;
      job = new_write(0, fresh_row(), 1);
      post(job);
      traffic(4, 1e-3);
      wait_state("a page half written and codewords streaming", "program", 3 * CW_WORDS, 200000);
      stop_host();

      write_job = new_write(1, fresh_row(), 2);
      release_beats = write_job.host_beats;
      env.chan.orphans = 2;
      tb_info("reset with a codeword of no read and a host beat offered in the first cycle after it");
      reset_with_access(1 + int'(env.rng.below(8)), 0);
      after_reset(1, 0);

      // The block is busy while it discards the codewords, so the rings are set up after them
      begin
        int waited = 0;
        bit hit;
        while (env.sb.cnt_stream_err < 2 && waited < 20000) begin
          @(posedge vif.clk);
          waited++;
        end
        require(env.sb.cnt_stream_err == 2, "both codewords of no read taken after the reset");
        poll_reg("TKN_STATUS", tb_const("TKN_STATUS_IDLE"), tb_const("TKN_STATUS_IDLE"), 20000, hit);
        if (!hit) tb_error("block not idle after discarding the codewords of no read, with a host beat offered");
        reg_expect("TKN_CNT_STREAM_ERR", 2);
        reg_expect("TKN_IRQ_STATUS", tb_const("TKN_IRQ_STREAM_ERR"));
        reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_STREAM_ERR"));
      end
      setup(5, 8);
      post_q.push_back(write_job);
      job = new_read(2, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);
      wait_done();
      tb_info($sformatf("first read stream beat taken on edge %0d after reset, first host beat on edge %0d",
                        rd_first_edge, host_first_edge));
      if (rd_first_edge != 3 && rd_first_edge != 4)
        tb_error($sformatf("read stream beat offered in the first cycle after reset taken on edge %0d, expected edge 3 or 4",
                           rd_first_edge));
      if (host_first_edge >= 0 && host_first_edge < 3)
        tb_error($sformatf("host beat taken on edge %0d after reset, before the internal release", host_first_edge));
      finish_checks();
      require(env.sb.cnt_stream_err == 2, "both codewords of no read discarded once");
      require(env.sb.programs_done == 1, "the write job whose first beat was offered in the first cycle programmed");
      require(env.host_beats.size() == 0, "every host beat offered after the reset taken");
    endtask

    // Reset with a transfer of each port in flight, then traffic on every port
    task test_reset_ports();
      tb_job job;
      setup(5, 8);

      env.axi.rd_latency_min = 300;
      env.axi.rd_latency_max = 400;
      traffic(2, 1e-3);
      wait_state("a descriptor read waiting for its data", "read", 1, 20000);
      reset_phase();
      env.axi.rd_latency_min = 1;
      env.axi.rd_latency_max = 8;

      env.chan.hold_requests = 1;
      traffic(2, 1e-3);
      wait_state("a channel request waiting for its ready", "request", 1, 20000);
      reset_phase(1);
      env.chan.hold_requests = 0;

      env.chan.rsp_latency_min = 500;
      env.chan.rsp_latency_max = 600;
      traffic(2, 0.0);
      wait_state("a channel response waiting to be sent", "channel response", 1, 40000);
      reset_phase();
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 6;

      env.host_gap_pm = 600;
      post(new_write(3, fresh_row(), 0));
      wait_state("a host sector half taken", "host", env.host_taken + 130, 40000);
      reset_phase();
      env.host_gap_pm = 0;

      post(new_write(4, fresh_row(), 1));
      wait_state("a codeword half sent on the write stream", "program", CW_WORDS + 580, 60000);
      env.chan.wr_ready_pm = 0;
      wait_cycles(40);
      reset_phase(2);
      env.chan.wr_ready_pm = 1000;

      env.axi.b_latency_min = 300;
      env.axi.b_latency_max = 400;
      traffic(2, 0.0);
      wait_state("record and data writes waiting for their responses", "response", 3, 60000);
      reset_phase();
      env.axi.b_latency_min = 0;
      env.axi.b_latency_max = 8;

      if (has_soft != 0) begin
        env.axi.rd_latency_min = 100;
        env.axi.rd_latency_max = 200;
        job = new_read(5, fresh_row(), 1, 8'h01, POL_SOFT2);
        cw_noisy(job, 0, 2e-3);
        post(job);
        wait_state("the bins being read back", "read-back", 1, 300000);
        reset_phase();
        env.axi.rd_latency_min = 1;
        env.axi.rd_latency_max = 8;
      end

      tb_info("traffic on every port after the last reset");
      for (int i = 0; i < 2; i++) begin
        job = new_write(6 + i, fresh_row(), i);
        post(job);
      end
      traffic(3, 1.5e-3);
      if (has_soft != 0) begin
        job = new_read(5, fresh_row(), 1, 8'h02, POL_SOFT1);
        cw_noisy(job, 1, 2e-3);
        post(job);
      end
      finish_checks();
      require(env.sb.programs_done == 2, "two pages programmed after the last reset");
    endtask

    // APB accesses that meet a reset: a write held in its access phase through
    // the reset, a write in the first cycle after reset, and a reset asserted
    // again before the internal release
    task test_reset_apb();
      int edges;
      setup(5, 8);
      traffic(2, 1e-3);
      wait_records(4, 100000);
      stop_host();

      tb_info("ERASE_THR write in its access phase when the reset comes");
      @(posedge vif.clk);
      vif.paddr <= reg_addr("TKN_ERASE_THR");
      vif.pwrite <= 1'b1;
      vif.pwdata <= 32'd77;
      vif.pstrb <= 4'hF;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      #(1.0 + 0.5 * real'(env.rng.below(10)));
      vif.rst_n = 1'b0;
      repeat (4) begin
        @(posedge vif.clk);
        #1;
        if (vif.pready !== 1'b0) tb_error("PREADY high in reset");
      end
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      edges = 0;
      do begin
        @(posedge vif.clk);
        edges++;
      end while (vif.pready !== 1'b1 && edges < 50);
      if (edges != 4) tb_error($sformatf("write held through the reset completed on edge %0d, not on edge 4", edges));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      @(posedge vif.clk);
      after_reset(0, 0);
      reg_expect("TKN_ERASE_THR", 32'd77);

      tb_info("ERASE_THR write in the first cycle after reset");
      #(1.0 + 0.5 * real'(env.rng.below(10)));
      vif.rst_n = 1'b0;
      repeat (3) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      vif.paddr = reg_addr("TKN_ERASE_THR");
      vif.pwrite = 1'b1;
      vif.pwdata = 32'd55;
      vif.pstrb = 4'hF;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      edges = 1;
      do begin
        @(posedge vif.clk);
        edges++;
      end while (vif.pready !== 1'b1 && edges < 50);
      if (edges != 4) tb_error($sformatf("write in the first cycle after reset completed on edge %0d, not on edge 4", edges));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      @(posedge vif.clk);
      reg_expect("TKN_ERASE_THR", 32'd55);

      tb_info("reset asserted again on the first edge after its release");
      #(1.0 + 0.5 * real'(env.rng.below(10)));
      vif.rst_n = 1'b0;
      repeat (2) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      #1;
      if (vif.pready !== 1'b0) tb_error("PREADY high on the first edge after reset");
      vif.rst_n = 1'b0;
      @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      #1;
      if (vif.pready !== 1'b0) tb_error("PREADY high on the first edge after the second reset");
      stop_host();
      reset_with_access(2);
      after_reset();

      setup(5, 8);
      traffic(3, 1e-3);
      post(new_write(4, fresh_row(), 1));
      finish_checks();
      require(env.sb.programs_done == 1, "a page programmed after the resets");
    endtask

    // Slow output over hundreds of codewords
    task test_axi_backpressure();
      tb_job job;
      real rates[] = '{5e-4, 2e-3, 4e-3, 1.3e-2};
      setup(5, 9);
      env.axi.w_ready_pm = 200;
      env.axi.aw_ready_pm = 400;
      env.axi.ar_ready_pm = 500;
      env.axi.b_latency_min = 10;
      env.axi.b_latency_max = 150;
      env.axi.rd_latency_max = 60;
      env.axi.r_gap_pm = 100;
      env.axi.reorder = 1;
      env.chan.latency_min = 20;
      env.chan.latency_max = 80;
      measure_tready = 1;
      stalls_on = 1;
      fork
        write_stalls(12000, 5000, 200);
      join_none
      for (int i = 0; i < 25; i++) begin
        job = new_read(i % 8, fresh_row(), i % 3, 8'hFF, i % 2 == 0 ? POL_HARD : POL_AUTO);
        for (int k = 0; k < 8; k++) begin
          int pick = int'(env.rng.below(100));
          cw_noisy(job, k, rates[pick < 35 ? 0 : pick < 70 ? 1 : pick < 96 ? 2 : 3]);
        end
        post(job);
      end
      wait_done();
      stalls_on = 0;
      finish_checks();
      tb_info($sformatf("%0d codewords under write backpressure, TREADY low for %0d cycles",
                        env.sb.records_done, tready_drops));
      require(env.sb.records_done == 200, "200 codewords");
    endtask

    // A few errors that clear within the first iteration
    task test_iter1_clear();
      tb_job job;
      setup(5, 8);
      for (int p = 0; p < 3; p++) begin
        job = new_read(p, fresh_row(), p, 8'hFF, POL_HARD);
        for (int k = 0; k < 8; k++) begin
          if (p < 2) cw_flips(job, k, 1 + (k % 3), 0, 128 * (4 + 5 * k) - 1);
          else cw_flips(job, k, 1 + (k % 2), 128 * 130, CW_BITS - 1);
        end
        post(job);
      end
      finish_checks();
      require(seen(ST_CORRECTED, 1) >= 20, "at least 20 codewords corrected in iteration 1");
    endtask

    // Runs of 8-iteration codewords between fast ones
    task test_slow_codewords();
      tb_job job;
      string pattern = "FFFSFFFSSFFFSSSFFFSFFFFSSFFFFSSSFFFFSFFFSSFFFFFF";
      longint unsigned short_runs;
      setup(5, 8);
      env.chan.latency_min = 5;
      env.chan.latency_max = 20;
      env.chan.interleave = 0;
      measure_tready = 1;
      tready_drops = 0;
      for (int p = 0; p < 6; p++) begin
        job = new_read(0, fresh_row(), p % 3, 8'hFF, POL_HARD);
        for (int k = 0; k < 8; k++) cw_noisy(job, k, pattern[8 * p + k] == "S" ? 1.3e-2 : 3e-4);
        post(job);
      end
      wait_done();
      short_runs = tready_drops;
      tb_info($sformatf("runs of up to three slow codewords: TREADY low for %0d cycles", short_runs));
      if (short_runs != 0)
        tb_error($sformatf("TREADY dropped for %0d cycles with runs of at most three 8-iteration codewords",
                           short_runs));
      tready_drops = 0;
      for (int p = 0; p < 3; p++) begin
        job = new_read(0, fresh_row(), p, 8'hFF, POL_HARD);
        page_noisy(job, p == 1 ? 1.3e-2 : 3e-4);
        post(job);
      end
      finish_checks();
      tb_info($sformatf("run of eight slow codewords: TREADY low for %0d cycles", tready_drops));
      require(seen(ST_UNCORR, 8) >= 20, "at least 20 codewords using 8 iterations");
    endtask

    // First beats at every distance from the previous last beat, with and without write stalls
    task test_slot_collisions();
      tb_job job;
      setup(5, 8);
      env.chan.latency_min = 5;
      env.chan.latency_max = 20;
      env.chan.interleave = 0;
      for (int gap = 0; gap < 25; gap++) env.chan.gap_after_last.push_back(gap);
      for (int p = 0; p < 6; p++) begin
        job = new_read(p % 2, fresh_row(), p % 3, 8'hFF, POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      wait_done();
      tb_info("repeating with AXI write data held back");
      stalls_on = 1;
      fork
        write_stalls(6000, 3500, 1000);
      join_none
      for (int p = 0; p < 6; p++) begin
        job = new_read(p % 2, fresh_row(), p % 3, 8'hFF, POL_AUTO);
        page_noisy(job, 1e-3);
        post(job);
      end
      wait_done();
      stalls_on = 0;
      finish_checks();
      require(seen(ST_CORRECTED) >= 80, "at least 80 decoded codewords");
    endtask

    // More pages with failures than recovery contexts, one codeword of the oldest behind them
    task test_recovery_contexts_full();
      tb_job first;
      tb_job job;
      setup(5, 8);
      env.chan.latency_min = 5;
      env.chan.latency_max = 40;
      for (int p = 0; p < 10; p++) begin
        job = new_read(p % 8, fresh_row(), p % 3, 8'h03, POL_AUTO);
        cw_noisy(job, 0, 1.5e-2);
        cw_noisy(job, 1, 0.0);
        if (p == 0) begin
          first = job;
          env.chan.add_fault(job.die, job.row, job.ptype, 1, 1, F_SHORT);
        end
        post(job);
      end
      finish_checks();
      require(first.cw[1].reads == 2, "the oldest page's codeword read again behind the failures");
    endtask

    // Random traffic with backpressure everywhere
    task test_random();
      tb_job job;
      int jobs = 24;
      setup(env.rng.range(2, 6), env.rng.range(4, 9));
      env.axi.ar_ready_pm = env.rng.range(300, 1000);
      env.axi.aw_ready_pm = env.rng.range(300, 1000);
      env.axi.w_ready_pm = env.rng.range(300, 1000);
      env.axi.r_gap_pm = env.rng.range(0, 300);
      env.axi.rd_latency_max = env.rng.range(1, 80);
      env.axi.b_latency_max = env.rng.range(1, 80);
      env.axi.reorder = env.rng.chance(500);
      env.chan.req_ready_pm = env.rng.range(300, 1000);
      env.chan.gap_pm = env.rng.range(0, 150);
      env.chan.latency_min = env.rng.range(5, 100);
      env.chan.latency_max = env.chan.latency_min + env.rng.range(0, 600);
      env.chan.rsp_latency_max = env.rng.range(0, 40);
      env.chan.interleave = env.rng.chance(700);
      env.chan.fail_pm = env.rng.range(10, 80);
      env.chan.stream_err_pm = env.rng.range(5, 40);
      consume_delay_max = env.rng.range(0, 400);
      tb_info($sformatf("rings %0d/%0d entries, AXI ready %0d/%0d/%0d, request ready %0d, gaps %0d, FAIL %0d, stream errors %0d",
                        jq_entries, cq_entries, env.axi.ar_ready_pm, env.axi.aw_ready_pm, env.axi.w_ready_pm,
                        env.chan.req_ready_pm, env.chan.gap_pm, env.chan.fail_pm, env.chan.stream_err_pm));
      for (int i = 0; i < jobs; i++) begin
        int mask = env.rng.chance(300) ? 8'hFF : int'(env.rng.below(255)) + 1;
        job = new_read(int'(env.rng.below(8)), fresh_row(), int'(env.rng.below(4)), mask,
                       env.rng.chance(500) ? POL_HARD : POL_AUTO);
        if (env.rng.chance(50)) begin
          case (env.rng.below(4))
            0: job.desc[0][7:0] = 8'd0;
            1: job.desc[0][59:56] = 4'(env.rng.range(5, 15));
            2: job.desc[2] = job.desc[2] + 4;
            default: job.desc[0][55:48] = 8'd0;
          endcase
        end
        for (int k = 0; k < 8; k++) begin
          if (mask[k]) begin
            int pick = int'(env.rng.below(100));
            if (pick < 30) cw_noisy(job, k, 1e-4 * real'(env.rng.below(3)));
            else if (pick < 70) cw_noisy(job, k, 1e-3 * real'(env.rng.range(1, 6)));
            else if (pick < 78) cw_noisy(job, k, 1.4e-2);
            else if (pick < 83) cw_erased(job, k, int'(env.rng.below(200)));
            else if (pick < 88) cw_noisy(job, k, 1e-3 * real'(env.rng.below(4)), 1);
            else cw_flips(job, k, env.rng.range(1, 6), 0, CW_BITS - 1);
          end
        end
        if (env.rng.chance(60))
          env.axi.add_rule(1, job.data_addr, job.data_addr + 8 * DATA_BYTES, 0, 1);
        post(job);
      end

      // Drop error rules whose buffers were never written, since their codewords failed
      wait_done();
      env.axi.rules.delete();
      finish_checks();
      tb_info($sformatf("%0d completions, %0d stream errors, %0d FAIL responses", env.sb.records_done,
                        env.sb.cnt_stream_err, env.sb.cnt_read_fail));
    endtask

    // 64 pages from the cell model at RBER 1e-3, output always ready
    task test_throughput();
      tb_job job;
      int pages = 64;
      real share;
      real rber_sum = 0.0;
      byte levels[7] = '{default: 0};
      real target = 1e-3;
      real realized = 0.0;
      setup(7, 10);
      env.chan.latency_min = 20;
      env.chan.latency_max = 60;
      env.chan.gap_pm = 0;
      env.axi.rd_latency_min = 1;
      env.axi.rd_latency_max = 2;
      env.axi.b_latency_min = 0;
      env.axi.b_latency_max = 1;
      tkn_model_tlc_config(0.0, 0.0, env.seed);
      for (int die = 0; die < 8; die++) for (int r = 0; r < 3; r++) tlc_row(die, 24'h100 + 16 * r + die);
      // Raise the model's target until the 64 pages as read reach RBER 1e-3
      for (int attempt = 0; attempt < 8 && realized < 1e-3; attempt++) begin
        if (tkn_model_tlc_set_rber(target) != 0) tb_error($sformatf("cell model could not reach RBER %0.3e", target));
        rber_sum = 0.0;
        for (int i = 0; i < pages; i++) begin
          int page = i / 8;
          rber_sum += tkn_model_tlc_rber(i % 8, 24'h100 + 16 * (page / 3) + i % 8, page % 3, levels);
        end
        realized = rber_sum / pages;
        tb_info($sformatf("cell model target RBER %0.3e gives %0.3e over the 64 pages", target, realized));
        if (realized < 1e-3) target = target * 1.02e-3 / realized;
      end
      if (realized < 1e-3) tb_error("the 64 pages never reached RBER 1e-3");
      for (int i = 0; i < pages; i++) begin
        int die = i % 8;
        int page = i / 8;
        int row = 24'h100 + 16 * (page / 3) + die;
        job = new_read(die, row, page % 3, 8'hFF, POL_AUTO);
        post(job);
      end
      measure_tready = 1;
      tready_drops = 0;
      finish_checks();
      share = real'(env.sb.finished_bf) / real'(env.sb.records_done);
      $display("THROUGHPUT pages %0d, codewords %0d, cell model target RBER %0.3e, realized RBER %0.3e",
               pages, env.sb.records_done, target, realized);
      if (tready_drops != 0)
        $display("THROUGHPUT s_rd_tready dropped while s_rd_tvalid high: yes (%0d cycles)", tready_drops);
      else
        $display("THROUGHPUT s_rd_tready dropped while s_rd_tvalid high: no");
      $display("THROUGHPUT finished in the bit-flipping decoder: %0d of %0d (%0.2f%%)", env.sb.finished_bf,
               env.sb.records_done, 100.0 * share);
      if (tready_drops != 0) tb_error("s_rd_tready dropped during the throughput run");
      if (share < 0.995) tb_error("fewer than 99.5% of codewords finished in the bit-flipping decoder");
      require(env.sb.records_done == 8 * pages, "512 codewords");
    endtask

    // Builds without the soft decoder or the tracking cache
    task build_smoke();
      tb_job job;
      bit [31:0] value;
      check_reset_values();
      setup(5, 8);
      for (int p = 0; p < 3; p++) begin
        job = new_read(p, fresh_row(), p, 8'hFF, p == 1 ? POL_AUTO : POL_HARD);
        for (int k = 0; k < 8; k++) cw_noisy(job, k, k == 7 ? 1.4e-2 : 1e-3 * real'(k));
        post(job);
      end
      if (has_soft == 0) begin
        for (int p = 0; p < 3; p++) begin
          int masks[3] = '{8'h81, 8'h42, 8'h24};
          job = new_read(p, fresh_row(), 0, masks[p], POL_SOFT1 + p);
          post(job);
        end
      end
      if (has_rlt == 0) begin
        reg_write("TKN_RLT_FLUSH", 3);
        reg_write("TKN_RLT_AGE_NOW", 1);
        reg_read("TKN_RLT_FLUSH", value);
        if (value[31]) tb_error("tracking sweep busy in a build without the tracking cache");
      end
      finish_checks();
    endtask

    task test_soft0_smoke();
      if (has_soft != 0) tb_error("top_soft0_smoke needs the TKN_SOFT=0 build");
      build_smoke();
      require(seen(ST_UNCORR, 0) >= 6, "soft jobs completed as unsupported");
    endtask

    task test_rlt0_smoke();
      if (has_rlt != 0) tb_error("top_rlt0_smoke needs the TKN_RLT=0 build");
      build_smoke();
    endtask

    task run(string name);
      case (name)
        "top_clean_page": test_clean_page();
        "top_corrected_page": test_corrected_page();
        "top_hard_fail": test_hard_fail();
        "top_erased_page": test_erased_page();
        "top_wrong_codeword_crc": test_wrong_codeword_crc();
        "top_stream_errors": test_stream_errors();
        "top_read_fail_cap": test_read_fail_cap();
        "top_axi_errors": test_axi_errors();
        "top_invalid_desc": test_invalid_desc();
        "top_ring_wrap": test_ring_wrap();
        "top_cq_full": test_cq_full();
        "top_jobs_in_flight": test_jobs_in_flight();
        "top_drain": test_drain();
        "top_reset_traffic": test_reset_traffic();
        "top_reset_first_cycle": test_reset_first_cycle();
        "top_reset_ports": test_reset_ports();
        "top_reset_apb": test_reset_apb();
        "top_soft0_reset_first_cycle": test_reset_first_cycle();
        "top_soft0_reset_ports": test_reset_ports();
        "top_rlt0_reset_first_cycle": test_reset_first_cycle();
        "top_rlt0_reset_ports": test_reset_ports();
        "top_axi_backpressure": test_axi_backpressure();
        "top_iter1_clear": test_iter1_clear();
        "top_slow_codewords": test_slow_codewords();
        "top_random": test_random();
        "top_throughput": test_throughput();
        "top_slot_collisions": test_slot_collisions();
        "top_recovery_contexts_full": test_recovery_contexts_full();
        "top_soft0_smoke": test_soft0_smoke();
        "top_rlt0_smoke": test_rlt0_smoke();
        default: tb_error($sformatf("no test named %s", name));
      endcase
    endtask
  endclass
