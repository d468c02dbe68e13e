// Write-path encoder cover points

module tkn_enc_cov (
    input logic clk,
    input logic rst_n,
    input logic s_host_tvalid,
    input logic s_host_tready,
    input logic s_host_tlast,
    input logic m_wr_tvalid,
    input logic m_wr_tready
);

  localparam int SECTOR_LAST_BEAT = 259;

  wire host_fire = s_host_tvalid && s_host_tready;

  // Count the beats of the host sector in progress
  logic [8:0] host_beat;
  always @(posedge clk) begin
    if (!rst_n) host_beat <= '0;
    else if (host_fire) host_beat <= s_host_tlast ? '0 : host_beat + 9'd1;
  end

  // Misframed sectors, short and long
  cov_enc_short_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_fire && s_host_tlast && host_beat < 9'(SECTOR_LAST_BEAT));

  cov_enc_long_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_fire && !s_host_tlast && host_beat == 9'(SECTOR_LAST_BEAT));

  // Backpressure on both streams
  cov_enc_host_wait :
  cover property (@(posedge clk) disable iff (!rst_n) s_host_tvalid && !s_host_tready);

  cov_enc_channel_wait :
  cover property (@(posedge clk) disable iff (!rst_n) m_wr_tvalid && !m_wr_tready);

endmodule
