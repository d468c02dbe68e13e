// Layered decoder unit testbench

module tb_lsd;

  `include "tkn_defs.vh"
  `include "tkn_code.vh"
  `include "tkn_model_dpi.svh"

  localparam int N = TKN_CW_BITS;
  localparam int WORDS = TKN_CW_BEATS;
  localparam int SECTOR_BYTES = 2080;
  localparam int COLS = TKN_COLS;
  localparam int MAX_ITERS = TKN_LSD_MAX_ITERS;
  localparam int ITER_LIMIT = TKN_LSD_ITER_CYCLES_MAX;
  localparam int LLR_LIMIT = 7;
  localparam int APP_LIMIT = 63;
  localparam int SEARCH_LIMIT = 400;
  localparam int SOFT_PAIRS = 3;

  // Cycles from start to done beyond the iterations: pipeline fill and drain
  localparam int DECODE_SLACK = 64;

  typedef bit [TKN_APP_ROW_W-1:0] app_word_t;
  typedef bit [TKN_Z-1:0] block_t;

  // One decode with the model's outcome
  class case_t;
    static shortint unsigned keystream[WORDS];

    string name;
    bit codeword[N];
    byte llr[N];
    block_t expect_dec[COLS];
    byte expect_app[N];
    int expect_ok;
    int expect_iters;
    int expect_layers;
    int expect_weight;
    int expect_check;

    static function void load_keystream();
      for (int w = 0; w < WORDS; w++) keystream[w] = 16'(tkn_model_scrambler_word(0, 0, w));
    endfunction

    static function real gauss();
      real u1;
      real u2;
      u1 = (real'($urandom) + 1.0) / 4294967297.0;
      u2 = (real'($urandom) + 1.0) / 4294967297.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    // Encode a random sector as codeword 0 of row 0 and descramble it
    function void encode(int unsigned seed);
      byte unsigned sector[SECTOR_BYTES];
      shortint unsigned words[WORDS];
      tkn_model_make_sector(seed, sector);
      tkn_model_encode(sector, 0, 0, words);
      for (int w = 0; w < WORDS; w++) words[w] ^= keystream[w];
      for (int n = 0; n < N; n++) codeword[n] = words[n/16][n%16];
    endfunction

    // BPSK over Gaussian noise, scaled, rounded and clipped to the input range
    function void awgn(real sigma, real gain, int limit);
      for (int n = 0; n < N; n++) begin
        real y;
        int  v;
        y = (codeword[n] ? -1.0 : 1.0) + sigma * gauss();
        y = y * gain;
        v = $rtoi(y + (y >= 0.0 ? 0.5 : -0.5));
        if (v > limit) v = limit;
        if (v < -limit) v = -limit;
        llr[n] = 8'(v);
      end
    endfunction

    // Make the soft reads that give these bins, then merge and convert them
    // through the model's builder. Pair k disagrees with h below level k.
    function void from_bins(byte unsigned bin_values[N], int unsigned table_word);
      block_t cols[COLS];
      tkn_model_sfb_start();
      for (int pair = 0; pair <= SOFT_PAIRS; pair++) begin
        for (int n = 0; n < N; n++) begin
          bit low;
          low = pair > 0 && int'(bin_values[n][1:0]) < pair;
          cols[n/TKN_Z][n%TKN_Z] = codeword[n] ^ bin_values[n][2] ^ low;
        end
        tkn_model_sfb_read(pair, cols, 1);
      end
      tkn_model_sfb_llr(table_word, llr);
    endfunction

    // Ask the model for the decode and its final APP values
    function void predict();
      int info[8];
      block_t dec[COLS];
      byte app[N];
      void'(tkn_model_lms_decode(llr, dec, info));
      tkn_model_lms_app(app);
      expect_dec = dec;
      expect_app = app;
      expect_ok = info[0];
      expect_iters = info[1];
      expect_layers = info[2];
      expect_weight = info[3];
      expect_check = info[4];
    endfunction

    function void random_case(string label, real sigma, real gain, int limit);
      name = label;
      encode($urandom);
      awgn(sigma, gain, limit);
      predict();
    endfunction

    // Pack one column of APP values as the memory holds them
    function app_word_t column(int j);
      app_word_t word;
      for (int k = 0; k < TKN_Z; k++) word[TKN_APP_W*k+:TKN_APP_W] = llr[TKN_Z*j+k][TKN_APP_W-1:0];
      return word;
    endfunction

    function app_word_t expect_column(int j);
      app_word_t word;
      for (int k = 0; k < TKN_Z; k++) begin
        word[TKN_APP_W*k+:TKN_APP_W] = expect_app[TKN_Z*j+k][TKN_APP_W-1:0];
      end
      return word;
    endfunction
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Ports
  logic [TKN_SWS_W-1:0] owner;
  logic start;
  wire done;
  wire done_ok;
  wire [TKN_ITER_W-1:0] done_iters;
  logic sfb_rd_en;
  logic [TKN_COL_W-1:0] sfb_rd_col;
  wire [TKN_APP_ROW_W-1:0] sfb_rd_data;
  logic sfb_wr_en;
  logic [TKN_COL_W-1:0] sfb_wr_col;
  logic [TKN_APP_ROW_W-1:0] sfb_wr_data;
  logic cbm_rd_en;
  logic [TKN_COL_W-1:0] cbm_rd_col;
  wire [TKN_Z-1:0] cbm_rd_sign;

  tkn_lsd u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_sws_owner      (owner),
      .cbm_lsd_start      (start),
      .lsd_cbm_done       (done),
      .lsd_cbm_done_ok    (done_ok),
      .lsd_cbm_done_iters (done_iters),
      .sfb_lsd_app_rd_en  (sfb_rd_en),
      .sfb_lsd_app_rd_col (sfb_rd_col),
      .lsd_sfb_app_rd_data(sfb_rd_data),
      .sfb_lsd_app_wr_en  (sfb_wr_en),
      .sfb_lsd_app_wr_col (sfb_wr_col),
      .sfb_lsd_app_wr_data(sfb_wr_data),
      .cbm_lsd_rd_en      (cbm_rd_en),
      .cbm_lsd_rd_col     (cbm_rd_col),
      .lsd_cbm_rd_sign    (cbm_rd_sign)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int decodes = 0;
  int total_iters = 0;
  int check_pass_ok = 0;
  int check_pass_fail = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(string what, bit ok, string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", what, detail);
    end
  endfunction

  // What the APP memory holds, column by column, as far as the testbench knows
  app_word_t shadow[COLS];
  bit shadow_known[COLS];
  int port_reads = 0;
  int port_mismatches = 0;

  // Read monitors: expected data is taken when the read is made, before a
  // write of the same cycle, and compared two cycles later
  bit sfb_pipe_valid[2];
  bit [TKN_COL_W-1:0] sfb_pipe_col[2];
  app_word_t sfb_pipe_expect[2];
  bit sfb_pipe_known[2];
  bit cbm_pipe_valid[2];
  bit [TKN_COL_W-1:0] cbm_pipe_col[2];
  block_t cbm_pipe_expect[2];
  bit cbm_pipe_known[2];
  app_word_t captured_app[COLS];
  block_t captured_sign[COLS];

  function automatic block_t signs_of(app_word_t word);
    block_t signs;
    for (int k = 0; k < TKN_Z; k++) signs[k] = word[TKN_APP_W*k+TKN_APP_W-1];
    return signs;
  endfunction

  always @(posedge clk) begin
    bit build;
    build = (owner == TKN_SWS_BUILD) || (owner == TKN_SWS_READBACK);

    // Compare reads made two cycles ago
    if (sfb_pipe_valid[1]) begin
      captured_app[sfb_pipe_col[1]] = sfb_rd_data;
      if (sfb_pipe_known[1]) begin
        port_reads++;
        if (sfb_rd_data != sfb_pipe_expect[1]) begin
          port_mismatches++;
          if (port_mismatches <= 8) begin
            $display("FAIL builder read of column %0d: data differs from what was written",
                     sfb_pipe_col[1]);
          end
        end
      end
    end
    if (cbm_pipe_valid[1]) begin
      captured_sign[cbm_pipe_col[1]] = cbm_rd_sign;
      if (cbm_pipe_known[1]) begin
        port_reads++;
        if (cbm_rd_sign != cbm_pipe_expect[1]) begin
          port_mismatches++;
          if (port_mismatches <= 8) begin
            $display("FAIL output read of column %0d: signs differ", cbm_pipe_col[1]);
          end
        end
      end
    end

    // Advance the read pipes
    sfb_pipe_valid[1] <= sfb_pipe_valid[0];
    sfb_pipe_col[1] <= sfb_pipe_col[0];
    sfb_pipe_expect[1] <= sfb_pipe_expect[0];
    sfb_pipe_known[1] <= sfb_pipe_known[0];
    cbm_pipe_valid[1] <= cbm_pipe_valid[0];
    cbm_pipe_col[1] <= cbm_pipe_col[0];
    cbm_pipe_expect[1] <= cbm_pipe_expect[0];
    cbm_pipe_known[1] <= cbm_pipe_known[0];
    sfb_pipe_valid[0] <= rst_n && build && sfb_rd_en;
    sfb_pipe_col[0] <= sfb_rd_col;
    sfb_pipe_expect[0] <= shadow[sfb_rd_col];
    sfb_pipe_known[0] <= shadow_known[sfb_rd_col];
    cbm_pipe_valid[0] <= rst_n && owner == TKN_SWS_OUTPUT && cbm_rd_en;
    cbm_pipe_col[0] <= cbm_rd_col;
    cbm_pipe_expect[0] <= signs_of(shadow[cbm_rd_col]);
    cbm_pipe_known[0] <= shadow_known[cbm_rd_col];

    // Builder writes change the memory
    if (rst_n && build && sfb_wr_en) begin
      shadow[sfb_wr_col] = sfb_wr_data;
      shadow_known[sfb_wr_col] = 1'b1;
    end
  end

  // Iteration timing seen at the read port of the APP memory
  int iter_cycles[$];
  int iter_stalls[$];
  int iter_waits[$];
  int iter_start = -1;
  int iter_stall_count = 0;
  int iter_wait_count = 0;
  int total_waits = 0;
  bit went_check = 1'b0;

  // Layers processed up to the stop, counted as the model counts them
  int stop_layers = 0;

  // Entry to the check pass after the last iteration
  bit entered_check = 1'b0;

  always @(posedge clk) begin
    if (start) entered_check <= 1'b0;
    else if (rst_n && u_dut.u_ctrl.lsd_enter_check) entered_check <= 1'b1;
  end

  always @(posedge clk) begin
    if (start) begin
      stop_layers <= 0;
    end else if (rst_n && u_dut.u_ctrl.lsd_success) begin
      stop_layers <= TKN_CODE_ROWS * (int'(u_dut.u_ctrl.lsd_wr_iter_s3) - 1) +
          int'(u_dut.u_ctrl.lsd_wr_layer_s3_q) + 1;
    end else if (rst_n && u_dut.u_ctrl.lsd_enter_check) begin
      stop_layers <= TKN_CODE_ROWS * MAX_ITERS;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      iter_cycles.delete();
      iter_stalls.delete();
      iter_waits.delete();
      iter_start = -1;
      went_check = 1'b0;
    end else if (rst_n) begin
      if (u_dut.u_ctrl.lsd_reading && u_dut.u_ctrl.lsd_rd_valid_s0 && !u_dut.u_ctrl.lsd_rd_issue) begin
        iter_stall_count++;
        if (u_dut.u_ctrl.lsd_stall_wait) begin
          iter_wait_count++;
          total_waits++;
        end
      end
      if (u_dut.u_ctrl.lsd_rd_issue && (u_dut.u_ctrl.lsd_rd_check_q ?
          !went_check : u_dut.u_ctrl.lsd_rd_edge_q == '0)) begin
        if (iter_start >= 0) begin
          iter_cycles.push_back(cycle - iter_start);
          iter_stalls.push_back(iter_stall_count);
          iter_waits.push_back(iter_wait_count);
        end
        iter_start = cycle;
        iter_stall_count = 0;
        iter_wait_count = 0;
        if (u_dut.u_ctrl.lsd_rd_check_q) went_check = 1'b1;
      end
    end
  end

  // Drivers
  task automatic idle_ports();
    sfb_rd_en <= 1'b0;
    sfb_wr_en <= 1'b0;
    cbm_rd_en <= 1'b0;
  endtask

  task automatic set_owner(logic [TKN_SWS_W-1:0] value);
    @(posedge clk);
    owner <= value;
    idle_ports();
  endtask

  // Load the initial APP values through the builder port, with idle gaps
  task automatic load_case(case_t c, bit gaps);
    for (int j = 0; j < COLS; j++) begin
      @(posedge clk);
      owner       <= TKN_SWS_BUILD;
      sfb_rd_en   <= 1'b0;
      sfb_wr_en   <= 1'b1;
      sfb_wr_col  <= TKN_COL_W'(j);
      sfb_wr_data <= c.column(j);
      if (gaps && $urandom_range(3, 0) == 0) begin
        @(posedge clk);
        sfb_wr_en <= 1'b0;
      end
    end
  endtask

  // Start right after the last builder write, or a few cycles later; drive
  // junk on the other ports, which must be ignored while decoding
  task automatic start_decode(bit at_once);
    if (!at_once) begin
      @(posedge clk);
      idle_ports();
      repeat ($urandom_range(4, 0)) @(posedge clk);
    end
    @(posedge clk);
    owner <= TKN_SWS_DECODE;
    start <= 1'b1;
    sfb_wr_en <= 1'b1;
    sfb_wr_col <= TKN_COL_W'($urandom_range(COLS - 1, 0));
    sfb_wr_data <= {28{$urandom}};
    sfb_rd_en <= 1'b1;
    cbm_rd_en <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    idle_ports();
  endtask

  task automatic wait_done(output int cycles, input int limit);
    int begin_cycle;
    begin_cycle = cycle;
    cycles = 0;
    while (!done && cycles < limit) begin
      @(posedge clk);
      cycles = cycle - begin_cycle;
      if ($urandom_range(15, 0) == 0) begin
        sfb_wr_en  <= 1'($urandom);
        sfb_wr_col <= TKN_COL_W'($urandom_range(COLS - 1, 0));
        sfb_rd_en  <= 1'($urandom);
        sfb_rd_col <= TKN_COL_W'($urandom_range(COLS - 1, 0));
        cbm_rd_en  <= 1'($urandom);
        cbm_rd_col <= TKN_COL_W'($urandom_range(COLS - 1, 0));
      end else begin
        idle_ports();
      end
    end
  endtask

  // Read every column through a port, back to back, in random order
  task automatic read_all(bit output_port);
    int order[COLS];
    foreach (order[j]) order[j] = j;
    order.shuffle();
    foreach (order[n]) begin
      @(posedge clk);
      if (output_port) begin
        cbm_rd_en  <= 1'b1;
        cbm_rd_col <= TKN_COL_W'(order[n]);
      end else begin
        sfb_rd_en  <= 1'b1;
        sfb_rd_col <= TKN_COL_W'(order[n]);
        sfb_wr_en  <= 1'b0;
      end
    end
    @(posedge clk);
    idle_ports();
    repeat (3) @(posedge clk);
  endtask

  // Run one case: load, decode, read the decisions and the APP values back
  task automatic run_case(case_t c, bit at_once, bit gaps);
    int cycles;
    int limit;
    int wrong_dec;
    int wrong_app;
    int first_wrong;
    int mismatches_before;

    load_case(c, gaps);
    start_decode(at_once);
    limit = MAX_ITERS * ITER_LIMIT + TKN_CODE_EDGES + DECODE_SLACK;
    wait_done(cycles, limit);
    decodes++;
    check($sformatf("%s done", c.name), done, $sformatf("no done within %0d cycles", limit));
    if (!done) return;
    total_iters += int'(done_iters);
    if (went_check) begin
      if (done_ok) check_pass_ok++;
      else check_pass_fail++;
    end
    check($sformatf("%s outcome", c.name),
          done_ok == c.expect_ok[0] && int'(done_iters) == c.expect_iters, $sformatf(
          "ok %0d iterations %0d, model ok %0d iterations %0d (layers %0d, weight %0d)",
          done_ok,
          done_iters,
          c.expect_ok,
          c.expect_iters,
          c.expect_layers,
          c.expect_weight
          ));

    check($sformatf("%s stop layer", c.name), stop_layers == c.expect_layers, $sformatf(
          "stopped after %0d layers, model after %0d", stop_layers, c.expect_layers));

    check($sformatf("%s end", c.name), entered_check == c.expect_check[0], $sformatf(
          "%s, the model %s", entered_check ? "entered the check pass" : "stopped on the flags",
          c.expect_check != 0 ? "ended at the check pass" : "stopped on the flags"));

    // The memory now holds the model's final APP values
    for (int j = 0; j < COLS; j++) begin
      shadow[j] = c.expect_column(j);
      shadow_known[j] = 1'b1;
    end
    mismatches_before = port_mismatches;

    set_owner(TKN_SWS_OUTPUT);
    read_all(1'b1);
    set_owner(TKN_SWS_READBACK);
    read_all(1'b0);
    set_owner(TKN_SWS_FREE);

    wrong_dec   = 0;
    wrong_app   = 0;
    first_wrong = -1;
    for (int j = 0; j < COLS; j++) begin
      if (captured_sign[j] != c.expect_dec[j]) begin
        wrong_dec++;
        if (first_wrong < 0) first_wrong = j;
      end
      if (captured_app[j] != c.expect_column(j)) wrong_app++;
    end
    check($sformatf("%s decisions", c.name), wrong_dec == 0, $sformatf(
          "%0d columns differ from the model, first %0d", wrong_dec, first_wrong));
    check($sformatf("%s APP values", c.name),
          wrong_app == 0 && port_mismatches == mismatches_before, $sformatf(
          "%0d columns differ from the model's final APP values", wrong_app));
  endtask

  // Case files of the check-pass search
  typedef struct {
    string code;
    int unsigned sector;
    int unsigned table_word;
    int ok;
    int iters;
    int weight;
  } case_file_t;

  function automatic bit read_case_file(string path, output case_file_t info,
                                        output byte unsigned bin_values[N]);
    int fd;
    int column;
    string line;
    info = '{code: "", sector: 0, table_word: 0, ok: -1, iters: -1, weight: -1};
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    column = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line[0] >= "0" && line[0] <= "9") begin
        if (column >= COLS || line.len() < TKN_Z) begin
          $fclose(fd);
          return 0;
        end
        for (int k = 0; k < TKN_Z; k++) begin
          if (line[k] < "0" || line[k] > "7") begin
            $fclose(fd);
            return 0;
          end
          bin_values[TKN_Z*column+k] = 8'(line[k] - "0");
        end
        column++;
      end else if (line.substr(0, 4) == "code ") begin
        void'($sscanf(line, "code %s", info.code));
      end else if (line.substr(0, 6) == "sector ") begin
        void'($sscanf(line, "sector %d", info.sector));
      end else if (line.substr(0, 5) == "table ") begin
        void'($sscanf(line, "table %h", info.table_word));
      end else if (line.substr(0, 7) == "outcome ") begin
        void'($sscanf(line, "outcome %d %d %d", info.ok, info.iters, info.weight));
      end
    end
    $fclose(fd);
    return column == COLS && info.ok >= 0 && info.code != "";
  endfunction

  // Run a case file; its recorded outcome holds only for the code it was found with
  task automatic run_case_file(string path, string code_path, output bit applies);
    case_t c;
    case_file_t info;
    byte unsigned bin_values[N];
    applies = 1'b0;
    if (!read_case_file(path, info, bin_values)) begin
      check($sformatf("case file %s", path), 1'b0, "missing or malformed");
      return;
    end
    c = new();
    c.name = path;
    c.encode(info.sector);
    c.from_bins(bin_values, info.table_word);
    c.predict();
    applies = info.code == code_path;
    $display("[unit_lsd] %s: sector seed %0d, table 0x%08h, model ok %0d after %0d iterations",
             path, info.sector, info.table_word, c.expect_ok, c.expect_iters);
    if (applies) begin
      check($sformatf("%s model outcome", path),
            c.expect_ok == info.ok && c.expect_iters == info.iters &&
            c.expect_weight == info.weight && c.expect_layers == TKN_CODE_ROWS * MAX_ITERS,
            $sformatf(
            "model ok %0d iterations %0d weight %0d layers %0d, the file says ok %0d iterations %0d weight %0d",
            c.expect_ok,
            c.expect_iters,
            c.expect_weight,
            c.expect_layers,
            info.ok,
            info.iters,
            info.weight
            ));
    end else begin
      $display("[unit_lsd] %s was found with %s, so only the model's outcome is expected", path,
               info.code);
    end
    run_case(c, 1'b1, 1'b0);
    if (applies) begin
      check($sformatf("%s check pass", path), went_check,
            "the decode ended without the check pass that the model reached");
    end
  endtask

  // Search for a case whose model outcome matches
  // Noise levels tried in turn for a codeword that converges late
  localparam real late_sigmas[4] = '{0.46, 0.48, 0.50, 0.52};

  function automatic case_t search(string label, real sigma, real gain, int want_ok, int min_iters);
    case_t c;
    for (int attempt = 0; attempt < SEARCH_LIMIT; attempt++) begin
      c = new();
      c.random_case(label, sigma, gain, LLR_LIMIT);
      if (c.expect_ok == want_ok && c.expect_iters >= min_iters) return c;
    end
    return null;
  endfunction

  task automatic reset_block(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    owner <= TKN_SWS_FREE;
    start <= 1'b0;
    idle_ports();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Builder port: a read and a write of one column in one cycle return the old word
  task automatic port_semantics();
    app_word_t a;
    app_word_t b;
    int mismatches_before;
    int reads_before;
    mismatches_before = port_mismatches;
    reads_before = port_reads;
    a = {28{$urandom}};
    b = {28{$urandom}};
    @(posedge clk);
    owner <= TKN_SWS_BUILD;
    idle_ports();
    @(posedge clk);
    sfb_wr_en   <= 1'b1;
    sfb_wr_col  <= 8'd7;
    sfb_wr_data <= a;
    @(posedge clk);
    sfb_wr_en   <= 1'b1;
    sfb_wr_col  <= 8'd7;
    sfb_wr_data <= b;
    sfb_rd_en   <= 1'b1;
    sfb_rd_col  <= 8'd7;
    @(posedge clk);
    sfb_wr_en  <= 1'b0;
    sfb_rd_en  <= 1'b1;
    sfb_rd_col <= 8'd7;
    @(posedge clk);
    sfb_rd_en <= 1'b0;

    // Random traffic of reads and writes, colliding often
    for (int n = 0; n < 600; n++) begin
      @(posedge clk);
      sfb_wr_en   <= 1'($urandom);
      sfb_wr_col  <= TKN_COL_W'($urandom_range(9, 0));
      sfb_wr_data <= {28{$urandom}};
      sfb_rd_en   <= 1'($urandom);
      sfb_rd_col  <= TKN_COL_W'($urandom_range(9, 0));
    end
    @(posedge clk);
    idle_ports();
    repeat (3) @(posedge clk);
    check("builder port semantics",
          port_mismatches == mismatches_before && port_reads > reads_before + 200, $sformatf(
          "%0d of %0d reads wrong", port_mismatches - mismatches_before, port_reads - reads_before
          ));
  endtask

  task automatic print_iterations(string label);
    string line;
    int worst;
    int stalls;
    worst  = 0;
    stalls = 0;
    line   = "";
    foreach (iter_cycles[i]) begin
      line = {line, $sformatf(" %0d", iter_cycles[i])};
      if (iter_cycles[i] > worst) worst = iter_cycles[i];
      stalls += iter_stalls[i];
    end
    $display("[unit_lsd] %s: cycles per iteration:%s", label, line);
    line = "";
    foreach (iter_stalls[i]) line = {line, $sformatf(" %0d/%0d", iter_stalls[i], iter_waits[i])};
    $display("[unit_lsd] %s: stall cycles per iteration (all/scoreboard):%s", label, line);
    $display(
        "[unit_lsd] %s: worst iteration %0d cycles against %0d, %0d stall cycles in %0d iterations",
        label, worst, ITER_LIMIT, stalls, iter_cycles.size());
  endtask

  initial begin
    case_t c;
    real sigmas[6];
    real gains[6];
    int rng_seed;
    int count;
    string code_path;
    int status;
    int failing;
    int cycles;
    bit cases_apply[2];

    sigmas = '{0.30, 0.40, 0.45, 0.46, 0.47, 0.34};
    gains = '{6.0, 6.0, 6.0, 6.0, 6.0, 3.0};
    rng_seed = 1;
    count = 6;
    code_path = "rtl/include/tkn_code.vh";
    void'($value$plusargs("seed=%d", rng_seed));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("code=%s", code_path));
    process::self().srandom(rng_seed);

    $display("[unit_lsd] seed %0d, %0d random codewords per noise level", rng_seed, count);
    status = tkn_model_init(code_path);
    if (status != 0) begin
      $display("FAIL model: cannot load the code from %s (%0d)", code_path, status);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    case_t::load_keystream();
    foreach (shadow_known[j]) shadow_known[j] = 1'b0;

    owner = TKN_SWS_FREE;
    start = 1'b0;
    sfb_rd_en = 1'b0;
    sfb_rd_col = '0;
    sfb_wr_en = 1'b0;
    sfb_wr_col = '0;
    sfb_wr_data = '0;
    cbm_rd_en = 1'b0;
    cbm_rd_col = '0;
    reset_block(4);

    $display("[unit_lsd] builder port");
    port_semantics();

    // A codeword without noise stops in iteration 1
    $display("[unit_lsd] clean codeword");
    c = new();
    c.name = "clean";
    c.encode($urandom);
    c.awgn(0.0, 6.0, LLR_LIMIT);
    c.predict();
    check("clean codeword model outcome", c.expect_ok == 1 && c.expect_iters == 1, $sformatf(
          "model ok %0d iterations %0d", c.expect_ok, c.expect_iters));
    run_case(c, 1'b1, 1'b0);

    // Random codewords over the waterfall
    foreach (sigmas[s]) begin
      $display("[unit_lsd] random codewords at sigma %0.2f, gain %0.1f", sigmas[s], gains[s]);
      for (int n = 0; n < count; n++) begin
        c = new();
        c.random_case($sformatf("sigma %0.2f #%0d", sigmas[s], n), sigmas[s], gains[s], LLR_LIMIT);
        run_case(c, n % 2 == 0, n % 3 == 1);
      end
    end

    // APP values over the full 7-bit range
    $display("[unit_lsd] full-range APP values");
    for (int n = 0; n < count; n++) begin
      c = new();
      c.random_case($sformatf("full range #%0d", n), 0.45 + 0.01 * (n % 3), 40.0, APP_LIMIT);
      run_case(c, 1'b0, 1'b0);
    end

    // Codewords that converge late and that still fail after iteration 20
    $display("[unit_lsd] slow and failing codewords");
    c = null;
    foreach (late_sigmas[s]) begin
      if (c == null) c = search("late success", late_sigmas[s], 6.0, 1, 14);
    end
    check("late success search", c != null, "no codeword found");
    if (c != null) run_case(c, 1'b1, 1'b0);
    failing = 0;
    for (int n = 0; n < 3; n++) begin
      c = new();
      c.random_case($sformatf("failing #%0d", n), 0.52 + 0.02 * n, 6.0, LLR_LIMIT);
      if (c.expect_ok == 0) failing++;
      run_case(c, n == 0, 1'b0);
    end
    check("failing codewords", failing >= 2, $sformatf("only %0d of 3 fail in the model", failing));

    // Decodes that the check pass after iteration 20 decides, found by the case search
    $display("[unit_lsd] check-pass cases");
    run_case_file("dv/tests/cases/lsd_check_pass.txt", code_path, cases_apply[0]);
    run_case_file("dv/tests/cases/lsd_check_fail.txt", code_path, cases_apply[1]);

    // Worst case: every iteration runs, then the check pass
    $display("[unit_lsd] worst case");
    c = new();
    c.random_case("worst case", 0.60, 6.0, LLR_LIMIT);
    run_case(c, 1'b1, 1'b0);
    print_iterations("worst case");
    check("worst case iterations", iter_cycles.size() == MAX_ITERS, $sformatf(
          "%0d iterations measured", iter_cycles.size()));
    foreach (iter_cycles[i]) begin
      check($sformatf("worst case iteration %0d cycles", i + 1), iter_cycles[i] <= ITER_LIMIT,
            $sformatf("%0d cycles", iter_cycles[i]));
    end

    // Reset in the middle of a decode, then a builder write in the first cycle after it
    $display("[unit_lsd] reset during a decode");
    c = new();
    c.random_case("interrupted", 0.47, 6.0, LLR_LIMIT);
    load_case(c, 1'b0);
    start_decode(1'b1);
    repeat ($urandom_range(2000, 50)) @(posedge clk);
    reset_block(3);
    foreach (shadow_known[j]) shadow_known[j] = 1'b0;
    owner <= TKN_SWS_BUILD;
    sfb_wr_en <= 1'b1;
    sfb_wr_col <= 8'd3;
    sfb_wr_data <= {28{$urandom}};
    @(posedge clk);
    sfb_wr_en  <= 1'b0;
    sfb_rd_en  <= 1'b1;
    sfb_rd_col <= 8'd3;
    @(posedge clk);
    idle_ports();
    repeat (3) @(posedge clk);
    check("write in the first cycle after reset", captured_app[3] == shadow[3] && shadow_known[3],
          "the word read back differs");
    c = new();
    c.random_case("after reset", 0.45, 6.0, LLR_LIMIT);
    run_case(c, 1'b1, 1'b0);

    // Reset while the builder writes, then a start in the first cycle after it
    $display("[unit_lsd] reset during loading");
    c = new();
    c.random_case("reloaded", 0.40, 6.0, LLR_LIMIT);
    fork
      load_case(c, 1'b1);
      begin
        repeat ($urandom_range(100, 10)) @(posedge clk);
      end
    join_any
    disable fork;
    reset_block(2);
    foreach (shadow_known[j]) shadow_known[j] = 1'b0;
    run_case(c, 1'b1, 1'b0);

    // Back-to-back decodes without the output step between them
    $display("[unit_lsd] back-to-back decodes");
    for (int n = 0; n < 3; n++) begin
      c = new();
      c.random_case($sformatf("back to back #%0d", n), 0.44, 6.0, LLR_LIMIT);
      load_case(c, 1'b0);
      start_decode(1'b1);
      wait_done(cycles, MAX_ITERS * ITER_LIMIT + TKN_CODE_EDGES + DECODE_SLACK);
      check($sformatf("%s outcome", c.name),
            done && done_ok == c.expect_ok[0] && int'(done_iters) == c.expect_iters, $sformatf(
            "ok %0d iterations %0d, model ok %0d iterations %0d",
            done_ok,
            done_iters,
            c.expect_ok,
            c.expect_iters
            ));
      check($sformatf("%s end", c.name), entered_check == c.expect_check[0], $sformatf(
            "%s, the model %s", entered_check ? "entered the check pass" : "stopped on the flags",
            c.expect_check != 0 ? "ended at the check pass" : "stopped on the flags"));
      decodes++;
      total_iters += int'(done_iters);
    end
    set_owner(TKN_SWS_FREE);

    $display(
        "[unit_lsd] %0d decodes, %0d iterations, check pass decided %0d successes and %0d failures",
        decodes, total_iters, check_pass_ok, check_pass_fail);
    $display("[unit_lsd] %0d read cycles waited on the scoreboard", total_waits);
    if (cases_apply[0] && cases_apply[1]) begin
      check("check pass outcomes", check_pass_ok > 0 && check_pass_fail > 0, $sformatf(
            "%0d successes and %0d failures decided by the check pass", check_pass_ok,
            check_pass_fail));
    end
    if ($test$plusargs("expect_waits")) begin
      check("scoreboard stalls", total_waits > 0, "this edge order should make reads wait");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd2_000_000_000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
