// RAM checker test, expected to stop on a collision

module tb_ram_collision;

  logic       clk = 1'b0;
  logic       wr_en;
  logic [5:0] wr_addr;
  logic [7:0] wr_data;
  logic       rd_en;
  logic [5:0] rd_addr;
  logic [7:0] rd_data;

  always #5 clk = ~clk;

  tkn_ram_1r1w #(
      .DEPTH(40),
      .WIDTH(8)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  initial begin
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;

    // Legal traffic first
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = 6'(cycle);
      rd_en   = 1'b1;
      rd_addr = 6'(cycle + 1);
    end

    // Read and write one address together
    @(negedge clk);
    $display("ram_collision: driving a read and a write of address 7");
    wr_addr = 6'd7;
    rd_addr = 6'd7;
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);
    $display("ram_collision: the checker did not fire");
    $finish;
  end

endmodule
