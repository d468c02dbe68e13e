// Register, ring and interrupt edge tests

  class tb_ring_edge_tests extends tb_soft_edge_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    // APB access with a chosen PPROT, which the block ignores
    task prot_access(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strobes,
                     bit [2:0] prot, output bit [31:0] rdata, output bit err);
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1;
      vif.paddr <= addr[11:0];
      vif.pwrite <= write;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strobes : 4'h0;
      vif.pprot <= prot;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (!vif.pready && vif.rst_n);
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pprot <= 3'd0;
      apb_busy = 0;
    endtask

    // Word addresses of the register map
    function bit mapped(int unsigned addr);
      int unsigned word = addr & 32'hFFC;
      return word <= 'h014 || (word >= 'h020 && word <= 'h034) || (word >= 'h040 && word <= 'h054) ||
          word == 'h060 || word == 'h064 || (word >= 'h070 && word <= 'h0AC) ||
          (word >= 'h100 && word <= 'h1A0) || (word >= 'h200 && word <= 'h29C) ||
          (word >= 'h2C0 && word <= 'h334) || word == 'h340 || (word >= 'h380 && word <= 'h3BC);
    endfunction

    // Registers whose write has an effect beyond the register itself
    function bit write_acts(int unsigned addr);
      return addr == reg_addr("TKN_CTRL") || addr == reg_addr("TKN_IRQ_STATUS") ||
          addr == reg_addr("TKN_JQ_TAIL") || addr == reg_addr("TKN_CQ_HEAD") ||
          addr == reg_addr("TKN_RLT_FLUSH") || addr == reg_addr("TKN_RLT_AGE_NOW") ||
          addr == reg_addr("TKN_TABLE_COMMIT") || addr == reg_addr("TKN_STATS_CLEAR");
    endfunction

    function bit read_only(int unsigned addr);
      return addr == reg_addr("TKN_ID") || addr == reg_addr("TKN_BUILD") ||
          addr == reg_addr("TKN_STATUS") || addr == reg_addr("TKN_JQ_HEAD") ||
          addr == reg_addr("TKN_JQ_FETCH") || addr == reg_addr("TKN_CQ_TAIL") ||
          addr == reg_addr("TKN_CQ_RESV") || (addr >= 'h200 && addr <= 'h29C) ||
          (addr >= 'h2C0 && addr <= 'h334) || (addr >= 'h380 && addr <= 'h3BC);
    endfunction

    // Read every mapped register
    task snapshot(output bit [31:0] values[1024]);
      foreach (values[i]) values[i] = 0;
      for (int unsigned addr = 0; addr < 'h1000; addr += 4)
        if (mapped(addr)) apb_read(addr, values[addr/4]);
    endtask

    function int compare_snapshots(bit [31:0] baseline[1024], bit [31:0] current[1024], string when);
      int differences = 0;
      for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
        if (mapped(addr) && baseline[addr/4] != current[addr/4]) begin
          differences++;
          if (differences <= 8)
            tb_error($sformatf("%s: register 0x%03h changed from 0x%08h to 0x%08h", when, addr,
                               baseline[addr/4], current[addr/4]));
        end
      end
      return differences;
    endfunction

    task expect_irq(bit level, string what);
      int waited = 0;
      while (vif.irq !== level && waited < 3) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.irq !== level) begin
        tb_error($sformatf("irq %b, expected %b, %s", vif.irq, level, what));
        return;
      end
      repeat (4) begin
        @(posedge vif.clk);
        if (vif.irq !== level) begin
          tb_error($sformatf("irq went %b after settling at %b, %s", vif.irq, level, what));
          return;
        end
      end
    endtask

    // Let the block finish, stop the host and disable the rings
    task quiesce();
      bit hit;
      wait_done();
      wait_cycles(200);
      stop_host();
      consume(1 << 30);
      reg_write("TKN_CTRL", 0);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_IDLE"), tb_const("TKN_STATUS_IDLE"), 20000, hit);
      if (!hit) tb_error("block not idle after its jobs completed and CTRL.ENABLE was cleared");
      jq_head_seen = jq_tail;
    endtask

    // Move both rings to new bases while disabled; sizes written only when asked
    task move_rings(int jq_log2, int cq_log2, bit sizes, bit [31:0] size_high);
      jq_base = 64'h0031_2340_0000 + 64'(32 * env.rng.below(4096));
      cq_base = 64'h0032_3450_0000 + 64'(16 * env.rng.below(4096));
      reg_write("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_write("TKN_JQ_BASE_HI", jq_base[63:32]);
      reg_write("TKN_CQ_BASE_LO", cq_base[31:0]);
      reg_write("TKN_CQ_BASE_HI", cq_base[63:32]);
      if (sizes) begin
        reg_write("TKN_JQ_SIZE", size_high | 32'(jq_log2));
        reg_write("TKN_CQ_SIZE", size_high | 32'(cq_log2));
        jq_entries = 1 << jq_log2;
        cq_entries = 1 << cq_log2;
        jq_tail = 0;
        jq_head_seen = 0;
        cq_head = 0;
      end
      reg_expect("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_expect("TKN_JQ_BASE_HI", jq_base[63:32]);
      reg_expect("TKN_CQ_BASE_LO", cq_base[31:0]);
      reg_expect("TKN_CQ_BASE_HI", cq_base[63:32]);
      reg_expect("TKN_JQ_SIZE", jq_log2, 0, 32'hF);
      reg_expect("TKN_CQ_SIZE", cq_log2, 0, 32'hF);
      env.sb.jq_base = jq_base;
      env.sb.cq_base = cq_base;
      env.sb.jq_entries = jq_entries;
      env.sb.cq_entries = cq_entries;
      env.sb.cq_head = cq_head;
      env.sb.cq_ok_writes.delete();
    endtask

    task enable_rings();
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      start_host();
    endtask

    function int random_mask(int most);
      int mask = 0;
      int count = 1 + int'(env.rng.below(most));
      while ($countones(mask) < count) mask |= 1 << env.rng.below(8);
      return mask;
    endfunction

    // Unmapped addresses alias no register, and mapped ones ignore address bits 1:0
    task test_regs_unmapped();
      tb_job job;
      bit [31:0] baseline[1024];
      bit [31:0] current[1024];
      bit [31:0] value;
      bit [31:0] wdata;
      bit err;
      int unmapped = 0;
      int bad_error = 0;
      int bad_data = 0;
      int busy_seen = 0;
      int unsigned written_addr[$];
      bit [31:0] written_value[$];
      bit [31:0] written_mask[$];
      setup(4, 6);

      tb_info("running one page so that the counters are not zero");
      job = new_read(0, fresh_row(), 0, 8'hFF, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);
      wait_done();
      wait_cycles(200);
      stop_host();
      consume(1 << 30);

      tb_info("loading shadow tables and settings with values that differ from the active ones");
      for (int e = 0; e < 16; e++) begin
        written_addr.push_back(reg_addr("TKN_RETRY_LO", e));
        written_value.push_back(env.rng.next());
        written_mask.push_back(32'hFFFF_FFFF);
        written_addr.push_back(reg_addr("TKN_RETRY_HI", e));
        written_value.push_back(env.rng.next());
        written_mask.push_back(32'hFFFF_FFFF);
      end
      for (int t = 0; t < 8; t++) begin
        written_addr.push_back(reg_addr("TKN_LLR", t));
        written_value.push_back(env.rng.next());
        written_mask.push_back(32'hFFFF_FFFF);
        written_addr.push_back(reg_addr("TKN_BF_THR", t));
        written_value.push_back(env.rng.next() & 32'h0017_07FF);
        written_mask.push_back(32'h0017_07FF);
      end
      written_addr.push_back(reg_addr("TKN_SCRATCH_LO"));
      written_value.push_back(env.rng.next());
      written_mask.push_back(32'hFFFF_FFFF);
      written_addr.push_back(reg_addr("TKN_SCRATCH_HI"));
      written_value.push_back(env.rng.next() & 32'h0000_00FF);
      written_mask.push_back(32'hFFFF_FFFF);
      written_addr.push_back(reg_addr("TKN_ERASE_THR"));
      written_value.push_back(env.rng.next() & 32'h7FFF);
      written_mask.push_back(32'h7FFF);
      written_addr.push_back(reg_addr("TKN_RLT_CFG"));
      written_value.push_back(env.rng.next() & 32'h1F);
      written_mask.push_back(32'h1F);
      written_addr.push_back(reg_addr("TKN_SOFT_DELTA"));
      written_value.push_back(env.rng.next() & 32'h00FF_FFFF);
      written_mask.push_back(32'h00FF_FFFF);
      written_addr.push_back(reg_addr("TKN_RR_SPLIT"));
      written_value.push_back((env.rng.next() & 32'h01FF_000F) | (env.rng.chance(500) ? 32'h400 : 32'h200));
      written_mask.push_back(32'h01FF_070F);
      written_addr.push_back(reg_addr("TKN_PAGE_LEVELS"));
      written_value.push_back(env.rng.next() & 32'h7F7F_7F7F);
      written_mask.push_back(32'h7F7F_7F7F);
      written_addr.push_back(reg_addr("TKN_IRQ_ENABLE"));
      written_value.push_back(32'h0000_0016);
      written_mask.push_back(32'h3F);
      foreach (written_addr[i]) apb_write(written_addr[i], written_value[i]);
      foreach (written_addr[i]) begin
        bit [31:0] expected = written_value[i];
        // Spec-defined read-as-zero bits
        if (written_addr[i] >= reg_addr("TKN_RETRY_HI", 0) && written_addr[i] < reg_addr("TKN_LLR", 0) &&
            (written_addr[i] & 4) != 0) expected[31:24] = 8'h00;
        if (written_addr[i] == reg_addr("TKN_SCRATCH_LO")) expected[2:0] = 3'b000;
        apb_read(written_addr[i], value);
        if ((value & written_mask[i]) != (expected & written_mask[i]))
          tb_error($sformatf("register 0x%03h reads 0x%08h after a write of 0x%08h, expected 0x%08h",
                             written_addr[i], value, written_value[i], expected & written_mask[i]));
      end
      for (int e = 0; e < 16; e++) begin
        reg_expect("TKN_RETRY_ACT_LO", retry_reset(e, 0), e);
        reg_expect("TKN_RETRY_ACT_HI", retry_reset(e, 1), e);
      end
      reg_expect("TKN_RLT_AGE_NOW", 0);
      reg_expect("TKN_STATS_CLEAR", 0);
      reg_expect("TKN_TABLE_COMMIT", 0);
      check_counters();
      snapshot(baseline);
      if (baseline[reg_addr("TKN_CNT_READS")/4] == 0) tb_error("CNT_READS is 0 after the first page");

      tb_info("writing ones to every unmapped word, with PPROT and address bits 1:0 at random");
      for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
        if (mapped(addr)) continue;
        unmapped++;
        prot_access(1, addr | env.rng.below(4), 32'hFFFF_FFFF, 4'hF, 3'(env.rng.below(8)), value, err);
        if (!err) begin
          bad_error++;
          if (bad_error <= 4) tb_error($sformatf("write to unmapped 0x%03h without PSLVERR", addr));
        end
        prot_access(0, addr | env.rng.below(4), 32'h0, 4'h0, 3'(env.rng.below(8)), value, err);
        if (!err || value != 0) begin
          bad_data++;
          if (bad_data <= 4)
            tb_error($sformatf("read of unmapped 0x%03h: PSLVERR %0d data 0x%08h", addr, err, value));
        end
        // Catch a flush or aging sweep started by an aliased write
        if (has_rlt != 0 && unmapped % 16 == 0) begin
          reg_read("TKN_RLT_FLUSH", value);
          if (value[31]) busy_seen++;
        end
        if (vif.irq !== 1'b0 && (baseline[reg_addr("TKN_IRQ_STATUS")/4] & baseline[reg_addr("TKN_IRQ_ENABLE")/4]) == 0)
          tb_error($sformatf("irq rose after the write to unmapped 0x%03h", addr));
      end
      tb_info($sformatf("%0d unmapped words written and read", unmapped));
      if (bad_error > 0) tb_error($sformatf("%0d unmapped writes without PSLVERR", bad_error));
      if (bad_data > 0) tb_error($sformatf("%0d unmapped reads without PSLVERR or with data", bad_data));
      if (busy_seen > 0) tb_error($sformatf("RLT_FLUSH read busy %0d times during the unmapped writes", busy_seen));
      require(unmapped == 860, "860 unmapped words in the 4 KiB register space");
      snapshot(current);
      void'(compare_snapshots(baseline, current, "after the unmapped writes"));

      tb_info("reading every register with address bits 1:0 set");
      for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
        if (!mapped(addr)) continue;
        prot_access(0, addr | (1 + env.rng.below(3)), 32'h0, 4'h0, 3'(env.rng.below(8)), value, err);
        if (err) tb_error($sformatf("read of 0x%03h with address bits 1:0 set answered with PSLVERR", addr));
        else if (value != baseline[addr/4])
          tb_error($sformatf("read of 0x%03h with address bits 1:0 set returned 0x%08h, not 0x%08h", addr,
                             value, baseline[addr/4]));
      end

      tb_info("writing ones to every read-only register");
      for (int unsigned addr = 0; addr < 'h1000; addr += 4) begin
        if (!mapped(addr) || !read_only(addr)) continue;
        apb_write(addr, 32'hFFFF_FFFF);
      end
      snapshot(current);
      void'(compare_snapshots(baseline, current, "after writes of ones to read-only registers"));

      tb_info("writing with every strobe low, and through address bits 1:0");
      foreach (written_addr[i]) begin
        prot_access(1, written_addr[i], ~written_value[i], 4'h0, 3'd0, value, err);
        if (err) tb_error($sformatf("write to 0x%03h with no strobe answered with PSLVERR", written_addr[i]));
      end
      prot_access(1, reg_addr("TKN_IRQ_STATUS"), 32'hFFFF_FFFF, 4'h0, 3'd0, value, err);
      prot_access(1, reg_addr("TKN_STATS_CLEAR"), 32'hFFFF_FFFF, 4'h0, 3'd0, value, err);
      prot_access(1, reg_addr("TKN_TABLE_COMMIT"), 32'hFFFF_FFFF, 4'h0, 3'd0, value, err);
      snapshot(current);
      void'(compare_snapshots(baseline, current, "after writes with every strobe low"));
      wdata = env.rng.next();
      prot_access(1, reg_addr("TKN_SCRATCH_HI") | 2, wdata, 4'hF, 3'd5, value, err);
      if (err) tb_error("write to SCRATCH_HI with address bits 1:0 set answered with PSLVERR");
      reg_expect("TKN_SCRATCH_HI", wdata);
      wdata = env.rng.next();
      prot_access(1, reg_addr("TKN_LLR", 5) | 3, wdata, 4'hF, 3'd2, value, err);
      if (err) tb_error("write to LLR[5] with address bits 1:0 set answered with PSLVERR");
      reg_expect("TKN_LLR", wdata, 5);
      tkn_model_set_reg(int'(reg_addr("TKN_LLR", 5)), int'(wdata));

      tb_info("restoring the reset settings and running a second page");
      for (int e = 0; e < 16; e++) begin
        reg_write("TKN_RETRY_LO", retry_reset(e, 0), e);
        reg_write("TKN_RETRY_HI", retry_reset(e, 1), e);
      end
      for (int t = 0; t < 8; t++) reg_write("TKN_LLR", tb_const("TKN_LLR_RESET"), t);
      reg_write("TKN_BF_THR", tb_const("TKN_BF_THR0_RESET"), 0);
      reg_write("TKN_BF_THR", tb_const("TKN_BF_THR1_RESET"), 1);
      for (int e = 2; e < 8; e++) reg_write("TKN_BF_THR", tb_const("TKN_BF_THRN_RESET"), e);
      reg_write("TKN_ERASE_THR", tb_const("TKN_ERASE_THR_RESET"));
      reg_write("TKN_RLT_CFG", tb_const("TKN_RLT_CFG_RESET"));
      reg_write("TKN_SOFT_DELTA", tb_const("TKN_SOFT_DELTA_RESET"));
      reg_write("TKN_RR_SPLIT", tb_const("TKN_RR_SPLIT_RESET"));
      reg_write("TKN_PAGE_LEVELS", tb_const("TKN_PAGE_LEVELS_RESET"));
      reg_write("TKN_SCRATCH_LO", scratch_base[31:0]);
      reg_write("TKN_SCRATCH_HI", scratch_base[63:32]);
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      start_host();
      job = new_read(1, fresh_row(), 1, 8'h5A, POL_AUTO);
      page_noisy(job, 1.5e-3);
      post(job);
      finish_checks();
    endtask

    // Ring registers written while enabled or busy, size writes, and indices taken modulo N
    task post_biased(tb_job job, int unsigned bias);
      classify(job);
      job.ring_index = jq_tail;
      for (int w = 0; w < 4; w++) env.mem.write64(jq_base + 64'(32 * jq_tail + 8 * w), job.desc[w]);
      env.sb.add_job(job);
      jq_tail = (jq_tail + 1) % jq_entries;
      reg_write("TKN_JQ_TAIL", 32'(jq_tail) + bias * 32'(jq_entries));
      reg_expect("TKN_JQ_TAIL", jq_tail);
    endtask

    task consume_biased(int unsigned bias);
      bit [31:0] tail;
      int taken = 0;
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_POST"));
      reg_read("TKN_CQ_TAIL", tail);
      if (int'(tail) >= cq_entries) tb_error($sformatf("CQ_TAIL %0d outside the ring", tail));
      while (cq_head != int'(tail) && taken < cq_entries) begin
        env.sb.on_record(cq_head, env.mem.read64(cq_base + 64'(16 * cq_head)),
                         env.mem.read64(cq_base + 64'(16 * cq_head + 8)));
        cq_head = (cq_head + 1) % cq_entries;
        taken++;
      end
      if (taken != 0) begin
        reg_write("TKN_CQ_HEAD", 32'(cq_head) + bias * 32'(cq_entries));
        reg_expect("TKN_CQ_HEAD", cq_head);
        last_progress = cycle;
      end
    endtask

    function string index_reg(int i);
      case (i)
        0: return "TKN_JQ_HEAD";
        1: return "TKN_JQ_TAIL";
        2: return "TKN_JQ_FETCH";
        3: return "TKN_CQ_TAIL";
        4: return "TKN_CQ_HEAD";
        default: return "TKN_CQ_RESV";
      endcase
    endfunction

    task test_ring_config();
      tb_job job;
      bit hit;
      bit [31:0] value;
      bit [31:0] indices[6];
      bit [63:0] other_jq = 64'h0033_0000_0000;
      bit [63:0] other_cq = 64'h0033_8000_0000;
      int started;
      setup(3, 5);
      env.chan.latency_min = 1500;
      env.chan.latency_max = 3000;
      for (int i = 0; i < 6; i++) begin
        job = new_read(i, fresh_row(), i % 3, random_mask(4), POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      wait_posted();
      do begin
        @(posedge vif.clk);
        started = 0;
        foreach (env.sb.jobs[i]) started += env.sb.jobs[i].started;
      end while (started < 2);

      tb_info("writing ring bases and sizes while CTRL.ENABLE is set");
      reg_write("TKN_JQ_BASE_LO", other_jq[31:0]);
      reg_write("TKN_JQ_BASE_HI", other_jq[63:32]);
      reg_write("TKN_JQ_SIZE", 5);
      reg_write("TKN_CQ_BASE_LO", other_cq[31:0]);
      reg_write("TKN_CQ_BASE_HI", other_cq[63:32]);
      reg_write("TKN_CQ_SIZE", 2);
      reg_expect("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_expect("TKN_JQ_BASE_HI", jq_base[63:32]);
      reg_expect("TKN_JQ_SIZE", 3, 0, 32'hF);
      reg_expect("TKN_CQ_BASE_LO", cq_base[31:0]);
      reg_expect("TKN_CQ_BASE_HI", cq_base[63:32]);
      reg_expect("TKN_CQ_SIZE", 5, 0, 32'hF);
      reg_expect("TKN_JQ_TAIL", jq_tail);

      tb_info("writing them again with CTRL.ENABLE clear and jobs in flight");
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_DRAIN"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_DRAIN"));
      reg_read("TKN_STATUS", value);
      require(!value[0], "STATUS.IDLE clear while CTRL.ENABLE is clear");
      reg_write("TKN_JQ_BASE_LO", other_jq[31:0]);
      reg_write("TKN_JQ_SIZE", 6);
      reg_write("TKN_CQ_BASE_HI", other_cq[63:32]);
      reg_write("TKN_CQ_SIZE", 1);
      reg_expect("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_expect("TKN_JQ_SIZE", 3, 0, 32'hF);
      reg_expect("TKN_CQ_BASE_HI", cq_base[63:32]);
      reg_expect("TKN_CQ_SIZE", 5, 0, 32'hF);
      reg_expect("TKN_JQ_TAIL", jq_tail);
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_DRAIN"));
      poll_reg("TKN_IRQ_STATUS", tb_const("TKN_IRQ_DRAINED"), tb_const("TKN_IRQ_DRAINED"), 200000, hit);
      if (!hit) tb_error("DRAINED never set");
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_DRAINED"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      wait_done();

      tb_info("posting with JQ_TAIL and CQ_HEAD written above the ring size");
      env.chan.latency_min = 20;
      env.chan.latency_max = 120;
      consume_enable = 0;
      wait_cycles(400);
      consume(1 << 30);
      for (int i = 0; i < 12; i++) begin
        int waited = 0;
        job = new_read(i % 8, fresh_row(), i % 4, random_mask(8), i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, i % 3 == 0 ? 0.0 : 1e-3);
        post_biased(job, 1 + env.rng.below(1 << 20));
        while (env.sb.outstanding() > 0 && waited < 100000 && error_count < error_limit) begin
          wait_cycles(200);
          waited += 200;
          consume_biased(env.rng.below(1 << 20));
        end
        if (env.sb.outstanding() > 0) tb_error($sformatf("job %0d did not complete", job.id));
      end
      require(env.sb.records_done > cq_entries, "completion ring wrapped with biased index writes");
      consume_enable = 1;
      quiesce();

      tb_info("moving both bases while disabled, with the indices kept");
      for (int i = 0; i < 6; i++) begin
        reg_read(index_reg(i), value);
        indices[i] = value;
      end
      if (indices[1] != jq_tail || indices[0] != jq_tail || indices[2] != jq_tail)
        tb_error($sformatf("job ring at rest with HEAD %0d TAIL %0d FETCH %0d, expected %0d", indices[0],
                           indices[1], indices[2], jq_tail));
      if (indices[3] != cq_head || indices[4] != cq_head || indices[5] != cq_head)
        tb_error($sformatf("completion ring at rest with TAIL %0d HEAD %0d RESV %0d, expected %0d", indices[3],
                           indices[4], indices[5], cq_head));
      require(jq_tail != 0, "job ring indices away from 0 before the base write");
      move_rings(3, 5, 0, 0);
      for (int i = 0; i < 6; i++) reg_expect(index_reg(i), indices[i]);
      enable_rings();
      for (int i = 0; i < 5; i++) begin
        job = new_read(i, fresh_row(), i % 3, random_mask(8), POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      quiesce();

      tb_info("writing the sizes with ones in the bits above the field");
      for (int i = 0; i < 6; i++) begin
        reg_read(index_reg(i), value);
        indices[i] = value;
      end
      reg_write("TKN_JQ_SIZE", 32'hFFFF_FFF2);
      reg_expect("TKN_JQ_SIZE", 2, 0, 32'hF);
      reg_expect("TKN_JQ_HEAD", 0);
      reg_expect("TKN_JQ_TAIL", 0);
      reg_expect("TKN_JQ_FETCH", 0);
      reg_expect("TKN_CQ_TAIL", indices[3]);
      reg_expect("TKN_CQ_HEAD", indices[4]);
      reg_expect("TKN_CQ_RESV", indices[5]);
      move_rings(2, 4, 1, 32'hFFFF_FFF0);
      for (int i = 0; i < 6; i++) reg_expect(index_reg(i), 0);
      enable_rings();
      for (int i = 0; i < 10; i++) begin
        job = new_read(i % 8, fresh_row(), i % 4, random_mask(8), i % 3 == 0 ? POL_AUTO : POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      finish_checks();
    endtask

    // Rings of two entries, and a completion ring filled to exactly N - 1
    task test_ring_min_size();
      tb_job jobs[3];
      tb_job job;
      bit hit;
      bit [31:0] value;
      setup(1, 1);
      consume_enable = 0;

      tb_info("rings of two entries: one job, one record");
      jobs[0] = new_read(0, fresh_row(), 0, 8'h04, POL_HARD);
      page_noisy(jobs[0], 1e-3);
      post(jobs[0]);
      jobs[1] = new_read(1, fresh_row(), 1, 8'h80, POL_HARD);
      page_noisy(jobs[1], 0.0);
      post(jobs[1]);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 1, 60000, hit);
      if (!hit) tb_error("the first record was not published");
      wait_cycles(3000);
      reg_expect("TKN_CQ_TAIL", 1);
      reg_expect("TKN_CQ_RESV", 1);
      reg_expect("TKN_CQ_HEAD", 0);
      if (jobs[1].started) tb_error("job admitted into a full completion ring of two entries");
      consume(1);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 0, 60000, hit);
      if (!hit) tb_error("the second record was not published after the first was consumed");
      reg_expect("TKN_CQ_RESV", 0);
      consume(1);
      consume_enable = 1;
      consume_delay_max = 60;
      for (int i = 0; i < 14; i++) begin
        job = new_read(i % 8, fresh_row(), i % 4, 1 << env.rng.below(8), i % 3 == 0 ? POL_AUTO : POL_HARD);
        page_noisy(job, i % 4 == 0 ? 0.0 : 1.5e-3);
        post(job);
      end
      quiesce();
      require(env.sb.records_done == 16, "16 records through rings of two entries");
      consume_delay_max = 0;

      tb_info("completion ring of eight entries filled to seven, across its wrap");
      move_rings(2, 3, 1, 0);
      consume_enable = 0;
      enable_rings();
      jobs[0] = new_read(2, fresh_row(), 0, 8'h7F, POL_HARD);
      jobs[1] = new_read(3, fresh_row(), 1, 8'h10, POL_HARD);
      jobs[2] = new_read(4, fresh_row(), 2, 8'hFE, POL_HARD);
      foreach (jobs[i]) begin
        page_noisy(jobs[i], 0.0);
        post(jobs[i]);
      end
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 7, 60000, hit);
      if (!hit) tb_error("the seven records of the first job were not published");
      wait_cycles(3000);
      reg_expect("TKN_CQ_TAIL", 7);
      reg_expect("TKN_CQ_RESV", 7);
      reg_expect("TKN_CQ_HEAD", 0);
      reg_expect("TKN_JQ_TAIL", 3);
      reg_expect("TKN_JQ_HEAD", 1);
      reg_read("TKN_JQ_FETCH", value);
      if (value != 1 && value != 2) tb_error($sformatf("JQ_FETCH %0d while the second job waits", value));
      if (jobs[1].started) tb_error("one-record job admitted with no free completion entry");

      tb_info("one entry freed: the one-record job fits exactly");
      consume(1);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 0, 60000, hit);
      if (!hit) tb_error("the one-record job was not admitted with one free entry");
      wait_cycles(3000);
      reg_expect("TKN_CQ_RESV", 0);
      reg_expect("TKN_CQ_HEAD", 1);
      if (jobs[2].started) tb_error("seven-record job admitted with no free completion entry");

      tb_info("six entries freed: the seven-record job must still wait");
      consume(6);
      wait_cycles(3000);
      reg_expect("TKN_CQ_HEAD", 7);
      reg_expect("TKN_CQ_RESV", 0);
      reg_expect("TKN_CQ_TAIL", 0);
      if (jobs[2].started) tb_error("seven-record job admitted with six free completion entries");

      tb_info("seventh entry freed");
      consume(1);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 7, 60000, hit);
      if (!hit) tb_error("the seven-record job was not admitted with seven free entries");
      reg_expect("TKN_CQ_RESV", 7);
      reg_expect("TKN_CQ_HEAD", 0);
      consume_enable = 1;
      for (int i = 0; i < 12; i++) begin
        job = new_read(i % 8, fresh_row(), i % 4, random_mask(7), POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      finish_checks();
    endtask

    // Interrupt masking, write-one-to-clear and bits that are not events
    task test_irq_rules();
      tb_job job;
      bit hit;
      bit [31:0] value;
      bit err;
      bit [31:0] post_bit = tb_const("TKN_IRQ_CQ_POST");
      bit [31:0] stream_bit = tb_const("TKN_IRQ_STREAM_ERR");
      bit [31:0] jq_bit = tb_const("TKN_IRQ_JQ_ERR");
      setup(4, 6);
      consume_enable = 0;
      reg_write("TKN_IRQ_ENABLE", 0);
      expect_irq(0, "with IRQ_ENABLE clear");

      tb_info("a record published with the interrupt masked");
      job = new_read(0, fresh_row(), 0, 8'h01, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 1, 60000, hit);
      if (!hit) tb_error("the record was not published");
      wait_cycles(20);
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      expect_irq(0, "CQ_POST pending but masked");
      reg_write("TKN_IRQ_ENABLE", 32'hFFFF_FFC0);
      expect_irq(0, "IRQ_ENABLE with only bits outside the field set");
      reg_write("TKN_IRQ_ENABLE", post_bit);
      expect_irq(1, "CQ_POST pending and then enabled");

      tb_info("writes to IRQ_STATUS that must clear nothing");
      reg_write("TKN_IRQ_STATUS", 0);
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      reg_write("TKN_IRQ_STATUS", ~post_bit);
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      prot_access(1, reg_addr("TKN_IRQ_STATUS"), 32'hFFFF_FFFF, 4'b1110, 3'd0, value, err);
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      expect_irq(1, "after writes that clear no pending bit");
      reg_write("TKN_IRQ_ENABLE", 0);
      expect_irq(0, "IRQ_ENABLE cleared with CQ_POST pending");
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      reg_write("TKN_IRQ_ENABLE", post_bit);
      expect_irq(1, "CQ_POST enabled again");
      reg_write("TKN_IRQ_STATUS", post_bit);
      expect_irq(0, "CQ_POST cleared");
      reg_expect("TKN_IRQ_STATUS", 0, 0, 32'h3F);
      consume(1 << 30);

      tb_info("stream error beside CQ_POST");
      reg_write("TKN_IRQ_STATUS", post_bit);
      job = new_read(1, fresh_row(), 1, 8'h0C, POL_HARD);
      page_noisy(job, 1e-3);
      env.chan.add_fault(job.die, job.row, job.ptype, 1, 2, F_SHORT);
      post(job);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 3, 60000, hit);
      if (!hit) tb_error("the records of the stream-error job were not published");
      wait_cycles(20);
      reg_expect("TKN_IRQ_STATUS", post_bit | stream_bit, 0, 32'h3F);
      expect_irq(1, "CQ_POST pending and enabled");
      reg_write("TKN_IRQ_ENABLE", stream_bit);
      expect_irq(1, "STREAM_ERR pending and enabled");
      reg_write("TKN_IRQ_STATUS", post_bit);
      reg_expect("TKN_IRQ_STATUS", stream_bit, 0, 32'h3F);
      expect_irq(1, "CQ_POST cleared with STREAM_ERR still pending and enabled");
      reg_write("TKN_IRQ_ENABLE", post_bit);
      expect_irq(0, "STREAM_ERR pending but masked");
      reg_write("TKN_IRQ_STATUS", stream_bit);
      reg_write("TKN_IRQ_ENABLE", stream_bit | post_bit);
      expect_irq(0, "both bits cleared");
      reg_expect("TKN_IRQ_STATUS", 0, 0, 32'h3F);
      consume(1 << 30);
      reg_write("TKN_IRQ_STATUS", post_bit);

      tb_info("descriptor fetch error: JQ_ERR cleared while the ring stays halted");
      reg_write("TKN_IRQ_ENABLE", jq_bit);
      env.axi.add_rule(0, jq_base + 64'(32 * jq_tail), jq_base + 64'(32 * jq_tail + 32), 0, 1);
      job = new_read(2, fresh_row(), 2, 8'h30, POL_HARD);
      page_noisy(job, 0.0);
      post(job);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_JQ_HALTED"), tb_const("TKN_STATUS_JQ_HALTED"), 20000, hit);
      if (!hit) tb_error("job ring did not halt after a descriptor fetch error");
      reg_expect("TKN_IRQ_STATUS", jq_bit, 0, 32'h3F);
      expect_irq(1, "JQ_ERR pending and enabled");
      reg_write("TKN_IRQ_STATUS", jq_bit);
      expect_irq(0, "JQ_ERR cleared");
      reg_expect("TKN_STATUS", tb_const("TKN_STATUS_JQ_HALTED"), 0, tb_const("TKN_STATUS_JQ_HALTED"));
      reg_expect("TKN_IRQ_STATUS", 0, 0, 32'h3F);
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_JQ_RESUME"));
      reg_expect("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"), 0, 32'h303);
      poll_reg("TKN_CQ_TAIL", 32'hFFFF_FFFF, 5, 60000, hit);
      if (!hit) tb_error("the refetched job did not publish its records");
      wait_cycles(20);
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_JQ_HALTED"));
      reg_expect("TKN_IRQ_STATUS", post_bit, 0, 32'h3F);
      expect_irq(0, "CQ_POST pending with only JQ_ERR enabled");

      reg_write("TKN_IRQ_ENABLE", post_bit);
      consume_enable = 1;
      for (int i = 0; i < 4; i++) begin
        job = new_read(3 + i, fresh_row(), i % 3, random_mask(8), POL_HARD);
        page_noisy(job, 1e-3);
        post(job);
      end
      finish_checks();
    endtask

    // W1C against CQ_POST and STATS_CLEAR against counting, in the same cycle
    task test_clear_races();
      tb_job job;
      bit [31:0] value;
      bit [31:0] tail;
      bit [31:0] last_tail;
      int samples = 0;
      int post_hits = 0;
      int moves = 0;
      int nonzero = 0;
      int target;
      int aw_ready[3] = '{500, 200, 100};
      setup(5, 8);
      consume_enable = 0;
      reg_write("TKN_IRQ_ENABLE", 0);
      foreach (aw_ready[round]) begin
        int waited = 0;
        env.axi.aw_ready_pm = aw_ready[round];
        tb_info($sformatf("round %0d: 80 invalid records, AXI write address ready %0d per mille", round,
                          aw_ready[round]));
        target = (env.sb.records_expected + 80) % cq_entries;
        for (int i = 0; i < 10; i++) begin
          job = new_read(i % 8, fresh_row(), 0, 8'hFF, POL_HARD);
          job.desc[0][7:0] = 8'd0;
          post(job);
        end
        wait_posted();
        reg_read("TKN_CQ_TAIL", last_tail);
        do begin
          // Clear CQ_POST, then read it in the next cycle: only a same-cycle advance may show
          reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_POST"));
          reg_read("TKN_IRQ_STATUS", value);
          samples++;
          if (value[0]) post_hits++;
          // Clear the counters, then read one in the next cycle: it must read 0
          reg_write("TKN_STATS_CLEAR", tb_const("TKN_STATS_CLEAR_COUNTERS"));
          reg_read("TKN_CNT_UNCORR", value);
          if (value != 0) begin
            nonzero++;
            if (nonzero <= 4)
              tb_error($sformatf("CNT_UNCORR reads %0d in the cycle after STATS_CLEAR", value));
          end
          reg_read("TKN_CQ_TAIL", tail);
          if (tail != last_tail) moves++;
          last_tail = tail;
          waited += 10;
          last_progress = cycle;
        end while (int'(tail) != target && waited < 200000 && error_count < error_limit);
        if (int'(tail) != target) tb_error($sformatf("CQ_TAIL %0d, expected %0d", tail, target));
        consume(1 << 30);
      end
      tb_info($sformatf("%0d samples, CQ_TAIL moved in %0d, CQ_POST set in the cycle after its clear in %0d",
                        samples, moves, post_hits));
      if (nonzero > 0) tb_error($sformatf("%0d counter reads after STATS_CLEAR were not 0", nonzero));
      require(moves >= 30, "CQ_TAIL advanced during at least 30 samples");
      if (moves >= 30 && post_hits == 0)
        tb_error("CQ_POST never survived a W1C in the cycle of a CQ_TAIL advance");
      env.axi.aw_ready_pm = 1000;
      reg_write("TKN_STATS_CLEAR", tb_const("TKN_STATS_CLEAR_COUNTERS"));
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      consume_enable = 1;
      job = new_read(0, fresh_row(), 1, 8'h81, POL_HARD);
      page_noisy(job, 1e-3);
      post(job);
      finish_checks();
      require(env.sb.flags_seen[2] == 240, "240 invalid records");
    endtask

    task run(string name);
      case (name)
        "top_regs_unmapped": test_regs_unmapped();
        "top_ring_config": test_ring_config();
        "top_ring_min_size": test_ring_min_size();
        "top_irq_rules": test_irq_rules();
        "top_clear_races": test_clear_races();
        default: super.run(name);
      endcase
    endtask
  endclass

