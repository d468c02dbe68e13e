// CRC-32 slice unit test

import "DPI-C" function int unsigned tkn_zlib_crc32(
  input int unsigned crc,
  input bit [127:0] data,
  input int nbytes
);

module crc_harness #(
    parameter int BYTES   = 8,
    parameter int VECTORS = 20000,
    parameter int SECTORS = 20,
    parameter int SEED    = 1
) (
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int COUNT_W = $clog2(BYTES + 1);
  localparam int SECTOR_BYTES = 2076;

  logic [       31:0] crc_in;
  logic [8*BYTES-1:0] data;
  logic [COUNT_W-1:0] nbytes;
  logic [       31:0] crc_out;

  tkn_crc32 #(
      .BYTES(BYTES)
  ) u_dut (
      .crc_in (crc_in),
      .data   (data),
      .nbytes (nbytes),
      .crc_out(crc_out)
  );

  function automatic logic [8*BYTES-1:0] random_data();
    logic [127:0] wide;
    wide = {$urandom(), $urandom(), $urandom(), $urandom()};
    return wide[8*BYTES-1:0];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR crc %0d bytes: %s", BYTES, what);
    end
  endtask

  // Fold one beat into the register value and return the new value
  task automatic fold(input logic [31:0] register, input logic [8*BYTES-1:0] beat, input int count,
                      output logic [31:0] result);
    crc_in = register;
    data   = beat;
    nbytes = COUNT_W'(count);
    #1;
    result = crc_out;
  endtask

  initial begin
    logic [31:0] register;
    logic [31:0] expected;
    logic [31:0] zlib_crc;
    logic [8*BYTES-1:0] beat;
    int count;
    int remaining;

    done   = 0;
    passed = 0;
    failed = 0;
    process::self().srandom(SEED);

    // Single beats against zlib, where register = ~crc32(~register, bytes)
    for (int vector = 0; vector < VECTORS; vector++) begin
      register = $urandom();
      beat = random_data();
      count = (vector < BYTES) ? vector + 1 : $urandom_range(1, BYTES);
      fold(register, beat, count, expected);
      check(expected == ~tkn_zlib_crc32(~register, 128'(beat), count), $sformatf(
            "beat of %0d bytes from %h", count, register));
    end

    // Standard check string "123456789"
    register  = 32'hFFFF_FFFF;
    remaining = 9;
    for (int offset = 0; offset < 9; offset += BYTES) begin
      beat = '0;
      for (int index = 0; index < BYTES && offset + index < 9; index++) begin
        beat[8*index+:8] = 8'h31 + 8'(offset + index);
      end
      count = (remaining < BYTES) ? remaining : BYTES;
      fold(register, beat, count, register);
      remaining -= count;
    end
    check(~register == 32'hCBF4_3926, "check string 123456789");

    // Whole sectors of 2,076 bytes in beats of random length, against chained zlib calls
    for (int sector = 0; sector < SECTORS; sector++) begin
      register  = 32'hFFFF_FFFF;
      zlib_crc  = 32'h0;
      remaining = SECTOR_BYTES;
      while (remaining > 0) begin
        count = (sector % 2 == 0) ? BYTES : $urandom_range(1, BYTES);
        if (count > remaining) count = remaining;
        beat = random_data();
        fold(register, beat, count, register);
        zlib_crc = tkn_zlib_crc32(zlib_crc, 128'(beat), count);
        remaining -= count;
      end
      check(~register == zlib_crc, $sformatf("sector %0d", sector));
    end

    $display("crc %0d bytes: %0d passed, %0d failed", BYTES, passed, failed);
    done = 1;
  end

endmodule

module tb_crc;

  logic done  [2];
  int   passed[2];
  int   failed[2];

  crc_harness #(
      .BYTES(8),
      .SEED (41)
  ) u_crc_8 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  crc_harness #(
      .BYTES(16),
      .SEED (42)
  ) u_crc_16 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  initial begin
    int total_passed;
    int total_failed;
    #1;
    wait (done[0] && done[1]);
    total_passed = passed[0] + passed[1];
    total_failed = failed[0] + failed[1];
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "crc test failed");
    $finish;
  end

endmodule
