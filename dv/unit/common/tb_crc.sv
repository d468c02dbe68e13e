// CRC-32 column unit test

import "DPI-C" function int unsigned tkn_zlib_crc32(
  input int unsigned crc,
  input bit [127:0] data,
  input int nbytes
);

module tb_crc;

  localparam int COLS = 130;
  localparam int FULL_BYTES = 16;
  localparam int TAIL_BYTES = 12;
  localparam int SECTORS = 60;
  localparam int SEED = 43;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         term_en;
  logic         term_tail;
  logic [127:0] data;
  logic         fold_en;
  logic         fold_tail;
  logic         init;
  logic [ 31:0] crc_state;

  int           passed = 0;
  int           failed = 0;

  always #5 clk = ~clk;

  tkn_crc32 u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_term_en  (term_en),
      .crc_term_tail(term_tail),
      .crc_data     (data),
      .crc_fold_en  (fold_en),
      .crc_fold_tail(fold_tail),
      .crc_init     (init),
      .crc_state    (crc_state)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR crc: %s at %0t", what, $time);
    end
  endtask

  task automatic idle_inputs();
    term_en   <= 1'b0;
    term_tail <= 1'b0;
    data      <= '0;
    fold_en   <= 1'b0;
    fold_tail <= 1'b0;
    init      <= 1'b0;
  endtask

  // Fold one column: its term in one cycle, the state update later
  task automatic fold_column(input logic [127:0] column, input bit tail, input int gap);
    term_en   <= 1'b1;
    term_tail <= tail;
    data      <= column;
    @(posedge clk);
    term_en   <= 1'b0;
    term_tail <= 1'b0;
    data      <= {$urandom(), $urandom(), $urandom(), $urandom()};
    repeat (gap) @(posedge clk);
    fold_en   <= 1'b1;
    fold_tail <= tail;
    @(posedge clk);
    fold_en   <= 1'b0;
    fold_tail <= 1'b0;
  endtask

  // Fold a random sector of 2,076 bytes and compare with zlib
  task automatic run_sector(input int index, input bit spaced);
    logic [127:0] column;
    int unsigned  zlib_crc;
    zlib_crc = 0;
    for (int col = 0; col < COLS; col++) begin
      bit tail;
      tail   = (col == COLS - 1);
      column = {$urandom(), $urandom(), $urandom(), $urandom()};
      zlib_crc = tkn_zlib_crc32(zlib_crc, column, tail ? TAIL_BYTES : FULL_BYTES);
      fold_column(column, tail, spaced ? $urandom_range(0, 3) : 0);
    end
    #1;
    check(~crc_state == zlib_crc, $sformatf("sector %0d: %08h, zlib %08h", index, ~crc_state,
                                            zlib_crc));
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
    #1;
    check(crc_state == 32'hFFFF_FFFF, $sformatf("sector %0d: init", index));
  endtask

  initial begin
    process::self().srandom(SEED);
    idle_inputs();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(crc_state == 32'hFFFF_FFFF, "reset state");
    rst_n <= 1'b1;
    @(posedge clk);

    // All-zero and all-one sectors
    begin
      int unsigned zlib_crc;
      for (int pattern = 0; pattern < 2; pattern++) begin
        logic [127:0] column;
        column   = pattern == 0 ? '0 : '1;
        zlib_crc = 0;
        for (int col = 0; col < COLS; col++) begin
          zlib_crc = tkn_zlib_crc32(zlib_crc, column, col == COLS - 1 ? TAIL_BYTES : FULL_BYTES);
          fold_column(column, col == COLS - 1, 0);
        end
        #1;
        check(~crc_state == zlib_crc, $sformatf("pattern %0d", pattern));
        init <= 1'b1;
        @(posedge clk);
        init <= 1'b0;
      end
    end

    // Random sectors, back to back and with gaps
    for (int sector = 0; sector < SECTORS; sector++) run_sector(sector, sector % 2 == 1);

    // Init wins over a fold in the same cycle
    fold_column('1, 1'b0, 0);
    init    <= 1'b1;
    fold_en <= 1'b1;
    @(posedge clk);
    init    <= 1'b0;
    fold_en <= 1'b0;
    #1;
    check(crc_state == 32'hFFFF_FFFF, "init over fold");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "crc test failed");
    $finish;
  end

endmodule
