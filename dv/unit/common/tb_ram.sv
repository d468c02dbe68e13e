// RAM wrapper unit test

module ram_1r1w_harness #(
    parameter int DEPTH = 145,
    parameter int WIDTH = 128,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 2 * DEPTH + 3000;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] contents       [DEPTH];
  bit                written        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  tkn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = (word << 32) ^ WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR ram_1r1w %0dx%0d: %s at %0t", DEPTH, WIDTH, what, $time);
    end
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    expected_known = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    process::self().srandom(SEED);
    for (int index = 0; index < DEPTH; index++) written[index] = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data of the last read, held until the next one
      if (expected_known) begin
        check(rd_data == expected, $sformatf("read data %h, expected %h", rd_data, expected));
      end

      // Fill every word in order first, then random traffic
      if (cycle < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(cycle);
      end else begin
        wr_en   = 1'($urandom_range(0, 1));
        wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      wr_data = random_word();
      rd_en   = ($urandom_range(0, 3) != 0);
      rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));

      // Keep reads off the word being written
      if (wr_en && rd_en && rd_addr == wr_addr) begin
        rd_addr = ADDR_W'((int'(rd_addr) + 1) % DEPTH);
      end

      // Model the clock edge
      if (rd_en) begin
        expected = contents[rd_addr];
        expected_known = written[rd_addr];
      end
      if (wr_en) begin
        contents[wr_addr] = wr_data;
        written[wr_addr]  = 1;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    $display("ram_1r1w %0dx%0d: %0d passed, %0d failed", DEPTH, WIDTH, passed, failed);
    done = 1;
  end

endmodule

module ram_1p_harness #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 8,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 2 * DEPTH + 3000;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] contents       [DEPTH];
  bit                written        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  tkn_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = (word << 32) ^ WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR ram_1p %0dx%0d: %s at %0t", DEPTH, WIDTH, what, $time);
    end
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    expected_known = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    process::self().srandom(SEED);
    for (int index = 0; index < DEPTH; index++) written[index] = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data of the last read, held across writes and idle cycles
      if (expected_known) begin
        check(rdata == expected, $sformatf("read data %h, expected %h", rdata, expected));
      end

      // Fill every word in order first, then random traffic
      if (cycle < DEPTH) begin
        en   = 1'b1;
        we   = (cycle % 3 != 2);
        addr = ADDR_W'((cycle % 3 != 2) ? cycle : $urandom_range(0, cycle));
      end else begin
        en   = ($urandom_range(0, 3) != 0);
        we   = 1'($urandom_range(0, 1));
        addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      wdata = random_word();

      // Model the clock edge
      if (en && we) begin
        contents[addr] = wdata;
        written[addr]  = 1;
      end else if (en) begin
        expected = contents[addr];
        expected_known = written[addr];
      end
    end

    @(negedge clk);
    en = 1'b0;
    $display("ram_1p %0dx%0d: %0d passed, %0d failed", DEPTH, WIDTH, passed, failed);
    done = 1;
  end

endmodule

