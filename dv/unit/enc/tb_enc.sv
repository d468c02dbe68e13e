// Write-path encoder unit testbench

module tb_enc;

  `include "tkn_defs.vh"
  `include "tkn_model_dpi.svh"

  localparam int WORDS = TKN_CW_BEATS;
  localparam int SECTOR_BYTES = 2080;
  localparam int CRC_OFFSET = 2076;
  localparam int BEATS = 260;
  localparam int PAGE_CWS = TKN_CWS;
  localparam int KIND_GOOD = 0;
  localparam int KIND_SHORT = 1;
  localparam int KIND_LONG = 2;
  localparam int TIMEOUT_CYCLES = 400000;

  // Largest idle run of m_wr_tvalid between two codewords of a page with the
  // host and the channel always ready, as the specification gives it
  localparam int SPEC_PAGE_GAP = 0;

  typedef struct packed {
    logic [63:0] data;
    logic last;
  } beat_t;

  typedef struct {
    int page;
    int cw;
    logic [TKN_TAG_W-1:0] tag;
    shortint unsigned words[WORDS];
  } codeword_t;

  typedef struct {
    logic [TKN_JOB_W-1:0] job;
    logic [TKN_TAG_W-1:0] tag;
    logic [TKN_ROW_W-1:0] row;
  } page_t;

  typedef struct {
    int page;
    logic [TKN_JOB_W-1:0] job;
    logic [TKN_MASK_W-1:0] bad;
  } done_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Ports
  logic s_host_tvalid;
  wire s_host_tready;
  logic [63:0] s_host_tdata;
  logic s_host_tlast;
  wire m_wr_tvalid;
  logic m_wr_tready;
  wire [15:0] m_wr_tdata;
  wire m_wr_tlast;
  wire [TKN_TAG_W-1:0] m_wr_tid;
  logic rrs_enc_valid;
  wire enc_rrs_ready;
  logic [TKN_JOB_W-1:0] rrs_enc_job;
  logic [TKN_TAG_W-1:0] rrs_enc_tag;
  logic [TKN_ROW_W-1:0] rrs_enc_row;
  wire enc_rrs_done_valid;
  wire [TKN_JOB_W-1:0] enc_rrs_done_job;
  wire [TKN_MASK_W-1:0] enc_rrs_done_bad;
  wire enc_reg_host_err;

  tkn_enc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_host_tvalid     (s_host_tvalid),
      .s_host_tready     (s_host_tready),
      .s_host_tdata      (s_host_tdata),
      .s_host_tlast      (s_host_tlast),
      .m_wr_tvalid       (m_wr_tvalid),
      .m_wr_tready       (m_wr_tready),
      .m_wr_tdata        (m_wr_tdata),
      .m_wr_tlast        (m_wr_tlast),
      .m_wr_tid          (m_wr_tid),
      .rrs_enc_valid     (rrs_enc_valid),
      .enc_rrs_ready     (enc_rrs_ready),
      .rrs_enc_job       (rrs_enc_job),
      .rrs_enc_tag       (rrs_enc_tag),
      .rrs_enc_row       (rrs_enc_row),
      .enc_rrs_done_valid(enc_rrs_done_valid),
      .enc_rrs_done_job  (enc_rrs_done_job),
      .enc_rrs_done_bad  (enc_rrs_done_bad),
      .enc_reg_host_err  (enc_reg_host_err)
  );

  // Test state
  int passed = 0;
  int failed = 0;
  int case_errors;
  string case_name;
  longint unsigned cycle = 0;

  // Traffic settings of the running case, in percent
  int host_gap_pct = 0;
  int chan_stall_pct = 0;

  // Stimulus and expectations
  page_t pages_to_send[$];
  beat_t host_beats[$];
  codeword_t expect_cws[$];
  done_t expect_done[$];
  int expect_host_errs;
  int pages_posted;

  // Observations
  shortint unsigned got_words[WORDS];
  int got_count;
  int cws_checked;
  int pages_done;
  int host_errs_seen;
  longint unsigned last_beat_cycle;
  longint unsigned page_last_cycle;
  int page_gap_max;
  int cw_idle_max;
  int idle_run;
  bit in_codeword;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail_check(input string what);
    case_errors++;
    if (case_errors <= 10) $display("ERROR %s: %s at cycle %0d", case_name, what, cycle);
  endtask

  // Clear every queue and observation, as after a reset of the whole write path
  function automatic void clear_traffic();
    pages_to_send.delete();
    host_beats.delete();
    expect_cws.delete();
    expect_done.delete();
    expect_host_errs = 0;
    got_count = 0;
    host_errs_seen = 0;
    in_codeword = 1'b0;
    idle_run = 0;
  endfunction

  // Sector as the host sends it and the sector that must be programmed
  task automatic build_sector(input int kind, input int sent_beats, input int unsigned seed,
                              output beat_t beats[$], output byte unsigned programmed[SECTOR_BYTES]);
    byte unsigned sector[SECTOR_BYTES];
    byte unsigned head[CRC_OFFSET];
    int unsigned crc;
    tkn_model_make_sector(seed, sector);

    // The host's metadata bytes 28 to 31 are replaced, so send junk there
    for (int b = CRC_OFFSET; b < SECTOR_BYTES; b++) sector[b] = 8'($urandom);

    beats.delete();
    for (int n = 0; n < sent_beats; n++) begin
      beat_t beat;
      beat.data = '0;
      for (int k = 0; k < 8; k++) begin
        beat.data[8*k+:8] = (n < BEATS) ? sector[8*n+k] : 8'($urandom);
      end
      beat.last = (n == sent_beats - 1);
      beats.push_back(beat);
    end

    // Short sectors are padded with zeros, long ones trimmed
    for (int b = 0; b < SECTOR_BYTES; b++) begin
      programmed[b] = (b / 8 < sent_beats) ? sector[b] : 8'h00;
    end
    for (int b = 0; b < CRC_OFFSET; b++) head[b] = programmed[b];
    crc = tkn_model_crc32(head, CRC_OFFSET);
    if (kind != KIND_GOOD) crc = ~crc;
    for (int k = 0; k < 4; k++) programmed[CRC_OFFSET+k] = 8'(crc >> (8 * k));
  endtask

  // Post one page: its start, its host beats and the expected stream
  task automatic post_page(input int kinds[PAGE_CWS], input int lengths[PAGE_CWS]);
    page_t page;
    done_t done;
    page.job = TKN_JOB_W'($urandom);
    page.tag = TKN_TAG_W'($urandom);
    page.row = TKN_ROW_W'($urandom);
    pages_to_send.push_back(page);
    done.page = pages_posted;
    done.job = page.job;
    done.bad = '0;
    for (int cw = 0; cw < PAGE_CWS; cw++) begin
      beat_t beats[$];
      byte unsigned programmed[SECTOR_BYTES];
      codeword_t expected;
      build_sector(kinds[cw], lengths[cw], $urandom, beats, programmed);
      foreach (beats[n]) host_beats.push_back(beats[n]);
      expected.page = pages_posted;
      expected.cw = cw;
      expected.tag = page.tag;
      tkn_model_encode(programmed, int'(page.row), cw, expected.words);
      expect_cws.push_back(expected);
      if (kinds[cw] != KIND_GOOD) begin
        done.bad[cw] = 1'b1;
        expect_host_errs++;
      end
    end
    expect_done.push_back(done);
    pages_posted++;
  endtask

  // Page of well-framed sectors
  task automatic post_good_page();
    int kinds[PAGE_CWS];
    int lengths[PAGE_CWS];
    for (int cw = 0; cw < PAGE_CWS; cw++) begin
      kinds[cw]   = KIND_GOOD;
      lengths[cw] = BEATS;
    end
    post_page(kinds, lengths);
  endtask

  // Page with a random mix of good, short and long sectors
  task automatic post_mixed_page(input int misframed_pct);
    int kinds[PAGE_CWS];
    int lengths[PAGE_CWS];
    for (int cw = 0; cw < PAGE_CWS; cw++) begin
      if ($urandom_range(99) >= misframed_pct) begin
        kinds[cw]   = KIND_GOOD;
        lengths[cw] = BEATS;
      end else if ($urandom_range(1) == 0) begin
        kinds[cw] = KIND_SHORT;
        case ($urandom_range(3))
          0: lengths[cw] = 1;
          1: lengths[cw] = BEATS - 1;
          2: lengths[cw] = BEATS - 2;
          default: lengths[cw] = $urandom_range(2, BEATS - 3);
        endcase
      end else begin
        kinds[cw]   = KIND_LONG;
        lengths[cw] = ($urandom_range(1) == 0) ? BEATS + 1 : $urandom_range(BEATS + 2, BEATS + 40);
      end
    end
    post_page(kinds, lengths);
  endtask

  // Page start driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_enc_valid <= 1'b0;
      rrs_enc_job   <= '0;
      rrs_enc_tag   <= '0;
      rrs_enc_row   <= '0;
    end else begin
      if (rrs_enc_valid && enc_rrs_ready) void'(pages_to_send.pop_front());
      if (pages_to_send.size() != 0) begin
        rrs_enc_valid <= 1'b1;
        rrs_enc_job   <= pages_to_send[0].job;
        rrs_enc_tag   <= pages_to_send[0].tag;
        rrs_enc_row   <= pages_to_send[0].row;
      end else begin
        rrs_enc_valid <= 1'b0;
      end
    end
  end

  // Host stream driver with random idle beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_host_tvalid <= 1'b0;
      s_host_tdata  <= '0;
      s_host_tlast  <= 1'b0;
    end else begin
      bit hold;
      hold = s_host_tvalid && !s_host_tready;
      if (s_host_tvalid && s_host_tready) void'(host_beats.pop_front());
      if (!hold) begin
        if (host_beats.size() != 0 && $urandom_range(99) >= host_gap_pct) begin
          s_host_tvalid <= 1'b1;
          s_host_tdata  <= host_beats[0].data;
          s_host_tlast  <= host_beats[0].last;
        end else begin
          s_host_tvalid <= 1'b0;
          s_host_tdata  <= 64'($urandom) << 32 | 64'($urandom);
          s_host_tlast  <= 1'($urandom);
        end
      end
    end
  end

  // Channel sink with random stalls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_wr_tready <= 1'b0;
    end else begin
      m_wr_tready <= $urandom_range(99) >= chan_stall_pct;
    end
  end

  // Compare each codeword with the model's encoding of the programmed sector
  task automatic finish_codeword();
    codeword_t expected;
    int mismatches;
    if (expect_cws.size() == 0) begin
      fail_check("codeword on the channel with none expected");
      return;
    end
    expected = expect_cws.pop_front();
    mismatches = 0;
    for (int w = 0; w < WORDS; w++) begin
      if (got_words[w] != expected.words[w]) begin
        if (mismatches < 3) begin
          fail_check($sformatf("page %0d codeword %0d word %0d: %04h, model %04h", expected.page,
                               expected.cw, w, got_words[w], expected.words[w]));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      fail_check($sformatf("page %0d codeword %0d: %0d words differ", expected.page, expected.cw,
                           mismatches));
    end
    cws_checked++;
  endtask

  // Channel monitor: words, tags, TLAST, gaps between codewords of a page
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_wr_tvalid && m_wr_tready) begin
        if (got_count == 0 && expect_cws.size() != 0) begin
          if (expect_cws[0].cw != 0) begin
            int gap;
            gap = int'(cycle - last_beat_cycle) - 1;
            if (gap > page_gap_max) page_gap_max = gap;
          end
        end
        if (expect_cws.size() != 0 && m_wr_tid != expect_cws[0].tag) begin
          fail_check($sformatf("tag %0d, expected %0d", m_wr_tid, expect_cws[0].tag));
        end
        if (got_count < WORDS) got_words[got_count] = shortint'(m_wr_tdata);
        got_count++;
        if (m_wr_tlast != (got_count == WORDS)) begin
          fail_check($sformatf("TLAST %0d on beat %0d", m_wr_tlast, got_count - 1));
        end
        if (m_wr_tlast || got_count == WORDS) begin
          if (expect_cws.size() != 0 && expect_cws[0].cw == PAGE_CWS - 1) page_last_cycle = cycle;
          finish_codeword();
          got_count = 0;
          last_beat_cycle = cycle;
        end
        in_codeword = !m_wr_tlast;
        idle_run = 0;
      end else if (in_codeword && m_wr_tready) begin
        idle_run++;
        if (idle_run > cw_idle_max) cw_idle_max = idle_run;
      end
    end
  end

  // Page end and host error monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (enc_rrs_done_valid) begin
        if (expect_done.size() == 0) begin
          fail_check("page end with none expected");
        end else begin
          done_t expected;
          expected = expect_done.pop_front();
          if (enc_rrs_done_job != expected.job || enc_rrs_done_bad != expected.bad) begin
            fail_check($sformatf("page %0d end: job %0d bad %02h, expected job %0d bad %02h",
                                 expected.page, enc_rrs_done_job, enc_rrs_done_bad, expected.job,
                                 expected.bad));
          end
          if (cycle != page_last_cycle + 1) begin
            fail_check($sformatf("page %0d end %0d cycles after its last beat", expected.page,
                                 int'(cycle - page_last_cycle)));
          end
        end
        pages_done++;
      end
      if (enc_reg_host_err) host_errs_seen++;
    end
  end

  // Case framing
  task automatic begin_case(input string name, input int host_gap, input int chan_stall);
    case_name = name;
    case_errors = 0;
    host_gap_pct = host_gap;
    chan_stall_pct = chan_stall;
    cws_checked = 0;
    pages_done = 0;
    page_gap_max = 0;
    cw_idle_max = 0;
    $display("[%0d] case %s: host idle %0d%%, channel stalls %0d%%", cycle, name, host_gap,
             chan_stall);
  endtask

  task automatic end_case(input string summary);
    if (case_errors == 0) begin
      passed++;
      $display("[%0d] case %s passed: %s", cycle, case_name, summary);
    end else begin
      failed++;
      $display("[%0d] case %s FAILED with %0d errors", cycle, case_name, case_errors);
    end
  endtask

  // Wait until every posted page has been reported
  task automatic drain(input int pages);
    int waited;
    waited = 0;
    while ((pages_done < pages || expect_cws.size() != 0) && waited < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT_CYCLES) begin
      fail_check($sformatf("timeout with %0d of %0d pages reported, %0d codewords outstanding",
                           pages_done, pages, expect_cws.size()));
    end
    repeat (4) @(posedge clk);
    if (host_beats.size() != 0) fail_check($sformatf("%0d host beats not taken", host_beats.size()));
    if (expect_done.size() != 0) fail_check("page end missing");
    if (host_errs_seen != expect_host_errs) begin
      fail_check($sformatf("%0d host errors, expected %0d", host_errs_seen, expect_host_errs));
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_traffic();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Well-framed pages with both streams always ready: the largest gap
  // between codewords of a page against the specification
  task automatic case_gap();
    begin_case("gap", 0, 0);
    repeat (3) post_good_page();
    drain(3);
    if (page_gap_max > SPEC_PAGE_GAP) begin
      fail_check($sformatf("gap of %0d cycles between codewords, specification %0d", page_gap_max,
                           SPEC_PAGE_GAP));
    end
    if (cw_idle_max != 0) fail_check($sformatf("%0d idle cycles inside a codeword", cw_idle_max));
    $display("[%0d] largest gap between codewords of a page: %0d idle cycles (specification %0d)",
             cycle, page_gap_max, SPEC_PAGE_GAP);
    end_case($sformatf("%0d codewords, largest gap %0d cycles", cws_checked, page_gap_max));
  endtask

  // Random sectors and rows under host and channel backpressure
  task automatic case_backpressure(input string name, input int pages, input int host_gap,
                                   input int chan_stall);
    begin_case(name, host_gap, chan_stall);
    repeat (pages) post_good_page();
    drain(pages);
    end_case($sformatf("%0d codewords", cws_checked));
  endtask

  // Short and long sectors mixed with good ones
  task automatic case_misframed();
    begin_case("misframed", 20, 25);
    repeat (4) post_mixed_page(50);
    drain(4);
    end_case($sformatf("%0d codewords, %0d host errors", cws_checked, host_errs_seen));
  endtask

  // Every sector of a page misframed, the last one long
  task automatic case_all_bad();
    int kinds[PAGE_CWS];
    int lengths[PAGE_CWS];
    begin_case("all_bad", 0, 0);
    for (int cw = 0; cw < PAGE_CWS; cw++) begin
      kinds[cw]   = (cw % 2 == 0) ? KIND_SHORT : KIND_LONG;
      lengths[cw] = (cw % 2 == 0) ? 1 + 37 * cw : BEATS + cw;
    end
    kinds[PAGE_CWS-1]   = KIND_LONG;
    lengths[PAGE_CWS-1] = BEATS + 5;
    post_page(kinds, lengths);
    post_good_page();
    drain(2);
    end_case($sformatf("%0d codewords, %0d host errors", cws_checked, host_errs_seen));
  endtask

  // Reset in the middle of a page, then a page offered in the first cycle
  // after reset together with its first host beat
  task automatic case_reset();
    int cut;
    begin_case("reset", 10, 10);
    post_good_page();
    post_good_page();
    cut = $urandom_range(3000, 12000);
    repeat (cut) @(posedge clk);
    if (cws_checked == 0 && got_count == 0) fail_check("no channel traffic when reset came");
    apply_reset(3);

    // Ports closed while reset was low
    if (s_host_tready || m_wr_tvalid || enc_rrs_ready || enc_rrs_done_valid) begin
      fail_check("port open right after reset");
    end
    pages_done = 0;
    post_good_page();
    @(posedge clk);
    #1;
    if (!rrs_enc_valid || !s_host_tvalid) fail_check("no access in the first cycle after reset");
    drain(1);
    end_case($sformatf("reset after %0d cycles, then %0d codewords", cut, cws_checked));
  endtask

  // Reset falls before the first clock edge so that the asynchronous reset takes effect
  initial begin
    int unsigned seed;
    string code_path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("code=%s", code_path)) code_path = "rtl/include/tkn_code.vh";
    process::self().srandom(seed);
    #1 rst_n = 1'b0;
    if (tkn_model_init(code_path) != 0) begin
      $display("FAIL model: cannot load the code from %s", code_path);
      $display("0 passed, 1 failed");
      $fatal(1, "tb_enc: model init failed");
    end
    clear_traffic();
    pages_posted = 0;
    repeat (4) @(negedge clk);

    // Ports stay closed while reset is held
    if (s_host_tready || m_wr_tvalid || enc_rrs_ready || enc_rrs_done_valid || enc_reg_host_err) begin
      failed++;
      $display("ERROR ports open in reset");
    end
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case_gap();
    case_backpressure("host_backpressure", 3, 60, 0);
    case_backpressure("channel_backpressure", 3, 0, 40);
    case_backpressure("both_backpressure", 4, 30, 30);
    case_misframed();
    case_all_bad();
    case_reset();
    case_backpressure("after_reset", 2, 20, 20);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit_enc: %0d cases failed", failed);
    $finish;
  end

endmodule
