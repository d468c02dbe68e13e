// Host write stream source

module tkn_tb_host_stream (
    input  logic        clk,
    input  logic        rst_n,
    output logic        s_host_tvalid,
    input  logic        s_host_tready,
    output logic [63:0] s_host_tdata,
    output logic        s_host_tlast
);
  import tkn_tb_pkg::*;

  tb_rand rng;

  // The source is reset with the block, so beats not yet taken are dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_host_tvalid <= 1'b0;
      s_host_tdata <= '0;
      s_host_tlast <= 1'b0;
      if (env != null) env.host_beats.delete();
    end else if (env != null) begin
      if (rng == null) rng = new(env.seed * 11 + 7);

      // Retire the beat taken in this cycle
      if (s_host_tvalid && s_host_tready) begin
        void'(env.host_beats.pop_front());
        env.host_taken++;
        last_progress = cycle;
      end

      // Offer the next beat, holding an offered one until it is taken
      if (!s_host_tvalid || s_host_tready) begin
        if (env.host_beats.size() > 0 && !env.host_hold && !rng.chance(env.host_gap_pm)) begin
          s_host_tvalid <= 1'b1;
          s_host_tdata <= env.host_beats[0][63:0];
          s_host_tlast <= env.host_beats[0][64];
        end else begin
          s_host_tvalid <= 1'b0;
          s_host_tlast <= 1'b0;
        end
      end
    end
  end

endmodule
