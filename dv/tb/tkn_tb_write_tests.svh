// Write path and statistics tests

  class tb_write_tests extends tb_rec_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Read back a written page and compare its data with the sectors as programmed
    function tb_job read_back(tb_job written, int policy = POL_HARD);
      tb_job job = new_read(written.die, written.row, written.ptype, 8'hFF, policy);
      for (int k = 0; k < 8; k++) begin
        job.cw[k] = new;
        job.cw[k].sector = written.cw[k].sector;
      end
      return job;
    endfunction

    function void check_read_back(tb_job job, tb_job written);
      for (int k = 0; k < 8; k++) begin
        if (written.cw[k].host_beats != 260 || written.cw[k].prog_fail) continue;
        if (job.cw[k].last_status != ST_CLEAN && job.cw[k].last_status != ST_CORRECTED &&
            job.cw[k].last_status != ST_RECOVERED) begin
          tb_error($sformatf("job %0d cw %0d: written sector read back as %s", job.id, k,
                             status_name(job.cw[k].last_status)));
        end else if (job.cw[k].last_status != ST_RECOVERED) begin
          int differ = 0;
          for (int b = 0; b < SECTOR_BYTES; b++) differ += job.cw[k].decoded[b] != written.cw[k].sector[b];
          if (differ != 0)
            tb_error($sformatf("job %0d cw %0d: %0d bytes of the read-back sector differ from the sector written",
                               job.id, k, differ));
        end
      end
    endfunction

    // A page written, stored through the channel model and read back
    task test_write_page();
      tb_job writes[3];
      tb_job reads[3];
      setup(5, 8);
      foreach (writes[i]) begin
        writes[i] = new_write(i, fresh_row(), i, '{default: 260});
        post(writes[i]);
      end
      wait_done();
      tb_info($sformatf("write stream: largest gap between codewords of a page %0d cycles, inside a codeword %0d cycles",
                        env.wr_gap_between_max, env.wr_gap_inside_max));
      if (env.wr_gap_between_max != 0 || env.wr_gap_inside_max != 0)
        tb_error("m_wr_tvalid idle inside a page while the host and channel streams were ready");
      foreach (writes[i]) begin
        reads[i] = read_back(writes[i], i == 1 ? POL_AUTO : POL_HARD);
        post(reads[i]);
      end
      wait_done();
      foreach (writes[i]) check_read_back(reads[i], writes[i]);
      tb_info("three pages of one TLC row written through the cell model and read back");
      begin
        int row = fresh_row();
        tkn_model_tlc_config(1.2, 0.0, env.seed);
        for (int ptype = 0; ptype < 3; ptype++) begin
          writes[ptype] = new_write(5, row, ptype);
          env.store_tlc[page_key(5, row, ptype)] = 1;
          post(writes[ptype]);
        end
        wait_done();
        for (int ptype = 0; ptype < 3; ptype++) begin
          reads[ptype] = read_back(writes[ptype], POL_AUTO);
          post(reads[ptype]);
        end
        wait_done();
        foreach (writes[i]) check_read_back(reads[i], writes[i]);
      end
      finish_checks();
      require(env.sb.programs_done == 6, "six pages programmed");
      require(seen(ST_CLEAN) >= 48 + 24, "every written codeword completed clean and read back clean");
    endtask

    // Short and long host sectors
    task test_enc_framing();
      tb_job job;
      tb_job back;
      bit [31:0] value;
      int lengths[8] = '{260, 1, 259, 261, 300, 260, 130, 520};
      setup(5, 8);
      job = new_write(0, fresh_row(), 1, lengths);
      post(job);
      job = new_write(1, fresh_row(), 2, '{default: 260});
      post(job);
      wait_done();
      reg_read("TKN_IRQ_STATUS", value);
      if (!value[5]) tb_error($sformatf("IRQ_STATUS 0x%02h without HOST_ERR after misframed sectors", value));
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_HOST_ERR"));
      reg_expect("TKN_IRQ_STATUS", 0, 0, tb_const("TKN_IRQ_HOST_ERR"));
      back = read_back(env.sb.jobs[0], POL_HARD);
      post(back);
      wait_done();
      for (int k = 0; k < 8; k++) begin
        if (lengths[k] != 260 && back.cw[k].last_status != ST_CRC)
          tb_error($sformatf("misframed sector %0d read back as %s, not as a CRC mismatch", k,
                             status_name(back.cw[k].last_status)));
      end
      check_read_back(back, env.sb.jobs[0]);
      wait_done();

      // Sector 7 misframed, with the program response in the cycle after the
      // last write stream beat, before the encoder may have reported the sector
      tb_info("program responses in the cycle after the last write stream beat");
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
      begin
        int last_lengths[5] = '{259, 261, 1, 260, 400};
        foreach (last_lengths[i]) begin
          int page_lengths[8] = '{default: 260};
          page_lengths[7] = last_lengths[i];
          job = new_write(2 + i, fresh_row(), i % 3, page_lengths);
          if (i == 2) env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
          post(job);
        end
      end
      finish_checks();
      require(env.sb.flags_seen[2] == 6 + 4, "ten misframed sectors completed with the invalid flag");
      require(env.sb.flags_seen[0] == 8, "a failed program completed with the read-failure flag");
    endtask

    // Host stream gaps and channel write stream backpressure
    task test_write_backpressure();
      tb_job writes[4];
      setup(5, 8);
      env.host_gap_pm = 400;
      env.chan.wr_ready_pm = 300;
      foreach (writes[i]) begin
        writes[i] = new_write(i, fresh_row(), i % 4);
        post(writes[i]);
      end
      wait_done();
      env.host_gap_pm = 0;
      env.chan.wr_ready_pm = 1000;
      tb_info("host stream held back for a long time");
      env.host_hold = 1;
      writes[0] = new_write(4, fresh_row(), 0);
      post(writes[0]);
      wait_cycles(20000);
      last_progress = cycle;
      if (env.sb.programs_done != 4) tb_error("a page programmed without its host data");
      env.host_hold = 0;
      foreach (writes[i]) begin
        tb_job back;
        if (i == 0) continue;
        back = read_back(writes[i]);
        post(back);
      end
      finish_checks();
      require(env.sb.programs_done == 5, "five pages programmed");
    endtask

    // Reset in the middle of a write, with an access in the first cycle after it
    task test_write_reset();
      tb_job job;
      int waited = 0;
      setup(5, 8);
      env.chan.wr_ready_pm = 600;
      for (int i = 0; i < 3; i++) begin
        job = new_write(i, fresh_row(), i);
        post(job);
      end
      while (env.host_taken < 260 * 3 + 100 && waited < 300000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(env.host_taken >= 260 * 3, "host sectors taken before the reset");
      stop_host();
      tb_info("reset in the middle of a write");
      reset_with_access();
      after_reset();
      setup(5, 8);
      env.chan.wr_ready_pm = 1000;
      for (int i = 0; i < 2; i++) begin
        job = new_write(3 + i, fresh_row(), i);
        post(job);
      end
      wait_done();
      job = read_back(env.sb.jobs[0]);
      post(job);
      finish_checks();
      check_read_back(job, env.sb.jobs[0]);
      require(env.sb.programs_done == 2, "two pages programmed after the reset");
    endtask

    // Write and read jobs mixed in the ring, completions in job order
    task test_write_mixed();
      tb_job written[$];
      setup(4, 7);
      for (int i = 0; i < 12; i++) begin
        tb_job job;
        if (i % 3 == 1) begin
          job = new_write(i % 8, fresh_row(), i % 3);
          written.push_back(job);
        end else begin
          job = new_read(i % 8, fresh_row(), i % 3, i % 2 == 0 ? 8'hFF : 8'h5A, i % 4 == 0 ? POL_AUTO : POL_HARD);
          page_noisy(job, 1e-3);
        end
        post(job);
      end
      wait_done();
      foreach (written[i]) post(read_back(written[i], POL_AUTO));
      finish_checks();
      require(env.sb.programs_done == 4, "four pages programmed between reads");
    endtask

    // Program FAIL responses
    task test_write_fail();
      tb_job job;
      setup(5, 8);
      job = new_write(0, fresh_row(), 0);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      post(job);
      job = new_write(1, fresh_row(), 1, '{260, 260, 100, 260, 260, 260, 260, 260});
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      post(job);
      job = new_write(2, fresh_row(), 2);
      post(job);
      finish_checks();
      require(env.sb.flags_seen[0] == 16, "sixteen write codewords with the read-failure flag");
    endtask

    // Every counter and statistics register against the model, over mixed traffic
    task test_stats();
      tb_job job;
      setup(6, 9);
      load_luts();
      tlc_drift(2.0);
      env.chan.fail_pm = 10;
      env.chan.stream_err_pm = 10;
      for (int i = 0; i < 12; i++) begin
        int policy = i % 4 == 0 ? POL_SOFT3 : i % 4 == 1 ? POL_AUTO : i % 4 == 2 ? POL_HARD : POL_SOFT2;
        if (has_soft == 0 && policy >= POL_SOFT1) policy = POL_AUTO;
        job = new_read(i % 8, tlc_fresh_row(i % 8), i % 3, i % 3 == 0 ? 8'hFF : 8'h0F, policy);
        set_lut(job, i % 8);
        post(job);
        if (i % 5 == 4) post(new_write(i % 8, fresh_row(), 1));
      end
      job = new_read(0, fresh_row(), 1, 8'hFF, POL_HARD);
      for (int k = 0; k < 8; k++) cw_erased(job, k, k * 20);
      post(job);
      wait_done();
      check_counters();
      tb_info("clearing the counters");
      reg_write("TKN_STATS_CLEAR", tb_const("TKN_STATS_CLEAR_COUNTERS"));
      check_counters();
      env.chan.fail_pm = 0;
      env.chan.stream_err_pm = 0;
      for (int i = 0; i < 4; i++) begin
        job = new_read(i, tlc_fresh_row(i), 1, 8'h33, i % 2 == 0 ? POL_AUTO : POL_HARD);
        post(job);
      end
      finish_checks();
      report_recovery();
      require(env.sb.cnt_corr_bits > 0, "corrected bits counted after the clear");
    endtask

    // Completion counters against the records that CQ_TAIL has published,
    // sampled while later records are written but not yet published
    task test_stats_publish();
      tb_job slow;
      tb_job job;
      int samples = 0;
      int ahead = 0;
      int waited = 0;
      int bins_hit = 0;
      int flips = 0;
      bit [31:0] tail_before;
      bit [31:0] tail_after;
      bit [31:0] counts[7];
      int want[7];
      int fields[16];
      string diff;
      setup(5, 8);
      consume_enable = 0;
      env.axi.b_latency_min = 20;
      env.axi.b_latency_max = 160;
      env.axi.reorder = 1;

      // A soft codeword first, then pages of every outcome that finish behind it
      slow = soft_image_job(0, 8'h01, POL_SOFT3, 3e-3, 1e-3);
      post(slow);
      job = new_read(1, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      job = new_read(2, fresh_row(), 1, 8'hFF, POL_HARD);
      page_noisy(job, 1.5e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 3, F_SHORT);
      post(job);
      job = new_read(3, fresh_row(), 2, 8'h0F, POL_HARD);
      cw_erased(job, 0, 10);
      cw_noisy(job, 1, 1.5e-2);
      cw_noisy(job, 2, 0.0, 1);
      cw_noisy(job, 3, 2e-3, 1);
      post(job);
      job = new_read(4, fresh_row(), 0, 8'h03, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      post(job);
      post(new_write(5, fresh_row(), 1));

      while (waited < 400000) begin
        reg_read("TKN_CQ_TAIL", tail_before);
        for (int i = 0; i < 7; i++) reg_read(counter_regs[i], counts[i]);
        reg_read("TKN_CQ_TAIL", tail_after);
        if (tail_before == tail_after) begin
          foreach (want[i]) want[i] = 0;
          diff = "";
          for (int e = 0; e < int'(tail_before); e++) begin
            tkn_tb_cpl_fields(env.mem.read64(cq_base + 64'(16 * e)), env.mem.read64(cq_base + 64'(16 * e + 8)),
                              fields);
            if (fields[2] < 6) want[fields[2]]++;
            want[6] += fields[5];
          end
          for (int i = 0; i < 7; i++)
            if (counts[i] != want[i])
              diff = {diff, $sformatf(" %s %0d (expected %0d)", counter_regs[i], counts[i], want[i])};
          if (diff != "")
            tb_error($sformatf("with CQ_TAIL %0d and %0d records written:%s", tail_before, env.sb.cq_record_writes,
                               diff));
          samples++;
          if (env.sb.cq_record_writes > int'(tail_before)) ahead++;
          if (int'(tail_before) == env.sb.records_expected) break;
        end
        wait_cycles(40);
        waited += 60;
        last_progress = cycle;
      end
      tb_info($sformatf("%0d samples of the completion counters, %0d with records written beyond CQ_TAIL", samples,
                        ahead));
      consume_enable = 1;
      finish_checks();
      for (int b = 0; b < 8; b++) begin
        bins_hit += int'(env.sb.bin_bits[b] != 0);
        flips += int'(env.sb.bin_flips[b] != 0);
      end
      require(ahead > 0, "counters sampled while records were written beyond CQ_TAIL");
      require(seen(ST_CLEAN) > 0 && seen(ST_CORRECTED) > 0 && seen(ST_RECOVERED) > 0 && seen(ST_ERASED) > 0 &&
              seen(ST_UNCORR) > 0 && seen(ST_CRC) > 0, "a completion of every status");
      require(env.sb.cnt_corr_bits > 0 && env.sb.cnt_bf_decodes > 0 && env.sb.cnt_bf_iters > 0 &&
              env.sb.cnt_reads > 0 && env.sb.cnt_stream_err > 0 && env.sb.cnt_read_fail > 0 &&
              env.sb.cnt_soft_decodes > 0 && env.sb.cnt_soft_iters > 0, "every event counter above zero");
      require(bins_hit > 0 && flips > 0, "bin counters above zero");
    endtask

    task wait_requests(tb_job job, int count);
      int waited = 0;
      while (job.req_cycle.size() < count && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (job.req_cycle.size() < count)
        tb_error($sformatf("job %0d: only %0d of %0d requests sent", job.id, job.req_cycle.size(), count));
    endtask

    // RR_SPLIT and then PAGE_LEVELS written in the middle of valley search and
    // put back once its final read is sent: every probe and the final read keep
    // the values latched when the step started
    task test_step_settings();
      tb_job job;
      setup(5, 8);
      reg_write("TKN_RR_SPLIT", rr_split(0, 2, 4, 0));
      for (int i = 0; i < 2; i++) begin
        job = new_read(i, fresh_row(), 1, 8'h01, POL_AUTO);
        cw_noisy(job, 0, 1.5e-2);
        post(job);
        wait_requests(job, 3);
        if (i == 0) begin
          tb_info("RR_SPLIT written after the second probe");
          raw_write("TKN_RR_SPLIT", rr_split(0, 4, 12, 0));
        end else begin
          tb_info("PAGE_LEVELS written after the second probe");
          raw_write("TKN_PAGE_LEVELS", 32'h0844_2211);
        end
        wait_requests(job, 8);
        if (i == 0) raw_write("TKN_RR_SPLIT", rr_split(0, 2, 4, 0));
        else raw_write("TKN_PAGE_LEVELS", tb_const("TKN_PAGE_LEVELS_RESET"));
        wait_done();
      end
      finish_checks();
      require(seen(ST_UNCORR) == 2, "both codewords through valley search and the soft step");
    endtask

    task run(string name);
      case (name)
        "top_write_page": test_write_page();
        "top_enc_framing": test_enc_framing();
        "top_write_backpressure": test_write_backpressure();
        "top_write_reset": test_write_reset();
        "top_write_mixed": test_write_mixed();
        "top_write_fail": test_write_fail();
        "top_stats": test_stats();
        "top_stats_publish": test_stats_publish();
        "top_step_settings": test_step_settings();
        default: super.run(name);
      endcase
    endtask
  endclass

