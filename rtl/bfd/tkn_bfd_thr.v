// Bit-flipping threshold table
module tkn_bfd_thr (
    clk,
    rst_n,
    reg_bf_thr_wr_en,
    reg_bf_thr_wr_idx,
    reg_bf_thr_wr_data,
    bfd_thr_table
);

  `include "tkn_defs.vh"

  localparam integer THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;

  // Register fields of BF_THR
  localparam integer WMAX_W = TKN_WEIGHT_W;
  localparam integer THR_LSB = 16;
  localparam integer SWEEP_BIT = 20;

  input wire clk;
  input wire rst_n;
  input wire reg_bf_thr_wr_en;
  input wire [TKN_THR_IDX_W-1:0] reg_bf_thr_wr_idx;
  input wire [TKN_THR_ENTRY_W-1:0] reg_bf_thr_wr_data;
  output wire [THR_TABLE_W-1:0] bfd_thr_table;

  // Pack a register reset value as a table entry, {SWEEP, THR, WMAX}
  function [TKN_THR_ENTRY_W-1:0] entry_of;
    input [31:0] value;
    begin
      entry_of = {value[SWEEP_BIT], value[THR_LSB+:TKN_THR_W], value[WMAX_W-1:0]};
    end
  endfunction

  localparam [TKN_THR_ENTRY_W-1:0] ENTRY0_RESET = entry_of(TKN_BF_THR0_RESET);
  localparam [TKN_THR_ENTRY_W-1:0] ENTRY1_RESET = entry_of(TKN_BF_THR1_RESET);
  localparam [TKN_THR_ENTRY_W-1:0] ENTRYN_RESET = entry_of(TKN_BF_THRN_RESET);
  localparam [THR_TABLE_W-1:0] TABLE_RESET = {
    {(TKN_THR_ENTRIES - 2) {ENTRYN_RESET}}, ENTRY1_RESET, ENTRY0_RESET
  };

  reg [THR_TABLE_W-1:0] bfd_thr_q;

  // Keep the decoder's own copy, written one entry at a time as tkn_reg
  // passes each APB write on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfd_thr_q <= TABLE_RESET;
    end else if (reg_bf_thr_wr_en) begin
      bfd_thr_q[reg_bf_thr_wr_idx*TKN_THR_ENTRY_W+:TKN_THR_ENTRY_W] <= reg_bf_thr_wr_data;
    end
  end

  assign bfd_thr_table = bfd_thr_q;

endmodule
