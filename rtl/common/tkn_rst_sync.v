// Reset synchronizer

module tkn_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;

  reg rst_sync_s1;
  reg rst_sync_s2;

  // Assert at once, release after two clock edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_sync_s1 <= 1'b0;
      rst_sync_s2 <= 1'b0;
    end else begin
      rst_sync_s1 <= 1'b1;
      rst_sync_s2 <= rst_sync_s1;
    end
  end

  assign rst_n_out = rst_sync_s2;

endmodule
