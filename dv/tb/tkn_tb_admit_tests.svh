// Admission, first-read and record-write tests

  // Record write monitor: the failing record response, the halt it starts and the record
  // addresses offered while it lasts
  bit record_halt_watch;
  bit record_halted;
  longint unsigned record_fail_edge;
  int record_fail_responses;
  int record_late_offers;
  int record_edge_offers;
  int record_waiting_at_fail;
  bit record_aw_was_valid;
  bit record_aw_was_taken;
  bit [11:0] record_ctrl_addr;
  bit [31:0] record_resume_bit;

  // Sample the write address and response ports and the APB once a cycle. Only a record address
  // already on the port at the edge E that takes the failing response may go out before the resume.
  function automatic void record_halt_monitor(bit rst_n, bit aw_valid, bit aw_ready, bit [63:0] aw_addr,
                                              bit b_valid, bit b_ready, bit [1:0] b_resp, bit apb_write,
                                              bit [11:0] apb_addr, bit [31:0] apb_data, bit [3:0] apb_strobes);
    bit offer = aw_valid && (!record_aw_was_valid || record_aw_was_taken);
    if (!record_halt_watch) return;
    if (!rst_n) begin
      record_halted = 0;
      record_aw_was_valid = 0;
      record_aw_was_taken = 0;
      return;
    end

    // Check each new record address against the halt
    if (offer && env.sb.in_cq(aw_addr) && record_halted && cycle > record_fail_edge) begin
      int entry = int'((aw_addr - env.sb.cq_base) >> 4);
      if (cycle == record_fail_edge + 1) record_edge_offers++;
      else record_late_offers++;
      tb_error($sformatf("record write to completion entry %0d: AWVALID first high at edge %0d (E + %0d), not already high at edge E = %0d, on which the failing record response was taken, and before CTRL.CQ_RESUME; expected no such record write until the resume",
                         entry, cycle, cycle - record_fail_edge, record_fail_edge));
    end

    // Halt at the first failing response and end the halt at a CQ_RESUME write
    if (b_valid && b_ready && b_resp != 2'b00) begin
      record_fail_responses++;
      if (!record_halted) begin
        record_halted = 1;
        record_fail_edge = cycle;
        if (aw_valid && env.sb.in_cq(aw_addr)) record_waiting_at_fail++;
        tb_info($sformatf("failing write response taken at edge E = %0d; AWVALID %0d%s", cycle, aw_valid,
                          aw_valid && env.sb.in_cq(aw_addr) ?
                          $sformatf(" with the record address of completion entry %0d%s",
                                    int'((aw_addr - env.sb.cq_base) >> 4), aw_ready ? ", taken on E" : ", waiting") :
                          ""));
      end
    end
    if (apb_write && apb_addr == record_ctrl_addr && apb_strobes[1] && (apb_data & record_resume_bit) != 0) begin
      if (record_halted) tb_info($sformatf("CTRL.CQ_RESUME written at edge %0d", cycle));
      record_halted = 0;
    end

    record_aw_was_valid = aw_valid;
    record_aw_was_taken = aw_valid && aw_ready;
  endfunction

  class tb_admit_tests extends tb_level_tests;

    // Jobs whose first read came late
    tb_job late_first[$];

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    function bit [31:0] status_fields();
      return tb_const("TKN_STATUS_IDLE") | tb_const("TKN_STATUS_JQ_HALTED") | tb_const("TKN_STATUS_CQ_HALTED") |
          tb_const("TKN_STATUS_JOBS_MASK") | tb_const("TKN_STATUS_RCTX_MASK");
    endfunction

    // Take the published records until a total count has been checked
    task collect(int total, int timeout, string what);
      int waited = 0;
      while (env.sb.records_done < total && waited < timeout && error_count < error_limit) begin
        wait_cycles(100);
        waited += 100;
        consume(1 << 30);
      end
      if (env.sb.records_done < total)
        tb_error($sformatf("%s: %0d of %0d records published after %0d cycles", what, env.sb.records_done, total,
                           waited));
    endtask

    // Completion ring resized while disabled and idle, with the host's copy of its state
    task resize_cq(int log2);
      bit hit;
      reg_write("TKN_CTRL", 0);
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_IDLE"), tb_const("TKN_STATUS_IDLE"), 20000, hit);
      if (!hit) tb_error("block not idle with CTRL.ENABLE clear and every record taken");
      reg_write("TKN_CQ_SIZE", log2);
      reg_expect("TKN_CQ_SIZE", log2, 0, 32'hF);
      cq_entries = 1 << log2;
      cq_head = 0;
      env.sb.cq_entries = cq_entries;
      env.sb.cq_head = 0;
      env.sb.cq_ok_writes.delete();
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
    endtask

    // Fresh start after a case that only a reset can end
    task restart(int cq_log2);
      tb_info("resetting the block to run the next case");
      stop_host();
      pulse_reset(8);
      wait_cycles(2);
      after_reset(0, 0);
      setup(5, cq_log2);
      consume_enable = 0;
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_JQ_ERR"));
    endtask

    // Post jobs that fit and then one that needs more records than the completion ring can hold.
    // The job ring must halt at it with JQ_ERR and the block go idle; the firmware then enlarges
    // the ring and resumes, and the job runs.
    task oversized_case(tb_job earlier[$], tb_job big, int new_log2, output bit resumed);
      bit [31:0] halted_bit = tb_const("TKN_STATUS_JQ_HALTED");
      bit [31:0] idle_bit = tb_const("TKN_STATUS_IDLE");
      bit [31:0] jq_bit = tb_const("TKN_IRQ_JQ_ERR");
      bit [31:0] status;
      bit [31:0] value;
      bit hit;
      int done_before = env.sb.records_done;
      int writes_before = env.sb.cq_record_writes;
      int earlier_records = 0;
      int ring_start = cq_head;
      longint unsigned posted_at;
      string kind;
      string stimulus;
      resumed = 0;
      foreach (earlier[i]) post(earlier[i]);
      post(big);
      wait_posted();
      posted_at = cycle;
      foreach (earlier[i]) earlier_records += earlier[i].records;
      kind = big.op == OP_WRITE ? "write" : big.policy == POL_HARD ? "read, policy hard" : "read, policy auto";
      stimulus = $sformatf("job %0d (%s, CW_MASK 0x%02h, %0d records) in job ring entry %0d behind %0d records of earlier jobs, CQ_SIZE %0d (room for %0d)",
                           big.id, kind, big.mask, big.records, big.ring_index, earlier_records, $clog2(cq_entries),
                           cq_entries - 1);
      tb_info({"posted ", stimulus});

      // Halt at the descriptor, with JQ_ERR
      poll_reg("TKN_STATUS", halted_bit, halted_bit, 5000, hit);
      reg_read("TKN_STATUS", status);
      reg_read("TKN_JQ_FETCH", value);
      if (!hit)
        tb_error($sformatf("%s: expected STATUS.JQ_HALTED within 5,000 cycles of JQ_TAIL, seen STATUS 0x%08h, JQ_FETCH %0d",
                           stimulus, status, value));
      else
        tb_info($sformatf("job ring halted %0d cycles after JQ_TAIL: STATUS 0x%08h, JQ_FETCH %0d", cycle - posted_at,
                          status, value));
      reg_read("TKN_IRQ_STATUS", value);
      if ((value & jq_bit) == 0)
        tb_error($sformatf("%s: IRQ_STATUS 0x%02h, expected JQ_ERR set", stimulus, value));
      else
        expect_irq(1, "JQ_ERR pending and enabled");

      // Let the earlier jobs finish; nothing may then be in flight
      collect(done_before + earlier_records, 200000, "records of the jobs before the halted descriptor");
      poll_reg("TKN_STATUS", idle_bit, idle_bit, 5000, hit);
      reg_read("TKN_STATUS", status);
      if ((status & status_fields()) != (idle_bit | halted_bit))
        tb_error($sformatf("%s: STATUS 0x%08h with CTRL.ENABLE set and no job in flight, expected 0x%08h (IDLE, JQ_HALTED)",
                           stimulus, status, idle_bit | halted_bit));
      reg_expect("TKN_JQ_FETCH", big.ring_index);
      reg_expect("TKN_JQ_HEAD", big.ring_index);
      reg_expect("TKN_CQ_RESV", (ring_start + earlier_records) % cq_entries);
      reg_expect("TKN_CQ_TAIL", (ring_start + earlier_records) % cq_entries);
      if (big.started) tb_error($sformatf("%s: the job sent a request although its descriptor was not admitted", stimulus));
      if (env.sb.cq_record_writes != writes_before + earlier_records)
        tb_error($sformatf("%s: %0d record writes, expected %0d (none for the halted descriptor)", stimulus,
                           env.sb.cq_record_writes - writes_before, earlier_records));

      // Disable at 5,000 cycles after JQ_TAIL; the block stays idle and takes the new size
      if (cycle < posted_at + 5000) wait_cycles(int'(posted_at + 5000 - cycle));
      reg_write("TKN_CTRL", 0);
      wait_cycles(100);
      reg_read("TKN_STATUS", status);
      if ((status & status_fields()) != (idle_bit | halted_bit))
        tb_error($sformatf("%s: STATUS 0x%08h 100 cycles after CTRL was written 0, expected 0x%08h (IDLE, JQ_HALTED)",
                           stimulus, status, idle_bit | halted_bit));
      reg_write("TKN_CQ_SIZE", new_log2);
      reg_read("TKN_CQ_SIZE", value);
      if (value[3:0] != 4'(new_log2)) begin
        tb_error($sformatf("%s: CQ_SIZE reads %0d after a write of %0d with CTRL.ENABLE clear and STATUS 0x%08h, expected %0d; the ring cannot be enlarged, so the job never runs",
                           stimulus, value[3:0], new_log2, status, new_log2));
        return;
      end
      tb_info($sformatf("CQ_SIZE %0d taken while disabled", new_log2));
      reg_expect("TKN_CQ_TAIL", 0);
      reg_expect("TKN_CQ_HEAD", 0);
      reg_expect("TKN_CQ_RESV", 0);
      cq_entries = 1 << new_log2;
      cq_head = 0;
      env.sb.cq_entries = cq_entries;
      env.sb.cq_head = 0;
      env.sb.cq_ok_writes.delete();

      // The resume fetches the halted descriptor again from its first word
      big.fetch_ok = 0;
      big.fetch_end = 0;

      // Enable alone keeps the halt; JQ_RESUME runs the job
      reg_write("TKN_IRQ_STATUS", jq_bit);
      expect_irq(0, "JQ_ERR cleared");
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"));
      wait_cycles(500);
      reg_expect("TKN_STATUS", halted_bit, 0, halted_bit);
      if (big.started) tb_error($sformatf("%s: the job started on CTRL.ENABLE without CTRL.JQ_RESUME", stimulus));
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_JQ_RESUME"));
      reg_expect("TKN_CTRL", tb_const("TKN_CTRL_ENABLE"), 0, 32'h303);
      collect(done_before + earlier_records + big.records, 400000, "records of the resumed job");
      reg_expect("TKN_STATUS", 0, 0, halted_bit);
      reg_expect("TKN_JQ_FETCH", jq_tail);
      reg_expect("TKN_JQ_HEAD", jq_tail);
      reg_expect("TKN_CQ_TAIL", big.records % cq_entries);
      if (big.fetch_end == 0) tb_error($sformatf("%s: the descriptor was not fetched again after JQ_RESUME", stimulus));
      tb_info($sformatf("job %0d ran after JQ_RESUME: %0d records published and checked", big.id, big.records));
      resumed = big.done;
    endtask

    // Descriptors that need more records than the completion ring can hold
    task test_admit_oversized();
      tb_job earlier[$];
      tb_job big;
      bit resumed;
      setup(5, 1);
      consume_enable = 0;
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_JQ_ERR"));

      tb_info("case 1: read job of two records, completion ring of two entries");
      big = new_read(4, fresh_row(), 0, 8'h03, POL_HARD);
      page_noisy(big, 1e-3);
      oversized_case(earlier, big, 4, resumed);

      tb_info("case 2: write job of eight records behind a read job of seven, completion ring of eight entries");
      if (resumed) resize_cq(3);
      else restart(3);
      earlier.push_back(new_read(2, fresh_row(), 1, 8'hFE, POL_HARD));
      page_noisy(earlier[0], 1e-3);
      big = new_write(5, fresh_row(), 2);
      oversized_case(earlier, big, 4, resumed);
      earlier.delete();

      tb_info("case 3: read job of eight records, policy auto, completion ring of four entries");
      if (resumed) resize_cq(2);
      else restart(2);
      earlier.push_back(new_read(6, fresh_row(), 2, 8'h08, POL_AUTO));
      page_noisy(earlier[0], 0.0);
      big = new_read(7, fresh_row(), 3, 8'hFF, POL_AUTO);
      page_noisy(big, 1e-3);
      oversized_case(earlier, big, 5, resumed);
      if (!resumed) begin
        stop_host();
        return;
      end

      tb_info("traffic through the enlarged completion ring");
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      consume_enable = 1;
      for (int i = 0; i < 6; i++) begin
        tb_job job = new_read(i, fresh_row(), i % 3, random_mask(8), i % 2 == 0 ? POL_HARD : POL_AUTO);
        page_noisy(job, 1e-3);
        post(job);
      end
      finish_checks();
    endtask

    // A job's first read or program request must be sent within 1,000 cycles of the end of its
    // descriptor fetch
    task expect_first_read(tb_job job, string what);
      int waited = 0;
      bit [31:0] status;
      string kind = job.op == OP_WRITE ? "program request" : "read";
      while (job.fetch_end == 0 && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (job.fetch_end == 0) begin
        tb_error($sformatf("%s: descriptor of job %0d not fetched within 20,000 cycles", what, job.id));
        return;
      end
      while (job.req_cycle.size() == 0 && cycle <= job.fetch_end + 1000) @(posedge vif.clk);
      if (job.req_cycle.size() == 0 || job.req_cycle[0] > job.fetch_end + 1000) begin
        reg_read("TKN_STATUS", status);
        tb_error($sformatf("%s: job %0d admitted at cycle %0d (end of its descriptor fetch), expected its first %s within 1,000 cycles, %s; STATUS 0x%08h, %0d pages failing in the model",
                           what, job.id, job.fetch_end, kind,
                           job.req_cycle.size() == 0 ? $sformatf("none sent by cycle %0d", cycle) :
                           $sformatf("sent at cycle %0d", job.req_cycle[0]), status, pages_in_recovery()));
        late_first.push_back(job);
      end else begin
        tb_info($sformatf("%s: job %0d first %s sent %0d cycles after its admission at cycle %0d", what, job.id, kind,
                          job.req_cycle[0] - job.fetch_end, job.fetch_end));
      end
    endtask

    // Report the jobs whose first request came late
    function void report_late();
      foreach (late_first[i])
        tb_info($sformatf("job %0d: first request sent %0d cycles after its admission at cycle %0d", late_first[i].id,
                          late_first[i].req_cycle.size() > 0 ? longint'(late_first[i].req_cycle[0] - late_first[i].fetch_end) : -1,
                          late_first[i].fetch_end));
    endfunction

    // Every read channel answered 1,500 cycles after the request
    function void slow_reads();
      env.chan.latency_min = 1500;
      env.chan.latency_max = 1500;
      env.chan.rsp_latency_min = 0;
      env.chan.rsp_latency_max = 0;
    endfunction

    // Eight auto pages on dies 0 to 7 whose codeword fails every read
    function void ladder_pages(output tb_job pages[8]);
      for (int d = 0; d < 8; d++) begin
        pages[d] = image_page(d, 32'h59_0000 + d, 3, 8'h01, POL_AUTO, 2e-2);
        post(pages[d]);
      end
    endfunction

    // Wait until the eight pages hold every recovery context
    task wait_contexts_full();
      int waited = 0;
      bit [31:0] status;
      do begin
        wait_cycles(100);
        waited += 100;
        reg_read("TKN_STATUS", status);
      end while ((pages_in_recovery() < 8 || status[19:16] != 4'd8) && waited < 60000);
      tb_info($sformatf("%0d pages failing in the model, STATUS 0x%08h (%0d recovery contexts busy)", pages_in_recovery(),
                        status, status[19:16]));
      require(pages_in_recovery() == 8 && status[19:16] == 4'd8, "eight pages in recovery before the later jobs");
    endtask

    // Keep the failing image for reads at the default levels and serve the codeword with a few
    // flipped bits at any other offset set, so that the page recovers at its first re-read
    function void pass_later_reads(tb_job job);
      tb_page page = env.pages[page_key(job.die, job.row, job.ptype)];
      page.at_offsets[{3'(0), 56'h0}] = page.image[0];
      page.image[0] = noisy_image(job, 0, 1e-3);
    endfunction

    // Eight auto pages in recovery on every die, and clean jobs admitted behind them
    task test_admit_auto_first_read();
      tb_job pages[8];
      tb_job clean;
      tb_job later;
      tb_job hard;
      setup(5, 6);
      slow_reads();

      tb_info("eight auto pages whose codeword fails every hard read, then a clean auto page, in one JQ_TAIL write");
      ladder_pages(pages);
      clean = new_read(0, 32'h59_1000, 3, 8'h01, POL_AUTO);
      page_noisy(clean, 0.0);
      post(clean);
      expect_first_read(clean, "ninth job, auto, die 0, row 0x591000, clean");

      // Clean jobs admitted once all eight pages hold a recovery context
      wait_contexts_full();
      later = new_read(1, 32'h59_1001, 3, 8'h01, POL_AUTO);
      page_noisy(later, 0.0);
      post(later);
      hard = new_read(2, 32'h59_1002, 3, 8'h01, POL_HARD);
      page_noisy(hard, 0.0);
      post(hard);
      expect_first_read(later, "tenth job, auto, die 1, clean, behind eight pages in recovery");
      expect_first_read(hard, "eleventh job, hard, die 2, clean, behind eight pages in recovery");

      finish_checks();
      report_recovery();
      report_late();
      foreach (pages[d]) require(pages[d].cw[0].reads >= 10, "each of the eight codewords read through the ladder");
    endtask

    // While every first-step entry is held, a first read waits at most until a first step ends: the
    // earliest response to a held page's first read, then the decode of its codeword (at most a
    // recompute pass and 8 iterations of 145 cycles, with the outcome served within 64 cycles).
    // The first read is then due within 1,000 cycles, as when an entry is free at admission.
    localparam int FIRST_STEP_DECODE = 9 * 145 + 64;

    // Cycle of the first response taken for a page that holds a first-step entry
    longint unsigned held_first_rsp;

    task expect_first_read_after_step(tb_job job, tb_job holders[$], string what);
      longint unsigned deadline;
      bit [31:0] status;
      string kind = job.op == OP_WRITE ? "program request" : "read";
      while (job.fetch_end == 0 && cycle < 200000) @(posedge vif.clk);
      forever begin
        if (held_first_rsp == 0)
          foreach (holders[i])
            if (holders[i].rsp_waits.size() != 0 && held_first_rsp == 0) held_first_rsp = cycle;
        deadline = job.fetch_end + 1000;
        if (held_first_rsp != 0 && held_first_rsp + FIRST_STEP_DECODE + 1000 > deadline)
          deadline = held_first_rsp + FIRST_STEP_DECODE + 1000;
        if (job.req_cycle.size() != 0 || (held_first_rsp != 0 && cycle > deadline) ||
            cycle > job.fetch_end + 200000)
          break;
        @(posedge vif.clk);
      end
      if (job.req_cycle.size() == 0 || job.req_cycle[0] > deadline) begin
        reg_read("TKN_STATUS", status);
        tb_error($sformatf("%s: job %0d admitted at cycle %0d, first response to a held page at cycle %0d, expected its first %s by cycle %0d, %s; STATUS 0x%08h",
                           what, job.id, job.fetch_end, held_first_rsp, kind, deadline,
                           job.req_cycle.size() == 0 ? $sformatf("none sent by cycle %0d", cycle) :
                           $sformatf("sent at cycle %0d", job.req_cycle[0]), status));
        late_first.push_back(job);
      end else begin
        tb_info($sformatf("%s: job %0d first %s sent %0d cycles after its admission at cycle %0d (first response to a held page at cycle %0d)",
                          what, job.id, kind, job.req_cycle[0] - job.fetch_end, job.fetch_end, held_first_rsp));
      end
    endtask

    // Eight pages in the ladder and sixteen more whose first read fails, all waiting for a context,
    // with a clean auto job and a clean hard job in the same JQ_TAIL write and two more once the
    // sixteen have failed
    task test_admit_many_failing();
      tb_job pages[8];
      tb_job waiting[16];
      tb_job clean;
      tb_job hard;
      tb_job clean_late;
      tb_job hard_late;
      tb_job holders[$];
      int sent = 0;
      int answered;
      int failing;
      int waited = 0;
      bit [31:0] status;
      setup(5, 6);
      slow_reads();

      tb_info("eight auto pages failing every read, sixteen auto pages failing their first read, a clean auto job and a clean hard job, in one JQ_TAIL write");
      ladder_pages(pages);
      foreach (waiting[i]) begin
        waiting[i] = image_page(i % 8, 32'h59_0100 + i, 3, 8'h01, POL_AUTO, 2e-2);
        post(waiting[i]);
      end
      clean = new_read(0, 32'h59_1000, 3, 8'h01, POL_AUTO);
      page_noisy(clean, 0.0);
      post(clean);
      hard = new_read(1, 32'h59_1001, 3, 8'h01, POL_HARD);
      page_noisy(hard, 0.0);
      post(hard);
      held_first_rsp = 0;
      foreach (pages[i]) holders.push_back(pages[i]);
      foreach (waiting[i]) holders.push_back(waiting[i]);
      expect_first_read_after_step(clean, holders, "twenty-fifth job, auto, die 0, row 0x591000, clean, behind 24 failing pages");
      expect_first_read_after_step(hard, holders, "twenty-sixth job, hard, die 1, row 0x591001, clean, behind 24 failing pages");

      // Shorten the recoveries of the sixteen pages once the check is made
      foreach (waiting[i]) sent += waiting[i].req_cycle.size() != 0;
      reg_read("TKN_STATUS", status);
      tb_info($sformatf("at cycle %0d: %0d of the sixteen later failing pages have sent their first read, STATUS 0x%08h (%0d recovery contexts busy); their reads at other offsets now succeed",
                        cycle, sent, status, status[19:16]));
      foreach (waiting[i]) pass_later_reads(waiting[i]);

      // Wait until the sixteen first reads have been answered, so that every one of those pages
      // waits for a context, and post two more clean jobs
      do begin
        answered = 0;
        failing = 0;
        foreach (waiting[i]) begin
          answered += waiting[i].rsp_waits.size() != 0;
          failing += tkn_rec_in_context(waiting[i].id) != 0 && !waiting[i].cw[0].completed;
        end
        if (answered < 16) wait_cycles(100);
        waited += 100;
      end while (answered < 16 && waited < 100000);
      wait_cycles(200);
      reg_read("TKN_STATUS", status);
      tb_info($sformatf("at cycle %0d: %0d of the sixteen later pages answered, %0d failing and waiting for a context in the model, STATUS 0x%08h",
                        cycle, answered, failing, status));
      if (answered < 16)
        tb_error($sformatf("%0d of the sixteen first reads of the later failing pages answered by cycle %0d, expected all",
                           answered, cycle));
      clean_late = new_read(2, 32'h59_1002, 3, 8'h01, POL_AUTO);
      page_noisy(clean_late, 0.0);
      post(clean_late);
      hard_late = new_read(3, 32'h59_1003, 3, 8'h01, POL_HARD);
      page_noisy(hard_late, 0.0);
      post(hard_late);
      expect_first_read(clean_late, "auto job, die 2, clean, posted while 24 failing pages wait for or hold a context");
      expect_first_read(hard_late, "hard job, die 3, clean, posted while 24 failing pages wait for or hold a context");

      finish_checks();
      report_recovery();
      report_late();
      foreach (pages[d]) require(pages[d].cw[0].reads >= 10, "each of the first eight codewords read through the ladder");
      foreach (waiting[i])
        require(waiting[i].cw[0].last_status == ST_RECOVERED && waiting[i].cw[0].reads >= 2,
                "each of the sixteen later pages recovered after its first read failed");
    endtask

    // Eight pages in recovery, then a soft job at the head of the first reads with a clean auto
    // job and a write job behind it
    task test_admit_soft_head();
      tb_job pages[8];
      tb_job soft_job;
      tb_job clean;
      tb_job writer;
      setup(5, 6);
      slow_reads();

      tb_info("eight auto pages whose codeword fails every read, in one JQ_TAIL write");
      ladder_pages(pages);
      wait_contexts_full();

      tb_info("a soft3 job, a clean auto job and a write job, in a second JQ_TAIL write");
      soft_job = image_page(0, 32'h59_2000, 3, 8'h01, POL_SOFT3, 1.4e-2);
      post(soft_job);
      clean = new_read(1, 32'h59_2001, 3, 8'h01, POL_AUTO);
      page_noisy(clean, 0.0);
      post(clean);
      writer = new_write(2, 32'h59_2002, 1);
      post(writer);
      expect_first_read(clean, "tenth job, auto, die 1, clean, behind a soft3 job waiting for a context");
      expect_first_read(writer, "eleventh job, write, die 2, behind a soft3 job waiting for a context");

      finish_checks();
      report_recovery();
      report_late();
      foreach (pages[d]) require(pages[d].cw[0].reads >= 10, "each of the eight codewords read through the ladder");
      require(soft_job.cw[0].completed, "the soft3 job completed");
    endtask

    // One round: a write job and a read job, with an error on one record write
    task record_halt_round(int round);
      tb_job jobs[2];
      int read_mask = env.rng.chance(500) ? 8'hFF : random_mask(8);
      int start = cq_head;
      int done_before = env.sb.records_done;
      int fails_before = record_fail_responses;
      int late_before = record_late_offers + record_edge_offers;
      int write_die = int'(env.rng.below(8));
      int read_die = (write_die + 1 + int'(env.rng.below(7))) % 8;
      bit write_first = env.rng.chance(500);
      int total;
      int position;
      int entry;
      int writes_before;
      int published;
      bit [31:0] tail;
      bit [31:0] value;
      bit hit;
      string first_kind = write_first ? "write" : "read";
      string second_kind = write_first ? "read" : "write";
      string stimulus;
      env.axi.aw_ready_pm = env.rng.range(300, 1000);
      env.axi.w_ready_pm = env.rng.range(300, 1000);
      env.axi.b_gap_pm = 1000 - env.rng.range(300, 1000);
      jobs[write_first ? 0 : 1] = new_write(write_die, fresh_row(), env.rng.range(0, 3));
      jobs[write_first ? 1 : 0] = new_read(read_die, fresh_row(), env.rng.range(0, 2), read_mask, POL_HARD);
      page_noisy(jobs[write_first ? 1 : 0], 1e-3);
      total = 8 + $countones(read_mask);
      // Fail mostly a record of the write job that has another behind it
      if (env.rng.chance(750)) position = (write_first ? 0 : $countones(read_mask)) + int'(env.rng.below(7));
      else position = int'(env.rng.below(total - 1));
      env.axi.b_latency_max = env.rng.range(0, 8);
      entry = (start + position) % cq_entries;
      env.axi.add_rule(1, cq_base + 64'(16 * entry), cq_base + 64'(16 * entry + 16), 0, 1);
      stimulus = $sformatf("round %0d: %s job %0d on die %0d, then %s job %0d on die %0d (%0d records from completion entry %0d); AWREADY %0d, WREADY %0d, BVALID %0d per mille, write responses 0 to %0d cycles after the data; SLVERR on record %0d (entry %0d)",
                           round, first_kind, jobs[0].id, jobs[0].die, second_kind, jobs[1].id, jobs[1].die, total, start,
                           env.axi.aw_ready_pm, env.axi.w_ready_pm, 1000 - env.axi.b_gap_pm, env.axi.b_latency_max,
                           position, entry);
      tb_info(stimulus);
      post(jobs[0]);
      post(jobs[1]);

      // Halt with CQ_ERR and no record write while halted
      poll_reg("TKN_STATUS", tb_const("TKN_STATUS_CQ_HALTED"), tb_const("TKN_STATUS_CQ_HALTED"), 200000, hit);
      if (!hit) begin
        reg_read("TKN_STATUS", value);
        tb_error($sformatf("%s: expected STATUS.CQ_HALTED after the failing record write, seen STATUS 0x%08h", stimulus,
                           value));
      end
      reg_read("TKN_IRQ_STATUS", value);
      if ((value & tb_const("TKN_IRQ_CQ_ERR")) == 0)
        tb_error($sformatf("%s: IRQ_STATUS 0x%02h, expected CQ_ERR set", stimulus, value));
      else
        expect_irq(1, "CQ_ERR pending and enabled");
      hold_cycles(200);
      writes_before = env.sb.cq_record_writes;
      reg_read("TKN_CQ_TAIL", tail);
      published = (int'(tail) - start + cq_entries) % cq_entries;
      if (published > position)
        tb_error($sformatf("%s: CQ_TAIL %0d is past the failed record", stimulus, tail));
      hold_cycles(env.rng.range(1000, 4000));
      if (env.sb.cq_record_writes != writes_before)
        tb_error($sformatf("%s: %0d records written while the completion ring was halted", stimulus,
                           env.sb.cq_record_writes - writes_before));
      reg_expect("TKN_CQ_TAIL", tail);
      reg_expect("TKN_STATUS", tb_const("TKN_STATUS_CQ_HALTED"), 0, tb_const("TKN_STATUS_CQ_HALTED"));
      tb_info($sformatf("halted with %0d of %0d records published, %0d record writes before the halt", published, total,
                        writes_before));

      // Resume: every record written and published once, in order
      reg_write("TKN_IRQ_STATUS", tb_const("TKN_IRQ_CQ_ERR"));
      expect_irq(0, "CQ_ERR cleared");
      reg_write("TKN_CTRL", tb_const("TKN_CTRL_ENABLE") | tb_const("TKN_CTRL_CQ_RESUME"));
      collect(done_before + total, 400000, stimulus);
      reg_expect("TKN_STATUS", 0, 0, tb_const("TKN_STATUS_CQ_HALTED"));
      reg_expect("TKN_CQ_TAIL", (start + total) % cq_entries);
      if (record_fail_responses != fails_before + 1)
        tb_error($sformatf("%s: %0d failing record responses, expected 1", stimulus, record_fail_responses - fails_before));
      tb_info($sformatf("round %0d done: %0d records checked, %0d record addresses after the failing response",
                        round, total, record_late_offers + record_edge_offers - late_before));
    endtask

    // Record write errors under random write backpressure
    task test_admit_record_halt();
      int rounds = 20;
      setup(5, 6);
      consume_enable = 0;
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_ERR"));
      record_ctrl_addr = 12'(reg_addr("TKN_CTRL"));
      record_resume_bit = tb_const("TKN_CTRL_CQ_RESUME");
      record_halt_watch = 1;
      for (int round = 0; round < rounds; round++) record_halt_round(round);
      env.axi.aw_ready_pm = 1000;
      env.axi.w_ready_pm = 1000;
      env.axi.b_gap_pm = 0;
      env.axi.b_latency_max = 8;
      reg_write("TKN_IRQ_ENABLE", tb_const("TKN_IRQ_CQ_POST"));
      consume_enable = 1;
      finish_checks();
      record_halt_watch = 0;
      tb_info($sformatf("%0d failing record responses, %0d with a record address on the port, %0d record addresses first high at E + 1, %0d later",
                        record_fail_responses, record_waiting_at_fail, record_edge_offers, record_late_offers));
      require(env.sb.cq_write_errors == rounds, "one record write error per round");
    endtask

    task run(string name);
      case (name)
        "top_admit_oversized": test_admit_oversized();
        "top_soft0_admit_oversized": test_admit_oversized();
        "top_admit_auto_first_read": test_admit_auto_first_read();
        "top_soft0_admit_auto_first_read": test_admit_auto_first_read();
        "top_admit_many_failing": test_admit_many_failing();
        "top_soft0_admit_many_failing": test_admit_many_failing();
        "top_admit_soft_head": test_admit_soft_head();
        "top_admit_record_halt": test_admit_record_halt();
        "top_soft0_admit_record_halt": test_admit_record_halt();
        default: super.run(name);
      endcase
    endtask
  endclass