module tb_ram;

  localparam int RAMS_1R1W = 9;
  localparam int RAMS_1P = 13;
  localparam int RAMS = RAMS_1R1W + RAMS_1P;

  logic clk = 1'b0;
  logic done[RAMS];
  int passed[RAMS];
  int failed[RAMS];

  always #5 clk = ~clk;

  // Two-port shapes: every macro, lane split, depth banking and address padding
  ram_1r1w_harness #(
      .DEPTH(38),
      .WIDTH(54),
      .SEED (51)
  ) u_r38x54 (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  ram_1r1w_harness #(
      .DEPTH(145),
      .WIDTH(72),
      .SEED (52)
  ) u_r145x72 (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(48),
      .SEED (53)
  ) u_r300x48 (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  ram_1r1w_harness #(
      .DEPTH(551),
      .WIDTH(40),
      .SEED (54)
  ) u_r551x40 (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  ram_1r1w_harness #(
      .DEPTH(2500),
      .WIDTH(24),
      .SEED (55)
  ) u_r2500x24 (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  ram_1r1w_harness #(
      .DEPTH(200),
      .WIDTH(16),
      .SEED (56)
  ) u_r200x16 (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  ram_1r1w_harness #(
      .DEPTH(15),
      .WIDTH(14),
      .SEED (57)
  ) u_r15x14 (
      .clk(clk),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  ram_1r1w_harness #(
      .DEPTH(400),
      .WIDTH(8),
      .SEED (58)
  ) u_r400x8 (
      .clk(clk),
      .done(done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );
  ram_1r1w_harness #(
      .DEPTH(145),
      .WIDTH(128),
      .SEED (59)
  ) u_r145x128 (
      .clk(clk),
      .done(done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );

  // Single-port shapes
  ram_1p_harness #(
      .DEPTH(50),
      .WIDTH(100),
      .SEED (61)
  ) u_s50x100 (
      .clk(clk),
      .done(done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );
  ram_1p_harness #(
      .DEPTH(200),
      .WIDTH(112),
      .SEED (62)
  ) u_s200x112 (
      .clk(clk),
      .done(done[10]),
      .passed(passed[10]),
      .failed(failed[10])
  );
  ram_1p_harness #(
      .DEPTH(250),
      .WIDTH(72),
      .SEED (63)
  ) u_s250x72 (
      .clk(clk),
      .done(done[11]),
      .passed(passed[11]),
      .failed(failed[11])
  );
  ram_1p_harness #(
      .DEPTH(256),
      .WIDTH(80),
      .SEED (64)
  ) u_s256x80 (
      .clk(clk),
      .done(done[12]),
      .passed(passed[12]),
      .failed(failed[12])
  );
  ram_1p_harness #(
      .DEPTH(256),
      .WIDTH(96),
      .SEED (65)
  ) u_s256x96 (
      .clk(clk),
      .done(done[13]),
      .passed(passed[13]),
      .failed(failed[13])
  );
  ram_1p_harness #(
      .DEPTH(500),
      .WIDTH(72),
      .SEED (66)
  ) u_s500x72 (
      .clk(clk),
      .done(done[14]),
      .passed(passed[14]),
      .failed(failed[14])
  );
  ram_1p_harness #(
      .DEPTH(500),
      .WIDTH(80),
      .SEED (67)
  ) u_s500x80 (
      .clk(clk),
      .done(done[15]),
      .passed(passed[15]),
      .failed(failed[15])
  );
  ram_1p_harness #(
      .DEPTH(500),
      .WIDTH(96),
      .SEED (68)
  ) u_s500x96 (
      .clk(clk),
      .done(done[16]),
      .passed(passed[16]),
      .failed(failed[16])
  );
  ram_1p_harness #(
      .DEPTH(1024),
      .WIDTH(8),
      .SEED (69)
  ) u_s1024x8 (
      .clk(clk),
      .done(done[17]),
      .passed(passed[17]),
      .failed(failed[17])
  );
  ram_1p_harness #(
      .DEPTH(1000),
      .WIDTH(80),
      .SEED (70)
  ) u_s1000x80 (
      .clk(clk),
      .done(done[18]),
      .passed(passed[18]),
      .failed(failed[18])
  );
  ram_1p_harness #(
      .DEPTH(1000),
      .WIDTH(96),
      .SEED (71)
  ) u_s1000x96 (
      .clk(clk),
      .done(done[19]),
      .passed(passed[19]),
      .failed(failed[19])
  );
  ram_1p_harness #(
      .DEPTH(2000),
      .WIDTH(64),
      .SEED (72)
  ) u_s2000x64 (
      .clk(clk),
      .done(done[20]),
      .passed(passed[20]),
      .failed(failed[20])
  );
  ram_1p_harness #(
      .DEPTH(5000),
      .WIDTH(8),
      .SEED (73)
  ) u_s5000x8 (
      .clk(clk),
      .done(done[21]),
      .passed(passed[21]),
      .failed(failed[21])
  );

