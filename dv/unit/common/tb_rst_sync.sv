// Reset synchronizer unit test

module tb_rst_sync;

  localparam int ROUNDS = 50;

  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n_out;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  tkn_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("ERROR rst_sync: %s at %0t", what, $time);
    end
  endtask

  initial begin
    process::self().srandom(81);
    rst_n_in = 1'b1;
    #1 rst_n_in = 1'b0;
    #1 check(!rst_n_out, "output high in reset");

    for (int round = 0; round < ROUNDS; round++) begin
      // Release just after a falling edge, then count rising edges
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n_in = 1'b1;
      @(posedge clk);
      #1 check(!rst_n_out, "released after one edge");
      @(posedge clk);
      #1 check(rst_n_out, "not released after two edges");

      // Stay released for a while
      repeat ($urandom_range(
          1, 20
      )) begin
        @(posedge clk);
        #1 check(rst_n_out, "dropped while the input is high");
      end

      // Assert between edges, with no clock edge needed
      @(posedge clk);
      repeat ($urandom_range(1, 8)) #1;
      rst_n_in = 1'b0;
      #1 check(!rst_n_out, "not asserted at once");
      @(posedge clk);
      #1 check(!rst_n_out, "released while the input is low");
    end

    $display("rst_sync: %0d rounds", ROUNDS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "rst_sync test failed");
    $finish;
  end

endmodule
