// Soft-path tests

  class tb_soft_tests extends tb_tests;

    // Magnitudes of levels 0 to 3 for the eight LLR tables of the table test
    int lut_mags[8][4] = '{
        '{1, 3, 5, 7}, '{1, 2, 4, 7}, '{2, 3, 5, 6}, '{1, 2, 3, 4},
        '{1, 4, 6, 7}, '{2, 4, 6, 7}, '{1, 1, 3, 7}, '{3, 4, 5, 7}
    };

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    function bit [31:0] lut_word(int table_index);
      bit [31:0] word = 0;
      for (int b = 0; b < 4; b++) begin
        word[4*b+:4] = 4'(lut_mags[table_index][b]);
        word[4*(b+4)+:4] = 4'(8 | lut_mags[table_index][b]);
      end
      return word;
    endfunction

    // Load every LLR table and commit them together
    task load_luts();
      for (int t = 0; t < 8; t++) reg_write("TKN_LLR", lut_word(t), t);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      for (int t = 0; t < 8; t++) reg_expect("TKN_LLR_ACT", lut_word(t), t);
    endtask

    function void set_lut(tb_job job, int lut);
      job.lut = lut;
      job.desc[0] = 64'(tkn_tb_desc_word0(job.op, job.die, job.row, job.ptype, job.mask, job.policy,
                                          job.lut));
    endfunction

    // Cell model with the drift of a well-aged part, and the rows the tests read
    function void tlc_drift(real retention, real dose = 0.0);
      tkn_model_tlc_config(retention, dose, env.seed);
    endfunction

    function int tlc_fresh_row(int die);
      int row = fresh_row();
      tlc_row(die, row);
      return row;
    endfunction

    // Soft job on a fresh TLC row
    function tb_job soft_job(int die, int ptype, int mask, int policy, int lut);
      tb_job job = new_read(die, tlc_fresh_row(die), ptype, mask, policy);
      set_lut(job, lut);
      return job;
    endfunction

    // Soft job on an image page, all of whose reads see the same word unless noise is added
    function tb_job soft_image_job(int die, int mask, int policy, real rber, real noise = 0.0,
                                   bit wrong_crc = 0);
      tb_job job = new_read(die, fresh_row(), 1, mask, policy);
      for (int k = 0; k < 8; k++) if (mask[k]) cw_noisy(job, k, rber, wrong_crc);
      env.pages[page_key(job.die, job.row, job.ptype)].soft_noise = noise;
      return job;
    endfunction

    function int soft_reads_of(tb_job job);
      int count = 0;
      foreach (job.req_sense[i]) count += job.req_sense[i] == 1;
      return count;
    endfunction

    // Image codeword that bit flipping fails and the given table decodes softly
    function bit soft_only_word(int row, int index, int unsigned table_word,
                                output shortint unsigned words[CW_WORDS],
                                output byte unsigned sector[SECTOR_BYTES]);
      for (int attempt = 0; attempt < 80; attempt++) begin
        int info[8];
        int result[21];
        byte unsigned decoded[SECTOR_BYTES];
        longint unsigned spill[870];
        real rber = 5e-3 + 2e-4 * real'(env.rng.below(20));
        tkn_model_make_sector(env.rng.next(), sector);
        tkn_model_encode(sector, row, index, words);
        void'(tkn_model_bsc(env.rng.next(), rber, words));
        void'(tkn_model_read_outcome(words, row, index, decoded, info));
        if (info[0] != 3) continue;
        tkn_model_sfb_start();
        tkn_rec_soft_read(words, row, index, 0);
        tkn_rec_soft_decode(table_word, result, decoded, spill);
        if (result[0] != 0 && result[1] != 0) begin
          tb_info($sformatf("row 0x%0h cw %0d at RBER %0.2e: bit flipping fails, the model decodes it softly in %0d iterations",
                            row, index, rber, result[2]));
          tkn_model_sfb_start();
          return 1;
        end
      end
      tkn_model_sfb_start();
      return 0;
    endfunction

    // Register write that the reference models do not see yet
    task raw_write(string name, bit [31:0] data);
      bit [31:0] unused;
      bit err;
      apb_access(1, reg_addr(name), data, 4'hF, unused, err);
      if (err) tb_error($sformatf("APB write to %s answered with PSLVERR", name));
    endtask

    task wait_soft_reads(tb_job job, int count);
      int waited = 0;
      while (soft_reads_of(job) < count && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (soft_reads_of(job) < count)
        tb_error($sformatf("job %0d: only %0d of %0d soft reads requested", job.id, soft_reads_of(job), count));
    endtask

    function void report_soft();
      tb_info($sformatf("soft decodes %0d, %0d successful with a matching CRC, worst %0d iterations, %0d records with missing statistics",
                        env.sb.soft_seen, env.sb.soft_ok_seen, env.sb.soft_iters_worst, env.sb.soft_missing_seen));
    endfunction

    // soft1, soft2 and soft3 with every LLR table
    task test_soft_luts();
      tb_job job;
      setup(6, 8);
      load_luts();
      tlc_drift(2.0);
      for (int policy = POL_SOFT1; policy <= POL_SOFT3; policy++) begin
        for (int lut = 0; lut < 8; lut++) begin
          job = soft_job(lut, 1, 8'h01 << ((lut + policy) % 8), policy, lut);
          post(job);
        end
      end
      finish_checks();
      report_soft();
      require(env.sb.soft_seen == 24, "24 soft decodes");
      require(env.sb.soft_ok_seen >= 12, "at least 12 successful soft decodes");
      require(env.sb.records_by_decoder[DEC_LSD] == 24, "24 completions from the layered decoder");
    endtask

    // Codewords 2 and 5 of a page with LLR table 2, under each soft policy
    task test_soft_mask();
      tb_job job;
      setup(5, 8);
      load_luts();
      tlc_drift(2.0);
      for (int policy = POL_SOFT1; policy <= POL_SOFT3; policy++) begin
        job = soft_job(policy, policy - POL_SOFT1, 8'h24, policy, 2);
        post(job);
      end
      finish_checks();
      report_soft();
      require(env.sb.soft_seen == 6, "six soft decodes of codewords 2 and 5");
      require(seen(ST_RECOVERED) >= 4, "at least four recovered codewords");
    endtask

    // A FAIL at every soft read position, on soft policies and during auto recovery
    task test_soft_read_fail();
      tb_job job;
      tb_job auto_job;
      setup(5, 8);
      tlc_drift(2.0);
      for (int position = 1; position <= 7; position++) begin
        job = soft_job(position % 8, position % 3, 8'h01 << position, POL_SOFT3, 0);
        env.chan.add_fault(job.die, job.row, job.ptype, position, -1, F_FAIL);
        post(job);
      end
      // Auto recovery that reaches its soft reads: no retry entries, a short valley
      reg_write("TKN_RR_SPLIT", 32'h0002_0200);
      auto_job = new_read(0, tlc_fresh_row(0), 1, 8'h01, POL_AUTO);
      env.chan.add_fault(auto_job.die, auto_job.row, auto_job.ptype, 1 + 7 + 1 + 3, -1, F_FAIL);
      post(auto_job);
      finish_checks();
      report_soft();
      require(env.sb.cnt_read_fail == 8, "eight FAIL responses");
      require(env.sb.soft_seen == 6 + 1, "six soft decodes after offset-read FAILs and one in recovery");
      require(env.sb.flags_seen[0] >= 1, "a centre-read FAIL completed with the read-failure flag");
    endtask

    // Malformed soft reads, among them a truncated read after a good one
    task test_soft_stream_error();
      tb_job job;
      tb_fault_kind kinds[5] = '{F_SHORT, F_SHORT, F_LONG, F_REPEAT, F_BADTAG};
      int positions[5] = '{3, 6, 2, 4, 5};
      setup(5, 8);
      tlc_drift(2.0);
      env.chan.gap_pm = 30;
      foreach (kinds[i]) begin
        job = soft_job(i, 1, 8'h01 << (i + 1), POL_SOFT3, 0);
        env.chan.add_fault(job.die, job.row, job.ptype, positions[i], i + 1, kinds[i]);
        post(job);
      end
      job = soft_job(6, 1, 8'h40, POL_SOFT2, 0);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 6, F_SHORT);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.cnt_stream_err == 6, "six discarded soft codewords");
      require(env.sb.soft_seen == 5, "five soft decodes on the reads merged before the fault");
    endtask

    // Wait until the channel closes a read of the page after the given cycle
    task wait_until_closed(bit [31:0] key, longint unsigned after, int limit, output bit closed);
      int waited = 0;
      closed = 0;
      while (waited < limit) begin
        if (env.last_close.exists(key) && env.last_close[key] > after) begin
          closed = 1;
          return;
        end
        @(posedge vif.clk);
        waited++;
      end
    endtask

    // A short soft read queued in the skid buffer behind a hard codeword of 8
    // beats that waits for a slot, while the four hard slots hold clean
    // codewords whose writes are held back. The last soft read of a soft1
    // sequence, then its centre read, is cut to the given number of beats.
    task test_soft_skid_slot_wait();
      int beats[3] = '{1, 2, 1};
      int positions[3] = '{3, 3, 1};
      int sent = 0;
      setup(5, 8);
      tlc_drift(2.0);
      env.chan.interleave = 0;
      env.chan.latency_min = 5;
      env.chan.latency_max = 20;
      foreach (beats[i]) begin
        tb_job filler;
        tb_job cut;
        tb_job soft_page;
        tb_job next_soft;
        bit [31:0] key;
        bit closed;
        int base_beats;
        int waited;
        int starts_before;
        longint unsigned held_from;
        tb_info($sformatf("round %0d: soft read %0d cut to %0d beats behind a hard codeword cut to 8 beats",
                          i, positions[i], beats[i]));

        // Fill the four hard slots with clean codewords whose writes cannot finish
        env.axi.w_ready_pm = 0;
        env.chan.rsp_hold = 1;
        filler = new_read(4, fresh_row(), 0, 8'h0F, POL_HARD);
        for (int k = 0; k < 4; k++) cw_noisy(filler, k, 0.0);
        base_beats = env.rd_beats_taken;
        post(filler);
        waited = 0;
        while (env.rd_beats_taken - base_beats < 4 * CW_WORDS && waited < 100000) begin
          @(posedge vif.clk);
          waited++;
        end
        require(env.rd_beats_taken - base_beats >= 4 * CW_WORDS, "four clean codewords in the hard slots");
        wait_cycles(300);

        // Hard codeword that stops at the slot wait with its last beat in the skid buffer
        cut = new_read(5, fresh_row(), 1, 8'h01, POL_HARD);
        cw_noisy(cut, 0, 0.0);
        env.chan.add_fault(cut.die, cut.row, cut.ptype, 1, 0, F_SHORT, 8);

        // Soft sequence whose cut read comes after the hard codeword
        soft_page = soft_job(i, 1, 8'h01 << (i + 2), POL_SOFT1, 0);
        key = page_key(soft_page.die, soft_page.row, soft_page.ptype);
        env.chan.add_fault(soft_page.die, soft_page.row, soft_page.ptype, positions[i], i + 2, F_SHORT, beats[i]);
        if (positions[i] > 1) begin
          env.chan.add_rsp_delay(soft_page.die, soft_page.row, soft_page.ptype, positions[i] - 1, 4000);
          post(soft_page);
          wait_soft_reads(soft_page, positions[i] - 1);
          wait_until_closed(key, soft_page.req_cycle[positions[i]-2], 100000, closed);
          require(closed, "soft read before the cut one delivered");
          post(cut);
        end else begin
          post(cut);
        end
        waited = 0;
        while (cut.req_cycle.size() == 0 && waited < 100000) begin
          @(posedge vif.clk);
          waited++;
        end
        require(cut.req_cycle.size() != 0, "hard read of the cut codeword requested");
        wait_cycles(200);
        if (positions[i] > 1 && soft_reads_of(soft_page) >= positions[i])
          tb_error($sformatf("round %0d: cut soft read requested before the hard codeword was sent", i));

        // A centre read goes out once the codeword waits, and a second sequence
        // waits for the set to show when it is freed
        if (positions[i] == 1) begin
          next_soft = soft_job(6, 1, 8'h02, POL_SOFT1, 0);
          post(soft_page);
          post(next_soft);
        end

        // The cut read is sent behind the waiting codeword; writes stay held for 3,000 cycles
        starts_before = env.sb.conv_start_time.size();
        wait_soft_reads(soft_page, positions[i]);
        wait_until_closed(key, soft_page.req_cycle[positions[i]-1], 10000, closed);
        sent += closed;
        held_from = cycle;
        wait_cycles(3000);
        if (!closed) begin
          tb_info($sformatf("round %0d: the cut read of %0d beats waits at the stream, so its response cannot come before the slot wait ends",
                            i, beats[i]));
        end else if ((positions[i] > 1 && env.sb.conv_start_time.size() > starts_before) ||
                     (positions[i] == 1 && soft_reads_of(next_soft) > 0)) begin
          string what = positions[i] > 1 ? "converted" : "freed and taken again";
          tb_error($sformatf("round %0d: the working set was %s while the cut read's beat sat in the skid buffer",
                             i, what));
        end else begin
          tb_info($sformatf("round %0d: the set is still held %0d cycles after the cut read was sent",
                            i, cycle - held_from));
        end

        // Let the writes and the held hard-read responses go
        env.axi.w_ready_pm = 1000;
        env.chan.rsp_hold = 0;
        wait_done();
      end
      finish_checks();
      report_soft();
      require(sent == 2, "both one-beat soft reads sent in full while the codeword waited");
      require(env.sb.cnt_stream_err == 6, "six discarded codewords, the hard and the soft one of each round");
      require(env.sb.soft_seen >= 3, "soft decodes of rounds 0 and 1 and of the sequence after the centre FAIL");
    endtask

    // Soft decodes that converge to a valid codeword whose CRC does not match
    task test_soft_wrong_codeword();
      tb_job job;
      setup(5, 8);
      job = soft_image_job(0, 8'h05, POL_SOFT3, 4e-3, 0.0, 1);
      post(job);
      job = soft_image_job(1, 8'h30, POL_SOFT1, 3e-3, 1e-3, 1);
      post(job);
      job = new_read(2, fresh_row(), 2, 8'h03, POL_AUTO);
      cw_noisy(job, 0, 6e-3, 1);
      cw_noisy(job, 1, 0.0);
      post(job);
      finish_checks();
      report_soft();
      require(seen(ST_CRC) >= 4, "at least four CRC mismatches after soft decoding");
      require(env.sb.iters_seen[ST_CRC][0] == 0, "every CRC mismatch after a decode");
    endtask

    // A codeword in soft decoding while later codewords and the next job finish
    task test_soft_order();
      tb_job slow;
      tb_job later;
      setup(5, 8);
      tlc_drift(2.0);
      slow = soft_job(0, 1, 8'h01, POL_SOFT3, 0);
      post(slow);
      later = new_read(1, fresh_row(), 0, 8'h03, POL_HARD);
      page_noisy(later, 1e-3);
      post(later);
      for (int i = 0; i < 2; i++) begin
        tb_job job = new_read(2 + i, fresh_row(), 2, 8'h0F, POL_AUTO);
        page_noisy(job, 5e-4);
        post(job);
      end
      finish_checks();
      report_soft();
      require(later.cw[1].record_cycle < slow.cw[0].record_cycle,
              "the next job's records written before the soft codeword's record");
    endtask

    // Hard pages at full stream rate while codewords decode softly
    task test_soft_hard_traffic();
      tb_job soft_pages[3];
      longint unsigned soft_start;
      longint unsigned soft_end;
      int during = 0;
      setup(6, 9);
      tlc_drift(2.0);
      env.chan.latency_min = 5;
      env.chan.latency_max = 20;
      foreach (soft_pages[i]) begin
        soft_pages[i] = soft_job(i, 1, 8'h03 << (2 * i), POL_SOFT3, 0);
        post(soft_pages[i]);
      end
      for (int p = 0; p < 12; p++) begin
        tb_job job = new_read(3 + p % 5, fresh_row(), p % 3, 8'hFF, POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      measure_tready = 1;
      tready_drops = 0;
      finish_checks();
      report_soft();
      soft_start = soft_pages[0].req_cycle[0];
      soft_end = 0;
      foreach (soft_pages[i])
        for (int k = 0; k < 8; k++)
          if (soft_pages[i].cw[k] != null && soft_pages[i].cw[k].record_cycle > soft_end) soft_end = soft_pages[i].cw[k].record_cycle;
      foreach (env.sb.jobs[j]) begin
        tb_job job = env.sb.jobs[j];
        if (job.policy == POL_HARD && job.cw[7].record_cycle > soft_start && job.cw[7].record_cycle < soft_end)
          during++;
      end
      tb_info($sformatf("%0d hard pages completed during the soft decodes; s_rd_tready low for %0d cycles",
                        during, tready_drops));
      if (tready_drops != 0) tb_error("s_rd_tready dropped while hard pages streamed during soft decoding");
      require(during >= 4, "at least four hard pages completed while soft decodes ran");
    endtask

    // Backpressure and error responses on the bin spill and the read-back
    task test_soft_spill_backpressure();
      tb_job job;
      setup(5, 8);
      tlc_drift(2.0);
      env.axi.w_ready_pm = 250;
      env.axi.aw_ready_pm = 400;
      env.axi.b_latency_min = 20;
      env.axi.b_latency_max = 200;
      env.axi.ar_ready_pm = 300;
      env.axi.rd_latency_max = 80;
      env.axi.r_gap_pm = 200;
      env.axi.reorder = 1;
      for (int i = 0; i < 4; i++) begin
        job = soft_job(i, 1, 8'h01 << i, POL_SOFT3, 0);
        post(job);
        wait_done();
      end
      tb_info("error response on a spill write");
      job = soft_job(4, 1, 8'h10, POL_SOFT3, 0);
      env.axi.add_rule(1, scratch_base + 2000, scratch_base + 2008, 0, 1);
      post(job);
      wait_done();
      tb_info("one error response on the read-back");
      job = soft_job(5, 1, 8'h20, POL_SOFT3, 0);
      env.axi.add_rule(0, scratch_base + 3000, scratch_base + 3008, 0, 1);
      post(job);
      wait_done();
      tb_info("error responses on the read-back and on its repeat");
      job = soft_job(6, 1, 8'h40, POL_SOFT3, 0);
      env.axi.add_rule(0, scratch_base, scratch_base + 8, 0, 2);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.soft_missing_seen == 2, "two soft successes with missing statistics");
      require(env.sb.soft_ok_seen >= 6, "at least six soft successes");
    endtask

    // Per-bin statistics over many decodes, with a clear of the bin counters between them
    task test_soft3_stats();
      tb_job job;
      setup(5, 8);
      load_luts();
      tlc_drift(2.0);
      for (int i = 0; i < 4; i++) begin
        job = soft_job(i, i % 3, 8'h11 << (i % 4), POL_SOFT3, i);
        post(job);
      end
      wait_done();
      check_counters();
      tb_info("clearing the bin counters");
      reg_write("TKN_STATS_CLEAR", tb_const("TKN_STATS_CLEAR_BINS"));
      check_counters();
      for (int i = 0; i < 3; i++) begin
        job = soft_job(4 + i, 1, 8'h81, i == 0 ? POL_SOFT1 : POL_SOFT3, 7 - i);
        post(job);
      end
      wait_done();
      check_counters();

      tb_info("error responses on the data and metadata writes of a soft policy's recovered codewords");
      job = soft_image_job(0, 8'h0A, POL_SOFT3, 2e-3);
      env.axi.add_rule(1, job.data_addr + DATA_BYTES + 1024, job.data_addr + DATA_BYTES + 1032, 0, 1);
      env.axi.add_rule(1, job.meta_addr + 3 * META_BYTES, job.meta_addr + 4 * META_BYTES, 0, 1);
      post(job);
      wait_done();
      require(job.cw[1].bus_err && job.cw[1].last_status == ST_RECOVERED,
              "a soft policy's recovered codeword completed after a data write error");
      require(job.cw[3].bus_err && job.cw[3].last_status == ST_RECOVERED,
              "a soft policy's recovered codeword completed after a metadata write error");
      check_counters();

      tb_info("error response on the data write of a codeword that the recovery ladder recovers softly");
      begin
        tb_job ladder = new_read(1, fresh_row(), 1, 8'h01, POL_AUTO);
        tb_image image = image_for(ladder, 0);
        shortint unsigned words[CW_WORDS];
        byte unsigned sector[SECTOR_BYTES];
        if (!soft_only_word(ladder.row, 0, tkn_model_get_reg(int'(reg_addr("TKN_LLR_ACT", ladder.lut))), words,
                            sector))
          tb_error("no codeword found that only the soft decoder corrects");
        image.words = words;
        ladder.cw[0].sector = sector;
        env.axi.add_rule(1, ladder.data_addr + 512, ladder.data_addr + 520, 0, 1);
        post(ladder);
        wait_done();
        require(ladder.cw[0].bus_err && ladder.cw[0].soft_decoded && ladder.cw[0].last_status == ST_RECOVERED,
                "a codeword recovered by the ladder's soft step completed after a data write error");
      end
      check_counters();

      tb_info("clearing every counter");
      reg_write("TKN_STATS_CLEAR", tb_const("TKN_STATS_CLEAR_COUNTERS") | tb_const("TKN_STATS_CLEAR_BINS"));
      job = soft_job(7, 2, 8'h06, POL_SOFT2, 1);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.soft_ok_seen >= 1, "a soft success counted after the clear");
      require(env.sb.data_write_errors == 3, "three buffer write errors on recovered codewords");
    endtask

    // SOFT_DELTA and PAGE_LEVELS written in the middle of a soft sequence, and
    // SCRATCH in the middle of a bin spill: the running sequence or decode keeps
    // the value it latched, and the next one takes the new value
    task test_soft_settings();
      tb_job job;
      bit [31:0] deltas = 32'h0006_0301;
      bit [31:0] levels = 32'h0844_2211;
      bit [63:0] new_scratch;
      int waited = 0;
      setup(5, 8);
      tlc_drift(2.0);

      tb_info("SOFT_DELTA written after the second read of a soft sequence");
      job = soft_job(0, 1, 8'h04, POL_SOFT3, 0);
      post(job);
      wait_soft_reads(job, 2);
      raw_write("TKN_SOFT_DELTA", deltas);
      wait_soft_reads(job, 7);
      tkn_model_set_reg(int'(reg_addr("TKN_SOFT_DELTA")), int'(deltas));
      wait_done();
      tb_info("a soft sequence with the new deltas");
      job = soft_job(1, 1, 8'h08, POL_SOFT3, 0);
      post(job);
      wait_done();

      tb_info("PAGE_LEVELS written after the third read of a soft sequence");
      job = soft_job(2, 1, 8'h10, POL_SOFT3, 0);
      post(job);
      wait_soft_reads(job, 3);
      raw_write("TKN_PAGE_LEVELS", levels);
      wait_soft_reads(job, 7);
      tkn_model_set_reg(int'(reg_addr("TKN_PAGE_LEVELS")), int'(levels));
      wait_done();
      tb_info("a soft sequence with the new level mask");
      job = soft_job(3, 1, 8'h20, POL_SOFT2, 0);
      post(job);
      wait_done();

      tb_info("SCRATCH written in the middle of the bin spill");
      job = soft_image_job(4, 8'h01, POL_SOFT2, 2e-3);
      post(job);
      while (!(env.sb.soft_owner != null && env.sb.soft_owner.job == job &&
               env.sb.soft_owner.soft_spill_beats >= 200) && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(env.sb.soft_owner != null && env.sb.soft_owner.job == job, "a spill under way");
      new_scratch = scratch_base + 64'h0010_0000;
      raw_write("TKN_SCRATCH_LO", new_scratch[31:0]);
      raw_write("TKN_SCRATCH_HI", new_scratch[63:32]);
      wait_done();
      env.sb.scratch = new_scratch;
      scratch_base = new_scratch;
      tb_info("a soft decode that spills to the new area");
      job = soft_image_job(5, 8'h02, POL_SOFT1, 2e-3);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.soft_seen == 6, "six soft decodes");
      require(env.sb.soft_ok_seen >= 2, "both decodes around the SCRATCH write succeeded");
    endtask

    // Codewords that converge in the last soft iteration or fail after it
    task test_soft_last_iteration();
      tb_job job;
      tb_job chosen[$];
      int found = 0;
      setup(5, 8);
      // Search image pages whose soft decode ends late, with the model
      for (int attempt = 0; attempt < 400 && found < 3; attempt++) begin
        byte unsigned sector[SECTOR_BYTES];
        shortint unsigned words[CW_WORDS];
        int result[21];
        byte unsigned decoded[SECTOR_BYTES];
        longint unsigned spill[870];
        int row = fresh_row();
        real rber = 4.5e-3 + 1e-4 * real'(env.rng.below(30));
        tkn_model_make_sector(env.rng.next(), sector);
        tkn_model_encode(sector, row, 0, words);
        void'(tkn_model_bsc(env.rng.next(), rber, words));
        tkn_model_sfb_start();
        tkn_rec_soft_read(words, row, 0, 0);
        tkn_rec_soft_decode(tb_const("TKN_LLR_RESET"), result, decoded, spill);
        if (result[2] >= 17) begin
          tb_image image;
          job = new_read(found, row, 1, 8'h01, POL_SOFT1);
          image = image_for(job, 0);
          image.words = words;
          job.cw[0].sector = sector;
          tb_info($sformatf("row 0x%0h at RBER %0.2e: model decode ends after %0d iterations, success %0d",
                            row, rber, result[2], result[0]));
          chosen.push_back(job);
          found++;
        end
      end
      tkn_model_sfb_start();
      foreach (chosen[i]) post(chosen[i]);
      require(found == 3, "three codewords that end in iterations 17 to 20");
      finish_checks();
      report_soft();
      require(env.sb.soft_iters_worst >= 17, "a soft decode of at least 17 iterations");
    endtask

    // Case file of the check-pass search: the code it was found with, the
    // sector seed, the LLR table, the model's outcome and the bins relative
    // to the codeword (error in bit 2, level in bits 1 and 0)
    function bit read_check_case(string path, output string code, output int unsigned sector_seed,
                                 output int unsigned table_word, output int outcome[3],
                                 output byte unsigned bin_values[CW_BITS]);
      int fd;
      int column = 0;
      string line;
      code = "";
      sector_seed = 0;
      table_word = 0;
      outcome = '{-1, -1, -1};
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(line, fd) != 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if (line[0] >= "0" && line[0] <= "9") begin
          if (column >= CW_BITS / 128 || line.len() < 128) begin
            $fclose(fd);
            return 0;
          end
          for (int k = 0; k < 128; k++) begin
            if (line[k] < "0" || line[k] > "7") begin
              $fclose(fd);
              return 0;
            end
            bin_values[128*column+k] = 8'(line[k] - "0");
          end
          column++;
        end else if (line.substr(0, 4) == "code ") begin
          void'($sscanf(line, "code %s", code));
        end else if (line.substr(0, 6) == "sector ") begin
          void'($sscanf(line, "sector %d", sector_seed));
        end else if (line.substr(0, 5) == "table ") begin
          void'($sscanf(line, "table %h", table_word));
        end else if (line.substr(0, 7) == "outcome ") begin
          void'($sscanf(line, "outcome %d %d %d", outcome[0], outcome[1], outcome[2]));
        end
      end
      $fclose(fd);
      return column == CW_BITS / 128 && outcome[0] >= 0 && code != "";
    endfunction

    // Offset set of soft read pos (1 to 6) of a soft sequence centred on the
    // default levels, with the reset SOFT_DELTA and PAGE_LEVELS
    function bit [55:0] default_soft_offsets(int ptype, int pos);
      bit [31:0] levels = tb_const("TKN_PAGE_LEVELS_RESET");
      bit [31:0] deltas = tb_const("TKN_SOFT_DELTA_RESET");
      int pair = (pos + 1) / 2;
      int delta = int'(deltas[8*(pair-1)+:8]);
      bit [55:0] offsets = 0;
      for (int l = 0; l < 7; l++) if (levels[8*ptype+l]) offsets[8*l+:8] = 8'(pos % 2 == 1 ? -delta : delta);
      return offsets;
    endfunction

    // soft3 job on an image page whose seven reads give the bins of a case file:
    // the centre read carries the errors, and the read of each pair on the
    // cell's side of the centre disagrees with it below the pair's level
    function tb_job check_case_job(string path, int die, int index, int lut, output int outcome[3]);
      tb_job job;
      tb_image centre;
      string code;
      int unsigned seed;
      int unsigned table_word;
      byte unsigned bin_values[CW_BITS];
      byte unsigned sector[SECTOR_BYTES];
      shortint unsigned words[CW_WORDS];
      if (!read_check_case(path, code, seed, table_word, outcome, bin_values)) begin
        tb_error($sformatf("case file %s is missing or malformed", path));
        return null;
      end
      if (code != code_path)
        tb_error($sformatf("case file %s was found with the code %s, this run uses %s", path, code, code_path));
      if (table_word != tkn_model_get_reg(int'(reg_addr("TKN_LLR_ACT", lut))))
        tb_error($sformatf("case file %s wants LLR table 0x%08h in table %0d", path, table_word, lut));

      job = new_read(die, fresh_row(), 1, 8'h01 << index, POL_SOFT3);
      set_lut(job, lut);
      tkn_model_make_sector(seed, sector);
      tkn_model_encode(sector, job.row, index, words);
      centre = image_for(job, index);
      job.cw[index].sector = sector;
      for (int n = 0; n < CW_BITS; n++) if (bin_values[n][2]) words[n/16][n%16] = ~words[n/16][n%16];
      centre.words = words;

      for (int pos = 1; pos <= 6; pos++) begin
        tb_image read = new;
        int pair = (pos + 1) / 2;
        bit minus = pos % 2 == 1;
        read.words = words;
        for (int n = 0; n < CW_BITS; n++)
          if (int'(bin_values[n][1:0]) < pair && words[n/16][n%16] == minus) read.words[n/16][n%16] = !minus;
        env.pages[page_key(job.die, job.row, job.ptype)].at_offsets[{3'(index), default_soft_offsets(job.ptype, pos)}] = read;
      end
      tb_info($sformatf("%s: row 0x%0h cw %0d, sector seed %0d, table 0x%08h, the model's search recorded success %0d after %0d iterations, weight %0d",
                        path, job.row, index, seed, table_word, outcome[0], outcome[1], outcome[2]));
      return job;
    endfunction

    // soft3 decodes that the check pass after iteration 20 decides: one that
    // succeeds there and one that still fails
    task test_soft_check_pass();
      string paths[2] = '{"dv/tests/cases/lsd_check_pass.txt", "dv/tests/cases/lsd_check_fail.txt"};
      int indices[2] = '{2, 5};
      int outcomes[2][3];
      tb_job jobs[2];
      int lut = 6;
      setup(5, 8);
      reg_write("TKN_LLR", tb_const("TKN_LLR_RESET"), lut);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      reg_expect("TKN_LLR_ACT", tb_const("TKN_LLR_RESET"), lut);
      foreach (paths[i]) begin
        int outcome[3];
        jobs[i] = check_case_job(paths[i], i, indices[i], lut, outcome);
        outcomes[i] = outcome;
      end
      foreach (jobs[i]) if (jobs[i] != null) post(jobs[i]);
      finish_checks();
      report_soft();
      foreach (jobs[i]) begin
        tb_cw entry;
        if (jobs[i] == null) continue;
        entry = jobs[i].cw[indices[i]];
        require(entry.soft_decoded, $sformatf("%s decoded softly", paths[i]));
        require(entry.soft_result[0] == outcomes[i][0] && entry.soft_result[2] == outcomes[i][1] &&
                entry.soft_result[20] == outcomes[i][2],
                $sformatf("%s: the model decodes the delivered reads as the file records (success %0d, %0d iterations, weight %0d)",
                          paths[i], entry.soft_result[0], entry.soft_result[2], entry.soft_result[20]));
        require(entry.completed && entry.last_status == (outcomes[i][0] != 0 ? ST_RECOVERED : ST_UNCORR),
                $sformatf("%s completed as %s", paths[i], outcomes[i][0] != 0 ? "recovered" : "uncorrectable"));
      end
      require(env.sb.soft_check_seen == 2 && env.sb.lsd_check_seen == 2,
              $sformatf("both decodes decided by the check pass, in the model (%0d) and in the design (%0d)",
                        env.sb.soft_check_seen, env.sb.lsd_check_seen));
      require(seen(ST_RECOVERED, 20) == 1, "one codeword recovered with 20 iterations");
      require(seen(ST_UNCORR, 20) == 1, "one codeword uncorrectable with 20 iterations");
    endtask

    // Post a clean hard page behind the last read of each soft sequence, so
    // that its codewords stream while the decoder runs, and hold the buffer
    // writes from the end of the bin spill to the end of the decode. The output
    // unit then fills, and a clean codeword, which needs no decision slot,
    // stays offered to it. The decoder waits for the spill to drain, so the
    // hold starts after it.
    bit hard_run;

    task hard_pages_behind_soft_reads(tb_job soft_pages[$]);
      int reads_seen = 0;
      int since_decode = 0;
      int decodes_seen = 0;
      int posted = 0;
      while (hard_run) begin
        int reads = 0;
        @(posedge vif.clk);
        foreach (soft_pages[i]) reads += soft_reads_of(soft_pages[i]);
        if (env.sb.soft_seen > decodes_seen) begin
          decodes_seen = env.sb.soft_seen;
          since_decode = 0;
        end
        since_decode += reads - reads_seen;
        reads_seen = reads;
        if (since_decode >= 7) begin
          tb_job job = new_read(5 + posted % 3, fresh_row(), posted % 3, 8'hFF, POL_HARD);
          post(job);
          posted++;
          since_decode = -100;
        end
      end
    endtask

    task hold_writes_during_decodes(int ready_pm);
      int handled = 0;
      while (hard_run) begin
        @(posedge vif.clk);
        if (env.sb.soft_seen > handled) begin
          int waited = 0;
          handled = env.sb.soft_seen;
          while (env.sb.lsd_done_seen < handled &&
                 !(env.sb.soft_owner != null && env.sb.soft_owner.soft_spill_beats >= 870) && waited < 40000) begin
            @(posedge vif.clk);
            waited++;
          end
          env.axi.w_ready_pm = 0;
          while (env.sb.lsd_done_seen < handled && waited < 80000) begin
            @(posedge vif.clk);
            waited++;
          end
          if (env.sb.lsd_done_seen < handled)
            tb_error($sformatf("soft decode %0d did not end within %0d cycles of its last read", handled, waited));
          wait_cycles(20);
          env.axi.w_ready_pm = ready_pm;
        end
      end
    endtask

    // Soft3 pages whose codewords queue for the working set, one ending at a
    // failed centre read, others without a read-back of the bins (CRC
    // mismatch, decode failure) and two decided by the check pass, among hard
    // pages whose codewords wait at the output when a soft decode ends
    task test_soft_working_set_busy();
      string paths[2] = '{"dv/tests/cases/lsd_check_pass.txt", "dv/tests/cases/lsd_check_fail.txt"};
      tb_job soft_pages[$];
      tb_job job;
      int outcome[3];
      int decodes = 0;
      int lut = 6;
      int ready_pm = 500;
      setup(6, 9);
      tlc_drift(2.0);
      reg_write("TKN_LLR", tb_const("TKN_LLR_RESET"), lut);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      reg_expect("TKN_LLR_ACT", tb_const("TKN_LLR_RESET"), lut);
      env.axi.w_ready_pm = ready_pm;
      env.axi.b_latency_min = 10;
      env.axi.b_latency_max = 60;
      env.chan.latency_min = 5;
      env.chan.latency_max = 20;

      // Centre read of codeword 2 failed, then codeword 5 of the same page
      job = soft_job(0, 1, 8'h24, POL_SOFT3, 0);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, -1, F_FAIL);
      soft_pages.push_back(job);
      decodes -= 1;

      // Recovered codewords, valid wrong codewords and the check-pass cases
      soft_pages.push_back(soft_job(1, 2, 8'h81, POL_SOFT3, 0));
      soft_pages.push_back(soft_image_job(2, 8'h05, POL_SOFT3, 4e-3, 0.0, 1));
      foreach (paths[i]) begin
        job = check_case_job(paths[i], 3 + i, 1 + 2 * i, lut, outcome);
        if (job != null) soft_pages.push_back(job);
      end
      foreach (soft_pages[i]) begin
        decodes += $countones(soft_pages[i].mask);
        post(soft_pages[i]);
      end

      // Hard pages behind them, and one more behind each soft sequence
      for (int p = 0; p < 8; p++) begin
        job = new_read(4 + p % 4, fresh_row(), p % 3, 8'hFF, POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      hard_run = 1;
      fork
        hard_pages_behind_soft_reads(soft_pages);
        hold_writes_during_decodes(ready_pm);
      join_none
      wait_done();
      hard_run = 0;
      finish_checks();
      report_soft();
      tb_info($sformatf("%0d working-set grants to a codeword that waited for the set, %0d requests presented while the set was taken",
                        env.sb.sws_waiting_grants, env.sb.sws_busy_requests));
      tb_info($sformatf("%0d cycles of a hard codeword held at the output while the layered decoder ran, %0d soft decodes ended with one held",
                        env.sb.hard_held_decode_cycles, env.sb.hard_held_soft_done));

      // Check that every soft codeword completed, decoded unless its centre read failed
      foreach (soft_pages[i]) begin
        for (int k = 0; k < 8; k++) begin
          tb_cw entry = soft_pages[i].cw[k];
          if (!soft_pages[i].mask[k] || entry == null) continue;
          require(entry.completed && entry.soft_decoded == !(i == 0 && k == 2),
                  $sformatf("job %0d cw %0d completed, %s", soft_pages[i].id, k,
                            i == 0 && k == 2 ? "without a decode" : "decoded softly"));
        end
      end
      require(env.sb.soft_seen == decodes && env.sb.lsd_done_seen == decodes,
              $sformatf("%0d soft decodes in the model and in the design", decodes));
      require(seen(ST_CRC) >= 1, "a soft decode to a valid wrong codeword");
      require(env.sb.lsd_check_seen == 2, "two soft decodes decided by the check pass");
      require(env.sb.sws_waiting_grants >= 1, "a codeword that waited for the working set granted it at its release");
      require(env.sb.hard_held_soft_done >= 1, "a hard codeword held at the output when a soft decode ended");
    endtask

    // Reset while a codeword decodes softly, with an access in the first cycle after it
    task test_soft_reset();
      tb_job job;
      int waited = 0;
      setup(5, 8);
      tlc_drift(2.0);
      for (int i = 0; i < 3; i++) begin
        job = soft_job(i, 1, 8'h07, POL_SOFT3, 0);
        post(job);
      end
      while (env.sb.soft_seen == 0 && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(env.sb.soft_seen != 0, "a soft decode started before the reset");
      while ((env.sb.soft_owner == null || env.sb.soft_owner.soft_spill_beats < 300) && waited < 400000) begin
        @(posedge vif.clk);
        waited++;
      end
      wait_cycles(400);
      stop_host();
      tb_info("reset during a soft decode");
      reset_with_access();
      after_reset();
      setup(5, 8);
      tlc_drift(2.0);
      for (int i = 0; i < 2; i++) begin
        job = soft_job(3 + i, 1, 8'h03, POL_SOFT3, 0);
        post(job);
      end
      job = new_read(5, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.soft_seen == 4, "four soft decodes after the reset");
    endtask

    // Reset while a soft read streams and while the layered decoder iterates,
    // each with an access in the first cycle after it
    task test_soft_reset_phases();
      tb_job job;
      setup(5, 8);
      job = soft_image_job(0, 8'h01, POL_SOFT3, 3e-3, 1e-3);
      post(job);
      wait_soft_reads(job, 3);
      wait_state("the third soft read streaming", "stream", 400, 20000);
      reset_phase();

      job = soft_image_job(1, 8'h02, POL_SOFT2, 4e-3);
      post(job);
      wait_state("the layered decoder iterating", "decoding", 1, 200000);
      reset_phase(3);

      tb_info("soft and hard traffic after the last reset");
      job = soft_image_job(2, 8'h04, POL_SOFT3, 3e-3, 1e-3);
      post(job);
      job = new_read(3, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);
      finish_checks();
      report_soft();
      require(env.sb.soft_ok_seen == 1, "a soft decode succeeded after the last reset");
    endtask

    task run(string name);
      case (name)
        "top_soft_luts": test_soft_luts();
        "top_soft_mask": test_soft_mask();
        "top_soft_read_fail": test_soft_read_fail();
        "top_soft_stream_error": test_soft_stream_error();
        "top_soft_skid_slot_wait": test_soft_skid_slot_wait();
        "top_soft_wrong_codeword": test_soft_wrong_codeword();
        "top_soft_order": test_soft_order();
        "top_soft_hard_traffic": test_soft_hard_traffic();
        "top_soft_spill_backpressure": test_soft_spill_backpressure();
        "top_soft3_stats": test_soft3_stats();
        "top_soft_last_iteration": test_soft_last_iteration();
        "top_soft_reset": test_soft_reset();
        "top_soft_settings": test_soft_settings();
        "top_soft_reset_phases": test_soft_reset_phases();
        "top_soft_check_pass": test_soft_check_pass();
        "top_soft_working_set_busy": test_soft_working_set_busy();
        default: super.run(name);
      endcase
    endtask
  endclass
