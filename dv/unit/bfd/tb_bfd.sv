// Bit-flipping decoder unit testbench

module tb_bfd;

  `include "tkn_defs.vh"
  `include "tkn_code.vh"
  `include "tkn_model_dpi.svh"

  localparam int LANES = TKN_CODE_MAX_COL_DEG;
  localparam int ROW_W = TKN_CODE_ROW_W;
  localparam int WEIGHT_W = TKN_CODE_WEIGHT_W;
  localparam int WORDS = 1160;
  localparam int SECTOR_BYTES = 2080;
  localparam int THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;
  localparam int CYCLE_SLACK = 32;
  localparam int MODEL_CLEAN = 1;
  localparam int MODEL_BF_OK = 2;
  localparam int MODEL_BF_FAIL = 3;
  localparam int SEARCH_LIMIT = 4000;

  typedef bit [TKN_Z-1:0] block_t;
  typedef bit [THR_TABLE_W-1:0] thr_table_t;

  // One codeword with the model's outcome
  class job_t;
    static int col_weight[TKN_COLS];
    static int col_row[TKN_COLS][LANES];
    static int col_shift[TKN_COLS][LANES];
    static int row_last_shift[TKN_ROWS];
    static shortint unsigned keystream[WORDS];

    string name;
    bit copy;
    block_t rx[TKN_COLS];
    block_t expect_dec[TKN_COLS];
    int expect_kind;
    int expect_iters;
    int expect_corr;
    int weight;
    bit [TKN_SYN_BITS-1:0] framed;

    // Read the code from the generated include
    static function void load_tables();
      for (int j = 0; j < TKN_COLS; j++) begin
        col_weight[j] = int'(TKN_CODE_COL_WEIGHT[WEIGHT_W*j+:WEIGHT_W]);
        for (int e = 0; e < LANES; e++) begin
          col_row[j][e]   = int'(TKN_CODE_COL_ROWS[ROW_W*(LANES*j+e)+:ROW_W]);
          col_shift[j][e] = int'(TKN_CODE_COL_SHIFTS[TKN_SHIFT_W*(LANES*j+e)+:TKN_SHIFT_W]);
        end
      end
      for (int w = 0; w < WORDS; w++) keystream[w] = 16'(tkn_model_scrambler_word(0, 0, w));
      for (int i = 0; i < TKN_ROWS; i++) row_last_shift[i] = -1;
      for (int j = 0; j < TKN_COLS; j++) begin
        for (int e = 0; e < col_weight[j]; e++) row_last_shift[col_row[j][e]] = col_shift[j][e];
      end
    endfunction

    // out[k] = in[(k + amount) mod 128]
    static function block_t rotate(block_t value, int amount);
      int turn;
      turn = ((amount % TKN_Z) + TKN_Z) % TKN_Z;
      if (turn == 0) return value;
      return (value >> turn) | (value << (TKN_Z - turn));
    endfunction

    // Syndrome with every row in the frame of its last column
    function void frame_syndrome();
      framed = '0;
      for (int j = 0; j < TKN_COLS; j++) begin
        for (int e = 0; e < col_weight[j]; e++) begin
          int i;
          i = col_row[j][e];
          framed[TKN_Z*i+:TKN_Z] ^= rotate(rx[j], col_shift[j][e] - row_last_shift[i]);
        end
      end
    endfunction

    // Encode a random sector as codeword 0 of row 0 and descramble it
    function void encode(int unsigned seed);
      byte unsigned sector[SECTOR_BYTES];
      shortint unsigned words[WORDS];
      tkn_model_make_sector(seed, sector);
      tkn_model_encode(sector, 0, 0, words);
      for (int w = 0; w < WORDS; w++) words[w] ^= keystream[w];
      for (int j = 0; j < TKN_COLS; j++) begin
        for (int t = 0; t < 8; t++) rx[j][16*t+:16] = words[8*j+t];
      end
    endfunction

    // Flip bits at random with the given error rate
    function void add_noise(int unsigned seed, real rber);
      shortint unsigned words[WORDS];
      for (int w = 0; w < WORDS; w++) words[w] = 16'h0000;
      void'(tkn_model_bsc(seed, rber, words));
      for (int j = 0; j < TKN_COLS; j++) begin
        for (int t = 0; t < 8; t++) rx[j][16*t+:16] ^= words[8*j+t];
      end
    endfunction

    // Ask the model for the expected outcome
    function void predict();
      int info[8];
      block_t received[TKN_COLS];
      block_t decided[TKN_COLS];
      received = rx;
      void'(tkn_model_bf_blocks(received, decided, info));
      expect_dec = decided;
      expect_kind = info[0];
      expect_iters = info[2];
      expect_corr = info[3];
      weight = info[5];
      frame_syndrome();
    endfunction

    // Random codeword at an error rate, with a non-zero syndrome
    function void random_errors(string label, real rber, bit copy_start);
      int unsigned seed;
      do begin
        seed = $urandom;
        encode(seed);
        add_noise(seed ^ 32'h5A5A_0000, rber);
        predict();
      end while (expect_kind == MODEL_CLEAN);
      name = label;
      copy = copy_start;
    endfunction

    // Codeword with errors at the given bit positions
    function void placed_errors(string label, int positions[$], bit copy_start);
      encode($urandom);
      foreach (positions[n]) rx[positions[n]/TKN_Z][positions[n]%TKN_Z] ^= 1'b1;
      predict();
      name = label;
      copy = copy_start;
    endfunction

    // Search for a codeword with a given model outcome
    function bit search(string label, real rber, int want_kind, int want_iters, bit copy_start);
      for (int attempt = 0; attempt < SEARCH_LIMIT; attempt++) begin
        random_errors(label, rber, copy_start);
        if (expect_kind == want_kind && (want_iters == 0 || expect_iters == want_iters))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Mirror a threshold table into the model
    static function void model_thresholds(thr_table_t table_bits);
      for (int e = 0; e < TKN_THR_ENTRIES; e++) begin
        bit [TKN_THR_ENTRY_W-1:0] entry;
        entry = table_bits[TKN_THR_ENTRY_W*e+:TKN_THR_ENTRY_W];
        tkn_model_set_reg(int'(TKN_R_BF_THR) + 4 * e, int'({
                          11'd0,
                          entry[TKN_WEIGHT_W+TKN_THR_W],
                          1'b0,
                          entry[TKN_WEIGHT_W+:TKN_THR_W],
                          5'd0,
                          entry[TKN_WEIGHT_W-1:0]
                          }));
      end
    endfunction
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Decoder ports
  logic start;
  logic copy;
  logic [TKN_WEIGHT_W-1:0] start_weight;
  logic [TKN_SYN_BITS-1:0] syn_source;
  wire [THR_TABLE_W-1:0] bf_thr;
  logic thr_wr_en = 1'b0;
  logic [2:0] thr_wr_idx = '0;
  logic [TKN_THR_ENTRY_W-1:0] thr_wr_data = '0;
  wire busy;
  wire rx_rd_en;
  wire [TKN_COL_W-1:0] rx_rd_col;
  logic [TKN_Z-1:0] rx_rd_data;
  wire dec_rd_en;
  wire [TKN_COL_W-1:0] dec_rd_col;
  logic [TKN_Z-1:0] dec_rd_data;
  wire dec_wr_en;
  wire [TKN_COL_W-1:0] dec_wr_col;
  wire [TKN_Z-1:0] dec_wr_data;
  wire done;
  wire done_ok;
  wire [TKN_ITER_W-1:0] done_iters;
  wire [TKN_CORR_W-1:0] done_corr;

  // The decoder's copy of the threshold table, written as tkn_reg passes
  // each APB write on
  tkn_bfd_thr u_thr (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_bf_thr_wr_en  (thr_wr_en),
      .reg_bf_thr_wr_idx (thr_wr_idx),
      .reg_bf_thr_wr_data(thr_wr_data),
      .bfd_thr_table     (bf_thr)
  );

  tkn_bfd u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_bfd_start      (start),
      .cbm_bfd_copy       (copy),
      .cbm_bfd_weight     (start_weight),
      .ing_bfd_syn        (syn_source),
      .reg_bf_thr         (bf_thr),
      .bfd_busy           (busy),
      .bfd_cbm_rx_rd_en   (rx_rd_en),
      .bfd_cbm_rx_rd_col  (rx_rd_col),
      .cbm_bfd_rx_rd_data (rx_rd_data),
      .bfd_cbm_dec_rd_en  (dec_rd_en),
      .bfd_cbm_dec_rd_col (dec_rd_col),
      .cbm_bfd_dec_rd_data(dec_rd_data),
      .bfd_cbm_dec_wr_en  (dec_wr_en),
      .bfd_cbm_dec_wr_col (dec_wr_col),
      .bfd_cbm_dec_wr_data(dec_wr_data),
      .bfd_cbm_done       (done),
      .bfd_cbm_done_ok    (done_ok),
      .bfd_cbm_done_iters (done_iters),
      .bfd_cbm_done_corr  (done_corr)
  );

  // Two pairs of slots, so that the next codeword can wait while one decodes
  logic bank;
  wire [TKN_Z-1:0] rx_ram_data[2];
  wire [TKN_Z-1:0] dec_ram_data[2];

  tkn_ram_1r1w #(
      .DEPTH(TKN_COLS),
      .WIDTH(TKN_Z)
  ) u_rx0 (
      .clk    (clk),
      .wr_en  (1'b0),
      .wr_addr(8'd0),
      .wr_data({TKN_Z{1'b0}}),
      .rd_en  (rx_rd_en && !bank),
      .rd_addr(rx_rd_col),
      .rd_data(rx_ram_data[0])
  );

  tkn_ram_1r1w #(
      .DEPTH(TKN_COLS),
      .WIDTH(TKN_Z)
  ) u_rx1 (
      .clk    (clk),
      .wr_en  (1'b0),
      .wr_addr(8'd0),
      .wr_data({TKN_Z{1'b0}}),
      .rd_en  (rx_rd_en && bank),
      .rd_addr(rx_rd_col),
      .rd_data(rx_ram_data[1])
  );

  tkn_ram_1r1w #(
      .DEPTH(TKN_COLS),
      .WIDTH(TKN_Z)
  ) u_dec0 (
      .clk    (clk),
      .wr_en  (dec_wr_en && !bank),
      .wr_addr(dec_wr_col),
      .wr_data(dec_wr_data),
      .rd_en  (dec_rd_en && !bank),
      .rd_addr(dec_rd_col),
      .rd_data(dec_ram_data[0])
  );

  tkn_ram_1r1w #(
      .DEPTH(TKN_COLS),
      .WIDTH(TKN_Z)
  ) u_dec1 (
      .clk    (clk),
      .wr_en  (dec_wr_en && bank),
      .wr_addr(dec_wr_col),
      .wr_data(dec_wr_data),
      .rd_en  (dec_rd_en && bank),
      .rd_addr(dec_rd_col),
      .rd_data(dec_ram_data[1])
  );

  // Register the slot outputs as the buffer manager does
  always @(posedge clk) begin
    rx_rd_data  <= rx_ram_data[bank];
    dec_rd_data <= dec_ram_data[bank];
  end

  // Results
  int passed = 0;
  int failed = 0;
  int decodes = 0;
  int total_cycles = 0;
  int total_iters = 0;
  int most_overhead[2] = '{0, 0};
  int cycle = 0;
  int start_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Capture the syndrome that a recompute pass leaves, in the decoder's own
  // frames, when its last column selects the first threshold
  logic [TKN_SYN_BITS-1:0] recomputed_syn;
  logic recomputed;

  always @(posedge clk) begin
    if (start) begin
      recomputed <= 1'b0;
    end else if (u_dut.bfd_select_s8 && !u_dut.bfd_vote_s8) begin
      recomputed <= 1'b1;
      recomputed_syn <= u_dut.u_loop.bfd_syn_q;
    end
  end

  function automatic void check(string what, bit ok, string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", what, detail);
    end
  endfunction

  // Write the table one entry per cycle, in a shuffled order, and check the copy
  task automatic set_thresholds(thr_table_t table_bits);
    int order[TKN_THR_ENTRIES];
    foreach (order[e]) order[e] = e;
    order.shuffle();
    foreach (order[e]) begin
      @(negedge clk);
      thr_wr_en   = 1'b1;
      thr_wr_idx  = 3'(order[e]);
      thr_wr_data = table_bits[TKN_THR_ENTRY_W*order[e]+:TKN_THR_ENTRY_W];
    end
    @(negedge clk);
    thr_wr_en = 1'b0;
    check("threshold copy written", bf_thr == table_bits,
          $sformatf("copy %h, written %h", bf_thr, table_bits));
    job_t::model_thresholds(table_bits);
  endtask

  function automatic thr_table_t reset_thresholds();
    thr_table_t table_bits;
    for (int e = 0; e < TKN_THR_ENTRIES; e++) begin
      bit [31:0] value;
      value = (e == 0) ? TKN_BF_THR0_RESET : (e == 1) ? TKN_BF_THR1_RESET : TKN_BF_THRN_RESET;
      table_bits[TKN_THR_ENTRY_W*e+:TKN_THR_ENTRY_W] = {value[20], value[18:16], value[10:0]};
    end
    return table_bits;
  endfunction

  // Fill a slot pair: the received word, and stale data in the decision slot
  function automatic void load_slots(job_t job, bit slot);
    for (int j = 0; j < TKN_COLS; j++) begin
      block_t stale;
      stale = {$urandom, $urandom, $urandom, $urandom};
      if (slot) begin
        u_rx1.ram_storage[j]  = job.rx[j];
        u_dec1.ram_storage[j] = stale;
      end else begin
        u_rx0.ram_storage[j]  = job.rx[j];
        u_dec0.ram_storage[j] = stale;
      end
    end
  endfunction

  // Compare one finished decode with the model
  function automatic void check_job(job_t job, bit slot, int cycles);
    int wrong_cols;
    int first_wrong;
    int limit;
    bit expect_ok;
    wrong_cols  = 0;
    first_wrong = -1;
    for (int j = 0; j < TKN_COLS; j++) begin
      block_t got;
      got = slot ? u_dec1.ram_storage[j] : u_dec0.ram_storage[j];
      if (got != job.expect_dec[j]) begin
        wrong_cols++;
        if (first_wrong < 0) first_wrong = j;
      end
    end
    expect_ok = job.expect_kind == MODEL_BF_OK;
    limit = TKN_COLS * (job.expect_iters + (job.copy ? 0 : 1)) + CYCLE_SLACK;
    if (cycles - limit + CYCLE_SLACK > most_overhead[job.copy]) begin
      most_overhead[job.copy] = cycles - limit + CYCLE_SLACK;
    end
    decodes++;
    total_cycles += cycles;
    total_iters += job.expect_iters;
    check($sformatf("%s outcome", job.name),
          done_ok == expect_ok && int'(done_iters) == job.expect_iters &&
              int'(done_corr) == job.expect_corr,
          $sformatf(
          "ok %0d iters %0d corr %0d, model ok %0d iters %0d corr %0d",
          done_ok,
          done_iters,
          done_corr,
          expect_ok,
          job.expect_iters,
          job.expect_corr
          ));
    check($sformatf("%s decision", job.name), wrong_cols == 0, $sformatf(
          "%0d columns differ from the model, first %0d", wrong_cols, first_wrong));
    check($sformatf("%s cycles", job.name), cycles <= limit, $sformatf(
          "%0d cycles, bound %0d", cycles, limit));
    if (!job.copy) begin
      check($sformatf("%s recomputed syndrome", job.name),
            recomputed && recomputed_syn == job.framed, $sformatf(
            "pass seen %0d, %0d bits differ from the framed syndrome",
            recomputed,
            $countones(
                recomputed_syn ^ job.framed
            )
            ));
    end
  endfunction

  function automatic void check_weight(job_t job);
    check($sformatf("%s framed syndrome", job.name), $countones(job.framed) == job.weight,
          $sformatf("testbench weight %0d, model %0d", $countones(job.framed), job.weight));
  endfunction

  // Drive one start. The copy flag and the weight change right after it, and
  // the syndrome source one cycle later, as ingest holds it.
  task automatic start_job(job_t job, bit slot);
    bank <= slot;
    start <= 1'b1;
    copy <= job.copy;
    start_weight <= job.copy ? job.weight[TKN_WEIGHT_W-1:0] : TKN_WEIGHT_W'($urandom);
    syn_source <= job.copy ? job.framed : {60{$urandom}};
    start_cycle = cycle;
    @(posedge clk);
    start <= 1'b0;
    copy <= 1'b0;
    start_weight <= TKN_WEIGHT_W'($urandom);
    @(posedge clk);
    syn_source <= {60{$urandom}};
  endtask

  task automatic wait_done(output int cycles);
    @(posedge clk);
    while (!done) @(posedge clk);
    cycles = cycle - start_cycle;
  endtask

  // Run jobs, each started in the cycle after the previous done unless a gap is drawn
  task automatic run_jobs(job_t jobs[$], int gap_max);
    bit slot;
    int cycles;
    slot = 1'b0;
    if (jobs.size() == 0) return;
    load_slots(jobs[0], slot);
    @(posedge clk);
    for (int n = 0; n < jobs.size(); n++) begin
      start_job(jobs[n], slot);
      if (n + 1 < jobs.size()) load_slots(jobs[n+1], !slot);
      wait_done(cycles);
      check_job(jobs[n], slot, cycles);
      slot = !slot;
      if (gap_max > 0) repeat ($urandom_range(gap_max, 0)) @(posedge clk);
    end
  endtask

  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    start <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Queue a searched codeword, or count the search as failed
  task automatic push_search(ref job_t jobs[$], input string label, input real rber,
                             input int want_kind, input int want_iters, input bit copy_start);
    job_t job;
    bit   found;
    job   = new();
    found = job.search(label, rber, want_kind, want_iters, copy_start);
    check($sformatf("%s search", label), found, "no codeword found");
    if (found) jobs.push_back(job);
  endtask

  initial begin
    job_t jobs[$];
    job_t job;
    real rbers[5];
    int rng_seed;
    int random_count;
    string code_path;
    int status;
    int cycles;

    rbers = '{1.0e-4, 3.0e-4, 1.0e-3, 2.0e-3, 3.0e-3};
    rng_seed = 1;
    random_count = 24;
    code_path = "rtl/include/tkn_code.vh";
    void'($value$plusargs("seed=%d", rng_seed));
    void'($value$plusargs("count=%d", random_count));
    void'($value$plusargs("code=%s", code_path));
    process::self().srandom(rng_seed);

    $display("[unit_bfd] seed %0d, %0d random codewords per error rate", rng_seed, random_count);
    status = tkn_model_init(code_path);
    if (status != 0) begin
      $display("FAIL model: cannot load the code from %s (%0d)", code_path, status);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    job_t::load_tables();

    bank = 1'b0;
    start = 1'b0;
    copy = 1'b0;
    start_weight = '0;
    syn_source = '0;
    job_t::model_thresholds(reset_thresholds());
    reset_block(4);
    check("threshold copy after reset", bf_thr == reset_thresholds(),
          $sformatf("copy %h, reset values %h", bf_thr, reset_thresholds()));

    // Single errors
    $display("[unit_bfd] single errors");
    jobs.delete();
    job = new();
    job.placed_errors("single copy", '{5}, 1'b1);
    jobs.push_back(job);
    job = new();
    job.placed_errors("single recompute", '{128 * 77 + 100}, 1'b0);
    jobs.push_back(job);
    job = new();
    job.placed_errors("single parity", '{128 * 140 + 3}, 1'b1);
    jobs.push_back(job);
    foreach (jobs[n]) check_weight(jobs[n]);
    run_jobs(jobs, 0);

    // Errors that clear early in iteration 1 over a stale decision slot
    $display("[unit_bfd] early clear in iteration 1");
    jobs.delete();
    job = new();
    job.placed_errors("early clear copy", '{128 * 1 + 9, 128 * 2 + 64, 128 * 4 + 127}, 1'b1);
    check("early clear scenario", job.expect_kind == MODEL_BF_OK && job.expect_iters == 1,
          $sformatf("model kind %0d iters %0d", job.expect_kind, job.expect_iters));
    jobs.push_back(job);
    job = new();
    job.placed_errors("early clear recompute", '{128 * 0 + 1, 128 * 3 + 30}, 1'b0);
    jobs.push_back(job);
    run_jobs(jobs, 0);

    // Random codewords, back to back and with gaps
    foreach (rbers[r]) begin
      $display("[unit_bfd] random codewords at RBER %0.1e", rbers[r]);
      jobs.delete();
      for (int n = 0; n < random_count; n++) begin
        job = new();
        job.random_errors($sformatf("rber %0.1e #%0d", rbers[r], n), rbers[r], 1'($urandom));
        check_weight(job);
        jobs.push_back(job);
      end
      run_jobs(jobs, (r % 2 == 1) ? 0 : 6);
    end

    // Slow and failing codewords
    $display("[unit_bfd] eight iterations and failure");
    jobs.delete();
    push_search(jobs, "eight iterations copy", 4.0e-3, MODEL_BF_OK, 8, 1'b1);
    push_search(jobs, "eight iterations recompute", 4.0e-3, MODEL_BF_OK, 8, 1'b0);
    push_search(jobs, "failure copy", 1.2e-2, MODEL_BF_FAIL, 0, 1'b1);
    push_search(jobs, "failure recompute", 1.2e-2, MODEL_BF_FAIL, 0, 1'b0);
    run_jobs(jobs, 0);

    // Threshold tables changed between codewords
    $display("[unit_bfd] threshold table changes");
    for (int n = 0; n < 12; n++) begin
      thr_table_t table_bits;
      for (int e = 0; e < TKN_THR_ENTRIES; e++) begin
        table_bits[TKN_THR_ENTRY_W*e+:TKN_THR_ENTRY_W] = {
          1'($urandom), 3'($urandom_range(6, 2)), 11'($urandom_range(400, 0))
        };
      end
      set_thresholds(table_bits);
      jobs.delete();
      job = new();
      job.random_errors($sformatf("thresholds #%0d", n), 2.0e-3, 1'($urandom));
      jobs.push_back(job);
      run_jobs(jobs, 0);
    end
    set_thresholds(reset_thresholds());

    // Reset in the middle of a decode, then a start in the first cycle after it
    $display("[unit_bfd] reset during a decode");
    job = new();
    job.random_errors("interrupted", 3.0e-3, 1'b1);
    load_slots(job, 1'b0);
    @(posedge clk);
    start_job(job, 1'b0);
    repeat ($urandom_range(300, 20)) @(posedge clk);
    reset_block(3);
    check("threshold copy after a reset in a decode", bf_thr == reset_thresholds(),
          $sformatf("copy %h, reset values %h", bf_thr, reset_thresholds()));
    job = new();
    job.random_errors("after reset", 1.0e-3, 1'b1);
    load_slots(job, 1'b1);
    start_job(job, 1'b1);
    wait_done(cycles);
    check_job(job, 1'b1, cycles);

    $display("[unit_bfd] %0d decodes, %0d iterations, %0.1f cycles per decode", decodes,
             total_iters, real'(total_cycles) / real'(decodes));
    $display(
        "[unit_bfd] cycles beyond 145 per pass: at most %0d after a copy start, %0d after a recompute start (bound %0d)",
        most_overhead[1], most_overhead[0], CYCLE_SLACK);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd200_000_000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
