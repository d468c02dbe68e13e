// Registered block boundary tests

  class tb_boundary_tests extends tb_rsp_tests;

    localparam realtime CLOCK_PERIOD = 12.5;

    // Wait states of a register in a unit outside tkn_reg, and the edge after
    // the rise of rst_n on which the internal reset is released
    localparam int REMOTE_WAITS = 2;
    localparam int RELEASE_EDGE = 2;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // APB access driven cycle by cycle, started right after a rising edge.
    // PSEL stays high at the end, so the next call is a back-to-back access.
    task timed_access(input bit write, input int unsigned addr, input bit [31:0] wdata,
                      output bit [31:0] rdata, output int waits, output bit err,
                      output realtime landed);
      vif.paddr <= addr[11:0];
      vif.pwrite <= write;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 3'd0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits = 0;
      rdata = 32'h0;
      err = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) begin
          rdata = vif.prdata;
          err = vif.pslverr;
          @(posedge vif.clk);
          landed = $realtime;
          break;
        end
        if (vif.prdata !== 32'h0 || vif.pslverr !== 1'b0)
          tb_error($sformatf("APB access to 0x%03h: PRDATA 0x%08h PSLVERR %b in a wait state, 0 expected", addr,
                             vif.prdata, vif.pslverr));
        @(posedge vif.clk);
        waits++;
        if (waits > 64) begin
          tb_error($sformatf("APB access to 0x%03h still waiting after 64 cycles", addr));
          landed = $realtime;
          break;
        end
      end
    endtask

    task end_access();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      @(posedge vif.clk);
    endtask

    task take_bus();
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1;
      @(posedge vif.clk);
    endtask

    task give_bus();
      end_access();
      apb_busy = 0;
    endtask

    // Remote registers and what the models expect of them
    typedef struct {
      string name;
      int unsigned addr;
      bit checked;
      bit [31:0] expect_a;
      bit [31:0] expect_b;
    } tb_remote_t;

    function bit [31:0] counter_expect(int index);
      case (index)
        0: return env.sb.cnt_status[ST_CLEAN];
        1: return env.sb.cnt_status[ST_CORRECTED];
        2: return env.sb.cnt_status[ST_RECOVERED];
        3: return env.sb.cnt_status[ST_ERASED];
        4: return env.sb.cnt_status[ST_UNCORR];
        5: return env.sb.cnt_status[ST_CRC];
        6: return 32'(env.sb.cnt_corr_bits);
        7: return env.sb.cnt_bf_decodes;
        8: return 32'(env.sb.cnt_bf_iters);
        9: return env.sb.cnt_reads;
        10: return env.sb.cnt_stream_err;
        11: return env.sb.cnt_read_fail;
        12: return env.sb.cnt_soft_decodes;
        default: return 32'(env.sb.cnt_soft_iters);
      endcase
    endfunction

    // Counters of tkn_out, bin counters of tkn_sfb (absent without the soft
    // decoder, then read 0) and learned sets of tkn_rrs
    function void remote_list(output tb_remote_t list[$], input bit after_reset_values = 0);
      list.delete();
      foreach (counter_regs[i]) begin
        tb_remote_t entry;
        entry.name = counter_regs[i];
        entry.addr = reg_addr(counter_regs[i]);
        entry.checked = 1;
        entry.expect_a = after_reset_values ? 0 : counter_expect(i);
        entry.expect_b = entry.expect_a;
        list.push_back(entry);
      end
      for (int b = 0; b < 8; b++) begin
        tb_remote_t bits_entry;
        tb_remote_t flips_entry;
        bits_entry.name = $sformatf("TKN_BIN_BITS[%0d]", b);
        bits_entry.addr = reg_addr("TKN_BIN_BITS", b);
        bits_entry.checked = 1;
        bits_entry.expect_a = after_reset_values || has_soft == 0 ? 0 : 32'(env.sb.bin_bits[b]);
        bits_entry.expect_b = bits_entry.expect_a;
        list.push_back(bits_entry);
        flips_entry.name = $sformatf("TKN_BIN_FLIPS[%0d]", b);
        flips_entry.addr = reg_addr("TKN_BIN_FLIPS", b);
        flips_entry.checked = 1;
        flips_entry.expect_a = after_reset_values || has_soft == 0 ? 0 : 32'(env.sb.bin_flips[b]);
        flips_entry.expect_b = flips_entry.expect_a;
        list.push_back(flips_entry);
      end
      for (int d = 0; d < 8; d++) begin
        tb_remote_t lo_entry;
        tb_remote_t hi_entry;
        bit [55:0] masked = 56'(tkn_rec_learned(d));
        bit [55:0] full = 56'(tkn_rec_learned_full(d));
        bit sure = after_reset_values || tkn_rec_learned_sure(d) != 0;
        if (after_reset_values) begin
          masked = 0;
          full = 0;
        end
        lo_entry.name = $sformatf("TKN_LEARNED_LO[%0d]", d);
        lo_entry.addr = reg_addr("TKN_LEARNED_LO", d);
        lo_entry.checked = sure;
        lo_entry.expect_a = masked[31:0];
        lo_entry.expect_b = full[31:0];
        list.push_back(lo_entry);
        hi_entry.name = $sformatf("TKN_LEARNED_HI[%0d]", d);
        hi_entry.addr = reg_addr("TKN_LEARNED_HI", d);
        hi_entry.checked = sure;
        hi_entry.expect_a = {8'h00, masked[55:32]};
        hi_entry.expect_b = {8'h00, full[55:32]};
        list.push_back(hi_entry);
      end
    endfunction

    // Registers of tkn_reg itself, answered with no wait state
    function void local_list(output tb_remote_t list[$]);
      string names[] = '{
          "TKN_ID", "TKN_BUILD", "TKN_CTRL", "TKN_STATUS", "TKN_JQ_HEAD", "TKN_CQ_TAIL",
          "TKN_SCRATCH_LO", "TKN_ERASE_THR", "TKN_RLT_FLUSH", "TKN_SOFT_DELTA", "TKN_TABLE_COMMIT"
      };
      list.delete();
      foreach (names[i]) begin
        tb_remote_t entry;
        entry.name = names[i];
        entry.addr = reg_addr(names[i]);
        entry.checked = names[i] == "TKN_ID" || names[i] == "TKN_TABLE_COMMIT";
        entry.expect_a = names[i] == "TKN_ID" ? tb_const("TKN_ID_VALUE") : 32'h0;
        entry.expect_b = entry.expect_a;
        list.push_back(entry);
      end
      for (int e = 0; e < 4; e++) begin
        tb_remote_t entry;
        entry.name = $sformatf("TKN_LLR_ACT[%0d]", e);
        entry.addr = reg_addr("TKN_LLR_ACT", e);
        entry.checked = 1;
        entry.expect_a = tkn_model_get_reg(int'(entry.addr));
        entry.expect_b = entry.expect_a;
        list.push_back(entry);
      end
    endfunction

    // Wait-state errors, one line per list with the first few registers named
    int wait_errors;
    string wait_names;

    function void note_waits(tb_remote_t entry, int waits, int waits_expected, bit err);
      if (waits == waits_expected && !err) return;
      if (wait_errors < 4) begin
        wait_names = {wait_names, $sformatf(" %s (0x%03h) %0d", entry.name, entry.addr, waits)};
        if (err) wait_names = {wait_names, " with PSLVERR"};
      end
      wait_errors++;
    endfunction

    function void report_waits(string what, int count);
      if (wait_errors != 0)
        tb_error($sformatf("%s: %0d of %0d reads with the wrong wait states or PSLVERR, wait states seen:%s", what,
                           wait_errors, count, wait_names));
      wait_errors = 0;
      wait_names = "";
    endfunction

    function bit value_ok(tb_remote_t entry, bit [31:0] value, string what);
      if (!entry.checked || value == entry.expect_a || value == entry.expect_b) return 1;
      tb_error($sformatf("%s: %s (0x%03h) reads 0x%08h, the models give 0x%08h", what, entry.name, entry.addr, value,
                         entry.expect_a));
      return 0;
    endfunction

    // Read a list back to back with PSEL held high, checking data and wait states
    task read_back_to_back(tb_remote_t list[$], int waits_expected, string what, output int mismatches);
      mismatches = 0;
      take_bus();
      foreach (list[i]) begin
        bit [31:0] value;
        int waits;
        bit err;
        realtime landed;
        timed_access(0, list[i].addr, 32'h0, value, waits, err, landed);
        note_waits(list[i], waits, waits_expected, err);
        if (!value_ok(list[i], value, what)) mismatches++;
      end
      give_bus();
      report_waits($sformatf("%s, %0d wait states expected", what, waits_expected), list.size());
    endtask

    // Remote and local registers interleaved, so that a read answered with the
    // data of the read before it shows
    task read_mixed(tb_remote_t remote[$], tb_remote_t local_regs[$], string what);
      int mismatches;
      int local_pick = 0;
      take_bus();
      foreach (remote[i]) begin
        tb_remote_t pair[2];
        pair[0] = remote[i];
        pair[1] = local_regs[local_pick];
        local_pick = (local_pick + 1) % local_regs.size();
        for (int k = 0; k < 2; k++) begin
          bit [31:0] value;
          int waits;
          bit err;
          realtime landed;
          int waits_expected = k == 0 ? REMOTE_WAITS : 0;
          if (k == 1 && env.rng.chance(500)) continue;
          timed_access(0, pair[k].addr, 32'h0, value, waits, err, landed);
          note_waits(pair[k], waits, waits_expected, err);
          void'(value_ok(pair[k], value, what));
        end
      end
      give_bus();
      report_waits($sformatf("%s, %0d wait states for remote registers and none for the others", what, REMOTE_WAITS),
                   2 * remote.size());
    endtask

    // Read whose access spans a reset of the block: the reset falls in the
    // setup cycle (position 0) or in a wait state of the access phase. The
    // access is served after the reset as if the first cycle after the release
    // were its setup phase, so it returns the reset value.
    task read_across_reset(tb_remote_t entry, int position, int cycles_low, int waits_expected,
                           bit [31:0] reset_value);
      int edge_count;
      bit done = 0;
      bit [31:0] value;
      take_bus();
      tb_info($sformatf("reset in %s of a read of %s", position == 0 ? "the setup phase" :
                        $sformatf("wait state %0d", position), entry.name));
      vif.paddr <= entry.addr[11:0];
      vif.pwrite <= 1'b0;
      vif.pstrb <= 4'h0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      if (position > 0) begin
        @(posedge vif.clk);
        vif.penable <= 1'b1;
        for (int w = 1; w < position; w++) @(posedge vif.clk);
        @(negedge vif.clk);
        if (vif.pready === 1'b1) begin
          tb_error($sformatf("read of %s completed in wait state %0d, before the reset", entry.name, position));
          done = 1;
        end
      end else begin
        #(1.0 + 0.5 * real'(env.rng.below(8)));
      end
      vif.rst_n = 1'b0;
      if (position == 0) begin
        @(posedge vif.clk);
        vif.penable <= 1'b1;
        cycles_low--;
      end
      repeat (cycles_low) begin
        @(negedge vif.clk);
        if (vif.pready !== 1'b0) tb_error($sformatf("PREADY %b in reset", vif.pready));
        @(posedge vif.clk);
      end
      @(negedge vif.clk);
      if (vif.pready !== 1'b0) tb_error($sformatf("PREADY %b in reset", vif.pready));
      vif.rst_n = 1'b1;

      // Edge e ends the cycle sampled here at the falling edge before it
      edge_count = 1;
      while (edge_count <= 40) begin
        #1;
        if (vif.pready === 1'b1) break;
        @(posedge vif.clk);
        @(negedge vif.clk);
        edge_count++;
      end
      value = vif.prdata;
      if (edge_count <= RELEASE_EDGE)
        tb_error($sformatf("PREADY high on edge %0d after reset, before the internal release", edge_count));
      else if (edge_count > 40)
        tb_error($sformatf("read of %s held through the reset never completed", entry.name));
      else if (edge_count != RELEASE_EDGE + 2 + waits_expected)
        tb_error($sformatf("read of %s held through the reset completed on edge %0d, expected edge %0d (the first cycle after the release as its setup phase, then %0d wait states)",
                           entry.name, edge_count, RELEASE_EDGE + 2 + waits_expected, waits_expected));
      if (edge_count <= 40 && (value != reset_value || vif.pslverr !== 1'b0))
        tb_error($sformatf("read of %s held through the reset returned 0x%08h (PSLVERR %b), the reset value 0x%08h expected",
                           entry.name, value, vif.pslverr, reset_value));
      tb_info($sformatf("read of %s held through the reset completed on edge %0d after the release", entry.name,
                        edge_count));
      @(posedge vif.clk);
      give_bus();
    endtask

    // Traffic that sets the remote registers: hard pages, a soft codeword and
    // valley recoveries that write learned sets
    task remote_traffic();
      tb_job job;
      load_retry('{default: 8});
      reg_write("TKN_RR_SPLIT", rr_split(2, 4, 8, 1));
      tlc_drift(2.5);
      for (int i = 0; i < 2; i++) begin
        int die = 2 + 3 * i;
        int row = fresh_row();
        tlc_row(die, row);
        job = tlc_read(die, row, i + 1, 8'h03, POL_AUTO);
        post(job);
      end
      for (int i = 0; i < 3; i++) begin
        job = new_read(i, fresh_row(), i, 8'hFF, i == 1 ? POL_AUTO : POL_HARD);
        for (int k = 0; k < 8; k++) begin
          if (k == 7) cw_erased(job, k, 3);
          else if (k == 6 && i == 0) cw_noisy(job, k, 1.5e-2);
          else cw_noisy(job, k, k < 2 ? 0.0 : 2e-3);
        end
        post(job);
      end
      if (has_soft != 0) begin
        job = soft_image_job(4, 8'h04, POL_SOFT2, 3e-3, 1e-3);
        post(job);
      end
      finish_checks();
    endtask

    task test_apb_remote();
      tb_remote_t remote[$];
      tb_remote_t local_regs[$];
      tb_remote_t shuffled[$];
      int mismatches;
      tb_remote_t pick;
      setup(5, 8);
      remote_traffic();
      remote_list(remote);
      require(env.sb.cnt_status[ST_CORRECTED] != 0 && env.sb.cnt_bf_iters != 0, "non-zero counters to read");
      if (has_soft != 0) require(env.sb.soft_ok_seen != 0, "a soft decode that sets the bin counters");
      begin
        int learned = 0;
        for (int d = 0; d < 8; d++) if (tkn_rec_learned_sure(d) != 0 && tkn_rec_learned(d) != 0) learned++;
        require(learned != 0, "a die with a learned set that the recovery model is sure of");
      end

      tb_info($sformatf("reading the %0d remote registers back to back", remote.size()));
      read_back_to_back(remote, REMOTE_WAITS, "back to back", mismatches);

      tb_info("reading them again in a random order, each followed by a register of tkn_reg");
      shuffled = remote;
      shuffled.shuffle();
      local_list(local_regs);
      read_mixed(shuffled, local_regs, "interleaved");

      tb_info("registers of tkn_reg back to back with no wait state");
      read_back_to_back(local_regs, 0, "local", mismatches);

      // Writes to the remote ranges take the same wait states and change nothing
      begin
        tb_remote_t written[$];
        int counter_pick = int'(env.rng.below(14));
        int bin_pick = 14 + int'(env.rng.below(16));
        int learned_pick = 30 + int'(env.rng.below(16));
        written.push_back(remote[counter_pick]);
        written.push_back(remote[bin_pick]);
        written.push_back(remote[learned_pick]);
        tb_info("writing one register of each remote range");
        take_bus();
        foreach (written[i]) begin
          bit [31:0] value;
          int waits;
          bit err;
          realtime landed;
          timed_access(1, written[i].addr, ~written[i].expect_a, value, waits, err, landed);
          note_waits(written[i], waits, REMOTE_WAITS, err);
        end
        give_bus();
        report_waits("writes to read-only remote registers", written.size());
        read_back_to_back(written, REMOTE_WAITS, "after the writes", mismatches);
      end

      // A reset between the setup phase and PREADY, on each kind of remote register
      for (int position = 0; position <= REMOTE_WAITS; position++) begin
        int which = position == 0 ? 0 : position == 1 ? 14 + int'(env.rng.below(16)) : 30 + int'(env.rng.below(16));
        stop_host();
        pick = remote[which];
        read_across_reset(pick, position, 2 + int'(env.rng.below(6)), REMOTE_WAITS, 32'h0);
        after_reset(0, 0);
        remote_list(remote, 1);
        read_back_to_back(remote, REMOTE_WAITS, "after the reset", mismatches);
      end
      begin
        int which = int'(env.rng.below(46));
        stop_host();
        read_across_reset(remote[which], int'(env.rng.below(REMOTE_WAITS + 1)), 1, REMOTE_WAITS, 32'h0);
        after_reset(0, 1);
        stop_host();
        read_across_reset(local_regs[0], 0, 3, 0, tb_const("TKN_ID_VALUE"));
        after_reset(0, 1);
      end

      tb_info("traffic again after the resets");
      setup(5, 8);
      remote_traffic();
      remote_list(remote);
      read_back_to_back(remote, REMOTE_WAITS, "back to back after the resets", mismatches);
    endtask

    // Full-rate read stream from reset with decision words waiting under slow
    // AXI writes: no deadlock, every codeword completes once and in order
    task test_full_rate_backpressure();
      tb_job job;
      int pages;
      int base_beats;
      longint unsigned early_drops;
      for (int round = 0; round < 2; round++) begin
        pages = round == 0 ? 12 : 8;
        setup(5, 9);
        env.chan.latency_min = 4;
        env.chan.latency_max = 12;
        env.chan.gap_pm = 0;
        env.axi.w_ready_pm = 0;
        env.axi.aw_ready_pm = 1000;
        env.axi.b_latency_min = 10;
        env.axi.b_latency_max = 60;
        base_beats = env.rd_beats_taken;
        measure_tready = 1;
        tready_drops = 0;
        for (int i = 0; i < pages; i++) begin
          job = new_read(i % 8, fresh_row(), i % 3, 8'hFF, i % 2 == 0 ? POL_HARD : POL_AUTO);
          for (int k = 0; k < 8; k++) cw_noisy(job, k, k == 3 ? 0.0 : 1.5e-3 + 2e-4 * real'(env.rng.below(6)));
          post(job);
        end

        // Four slots hold the first two codewords and a decision word without a stall
        while (env.rd_beats_taken - base_beats < 2 * CW_WORDS && cycle - last_progress < 100000)
          @(posedge vif.clk);
        early_drops = tready_drops;
        if (early_drops != 0)
          tb_error($sformatf("round %0d: s_rd_tready low for %0d cycles within the first two codewords after reset",
                             round, early_drops));

        // Hold every AXI write until the stream has stalled, then let writes trickle
        begin
          int waited = 0;
          while (tready_drops == early_drops && waited < 60000) begin
            @(posedge vif.clk);
            waited++;
          end
          last_progress = cycle;
        end
        require(tready_drops != early_drops, "the read stream held back by the full buffer");
        tb_info($sformatf("round %0d: stream stalled with every write held, %0d of %0d codewords taken", round,
                          (env.rd_beats_taken - base_beats) / CW_WORDS, 8 * pages));
        wait_cycles(20000);
        last_progress = cycle;
        env.axi.w_ready_pm = 150;
        stalls_on = 1;
        fork
          write_stalls(9000, 3000, 150);
        join_none
        wait_done();

        // Let the stall process end before the next round holds every write again
        stalls_on = 0;
        wait_cycles(9000);
        last_progress = cycle;
        env.axi.w_ready_pm = 1000;
        finish_checks();
        tb_info($sformatf("round %0d: %0d codewords, %0d bit-flipping decodes, TREADY low for %0d cycles", round,
                          env.sb.records_done, env.sb.cnt_bf_decodes, tready_drops));
        require(env.sb.records_done == 8 * pages, "every codeword completed");
        require(env.sb.cnt_bf_decodes >= 6 * pages, "most codewords decoded by bit flipping");
        measure_tready = 0;
        if (round == 0) begin
          pulse_reset(4);
          wait_cycles(2);
          after_reset(0, 0);
        end
      end
    endtask

    // LLR tables of the conversion tests: the reset table, the same with every
    // sign inverted (so that no word decodes), and two of other magnitudes
    localparam bit [31:0] LLR_TABLE_INVERTED = 32'h7531_FDB9;

    function bit [31:0] switch_table(int lut);
      case (lut)
        2: return tb_const("TKN_LLR_RESET");
        5: return LLR_TABLE_INVERTED;
        0: return 32'hCCA8_4420;
        default: return 32'hFFDA_7752;
      endcase
    endfunction

    // One table read per conversion, in the cycle after its start, of the job's table
    function void check_table_reads(int reads_before, int starts_before, int luts[]);
      int reads = env.sb.llr_read_index.size() - reads_before;
      int starts = env.sb.conv_start_time.size() - starts_before;
      if (starts != luts.size() || reads != luts.size()) begin
        tb_error($sformatf("%0d conversion starts at tkn_sfb and %0d LLR table reads at tkn_reg for %0d soft decodes",
                           starts, reads, luts.size()));
        return;
      end
      foreach (luts[i]) begin
        realtime start = env.sb.conv_start_time[starts_before+i];
        realtime read = env.sb.llr_read_time[reads_before+i];
        if (env.sb.llr_read_index[reads_before+i] != luts[i])
          tb_error($sformatf("conversion %0d read LLR table %0d, its job names table %0d", i,
                             env.sb.llr_read_index[reads_before+i], luts[i]));
        if (read != start + CLOCK_PERIOD)
          tb_error($sformatf("conversion %0d read its LLR table %0d cycles after its start, not in the cycle after", i,
                             int'((read - start) / CLOCK_PERIOD)));
      end
    endfunction

    // Back-to-back soft codewords, each with another LLR table than the one before
    task test_soft_llr_switch();
      tb_job jobs[$];
      int luts[] = '{2, 5, 2, 5, 0, 7, 5, 2, 7, 0};
      int reads_before;
      int starts_before;
      setup(5, 8);
      foreach (luts[i]) reg_write("TKN_LLR", switch_table(luts[i]), luts[i]);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      foreach (luts[i]) reg_expect("TKN_LLR_ACT", switch_table(luts[i]), luts[i]);
      env.chan.latency_min = 2;
      env.chan.latency_max = 6;
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 2;
      env.chan.gap_pm = 0;
      reads_before = env.sb.llr_read_index.size();
      starts_before = env.sb.conv_start_time.size();
      foreach (luts[i]) begin
        tb_job job = soft_image_job(i % 8, 8'h01 << (i % 8), POL_SOFT1, 3e-3, 1e-3);
        set_lut(job, luts[i]);
        jobs.push_back(job);
        post(job);
      end
      finish_checks();
      report_soft();
      require(env.sb.soft_seen == luts.size(), "one soft decode per job");
      require(env.sb.soft_ok_seen >= 3, "the reset table decodes its codewords");
      require(env.sb.soft_ok_seen < luts.size(), "the inverted table fails its codewords");
      check_table_reads(reads_before, starts_before, luts);
    endtask

    // LLR commit written by the test alone, and applied to the model at the
    // commit point of the conversion it meets
    bit llr_follow_on;
    bit llr_commit_open;
    realtime llr_commit_time;
    realtime llr_started;
    int llr_used_new;

    function void model_llr_commit();
      tkn_model_set_reg(int'(reg_addr("TKN_TABLE_COMMIT")), int'(tb_const("TKN_TABLE_COMMIT_LLR")));
      llr_commit_open = 0;
    endfunction

    // Pair each held soft prediction with the start of its conversion in cycle
    // t. A commit that landed in cycle t or earlier is in the conversion's table,
    // which tkn_reg reads in cycle t+1.
    task llr_follow();
      while (llr_follow_on) begin
        @(negedge vif.clk);
        if (env.sb.llr_held_job != null && env.sb.conv_start_time.size() != 0 &&
            $realtime > env.sb.conv_start_time[0] + 2.0 * CLOCK_PERIOD) begin
          realtime started = env.sb.conv_start_time.pop_front();
          tb_job job = env.sb.llr_held_job;
          int cw = env.sb.llr_held_index;
          env.sb.llr_held_job = null;
          if (env.sb.llr_read_time.size() == 0) begin
            tb_error($sformatf("job %0d: no LLR table read at tkn_reg after the conversion start", job.id));
          end else begin
            realtime read = env.sb.llr_read_time.pop_front();
            int index = env.sb.llr_read_index.pop_front();
            if (index != job.lut)
              tb_error($sformatf("job %0d: conversion read LLR table %0d, the job names table %0d", job.id, index,
                                 job.lut));
            if (read != started + CLOCK_PERIOD)
              tb_error($sformatf("job %0d: LLR table read %0d cycles after the conversion start, not in the cycle after",
                                 job.id, int'((read - started) / CLOCK_PERIOD)));
          end
          llr_used_new = 0;
          if (llr_commit_open && llr_commit_time <= started) begin
            model_llr_commit();
            llr_used_new = 1;
          end
          llr_started = started;
          env.sb.soft_decode(job, cw);
        end
      end
    endtask

    // Post one soft1 codeword and wait for the beat that the commit is timed from
    task sweep_job(int lut, int beats_before_end, output tb_job job, output realtime anchor);
      int target;
      job = soft_image_job(1, 8'h08, POL_SOFT1, 3e-3);
      set_lut(job, lut);
      target = env.rd_beats_taken + 3 * CW_WORDS - beats_before_end;
      post(job);
      while (env.rd_beats_taken < target) @(negedge vif.clk);
      anchor = $realtime - CLOCK_PERIOD / 2.0;
    endtask

    task wait_conv_start(realtime after, int timeout);
      int waited = 0;
      while (llr_started <= after && waited < timeout) begin
        @(posedge vif.clk);
        waited++;
      end
    endtask

    // LLR commit in each cycle around a conversion start
    task test_soft_llr_commit_sweep();
      int lut = 3;
      int lead = 16;
      int delta;
      bit [31:0] active;
      int hits[int];
      tb_job job;
      realtime anchor;
      setup(5, 8);
      reg_write("TKN_LLR", tb_const("TKN_LLR_RESET"), lut);
      reg_write("TKN_TABLE_COMMIT", tb_const("TKN_TABLE_COMMIT_LLR"));
      reg_expect("TKN_LLR_ACT", tb_const("TKN_LLR_RESET"), lut);
      active = tb_const("TKN_LLR_RESET");
      env.chan.latency_min = 6;
      env.chan.latency_max = 6;
      env.chan.rsp_latency_min = 3;
      env.chan.rsp_latency_max = 3;
      env.chan.gap_pm = 0;
      env.axi.rd_latency_min = 2;
      env.axi.rd_latency_max = 2;
      env.sb.llr_hold = 1;
      llr_follow_on = 1;
      llr_started = 0;
      fork
        llr_follow();
      join_none

      // Measure where the conversion starts after the anchor beat
      sweep_job(lut, lead, job, anchor);
      wait_conv_start(anchor, 20000);
      wait_done();
      if (llr_started <= anchor) begin
        tb_error("no conversion start at tkn_sfb for the soft codeword");
        delta = lead + 20;
      end else begin
        delta = int'((llr_started - anchor) / CLOCK_PERIOD);
        tb_info($sformatf("conversion starts %0d cycles after the beat %0d before the last", delta, lead));
      end

      // Land the commit from 4 cycles before the start to 4 after it
      for (int offset = -4; offset <= 4; offset++) begin
        bit [31:0] next = active == tb_const("TKN_LLR_RESET") ? LLR_TABLE_INVERTED : tb_const("TKN_LLR_RESET");
        realtime landing;
        realtime landed;
        bit [31:0] unused;
        int waits;
        bit err;
        int relative;
        reg_write("TKN_LLR", next, lut);
        sweep_job(lut, lead, job, anchor);
        landing = anchor + real'(delta + offset) * CLOCK_PERIOD;
        if (landing - 2.0 * CLOCK_PERIOD <= $realtime) begin
          tb_error($sformatf("commit for offset %0d would start before the anchor beat", offset));
          landing = $realtime + 3.0 * CLOCK_PERIOD;
        end
        take_bus();
        while ($realtime < landing - 2.0 * CLOCK_PERIOD - 0.1) @(posedge vif.clk);
        timed_access(1, reg_addr("TKN_TABLE_COMMIT"), tb_const("TKN_TABLE_COMMIT_LLR"), unused, waits, err, landed);
        llr_commit_time = landed;
        llr_commit_open = 1;
        give_bus();
        if (err) tb_error("TABLE_COMMIT write answered with PSLVERR");
        wait_conv_start(anchor, 20000);
        wait_done();
        if (llr_commit_open) model_llr_commit();
        if (llr_started <= anchor) begin
          tb_error($sformatf("offset %0d: no conversion start at tkn_sfb for the soft codeword", offset));
          continue;
        end
        relative = int'((landed - llr_started) / CLOCK_PERIOD);
        hits[relative]++;
        tb_info($sformatf("commit landed in cycle t%s%0d of a conversion that starts in cycle t: the model uses the %s table",
                          relative < 0 ? "-" : "+", relative < 0 ? -relative : relative,
                          llr_used_new ? "new" : "old"));
        if ((relative <= 0) != (llr_used_new != 0)) tb_error("commit point bookkeeping disagrees with the cycle seen");
        active = next;
        reg_expect("TKN_LLR_ACT", active, lut);
      end
      llr_follow_on = 0;
      env.sb.llr_hold = 0;
      finish_checks();
      report_soft();
      for (int relative = -1; relative <= 2; relative++)
        require(hits.exists(relative), $sformatf("a commit landing in cycle t%s%0d of a conversion start",
                                                  relative < 0 ? "-" : "+", relative < 0 ? -relative : relative));
    endtask

    task run(string name);
      case (name)
        "top_apb_remote": test_apb_remote();
        "top_soft0_apb_remote": test_apb_remote();
        "top_rlt0_apb_remote": test_apb_remote();
        "top_full_rate_backpressure": test_full_rate_backpressure();
        "top_soft_llr_switch": test_soft_llr_switch();
        "top_soft_llr_commit_sweep": test_soft_llr_commit_sweep();
        default: super.run(name);
      endcase
    endtask
  endclass
