// Scrambler LFSR unit test

module tb_lfsr;

  localparam int WORDS = 1160;
  localparam int MAX_SEEDS = 16;
  localparam int RANDOM_SEEDS = 12;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        load;
  logic [ 2:0] seed_cw;
  logic [23:0] seed_row;
  logic        advance;
  logic [15:0] keystream;

  logic [31:0] vectors     [MAX_SEEDS*(WORDS+1)+1];
  logic [30:0] model_state;
  int          passed = 0;
  int          failed = 0;

  always #5 clk = ~clk;

  tkn_scr_lfsr u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .seed_cw  (seed_cw),
      .seed_row (seed_row),
      .advance  (advance),
      .keystream(keystream)
  );

  // Reference generator, one step at a time
  function automatic logic [15:0] model_word(logic [30:0] state);
    logic [15:0] word;
    for (int position = 0; position < 16; position++) begin
      word[position] = state[30];
      state = {state[29:0], state[30] ^ state[27]};
    end
    return word;
  endfunction

  function automatic logic [30:0] model_advance(logic [30:0] state);
    for (int position = 0; position < 16; position++) begin
      state = {state[29:0], state[30] ^ state[27]};
    end
    return state;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR lfsr: %s at %0t", what, $time);
    end
  endtask

  // Load a seed, with advance raised as well to show that load wins
  task automatic load_seed(logic [2:0] codeword, logic [23:0] row);
    @(negedge clk);
    load = 1'b1;
    advance = 1'($urandom_range(0, 1));
    seed_cw = codeword;
    seed_row = row;
    @(negedge clk);
    load = 1'b0;
    advance = 1'b0;
    seed_cw = 3'($urandom());
    seed_row = 24'($urandom());
    model_state = {codeword, row, 4'b1011};
  endtask

  // Walk one codeword, with stall cycles in which the keystream must hold
  task automatic walk_codeword(input int vector_base, input bit use_vectors);
    for (int word = 0; word < WORDS; word++) begin
      while ($urandom_range(
          0, 7
      ) == 0) begin
        check(keystream == model_word(model_state), "keystream changed without advance");
        @(negedge clk);
      end
      check(keystream == model_word(model_state), "keystream differs from the reference model");
      if (use_vectors) begin
        check(32'(keystream) == vectors[vector_base+word],
              "keystream differs from the stored vectors");
      end
      advance = 1'b1;
      @(negedge clk);
      advance = 1'b0;
      model_state = model_advance(model_state);
    end
  endtask

  initial begin
    string vector_file;
    int    seed_count;
    int    vector_base;

    process::self().srandom(31);
    load = 1'b0;
    advance = 1'b0;
    seed_cw = '0;
    seed_row = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    if (!$value$plusargs("keystream_file=%s", vector_file)) begin
      $fatal(1, "lfsr: +keystream_file=<file> is required");
    end
    $readmemh(vector_file, vectors);
    seed_count = int'(vectors[0]);
    if (seed_count < 1 || seed_count > MAX_SEEDS) begin
      $fatal(1, "lfsr: %s holds %0d seeds", vector_file, seed_count);
    end

    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Stored vectors
    for (int seed = 0; seed < seed_count; seed++) begin
      vector_base = 1 + seed * (WORDS + 1);
      load_seed(vectors[vector_base][26:24], vectors[vector_base][23:0]);
      walk_codeword(vector_base + 1, 1'b1);
      $display("lfsr: stored seed %0d (codeword %0d row %h) checked", seed,
               vectors[vector_base][26:24], vectors[vector_base][23:0]);
    end

    // Random seeds against the reference model
    for (int seed = 0; seed < RANDOM_SEEDS; seed++) begin
      load_seed(3'($urandom()), 24'($urandom()));
      walk_codeword(0, 1'b0);
    end
    $display("lfsr: %0d random seeds checked", RANDOM_SEEDS);

    // Reset in mid codeword, then load in the first cycle after reset
    load_seed(3'd3, 24'h123456);
    repeat (100) begin
      advance = 1'b1;
      @(negedge clk);
    end
    advance = 1'b1;
    #2 rst_n = 1'b0;
    @(negedge clk);
    advance = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    load_seed(3'd6, 24'hABCDEF);
    walk_codeword(0, 1'b0);
    $display("lfsr: reload after reset checked");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "lfsr test failed");
    $finish;
  end

endmodule
