// Reset synchronizer

module tkn_rst_sync (
    clk,
    rst_n_in,
    rst_n_out,
    rst_ready_out
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;
  output wire rst_ready_out;

  reg rst_sync_s1;
  reg rst_sync_s2;
  reg rst_ready_s2;

  // Assert at once, release after two clock edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_sync_s1  <= 1'b0;
      rst_sync_s2  <= 1'b0;
      rst_ready_s2 <= 1'b0;
    end else begin
      rst_sync_s1  <= 1'b1;
      rst_sync_s2  <= rst_sync_s1;
      rst_ready_s2 <= rst_sync_s1 | rst_ready_s2;
    end
  end

  // A copy of the last stage drives the APB ready alone, so that its timing
  // does not depend on the reset tree. The copy holds itself set, which keeps
  // synthesis from merging it with the release stage.
  assign rst_n_out = rst_sync_s2;
  assign rst_ready_out = rst_ready_s2;

endmodule
