// Buffer manager cover points

module tkn_cbm_cov (
    clk,
    rst_n,
    cbm_ing_avail,
    ing_cbm_take,
    bfd_cbm_done,
    bfd_cbm_done_ok,
    bfd_cbm_done_iters,
    lsd_cbm_done,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    cbm_sws_owner,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
    cbm_out_kind
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cbm_ing_avail;
  input logic ing_cbm_take;
  input logic bfd_cbm_done;
  input logic bfd_cbm_done_ok;
  input logic [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  input logic lsd_cbm_done;
  input logic rrs_cbm_sws_valid;
  input logic cbm_rrs_sws_ready;
  input logic [TKN_SWS_W-1:0] cbm_sws_owner;
  input logic cbm_out_valid;
  input logic out_cbm_ready;
  input logic cbm_out_soft;
  input logic [TKN_KIND_W-1:0] cbm_out_kind;

  // Hard codeword taken by the output
  wire hard_out = cbm_out_valid && out_cbm_ready && !cbm_out_soft;

  // Hard offer held to the output while the soft decoder finishes
  cov_cbm_hard_held_soft_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      cbm_out_valid && !cbm_out_soft && !out_cbm_ready && lsd_cbm_done);

  // Working set granted to a codeword that waited for it. The sequencer keeps
  // a waiting codeword in its own queue and asks only once the set is free, so
  // the wait shows as a grant within twice its 64-cycle service bound of the
  // release. A request that finds the set taken never reaches tkn_cbm.
  localparam int REGRANT_CYCLES = 128;

  int free_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_cycles <= REGRANT_CYCLES;
    else if (cbm_sws_owner != TKN_SWS_FREE) free_cycles <= 0;
    else if (free_cycles < REGRANT_CYCLES) free_cycles <= free_cycles + 1;
  end

  cov_cbm_sws_regrant :
  cover property (@(posedge clk) disable iff (!rst_n)
      rrs_cbm_sws_valid && cbm_rrs_sws_ready && free_cycles < REGRANT_CYCLES);

  // Soft working set taken by the output
  cov_cbm_soft_offer :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_out_valid && cbm_out_soft && out_cbm_ready);

  // Every hard slot taken while a codeword waits for one
  cov_cbm_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) !cbm_ing_avail && !ing_cbm_take && !hard_out);

  // Bit-flipping outcomes
  cov_bfd_first_iteration :
  cover property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done && bfd_cbm_done_ok && bfd_cbm_done_iters == 5'd1
  );

  cov_bfd_last_iteration :
  cover property (@(posedge clk) disable iff (!rst_n)
      bfd_cbm_done && bfd_cbm_done_ok && int'(bfd_cbm_done_iters) == TKN_BF_MAX_ITERS);

  cov_bfd_fail :
  cover property (@(posedge clk) disable iff (!rst_n) bfd_cbm_done && !bfd_cbm_done_ok);

  // Outcome kinds offered to the output
  cov_cbm_out_erased :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_out_valid && cbm_out_kind == TKN_KIND_ERASED);

  cov_cbm_out_clean :
  cover property (@(posedge clk) disable iff (!rst_n) cbm_out_valid && cbm_out_kind == TKN_KIND_CLEAN);

endmodule
