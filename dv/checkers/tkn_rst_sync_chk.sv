// Reset synchronizer checker

module tkn_rst_sync_chk (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // Clock edges since the input was released, up to two
  logic [1:0] edges_high;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges_high <= 2'd0;
    end else if (edges_high != 2'd2) begin
      edges_high <= edges_high + 2'd1;
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Assert at once
  a_assert_at_once :
  assert property (@(posedge clk) started && !rst_n_in |-> !rst_n_out)
  else $error("tkn_rst_sync_chk: output released while the input is in reset");

  // Release on the second clock edge after the input
  a_release_second_edge :
  assert property (@(posedge clk) started |-> rst_n_out == (edges_high == 2'd2))
  else $error("tkn_rst_sync_chk: release not on the second edge (%0d edges)", edges_high);

  c_release :
  cover property (@(posedge clk) started && rst_n_out && !$past(rst_n_out));

endmodule