`ifdef TKN_SYNTH
  // Macro choice per tile, worked out by hand from the tiling rules. A tile
  // that picked another macro leaves one of these names unresolved, so the
  // testbench does not build.
  wire [21:0] macro_probe[38];

  assign macro_probe[0] = 22'(u_r38x54.u_dut.g_bank[0].g_lane[0].u_macro.g_64x32.u_macro.A_DOUT);
  assign macro_probe[1] = 22'(u_r38x54.u_dut.g_bank[0].g_lane[1].u_macro.g_64x22.u_macro.A_DOUT);
  assign macro_probe[2] = 22'(u_r145x72.u_dut.g_bank[0].g_lane[1].u_macro.g_256x32.u_macro.A_DOUT);
  assign macro_probe[3] = 22'(u_r145x72.u_dut.g_bank[0].g_lane[2].u_macro.g_256x8.u_macro.A_DOUT);
  assign macro_probe[4] = 22'(u_r300x48.u_dut.g_bank[0].g_lane[0].u_macro.g_512x32.u_macro.A_DOUT);
  assign macro_probe[5] = 22'(u_r300x48.u_dut.g_bank[0].g_lane[1].u_macro.g_512x16.u_macro.A_DOUT);
  assign macro_probe[6] = 22'(u_r551x40.u_dut.g_bank[0].g_lane[0].u_macro.g_1024x32.u_macro.A_DOUT);
  assign macro_probe[7] = 22'(u_r551x40.u_dut.g_bank[0].g_lane[1].u_macro.g_1024x16.u_macro.A_DOUT);
  assign macro_probe[8]  = 22'(u_r2500x24.u_dut.g_bank[0].g_lane[0].u_macro.g_1024x32.u_macro.A_DOUT);
  assign macro_probe[9]  = 22'(u_r2500x24.u_dut.g_bank[1].g_lane[0].u_macro.g_1024x32.u_macro.A_DOUT);
  assign macro_probe[10] = 22'(u_r2500x24.u_dut.g_bank[2].g_lane[0].u_macro.g_512x32.u_macro.A_DOUT);
  assign macro_probe[11] = 22'(u_r200x16.u_dut.g_bank[0].g_lane[0].u_macro.g_256x16.u_macro.A_DOUT);
  assign macro_probe[12] = 22'(u_r15x14.u_dut.g_bank[0].g_lane[0].u_macro.g_64x22.u_macro.A_DOUT);
  assign macro_probe[13] = 22'(u_r400x8.u_dut.g_bank[0].g_lane[0].u_macro.g_512x8.u_macro.A_DOUT);
  assign macro_probe[14] = 22'(u_r145x128.u_dut.g_bank[0].g_lane[3].u_macro.g_256x32.u_macro.A_DOUT);
  assign macro_probe[15] = 22'(u_s50x100.u_dut.g_bank[0].g_lane[0].u_macro.g_64x64.u_macro.A_DOUT);
  assign macro_probe[16] = 22'(u_s50x100.u_dut.g_bank[0].g_lane[1].u_macro.g_64x64.u_macro.A_DOUT);
  assign macro_probe[17] = 22'(u_s200x112.u_dut.g_bank[0].g_lane[0].u_macro.g_256x64.u_macro.A_DOUT);
  assign macro_probe[18] = 22'(u_s200x112.u_dut.g_bank[0].g_lane[1].u_macro.g_256x48.u_macro.A_DOUT);
  assign macro_probe[19] = 22'(u_s250x72.u_dut.g_bank[0].g_lane[1].u_macro.g_256x8.u_macro.A_DOUT);
  assign macro_probe[20] = 22'(u_s256x80.u_dut.g_bank[0].g_lane[1].u_macro.g_256x16.u_macro.A_DOUT);
  assign macro_probe[21] = 22'(u_s256x96.u_dut.g_bank[0].g_lane[1].u_macro.g_256x32.u_macro.A_DOUT);
  assign macro_probe[22] = 22'(u_s500x72.u_dut.g_bank[0].g_lane[0].u_macro.g_512x64.u_macro.A_DOUT);
  assign macro_probe[23] = 22'(u_s500x72.u_dut.g_bank[0].g_lane[1].u_macro.g_512x8.u_macro.A_DOUT);
  assign macro_probe[24] = 22'(u_s500x80.u_dut.g_bank[0].g_lane[1].u_macro.g_512x16.u_macro.A_DOUT);
  assign macro_probe[25] = 22'(u_s500x96.u_dut.g_bank[0].g_lane[1].u_macro.g_512x32.u_macro.A_DOUT);
  assign macro_probe[26] = 22'(u_s1024x8.u_dut.g_bank[0].g_lane[0].u_macro.g_1024x8.u_macro.A_DOUT);
  assign macro_probe[27] = 22'(u_s1000x80.u_dut.g_bank[0].g_lane[0].u_macro.g_1024x64.u_macro.A_DOUT);
  assign macro_probe[28] = 22'(u_s1000x80.u_dut.g_bank[0].g_lane[1].u_macro.g_1024x16.u_macro.A_DOUT);
  assign macro_probe[29] = 22'(u_s1000x96.u_dut.g_bank[0].g_lane[1].u_macro.g_1024x32.u_macro.A_DOUT);
  assign macro_probe[30] = 22'(u_s2000x64.u_dut.g_bank[0].g_lane[0].u_macro.g_2048x64.u_macro.A_DOUT);
  assign macro_probe[31] = 22'(u_s5000x8.u_dut.g_bank[0].g_lane[0].u_macro.g_2048x64.u_macro.A_DOUT);
  assign macro_probe[32] = 22'(u_s5000x8.u_dut.g_bank[1].g_lane[0].u_macro.g_2048x64.u_macro.A_DOUT);
  assign macro_probe[33] = 22'(u_s5000x8.u_dut.g_bank[2].g_lane[0].u_macro.g_1024x8.u_macro.A_DOUT);
  assign macro_probe[34] = 22'(u_r145x72.u_dut.g_bank[0].g_lane[0].u_macro.g_256x32.u_macro.A_DOUT);
  assign macro_probe[35] = 22'(u_s250x72.u_dut.g_bank[0].g_lane[0].u_macro.g_256x64.u_macro.A_DOUT);
  assign macro_probe[36] = 22'(u_s256x80.u_dut.g_bank[0].g_lane[0].u_macro.g_256x64.u_macro.A_DOUT);
  assign macro_probe[37] = 22'(u_s1000x96.u_dut.g_bank[0].g_lane[0].u_macro.g_1024x64.u_macro.A_DOUT);
`endif

  initial begin
    int total_passed;
    int total_failed;
    bit all_done;
    #1;
    do begin
      @(negedge clk);
      all_done = 1;
      for (int index = 0; index < RAMS; index++) all_done &= done[index];
    end while (!all_done);
    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < RAMS; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
`ifdef TKN_SYNTH
    $display("ram: macro-tiled build, 38 tile macro choices resolved");
`else
    $display("ram: behavioural build");
`endif
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "ram test failed");
    $finish;
  end

endmodule
