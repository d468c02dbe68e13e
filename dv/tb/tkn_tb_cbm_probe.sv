// Buffer manager events counted for the tests

module tkn_tb_cbm_probe (
    clk,
    rst_n,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    cbm_sws_owner,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
    lsd_cbm_done
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rrs_cbm_sws_valid;
  input logic cbm_rrs_sws_ready;
  input logic [TKN_SWS_W-1:0] cbm_sws_owner;
  input logic cbm_out_valid;
  input logic out_cbm_ready;
  input logic cbm_out_soft;
  input logic lsd_cbm_done;

  // Working-set request that finds the set taken, counted once per request
  logic waiting_q;

  wire busy_request = rrs_cbm_sws_valid && !cbm_rrs_sws_ready && cbm_sws_owner != TKN_SWS_FREE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_q <= 1'b0;
    else waiting_q <= rrs_cbm_sws_valid && !cbm_rrs_sws_ready;
  end

  // Cycles since the working set returned to FREE, saturated, and not counted
  // after reset, which frees the set without a codeword waiting
  localparam int REGRANT_CYCLES = 128;

  int free_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_cycles <= REGRANT_CYCLES;
    else if (cbm_sws_owner != TKN_SWS_FREE) free_cycles <= 0;
    else if (free_cycles < REGRANT_CYCLES) free_cycles <= free_cycles + 1;
  end

  // Count held requests, grants to a waiting codeword and hard offers around soft decodes
  always @(posedge clk) begin
    if (rst_n && tkn_tb_pkg::env != null) begin
      if (busy_request && !waiting_q) tkn_tb_pkg::env.sb.sws_busy_requests++;
      if (rrs_cbm_sws_valid && cbm_rrs_sws_ready && free_cycles < REGRANT_CYCLES)
        tkn_tb_pkg::env.sb.sws_waiting_grants++;
      if (cbm_out_valid && !cbm_out_soft && !out_cbm_ready && cbm_sws_owner == TKN_SWS_DECODE)
        tkn_tb_pkg::env.sb.hard_held_decode_cycles++;
      if (cbm_out_valid && !cbm_out_soft && !out_cbm_ready && lsd_cbm_done)
        tkn_tb_pkg::env.sb.hard_held_soft_done++;
    end
  end

endmodule

bind tkn_cbm tkn_tb_cbm_probe u_tb_cbm_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .rrs_cbm_sws_valid(rrs_cbm_sws_valid),
    .cbm_rrs_sws_ready(cbm_rrs_sws_ready),
    .cbm_sws_owner    (cbm_sws_owner),
    .cbm_out_valid    (cbm_out_valid),
    .out_cbm_ready    (out_cbm_ready),
    .cbm_out_soft     (cbm_out_soft),
    .lsd_cbm_done     (lsd_cbm_done)
);
