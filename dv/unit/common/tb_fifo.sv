// FIFO unit test

module fifo_harness #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 5,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] queue_model       [$];
  bit                 first_after_reset;
  int                 push_percent;
  int                 pop_percent;
  int                 transfers;

  tkn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [127:0] wide;
    wide = {$urandom(), $urandom(), $urandom(), $urandom()};
    return wide[WIDTH-1:0];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR fifo %0dx%0d: %s at %0t", WIDTH, DEPTH, what, $time);
    end
  endtask

  // Compare the outputs with the queue model, then apply this cycle's transfers
  task automatic check_cycle();
    bit push;
    bit pop;
    push = in_valid && in_ready;
    pop  = out_valid && out_ready;
    check(32'(count) == queue_model.size(), "count differs from the model");
    check(out_valid == (queue_model.size() != 0), "out_valid differs from the model");
    if (first_after_reset) begin
      check(!in_ready, "in_ready high in the first cycle after reset");
    end else begin
      check(in_ready == (queue_model.size() != DEPTH), "in_ready differs from the model");
    end
    if (out_valid && queue_model.size() != 0) begin
      check(out_data == queue_model[0], "out_data differs from the model");
    end
    if (pop && queue_model.size() != 0) begin
      void'(queue_model.pop_front());
      transfers++;
    end
    if (push) begin
      queue_model.push_back(in_data);
    end
    first_after_reset = 0;
  endtask

  task automatic drive_random();
    in_valid  = ($urandom_range(0, 99) < push_percent);
    in_data   = random_word();
    out_ready = ($urandom_range(0, 99) < pop_percent);
  endtask

  // Reset in the middle of a cycle, with traffic offered throughout
  task automatic reset_under_traffic();
    #2 rst_n = 1'b0;
    #1;
    check(!in_ready && !out_valid && count == '0, "ports open or count kept in reset");
    queue_model.delete();
    repeat (3) begin
      @(negedge clk);
      drive_random();
      check(!in_ready && !out_valid, "ports open in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1;
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    transfers = 0;
    push_percent = 50;
    pop_percent = 50;
    first_after_reset = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    process::self().srandom(SEED);

    // Give the asynchronous reset an edge, as the flops start random
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // Reset from power up
    repeat (3) @(negedge clk);
    check(!in_ready && !out_valid, "ports open in reset");
    rst_n = 1'b1;
    first_after_reset = 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix now and then
      if (cycle % 400 == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      // Reset twice in mid traffic, then offer a word in the first cycle after
      if (cycle == CYCLES / 3 || cycle == 2 * CYCLES / 3) begin
        reset_under_traffic();
        drive_random();
        in_valid = 1'b1;
      end else begin
        drive_random();
      end

      check_cycle();
      @(negedge clk);
    end

    $display("fifo %0dx%0d: %0d transfers, %0d checks passed, %0d failed", WIDTH, DEPTH, transfers,
             passed, failed);
    done = 1;
  end

endmodule

module tb_fifo;

  logic clk = 1'b0;
  logic done[4];
  int passed[4];
  int failed[4];

  always #5 clk = ~clk;

  fifo_harness #(
      .WIDTH(16),
      .DEPTH(5),
      .SEED (11)
  ) u_fifo_16x5 (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  fifo_harness #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (12)
  ) u_fifo_8x1 (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  fifo_harness #(
      .WIDTH(32),
      .DEPTH(4),
      .SEED (13)
  ) u_fifo_32x4 (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  fifo_harness #(
      .WIDTH(72),
      .DEPTH(38),
      .SEED (14)
  ) u_fifo_72x38 (
      .clk   (clk),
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
    if (total_failed != 0 || total_passed == 0) $fatal(1, "fifo test failed");
    $finish;
  end

endmodule
