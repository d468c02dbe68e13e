// Rotator unit test

module rot_harness #(
    parameter int WIDTH   = 128,
    parameter int SHIFT_W = 7,
    parameter int VECTORS = 4000,
    parameter int SEED    = 1
) (
    output logic done,
    output int   passed,
    output int   failed
);

  logic [  WIDTH-1:0] in;
  logic [SHIFT_W-1:0] shift;
  logic [  WIDTH-1:0] out;
  logic [  WIDTH-1:0] expected;

  tkn_rot #(
      .WIDTH  (WIDTH),
      .SHIFT_W(SHIFT_W)
  ) u_dut (
      .in   (in),
      .shift(shift),
      .out  (out)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom_range(0, 1));
    end
    return word;
  endfunction

  // Reference: out[r] = in[(r + shift) mod WIDTH]
  function automatic logic [WIDTH-1:0] reference(logic [WIDTH-1:0] value, int amount);
    logic [WIDTH-1:0] result;
    for (int r = 0; r < WIDTH; r++) begin
      result[r] = value[(r+amount)%WIDTH];
    end
    return result;
  endfunction

  task automatic apply(logic [WIDTH-1:0] value, int amount);
    in = value;
    shift = SHIFT_W'(amount);
    #1;
    expected = reference(value, amount);
    if (out == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("ERROR rot %0d: shift %0d in %h out %h expected %h", WIDTH, amount, value, out,
                 expected);
      end
    end
  endtask

  initial begin
    done   = 0;
    passed = 0;
    failed = 0;
    process::self().srandom(SEED);

    // Every shift with a single set bit at every position
    for (int amount = 0; amount < (1 << SHIFT_W); amount++) begin
      for (int position = 0; position < WIDTH; position++) begin
        apply(WIDTH'(1) << position, amount);
      end
    end

    // Random words and shifts
    for (int vector = 0; vector < VECTORS; vector++) begin
      apply(random_word(), $urandom_range(0, (1 << SHIFT_W) - 1));
    end

    $display("rot %0d by %0d-bit shift: %0d passed, %0d failed", WIDTH, SHIFT_W, passed, failed);
    done = 1;
  end

endmodule

module tb_rot;

  logic done  [4];
  int   passed[4];
  int   failed[4];

  rot_harness #(
      .WIDTH  (128),
      .SHIFT_W(7),
      .SEED   (21)
  ) u_rot_128 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  rot_harness #(
      .WIDTH  (96),
      .SHIFT_W(7),
      .SEED   (22)
  ) u_rot_96 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  rot_harness #(
      .WIDTH  (8),
      .SHIFT_W(3),
      .SEED   (23)
  ) u_rot_8 (
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  rot_harness #(
      .WIDTH  (5),
      .SHIFT_W(4),
      .SEED   (24)
  ) u_rot_5 (
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  initial begin
    int total_passed;
    int total_failed;
    #1;
    wait (done[0] && done[1] && done[2] && done[3]);
    total_passed = passed[0] + passed[1] + passed[2] + passed[3];
    total_failed = failed[0] + failed[1] + failed[2] + failed[3];
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "rotator test failed");
    $finish;
  end

endmodule
