// Offset-set and tried-set tests

  class tb_level_tests extends tb_boundary_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // Offset set as the tests print it, level 1 first
    function string set_text(bit [55:0] set);
      string text = "[";
      for (int l = 1; l <= 7; l++) text = {text, l == 1 ? "" : " ", $sformatf("%0d", level_of(set, l))};
      return {text, "]"};
    endfunction

    // One offset on the levels of a level mask (bit l - 1 for level l), 0 elsewhere
    function bit [55:0] set_on(int offset, bit [6:0] levels);
      bit [55:0] set = 0;
      for (int l = 0; l < 7; l++) if (levels[l]) set[8*l+:8] = 8'(offset);
      return set;
    endfunction

    // Offset of retry entry e in the reset table, the same on every level
    function int reset_entry(int entry);
      return entry % 2 == 0 ? -2 * (entry / 2 + 1) : 2 * (entry / 2 + 1);
    endfunction

    // Compare a job's hard reads with the expected sets and print both lists on a difference
    function int expect_hard(tb_job job, bit [55:0] expected[$], string stimulus);
      bit [55:0] seen[$];
      int wrong = 0;
      string seen_text = "";
      string expected_text = "";
      foreach (job.req_offsets[i]) if (job.req_sense[i] == 0) seen.push_back(job.req_offsets[i]);
      foreach (seen[i]) seen_text = {seen_text, " ", set_text(seen[i])};
      foreach (expected[i]) expected_text = {expected_text, " ", set_text(expected[i])};
      tb_info($sformatf("job %0d hard reads:%s", job.id, seen_text));
      for (int i = 0; i < expected.size() || i < seen.size(); i++) begin
        if (i < expected.size() && i < seen.size() && seen[i] == expected[i]) continue;
        if (wrong < 4)
          tb_error($sformatf("%s: hard read %0d sent %s, expected %s", stimulus, i,
                             i < seen.size() ? set_text(seen[i]) : "nothing",
                             i < expected.size() ? set_text(expected[i]) : "no further read"));
        wrong++;
      end
      if (wrong != 0)
        tb_error($sformatf("%s: %0d hard reads differ; expected%s; seen%s", stimulus, wrong,
                           expected_text, seen_text));
      return wrong;
    endfunction

    task expect_learned_set(int die, bit [55:0] set, string stimulus);
      bit [31:0] lo;
      bit [31:0] hi;
      reg_read("TKN_LEARNED_LO", lo, die);
      reg_read("TKN_LEARNED_HI", hi, die);
      if ({hi[23:0], lo} != set)
        tb_error($sformatf("%s: LEARNED[%0d] reads %s, expected %s", stimulus, die,
                           set_text({hi[23:0], lo}), set_text(set)));
      else
        tb_info($sformatf("LEARNED[%0d] reads %s", die, set_text(set)));
    endtask

    // A walk on levels 1 and 5 whose best read is retry entry 4, then PAGE_LEVELS moves the
    // lower page to levels 2 and 6 before the walk ends: valley search probes levels 2 and 6
    // around entry 4's set on those levels
    task test_level_valley_base();
      string stimulus = "die 4 row 0x430000 lower page, PAGE_LEVELS 0x08442A22 written during the walk";
      bit [55:0] entry4 = set_on(-6, 7'h11);
      bit [55:0] expected[$];
      tb_job job;
      int sent;
      setup(5, 8);
      tb_info("one auto read job, die 4, row 0x430000, lower page, CW_MASK 0x01, registers at reset");
      job = image_page(4, 'h43_0000, 0, 8'h01, POL_AUTO, 2.6e-2);
      serve_at(job, 0, entry4, noisy_image(job, 0, 1.7e-2));
      post(job);

      // Write PAGE_LEVELS once retry entry 0 has been requested
      wait_requests(job, 2);
      reg_write("TKN_PAGE_LEVELS", 32'h0844_2A22);
      sent = job.req_cycle.size();
      tb_info($sformatf("PAGE_LEVELS written 0x08442A22 at cycle %0d, after %0d requests", cycle, sent));
      require(sent >= 2 && sent <= 8, "PAGE_LEVELS written after entry 0's request and before entry 7's");
      finish_checks();
      report_recovery();

      // First read, entries 0 to 7 on levels 1 and 5, probes and the final read on levels 2 and 6
      expected.push_back(0);
      for (int e = 0; e < 8; e++) expected.push_back(set_on(reset_entry(e), 7'h11));
      expected.push_back(lv(6, -6, lv(2, -10)));
      expected.push_back(lv(6, -6, lv(2, -2)));
      expected.push_back(lv(6, -10, lv(2, -6)));
      expected.push_back(lv(6, -2, lv(2, -6)));
      expected.push_back(lv(6, -8, lv(2, -8)));
      void'(expect_hard(job, expected, stimulus));
      expect_learned_set(4, lv(6, -8, lv(2, -8)), stimulus);
      tb_info($sformatf("codeword 0 completed %s, LEVEL_CODE %0d, LEVEL_OFFSETS %s",
                        status_name(job.cw[0].last_status), job.cw[0].last_code, set_text(job.cw[0].last_offsets)));
    endtask

    // Model decode of a soft sequence centred on the base word, whose pair-3 read above the centre
    // sees another word
    function bit soft_case_decodes(int row, tb_image base, tb_image other, int unsigned table_word);
      int result[21];
      byte unsigned sector[SECTOR_BYTES];
      longint unsigned spill[870];
      tkn_model_sfb_start();
      tkn_rec_soft_read(base.words, row, 0, 0);
      for (int pair = 1; pair <= 3; pair++) begin
        tkn_rec_soft_read(base.words, row, 0, pair);
        tkn_rec_soft_read(pair == 3 ? other.words : base.words, row, 0, pair);
      end
      tkn_rec_soft_decode(table_word, result, sector, spill);
      tkn_model_sfb_start();
      return result[0] != 0 && result[1] != 0;
    endfunction

    // Valley search on levels 1, 3 and 5 of a lower page, whose flash senses levels 1 and 5 only,
    // ends with a failing final read; PAGE_LEVELS goes back to levels 1 and 5 during the probes,
    // and the soft sequence succeeds on levels 1 and 5
    task test_level_soft_record();
      string stimulus = "die 4 row 0x440000 lower page, PAGE_LEVELS 0x08442A15, then 0x08442A11 after the first probe";
      bit [55:0] entry4 = set_on(-6, 7'h15);
      bit [55:0] centre = set_on(-8, 7'h11);
      int deltas[7] = '{0, -2, 2, -4, 4, -8, 8};
      bit [55:0] expected[$];
      shortint unsigned words[CW_WORDS];
      byte unsigned sector[SECTOR_BYTES];
      byte unsigned decoded[SECTOR_BYTES];
      int info[8];
      int base_weight;
      int noisy_weight = 0;
      bit found = 0;
      tb_image base = new;
      tb_image noisy;
      tb_job job;
      int centre_read;
      int sent;
      setup(5, 8);
      reg_write("TKN_PAGE_LEVELS", 32'h0844_2A15);
      wait_cycles(100);
      tb_info("PAGE_LEVELS 0x08442A15; one auto read job, die 4, row 0x440000, lower page, CW_MASK 0x01");
      job = new_read(4, 'h44_0000, 0, 8'h01, POL_AUTO);
      noisy = image_for(job, 0);

      // Pick a word that only the soft decoder corrects, and a noisier copy for every other read
      if (!soft_only_word(job.row, 0, tkn_model_get_reg(int'(reg_addr("TKN_LLR_ACT", job.lut))), words, sector))
        tb_error("no codeword found that only the soft decoder corrects");
      base.words = words;
      job.cw[0].sector = sector;
      void'(tkn_model_read_outcome(base.words, job.row, 0, decoded, info));
      base_weight = info[5];
      for (int attempt = 0; attempt < 40 && !found; attempt++) begin
        shortint unsigned copy[CW_WORDS] = words;
        void'(tkn_model_bsc(env.rng.next(), 1e-3, copy));
        noisy.words = copy;
        if (tkn_model_read_outcome(copy, job.row, 0, decoded, info) != 3) continue;
        noisy_weight = info[5];
        found = noisy_weight > base_weight &&
                soft_case_decodes(job.row, base, noisy, tkn_model_get_reg(int'(reg_addr("TKN_LLR_ACT", job.lut))));
      end
      if (!found) tb_error("no noisier copy of the soft-only word found");
      tb_info($sformatf("syndrome weight %0d at retry entry 4 and at levels 1 and 5 at -8, %0d elsewhere",
                        base_weight, noisy_weight));

      // The flash senses levels 1 and 5 only, so level 3 changes no read
      serve_at(job, 0, entry4, base);
      serve_at(job, 0, lv(3, -10, entry4), base);
      serve_at(job, 0, lv(3, -2, entry4), base);
      serve_at(job, 0, lv(3, -8, centre), base);
      foreach (deltas[i]) if (deltas[i] != 8) serve_at(job, 0, set_on(-8 + deltas[i], 7'h11), base);
      post(job);

      // Write PAGE_LEVELS back once the first probe has been requested
      wait_requests(job, 10);
      reg_write("TKN_PAGE_LEVELS", 32'h0844_2A11);
      sent = job.req_cycle.size();
      tb_info($sformatf("PAGE_LEVELS written 0x08442A11 at cycle %0d, after %0d requests", cycle, sent));
      require(sent == 10 || sent == 11, "PAGE_LEVELS written after the first probe's request, before the third probe's");
      finish_checks();
      report_recovery();

      // First read, entries 0 to 7 and valley search on levels 1, 3 and 5
      expected.push_back(0);
      for (int e = 0; e < 8; e++) expected.push_back(set_on(reset_entry(e), 7'h15));
      expected.push_back(lv(1, -10, entry4));
      expected.push_back(lv(1, -2, entry4));
      expected.push_back(lv(3, -10, entry4));
      expected.push_back(lv(3, -2, entry4));
      expected.push_back(lv(5, -10, entry4));
      expected.push_back(lv(5, -2, entry4));
      expected.push_back(set_on(-8, 7'h15));
      void'(expect_hard(job, expected, stimulus));
      centre_read = first_soft(job);
      if (centre_read < 0 || job.req_offsets[centre_read] != centre)
        tb_error($sformatf("%s: soft centre read sent %s, expected %s", stimulus,
                           centre_read < 0 ? "nothing" : set_text(job.req_offsets[centre_read]), set_text(centre)));
      else
        tb_info($sformatf("soft centre read sent %s", set_text(centre)));
      if (job.cw[0].last_status != ST_RECOVERED || job.cw[0].last_code != 16 || job.cw[0].last_offsets != centre)
        tb_error($sformatf("%s: record STATUS %s LEVEL_CODE %0d LEVEL_OFFSETS %s, expected RECOVERED, 16 and %s",
                           stimulus, status_name(job.cw[0].last_status), job.cw[0].last_code,
                           set_text(job.cw[0].last_offsets), set_text(centre)));
      else
        tb_info($sformatf("RECOVERED record with LEVEL_CODE 16 and LEVEL_OFFSETS %s", set_text(centre)));
    endtask

    // Two retry commits while entry 0's read is in flight put -9 into entry 0 and -2 into entry 1:
    // the walk skips entry 1, whose offsets equal the set read at entry 0
    task test_level_two_commits();
      string stimulus = "die 6 row 0x560000 lower page, two commits while entry 0 is in flight";
      bit [55:0] expected[$];
      bit [55:0] seen[$];
      longint unsigned written;
      int took;
      int sent;
      tb_job job;
      setup(5, 8);
      tb_info("one auto read job, die 6, row 0x560000, lower page, CW_MASK 0x01; entry 0 answered 4,000 cycles late");
      job = image_page(6, 'h56_0000, 0, 8'h01, POL_AUTO, 2.6e-2);
      env.chan.add_rsp_delay(job.die, job.row, job.ptype, 2, 4000);
      post(job);

      // Commit twice while entry 0 is outstanding
      wait_requests(job, 2);
      reg_write("TKN_RETRY_LO", 32'hF7F7_F7F7, 0);
      reg_write("TKN_RETRY_HI", 32'h00F7_F7F7, 0);
      reg_write("TKN_RETRY_LO", 32'hFEFE_FEFE, 1);
      reg_write("TKN_RETRY_HI", 32'h00FE_FEFE, 1);
      commit_and_poll(written, took);
      tb_info($sformatf("first commit written at cycle %0d, seen taken %0d cycles later", written, took));
      wait_cycles(120);
      commit_and_poll(written, took);
      tb_info($sformatf("second commit written at cycle %0d, seen taken %0d cycles later", written, took));
      sent = job.req_cycle.size();
      require(sent == 2, "both commits taken while entry 0's read was outstanding");
      finish_checks();
      report_recovery();
      report_takes();

      // First read, entry 0, then entries 2 to 7 with entry 1 skipped
      expected.push_back(0);
      expected.push_back(set_on(-2, 7'h11));
      for (int e = 2; e < 8; e++) expected.push_back(set_on(reset_entry(e), 7'h11));
      foreach (job.req_offsets[i]) if (job.req_sense[i] == 0 && seen.size() < expected.size()) seen.push_back(job.req_offsets[i]);
      for (int i = 1; i < seen.size(); i++)
        for (int j = 0; j < i; j++)
          if (seen[i] == seen[j])
            tb_error($sformatf("%s: retry walk read %0d repeats read %0d, %s", stimulus, i, j, set_text(seen[i])));
      foreach (expected[i])
        if (i >= seen.size() || seen[i] != expected[i])
          tb_error($sformatf("%s: hard read %0d sent %s, expected %s", stimulus, i,
                             i < seen.size() ? set_text(seen[i]) : "nothing", set_text(expected[i])));
      tb_info($sformatf("codeword 0 completed %s after %0d hard reads", status_name(job.cw[0].last_status),
                        hard_reads_of(job)));
    endtask

    task run(string name);
      case (name)
        "top_level_valley_base": test_level_valley_base();
        "top_soft0_level_valley_base": test_level_valley_base();
        "top_level_soft_record": test_level_soft_record();
        "top_level_two_commits": test_level_two_commits();
        "top_soft0_level_two_commits": test_level_two_commits();
        default: super.run(name);
      endcase
    endtask
  endclass
