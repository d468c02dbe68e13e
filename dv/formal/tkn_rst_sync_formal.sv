// Reset synchronizer proof harness

module tkn_rst_sync_formal (
    input logic clk,
    input logic rst_n_in
);

  logic       rst_n_out;
  logic [1:0] edges_high;

  tkn_rst_sync u_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n_in);

  // Count the clock edges since the input was released
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges_high <= 2'd0;
    end else if (edges_high != 2'd2) begin
      edges_high <= edges_high + 2'd1;
    end
  end

  // Properties
  always @(*) begin
    if (started) begin
      a_assert_at_once : assert (rst_n_in || !rst_n_out);
      a_release_second_edge : assert (rst_n_out == (edges_high == 2'd2));
    end
  end

endmodule
