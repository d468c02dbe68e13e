// Host driver and end-of-test checks

  class tb_host;
    virtual tkn_tb_if vif;
    int has_soft;
    int has_rlt;
    int addr_w;
    string code_path;

    // APB master
    bit apb_busy;

    // Rings and jobs
    bit [63:0] jq_base;
    bit [63:0] cq_base;
    int jq_entries;
    int cq_entries;
    int jq_tail;
    int jq_head_seen;
    int cq_head;
    tb_job post_q[$];
    bit host_run;
    int host_procs;
    bit consume_enable;
    int consume_delay_max;
    bit irq_seen;
    int next_job_id;
    int next_row;
    bit [63:0] alloc_next;
    bit [63:0] scratch_base;

    string ring_regs[] = '{
        "TKN_JQ_BASE_LO", "TKN_JQ_BASE_HI", "TKN_JQ_SIZE", "TKN_JQ_HEAD", "TKN_JQ_TAIL",
        "TKN_JQ_FETCH", "TKN_CQ_BASE_LO", "TKN_CQ_BASE_HI", "TKN_CQ_SIZE", "TKN_CQ_TAIL",
        "TKN_CQ_HEAD", "TKN_CQ_RESV"
    };

    string counter_regs[] = '{
        "TKN_CNT_CLEAN", "TKN_CNT_CORRECTED", "TKN_CNT_RECOVERED", "TKN_CNT_ERASED",
        "TKN_CNT_UNCORR", "TKN_CNT_CRC_MISMATCH", "TKN_CNT_CORR_BITS", "TKN_CNT_BF_DECODES",
        "TKN_CNT_BF_ITERS", "TKN_CNT_READS", "TKN_CNT_STREAM_ERR", "TKN_CNT_READ_FAIL",
        "TKN_CNT_SOFT_DECODES", "TKN_CNT_SOFT_ITERS"
    };

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      vif = bus;
      has_soft = soft_build;
      has_rlt = rlt_build;
      addr_w = address_width;
      code_path = code_file;
      alloc_next = 64'h0040_0000_0000 + 64'(4096 * env.rng.below(4096));
      next_row = int'(env.rng.below(1 << 20));
    endfunction

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // Registers the reference model mirrors
    function bit model_register(int unsigned addr);
      return addr == reg_addr("TKN_ERASE_THR") || addr == reg_addr("TKN_RLT_CFG") ||
          (addr >= reg_addr("TKN_SOFT_DELTA") &&
          addr <= reg_addr("TKN_BF_THR", 7)) || (addr >= reg_addr("TKN_RETRY_LO") &&
          addr <= reg_addr("TKN_TABLE_COMMIT"));
    endfunction

    task apb_access(bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] strobes,
                    output bit [31:0] rdata, output bit err);
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1;
      vif.paddr <= addr[11:0];
      vif.pwrite <= write;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strobes : 4'h0;
      vif.pprot <= 3'd0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (!vif.pready && vif.rst_n);
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      apb_busy = 0;
    endtask

    task apb_write(int unsigned addr, bit [31:0] data);
      bit [31:0] unused;
      bit err;
      apb_access(1, addr, data, 4'hF, unused, err);
      if (err) tb_error($sformatf("APB write to 0x%03h answered with PSLVERR", addr));
      if (model_register(addr)) tkn_model_set_reg(int'(addr), int'(data));
      model_event(addr, data);
    endtask

    // Register writes that act on the recovery model or the expected counters
    function void model_event(int unsigned addr, bit [31:0] data);
      tkn_rec_time(longint'(cycle));
      // The sequencer sees a commit one cycle after its access phase
      tkn_rec_stamp(rec_stamp_now() + REC_EDGE_PS);
      if (addr == reg_addr("TKN_TABLE_COMMIT") && data[0]) tkn_rec_retry_commit();
      if (addr == reg_addr("TKN_RLT_FLUSH")) tkn_rec_rlt_flush(int'(data[2:0]));
      if (addr == reg_addr("TKN_RLT_AGE_NOW")) tkn_rec_rlt_age();
      if (addr == reg_addr("TKN_RLT_AGE")) tkn_rec_rlt_period(int'(data));
      if (addr == reg_addr("TKN_SCRATCH_LO")) env.sb.scratch[31:0] = {data[31:3], 3'b000};
      if (addr == reg_addr("TKN_SCRATCH_HI")) env.sb.scratch[63:32] = data;
      if (addr == reg_addr("TKN_STATS_CLEAR") && data[0]) begin
        foreach (env.sb.cnt_status[i]) env.sb.cnt_status[i] = 0;
        env.sb.cnt_corr_bits = 0;
        env.sb.cnt_bf_decodes = 0;
        env.sb.cnt_bf_iters = 0;
        env.sb.cnt_reads = 0;
        env.sb.cnt_stream_err = 0;
        env.sb.cnt_read_fail = 0;
        env.sb.cnt_soft_decodes = 0;
        env.sb.cnt_soft_iters = 0;
      end
      if (addr == reg_addr("TKN_STATS_CLEAR") && data[1]) begin
        foreach (env.sb.bin_bits[i]) begin
          env.sb.bin_bits[i] = 0;
          env.sb.bin_flips[i] = 0;
        end
      end
    endfunction

    task apb_read(int unsigned addr, output bit [31:0] data);
      bit err;
      apb_access(0, addr, 32'h0, 4'h0, data, err);
      if (err) tb_error($sformatf("APB read of 0x%03h answered with PSLVERR", addr));
    endtask

    task reg_write(string name, bit [31:0] data, int index = 0);
      apb_write(reg_addr(name, index), data);
    endtask

    task reg_read(string name, output bit [31:0] data, input int index = 0);
      apb_read(reg_addr(name, index), data);
    endtask

    task reg_expect(string name, bit [31:0] expected, int index = 0,
                    bit [31:0] mask = 32'hFFFF_FFFF);
      bit [31:0] value;
      reg_read(name, value, index);
      if ((value & mask) != (expected & mask))
        tb_error($sformatf("%s[%0d] reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, index, value,
                           expected, mask));
    endtask

    // Buffers and jobs
    function bit [63:0] alloc(int bytes, bit misalign);
      bit [63:0] addr = alloc_next + (misalign ? 64'(8 * env.rng.below(512)) : 64'd0);
      alloc_next = (addr + 64'(bytes) + 64'hFFF) & ~64'hFFF;
      return addr;
    endfunction

    function tb_job new_read(int die, int row, int ptype, int mask, int policy);
      tb_job job = new;
      job.id = next_job_id++;
      job.tag = (job.id * 37 + 5) & 32'hFFFF;
      job.op = OP_READ;
      job.die = die;
      job.row = row;
      job.ptype = ptype;
      job.mask = mask;
      job.policy = policy;
      job.lut = 0;
      job.data_addr = alloc(8 * DATA_BYTES, 1);
      job.meta_addr = alloc(8 * META_BYTES, 1);
      job.desc[0] = 64'(tkn_tb_desc_word0(job.op, job.die, job.row, job.ptype, job.mask, job.policy,
                                          job.lut));
      job.desc[1] = 64'(job.tag);
      job.desc[2] = job.data_addr;
      job.desc[3] = job.meta_addr;
      return job;
    endfunction

    // Write job of eight host sectors; a length other than 260 beats misframes a sector
    function tb_job new_write(int die, int row, int ptype, int lengths[8] = '{default: 260});
      tb_job job = new;
      job.id = next_job_id++;
      job.tag = (job.id * 37 + 5) & 32'hFFFF;
      job.op = OP_WRITE;
      job.die = die;
      job.row = row;
      job.ptype = ptype;
      job.mask = 8'hFF;
      job.policy = int'(env.rng.below(16));
      job.lut = int'(env.rng.below(8));
      job.desc[0] = 64'(tkn_tb_desc_word0(job.op, job.die, job.row, job.ptype, job.mask, job.policy,
                                          job.lut));
      job.desc[1] = 64'(job.tag);
      job.desc[2] = {env.rng.next(), env.rng.next()};
      job.desc[3] = {env.rng.next(), env.rng.next()};
      for (int k = 0; k < 8; k++) begin
        byte unsigned host[SECTOR_BYTES];
        byte unsigned framed[SECTOR_BYTES];
        int beats = lengths[k];
        int unsigned crc;
        job.cw[k] = new;
        job.cw[k].job = job;
        job.cw[k].index = k;
        job.cw[k].host_beats = beats;
        tkn_model_make_sector(env.rng.next(), host);
        // Send junk where the CRC goes, since the block must insert its own
        for (int b = SECTOR_BYTES - 4; b < SECTOR_BYTES; b++) host[b] = 8'(env.rng.next());
        foreach (framed[b]) framed[b] = b < 8 * beats ? host[b] : 8'h00;
        crc = tkn_model_crc32(framed, SECTOR_BYTES - 4);
        if (beats != 260) crc = ~crc;
        for (int i = 0; i < 4; i++) framed[SECTOR_BYTES - 4 + i] = 8'(crc >> (8 * i));
        job.cw[k].sector = framed;
        job.cw[k].prog = new;
        tkn_model_encode(framed, row, k, job.cw[k].prog.words);
        for (int b = 0; b < beats; b++) begin
          bit [63:0] data;
          for (int i = 0; i < 8; i++) data[8*i+:8] = 8 * b + i < SECTOR_BYTES ? host[8*b+i] : 8'(env.rng.next());
          job.host_beats.push_back({b == beats - 1, data});
        end
      end
      return job;
    endfunction

    function int fresh_row();
      next_row += 1 + int'(env.rng.below(97));
      return next_row & 32'hFF_FFFF;
    endfunction

    // Work out from the raw descriptor what the block must do with it
    function void classify(tb_job job);
      bit [63:0] w0 = job.desc[0];
      bit [63:0] high_bits = ~((64'd1 << addr_w) - 1);
      job.op = int'(w0[7:0]);
      job.die = int'(w0[10:8]);
      job.row = int'(w0[39:16]);
      job.ptype = int'(w0[41:40]);
      job.mask = int'(w0[55:48]);
      job.policy = int'(w0[59:56]);
      job.lut = int'(w0[62:60]);
      job.tag = int'(job.desc[1][15:0]);
      job.data_addr = job.desc[2];
      job.meta_addr = job.desc[3];
      job.invalid = !(job.op == OP_READ || job.op == OP_WRITE) ||
          (job.op == OP_READ && job.policy > POL_SOFT3) ||
          job.mask == 0 || (job.op == OP_WRITE && job.mask != 32'hFF) ||
          (job.op == OP_READ && (job.data_addr[2:0] != 0 || job.meta_addr[2:0] != 0 ||
          (job.data_addr & high_bits) != 0 || (job.meta_addr & high_bits) != 0));
      job.unsupported = !job.invalid && job.op == OP_READ && has_soft == 0 && job.policy >= POL_SOFT1;
      if (!job.invalid && job.op == OP_READ) begin
        bit [31:0] key = page_key(job.die, job.row, job.ptype);
        if (env.pages.exists(key)) begin
          for (int k = 0; k < 8; k++) begin
            if (job.mask[k] && env.pages[key].have_sector[k]) begin
              if (job.cw[k] == null) job.cw[k] = new;
              job.cw[k].sector = env.pages[key].sector[k];
            end
          end
        end
      end
    endfunction

    // Codeword images
    function tb_image image_for(tb_job job, int index);
      bit [31:0] key = page_key(job.die, job.row, job.ptype);
      tb_image image = new;
      if (!env.pages.exists(key)) begin
        env.pages[key] = new;
        env.pages[key].die = job.die;
        env.pages[key].row = job.row;
        env.pages[key].ptype = job.ptype;
      end
      env.pages[key].image[index] = image;
      if (job.cw[index] == null) job.cw[index] = new;
      return image;
    endfunction

    function void encode_into(tb_job job, int index, tb_image image, bit wrong_crc);
      byte unsigned sector[SECTOR_BYTES];
      shortint unsigned words[CW_WORDS];
      tkn_model_make_sector(env.rng.next(), sector);
      job.cw[index].sector = sector;
      if (wrong_crc) begin
        int position = int'(env.rng.below(2076));
        sector[position] = sector[position] ^ 8'(1 + env.rng.below(255));
      end
      tkn_model_encode(sector, job.row, index, words);
      image.words = words;
    endfunction

    function void flip_bit(tb_image image, int bit_index);
      image.words[bit_index/16] = image.words[bit_index/16] ^ 16'(1 << (bit_index % 16));
    endfunction

    // Codeword through a binary symmetric channel
    function void cw_noisy(tb_job job, int index, real rber, bit wrong_crc = 0);
      tb_image image = image_for(job, index);
      shortint unsigned words[CW_WORDS];
      encode_into(job, index, image, wrong_crc);
      if (rber > 0.0) begin
        words = image.words;
        void'(tkn_model_bsc(env.rng.next(), rber, words));
        image.words = words;
      end
    endfunction

    // Codeword with a given number of flips among bits first to last
    function void cw_flips(tb_job job, int index, int flips, int first, int last,
                           bit wrong_crc = 0);
      tb_image image = image_for(job, index);
      int chosen[int];
      encode_into(job, index, image, wrong_crc);
      while (chosen.size() < flips) begin
        int position = env.rng.range(first, last);
        if (!chosen.exists(position)) begin
          chosen[position] = 1;
          flip_bit(image, position);
          tb_debug($sformatf("job %0d cw %0d: codeword bit %0d flipped", job.id, index, position));
        end
      end
    endfunction

    // Raw all-ones codeword with a given number of zero bits
    function void cw_erased(tb_job job, int index, int zeros);
      tb_image image = image_for(job, index);
      int chosen[int];
      foreach (image.words[i]) image.words[i] = 16'hFFFF;
      while (chosen.size() < zeros) begin
        int position = env.rng.range(0, CW_BITS - 1);
        if (!chosen.exists(position)) begin
          chosen[position] = 1;
          flip_bit(image, position);
        end
      end
    endfunction

    function void page_noisy(tb_job job, real rber);
      for (int k = 0; k < 8; k++) if (job.mask[k]) cw_noisy(job, k, rber);
    endfunction

    // Program all three pages of a row in the cell model
    function void tlc_row(int die, int row);
      for (int ptype = 0; ptype < 3; ptype++) begin
        shortint unsigned page_words[8*CW_WORDS];
        bit [31:0] key = page_key(die, row, ptype);
        env.pages[key] = new;
        for (int k = 0; k < 8; k++) begin
          byte unsigned sector[SECTOR_BYTES];
          shortint unsigned words[CW_WORDS];
          tkn_model_make_sector(env.rng.next(), sector);
          tkn_model_encode(sector, row, k, words);
          for (int w = 0; w < CW_WORDS; w++) page_words[k*CW_WORDS+w] = words[w];
          env.pages[key].sector[k] = sector;
          env.pages[key].have_sector[k] = 1;
        end
        tkn_model_tlc_program(die, row, ptype, page_words);
        env.pages[key].die = die;
        env.pages[key].row = row;
        env.pages[key].ptype = ptype;
        env.pages[key].tlc = 1;
      end
    endfunction

    // Queue a job; a write job's sectors go to the host stream in job order
    function void post(tb_job job);
      post_q.push_back(job);
      foreach (job.host_beats[i]) env.host_beats.push_back(job.host_beats[i]);
    endfunction

    // Host processes
    task host_producer();
      host_procs++;
      while (host_run) begin
        if (post_q.size() == 0) begin
          @(posedge vif.clk);
        end else begin
          int free = jq_entries - 1 - ((jq_tail - jq_head_seen + jq_entries) % jq_entries);
          if (free == 0) begin
            bit [31:0] head;
            reg_read("TKN_JQ_HEAD", head);
            jq_head_seen = int'(head);
            free = jq_entries - 1 - ((jq_tail - jq_head_seen + jq_entries) % jq_entries);
          end
          if (free == 0) begin
            wait_cycles(40);
          end else begin
            while (free > 0 && post_q.size() > 0) begin
              tb_job job = post_q.pop_front();
              classify(job);
              job.ring_index = jq_tail;
              for (int w = 0; w < 4; w++)
                env.mem.write64(jq_base + 64'(32 * jq_tail + 8 * w), job.desc[w]);
              env.sb.add_job(job);
              tb_debug($sformatf("host: job %0d in entry %0d, die %0d row 0x%0h type %0d mask 0x%02h policy %0d%s",
                                 job.id, jq_tail, job.die, job.row, job.ptype, job.mask, job.policy,
                                 job.invalid ? " (invalid)" : ""));
              jq_tail = (jq_tail + 1) % jq_entries;
              free--;
            end
            reg_write("TKN_JQ_TAIL", jq_tail);
          end
        end
      end
      host_procs--;
    endtask

    task consume(int limit);
      bit [31:0] tail;
      int taken = 0;
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_POST"));
      reg_read("TKN_CQ_TAIL", tail);
      if (int'(tail) >= cq_entries) tb_error($sformatf("CQ_TAIL %0d outside the ring", tail));
      while (cq_head != int'(tail) && taken < limit) begin
        bit [63:0] w0 = env.mem.read64(cq_base + 64'(16 * cq_head));
        bit [63:0] w1 = env.mem.read64(cq_base + 64'(16 * cq_head + 8));
        env.sb.on_record(cq_head, w0, w1);
        cq_head = (cq_head + 1) % cq_entries;
        taken++;
      end
      if (taken != 0) begin
        reg_write("TKN_CQ_HEAD", cq_head);
        last_progress = cycle;
      end
    endtask

    task host_consumer();
      host_procs++;
      while (host_run) begin
        int waited = 0;
        while (host_run && !vif.irq && waited < 200) begin
          @(posedge vif.clk);
          waited++;
        end
        if (!host_run) break;
        if (vif.irq) irq_seen = 1;
        if (!consume_enable) begin
          @(posedge vif.clk);
        end else begin
          if (consume_delay_max > 0) wait_cycles(env.rng.below(consume_delay_max));
          consume(1 << 30);
        end
      end
      host_procs--;
    endtask

    // Watch the interrupt line in every cycle, because a consume that the consumer starts on
    // its own can clear CQ_POST before the consumer samples the line again
    task irq_watch();
      host_procs++;
      while (host_run) begin
        @(posedge vif.clk);
        if (vif.irq) irq_seen = 1;
      end
      host_procs--;
    endtask

    task start_host();
      host_run = 1;
      fork
        host_producer();
        host_consumer();
        irq_watch();
      join_none
      @(posedge vif.clk);
    endtask

    task stop_host();
      host_run = 0;
      while (host_procs != 0) @(posedge vif.clk);
    endtask

    // Ring setup and enable
    task setup(int jq_log2, int cq_log2);
      jq_entries = 1 << jq_log2;
      cq_entries = 1 << cq_log2;
      jq_base = 64'h0012_3450_0000 + 64'(32 * env.rng.below(1024));
      cq_base = 64'h0023_4560_0000 + 64'(16 * env.rng.below(1024));
      jq_tail = 0;
      jq_head_seen = 0;
      cq_head = 0;
      env.sb.jq_base = jq_base;
      env.sb.cq_base = cq_base;
      env.sb.jq_entries = jq_entries;
      env.sb.cq_entries = cq_entries;
      env.sb.cq_head = 0;
      reg_write("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_write("TKN_JQ_BASE_HI", jq_base[63:32]);
      reg_write("TKN_JQ_SIZE", jq_log2);
      reg_write("TKN_CQ_BASE_LO", cq_base[31:0]);
      reg_write("TKN_CQ_BASE_HI", cq_base[63:32]);
      reg_write("TKN_CQ_SIZE", cq_log2);
      reg_expect("TKN_JQ_BASE_LO", jq_base[31:0]);
      reg_expect("TKN_CQ_BASE_LO", cq_base[31:0]);
      reg_expect("TKN_CQ_BASE_HI", cq_base[63:32]);
      if ($test$plusargs("WRITE_BF_THR")) begin
        reg_write("TKN_BF_THR", tb_const("TKN_BF_THR0_RESET"), 0);
        reg_write("TKN_BF_THR", tb_const("TKN_BF_THR1_RESET"), 1);
        for (int e = 2; e < 8; e++) reg_write("TKN_BF_THR", tb_const("TKN_BF_THRN_RESET"), e);
      end
      scratch_base = 64'h0034_5670_0000 + 64'(8 * env.rng.below(4096));
      reg_write("TKN_SCRATCH_LO", scratch_base[31:0]);
      reg_write("TKN_SCRATCH_HI", scratch_base[63:32]);
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      consume_enable = 1;
      start_host();
    endtask

    // Reset of the block and its peers, released between clock edges
    task pulse_reset(int cycles_low);
      #(1.0 + 0.5 * real'(env.rng.below(10)));
      vif.rst_n = 1'b0;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      repeat (cycles_low) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task wait_done();
      while ((env.sb.outstanding() > 0 || post_q.size() > 0) && error_count < error_limit)
        @(posedge vif.clk);
    endtask

    // Compare the block's counters with the scoreboard
    task check_counters();
      reg_expect("TKN_CNT_CLEAN", env.sb.cnt_status[ST_CLEAN]);
      reg_expect("TKN_CNT_CORRECTED", env.sb.cnt_status[ST_CORRECTED]);
      reg_expect("TKN_CNT_RECOVERED", env.sb.cnt_status[ST_RECOVERED]);
      reg_expect("TKN_CNT_ERASED", env.sb.cnt_status[ST_ERASED]);
      reg_expect("TKN_CNT_UNCORR", env.sb.cnt_status[ST_UNCORR]);
      reg_expect("TKN_CNT_CRC_MISMATCH", env.sb.cnt_status[ST_CRC]);
      reg_expect("TKN_CNT_CORR_BITS", 32'(env.sb.cnt_corr_bits));
      reg_expect("TKN_CNT_BF_DECODES", env.sb.cnt_bf_decodes);
      reg_expect("TKN_CNT_BF_ITERS", 32'(env.sb.cnt_bf_iters));
      reg_expect("TKN_CNT_READS", env.sb.cnt_reads);
      reg_expect("TKN_CNT_STREAM_ERR", env.sb.cnt_stream_err);
      reg_expect("TKN_CNT_READ_FAIL", env.sb.cnt_read_fail);
      reg_expect("TKN_CNT_SOFT_DECODES", env.sb.cnt_soft_decodes);
      reg_expect("TKN_CNT_SOFT_ITERS", 32'(env.sb.cnt_soft_iters));
      for (int b = 0; b < 8; b++) begin
        reg_expect("TKN_BIN_BITS", 32'(env.sb.bin_bits[b]), b);
        reg_expect("TKN_BIN_FLIPS", 32'(env.sb.bin_flips[b]), b);
      end
      check_learned();
    endtask

    // Learned sets of every die against the recovery model
    task check_learned();
      for (int d = 0; d < 8; d++) begin
        bit [31:0] lo;
        bit [31:0] hi;
        bit [55:0] seen;
        bit [55:0] masked = 56'(tkn_rec_learned(d));
        bit [55:0] full = 56'(tkn_rec_learned_full(d));
        reg_read("TKN_LEARNED_LO", lo, d);
        reg_read("TKN_LEARNED_HI", hi, d);
        seen = {hi[23:0], lo};
        if (hi[31:24] != 0) tb_error($sformatf("LEARNED_HI[%0d] 0x%08h has bits 31:24 set", d, hi));
        if (tkn_rec_learned_sure(d) && seen != masked && seen != full)
          tb_error($sformatf("LEARNED[%0d] is 0x%014h, the recovery model wrote 0x%014h", d, seen, masked));
      end
    endtask

    // Check that every job completed and that the block and its peers are idle
    task finish_checks(bit counters = 1);
      bit [31:0] value;
      wait_done();
      wait_cycles(200);
      stop_host();
      consume(1 << 30);
      reg_read("TKN_STATUS", value);
      if (!value[0] || ((value & tb_const("TKN_STATUS_JOBS_MASK")) != 0))
        tb_error($sformatf("block not idle at the end: STATUS 0x%08h", value));
      reg_expect("TKN_JQ_TAIL", jq_tail);
      reg_expect("TKN_JQ_HEAD", jq_tail);
      reg_expect("TKN_JQ_FETCH", jq_tail);
      reg_expect("TKN_CQ_TAIL", cq_head);
      reg_expect("TKN_CQ_RESV", cq_head);
      if (env.chan_busy != 0) tb_error($sformatf("channel model still holds %0d items", env.chan_busy));
      if (env.axi_busy != 0) tb_error($sformatf("AXI slave still holds %0d items", env.axi_busy));
      if (env.chan.unused_faults() != 0)
        tb_error($sformatf("%0d planned channel faults never applied", env.chan.unused_faults()));
      if (env.axi.unused_rules() != 0)
        tb_error($sformatf("%0d planned AXI errors never applied", env.axi.unused_rules()));
      if (env.sb.records_done != 0 && !irq_seen)
        tb_error("irq never rose, although CQ_POST was enabled and records were published");
      if (counters) check_counters();
      env.sb.final_check();
    endtask

    // Register reset values
    function bit [31:0] retry_reset(int entry, bit high);
      int magnitude = 2 * (entry / 2 + 1);
      bit [7:0] offset = 8'(entry % 2 == 0 ? -magnitude : magnitude);
      return high ? {8'h00, offset, offset, offset} : {offset, offset, offset, offset};
    endfunction

    task check_reset_values();
      bit [31:0] build;
      tb_info("checking register reset values");
      reg_expect("TKN_ID", tb_const("TKN_ID_VALUE"));
      reg_read("TKN_BUILD", build);
      if (build[0] != (has_soft != 0) || build[1] != (has_rlt != 0) || build[11:8] != 4'd8 ||
          build[21:16] != 6'd32 || build[29:24] != 6'd32)
        tb_error($sformatf("BUILD 0x%08h does not describe this build", build));
      reg_expect("TKN_CTRL", 0);
      reg_expect("TKN_STATUS", tb_const("TKN_STATUS_IDLE"));
      reg_expect("TKN_IRQ_STATUS", 0);
      reg_expect("TKN_IRQ_ENABLE", 0);
      foreach (ring_regs[i]) reg_expect(ring_regs[i], 0);
      reg_expect("TKN_SCRATCH_LO", 0);
      reg_expect("TKN_SCRATCH_HI", 0);
      reg_expect("TKN_ERASE_THR", tb_const("TKN_ERASE_THR_RESET"));
      reg_expect("TKN_RLT_CFG", tb_const("TKN_RLT_CFG_RESET"));
      reg_expect("TKN_RLT_AGE", 0);
      reg_expect("TKN_RLT_AGE_NOW", 0);
      reg_expect("TKN_SOFT_DELTA", tb_const("TKN_SOFT_DELTA_RESET"));
      reg_expect("TKN_RR_SPLIT", tb_const("TKN_RR_SPLIT_RESET"));
      reg_expect("TKN_PAGE_LEVELS", tb_const("TKN_PAGE_LEVELS_RESET"));
      reg_expect("TKN_BF_THR", tb_const("TKN_BF_THR0_RESET"), 0);
      reg_expect("TKN_BF_THR", tb_const("TKN_BF_THR1_RESET"), 1);
      for (int e = 2; e < 8; e++) reg_expect("TKN_BF_THR", tb_const("TKN_BF_THRN_RESET"), e);
      for (int e = 0; e < 16; e++) begin
        reg_expect("TKN_RETRY_LO", retry_reset(e, 0), e);
        reg_expect("TKN_RETRY_HI", retry_reset(e, 1), e);
        reg_expect("TKN_RETRY_ACT_LO", retry_reset(e, 0), e);
        reg_expect("TKN_RETRY_ACT_HI", retry_reset(e, 1), e);
      end
      for (int t = 0; t < 8; t++) begin
        reg_expect("TKN_LLR", tb_const("TKN_LLR_RESET"), t);
        reg_expect("TKN_LLR_ACT", tb_const("TKN_LLR_RESET"), t);
        reg_expect("TKN_LEARNED_LO", 0, t);
        reg_expect("TKN_LEARNED_HI", 0, t);
        reg_expect("TKN_BIN_BITS", 0, t);
        reg_expect("TKN_BIN_FLIPS", 0, t);
      end
      reg_expect("TKN_TABLE_COMMIT", 0);
      foreach (counter_regs[i]) reg_expect(counter_regs[i], 0);
      reg_expect("TKN_STATS_CLEAR", 0);
    endtask

    // Unmapped addresses, strobes and read-only registers
    task check_register_access();
      int unsigned holes[] = '{
          'h018, 'h01C, 'h038, 'h03C, 'h058, 'h05C, 'h068, 'h06C, 'h0B0, 'h0FC, 'h1A4, 'h1FC,
          'h2A0, 'h2BC, 'h338, 'h33C, 'h344, 'h37C, 'h3C0, 'h400, 'h800, 'hFFC
      };
      bit [31:0] value;
      bit err;
      tb_info("checking unmapped addresses, strobes and read-only registers");
      foreach (holes[i]) begin
        apb_access(1, holes[i], 32'hFFFF_FFFF, 4'hF, value, err);
        if (!err) tb_error($sformatf("write to unmapped 0x%03h without PSLVERR", holes[i]));
        apb_access(0, holes[i], 32'h0, 4'h0, value, err);
        if (!err || value != 0)
          tb_error($sformatf("read of unmapped 0x%03h: PSLVERR %0d data 0x%08h", holes[i], err, value));
      end
      reg_write("TKN_SCRATCH_LO", 32'h1122_3344);
      apb_access(1, reg_addr("TKN_SCRATCH_LO"), 32'hAABB_CCDD, 4'b0100, value, err);
      reg_expect("TKN_SCRATCH_LO", 32'h11BB_3340);
      apb_access(1, reg_addr("TKN_SCRATCH_LO"), 32'h5566_7788, 4'b1001, value, err);
      reg_expect("TKN_SCRATCH_LO", 32'h55BB_3388);
      reg_write("TKN_SCRATCH_LO", 0);
      reg_write("TKN_ID", 32'h0);
      reg_expect("TKN_ID", tb_const("TKN_ID_VALUE"));
      reg_write("TKN_CNT_READS", 32'h55);
      reg_expect("TKN_CNT_READS", 0);
      reg_write("TKN_RETRY_HI", 32'hFFFF_FFFF, 3);
      reg_expect("TKN_RETRY_HI", 32'h00FF_FFFF, 3);
      reg_expect("TKN_RETRY_ACT_HI", retry_reset(3, 1), 3);
      reg_write("TKN_RETRY_HI", retry_reset(3, 1), 3);
      reg_write("TKN_JQ_BASE_LO", 32'hFFFF_FFFF);
      reg_expect("TKN_JQ_BASE_LO", 32'hFFFF_FFE0);
      reg_write("TKN_CQ_BASE_LO", 32'hFFFF_FFFF);
      reg_expect("TKN_CQ_BASE_LO", 32'hFFFF_FFF0);
      reg_write("TKN_JQ_BASE_LO", 0);
      reg_write("TKN_CQ_BASE_LO", 0);
    endtask
  endclass
