// Threshold, retry and LLR tables

module tkn_reg_tables (
    clk,
    rst_n,
    apb_wr_en,
    paddr,
    pwdata,
    pstrb,
    table_rd_data,
    table_hit,
    reg_bf_thr,
    reg_retry_act,
    reg_retry_commit,
    reg_llr_act
);

  `include "tkn_defs.vh"

  localparam integer THR_TABLE_W = TKN_THR_ENTRIES * TKN_THR_ENTRY_W;
  localparam integer WMAX_W = TKN_WEIGHT_W;
  localparam integer THR_LSB = 16;
  localparam integer SWEEP_BIT = 20;
  localparam integer RETRY_ENTRIES = 16;
  localparam integer RETRY_LO_W = 4 * TKN_OFS_W;
  localparam integer RETRY_HI_W = 3 * TKN_OFS_W;
  localparam integer LLR_TABLES = 8;
  localparam integer COMMIT_RETRY = 0;
  localparam integer COMMIT_LLR = 1;

  // Address windows (bytes)
  localparam [11:0] BF_THR_END = TKN_R_BF_THR + 12'h020;
  localparam [11:0] RETRY_END = TKN_R_RETRY + 12'h080;
  localparam [11:0] LLR_END = TKN_R_LLR + 12'h020;
  localparam [11:0] RETRY_ACT_END = TKN_R_RETRY_ACT + 12'h080;
  localparam [11:0] LLR_ACT_END = TKN_R_LLR_ACT + 12'h020;

  input wire clk;
  input wire rst_n;
  input wire apb_wr_en;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  output reg [31:0] table_rd_data;
  output reg table_hit;
  output wire [THR_TABLE_W-1:0] reg_bf_thr;
  output wire [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  output wire reg_retry_commit;
  output wire [TKN_LLR_ALL_W-1:0] reg_llr_act;

  // Byte lanes of a partial write
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      merge = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
      end
    end
  endfunction

  wire [11:0] offset;
  wire [2:0] bf_index;
  wire [3:0] retry_index;
  wire retry_high;
  wire [2:0] llr_index;
  wire bf_hit;
  wire retry_hit;
  wire llr_hit;
  wire commit_hit;
  wire retry_act_hit;
  wire llr_act_hit;
  wire retry_commit;
  wire llr_commit;
  reg retry_commit_q;

  assign offset = {paddr[11:2], 2'b00};
  assign bf_hit = (offset >= TKN_R_BF_THR) && (offset < BF_THR_END);
  assign retry_hit = (offset >= TKN_R_RETRY) && (offset < RETRY_END);
  assign llr_hit = (offset >= TKN_R_LLR) && (offset < LLR_END);
  assign commit_hit = (offset == TKN_R_TABLE_COMMIT);
  assign retry_act_hit = (offset >= TKN_R_RETRY_ACT) && (offset < RETRY_ACT_END);
  assign llr_act_hit = (offset >= TKN_R_LLR_ACT) && (offset < LLR_ACT_END);
  assign retry_commit = apb_wr_en && commit_hit && pstrb[0] && pwdata[COMMIT_RETRY];
  assign llr_commit = apb_wr_en && commit_hit && pstrb[0] && pwdata[COMMIT_LLR];

  // The windows are aligned to their size except BF_THR, whose index wraps
  localparam [2:0] BF_BASE_INDEX = TKN_R_BF_THR[4:2];
  wire [1:0] paddr_byte_unused;

  assign paddr_byte_unused = paddr[1:0];
  assign bf_index = paddr[4:2] - BF_BASE_INDEX;
  assign retry_index = paddr[6:3];
  assign retry_high = paddr[2];
  assign llr_index = paddr[4:2];

  reg [TKN_THR_ENTRIES*WMAX_W-1:0] bf_wmax;
  reg [TKN_THR_ENTRIES*TKN_THR_W-1:0] bf_thr;
  reg [TKN_THR_ENTRIES-1:0] bf_sweep;
  reg [RETRY_ENTRIES*RETRY_LO_W-1:0] retry_lo;
  reg [RETRY_ENTRIES*RETRY_HI_W-1:0] retry_hi;
  reg [RETRY_ENTRIES*RETRY_LO_W-1:0] retry_act_lo;
  reg [RETRY_ENTRIES*RETRY_HI_W-1:0] retry_act_hi;
  reg [LLR_TABLES*32-1:0] llr;
  reg [LLR_TABLES*32-1:0] llr_act;

  wire [31:0] bf_value;
  wire [31:0] retry_value;
  wire [31:0] llr_value;
  wire [31:0] bf_merged;
  wire [31:0] retry_merged;
  wire [31:0] llr_merged;

  assign bf_value = {
    {(31 - SWEEP_BIT) {1'b0}},
    bf_sweep[bf_index],
    {(SWEEP_BIT - THR_LSB - TKN_THR_W) {1'b0}},
    bf_thr[bf_index*TKN_THR_W+:TKN_THR_W],
    {(THR_LSB - WMAX_W) {1'b0}},
    bf_wmax[bf_index*WMAX_W+:WMAX_W]
  };
  assign retry_value = retry_high ?
      {{(32 - RETRY_HI_W) {1'b0}}, retry_hi[retry_index*RETRY_HI_W+:RETRY_HI_W]} :
      retry_lo[retry_index*RETRY_LO_W+:RETRY_LO_W];
  assign llr_value = llr[llr_index*32+:32];

  assign bf_merged = merge(bf_value, pwdata, pstrb);
  assign retry_merged = merge(retry_value, pwdata, pstrb);
  assign llr_merged = merge(llr_value, pwdata, pstrb);

  wire [16:0] bf_merged_unused;

  assign bf_merged_unused = {
    bf_merged[31:SWEEP_BIT+1], bf_merged[SWEEP_BIT-1:THR_LSB+TKN_THR_W], bf_merged[THR_LSB-1:WMAX_W]
  };

  // Reset retry offsets: -2, +2, -4, +4 and so on to +16
  wire [RETRY_ENTRIES*RETRY_LO_W-1:0] retry_lo_reset;
  wire [RETRY_ENTRIES*RETRY_HI_W-1:0] retry_hi_reset;

  genvar retry_entry;
  generate
    for (
        retry_entry = 0; retry_entry < RETRY_ENTRIES; retry_entry = retry_entry + 1
    ) begin : g_retry_reset
      localparam integer MAGNITUDE = 2 * ((retry_entry >> 1) + 1);
      localparam integer SIGNED_OFFSET = (retry_entry % 2 == 1) ? MAGNITUDE : 256 - MAGNITUDE;
      localparam [TKN_OFS_W-1:0] OFFSET = SIGNED_OFFSET[TKN_OFS_W-1:0];

      assign retry_lo_reset[retry_entry*RETRY_LO_W+:RETRY_LO_W] = {4{OFFSET}};
      assign retry_hi_reset[retry_entry*RETRY_HI_W+:RETRY_HI_W] = {3{OFFSET}};
    end
  endgenerate

  // Reset thresholds: entries 0 and 1 differ from the others
  localparam [WMAX_W-1:0] WMAX0_RESET = TKN_BF_THR0_RESET[WMAX_W-1:0];
  localparam [WMAX_W-1:0] WMAX1_RESET = TKN_BF_THR1_RESET[WMAX_W-1:0];
  localparam [WMAX_W-1:0] WMAXN_RESET = TKN_BF_THRN_RESET[WMAX_W-1:0];
  localparam [TKN_THR_W-1:0] THR0_RESET = TKN_BF_THR0_RESET[THR_LSB+:TKN_THR_W];
  localparam [TKN_THR_W-1:0] THR1_RESET = TKN_BF_THR1_RESET[THR_LSB+:TKN_THR_W];
  localparam [TKN_THR_W-1:0] THRN_RESET = TKN_BF_THRN_RESET[THR_LSB+:TKN_THR_W];
  localparam [0:0] SWEEP0_RESET = TKN_BF_THR0_RESET[SWEEP_BIT];
  localparam [0:0] SWEEP1_RESET = TKN_BF_THR1_RESET[SWEEP_BIT];
  localparam [0:0] SWEEPN_RESET = TKN_BF_THRN_RESET[SWEEP_BIT];
  localparam [TKN_THR_ENTRIES*WMAX_W-1:0] WMAX_RESET = {
    {(TKN_THR_ENTRIES - 2) {WMAXN_RESET}}, WMAX1_RESET, WMAX0_RESET
  };
  localparam [TKN_THR_ENTRIES*TKN_THR_W-1:0] THR_RESET = {
    {(TKN_THR_ENTRIES - 2) {THRN_RESET}}, THR1_RESET, THR0_RESET
  };
  localparam [TKN_THR_ENTRIES-1:0] SWEEP_RESET = {
    {(TKN_THR_ENTRIES - 2) {SWEEPN_RESET}}, SWEEP1_RESET, SWEEP0_RESET
  };

  // Write the shadows and commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_wmax <= WMAX_RESET;
      bf_thr <= THR_RESET;
      bf_sweep <= SWEEP_RESET;
      retry_lo <= retry_lo_reset;
      retry_hi <= retry_hi_reset;
      retry_act_lo <= retry_lo_reset;
      retry_act_hi <= retry_hi_reset;
      llr <= {LLR_TABLES{TKN_LLR_RESET}};
      llr_act <= {LLR_TABLES{TKN_LLR_RESET}};
    end else if (apb_wr_en) begin
      if (bf_hit) begin
        bf_wmax[bf_index*WMAX_W+:WMAX_W] <= bf_merged[WMAX_W-1:0];
        bf_thr[bf_index*TKN_THR_W+:TKN_THR_W] <= bf_merged[THR_LSB+:TKN_THR_W];
        bf_sweep[bf_index] <= bf_merged[SWEEP_BIT];
      end
      if (retry_hit && retry_high) begin
        retry_hi[retry_index*RETRY_HI_W+:RETRY_HI_W] <= retry_merged[RETRY_HI_W-1:0];
      end
      if (retry_hit && !retry_high) begin
        retry_lo[retry_index*RETRY_LO_W+:RETRY_LO_W] <= retry_merged;
      end
      if (llr_hit) begin
        llr[llr_index*32+:32] <= llr_merged;
      end
      if (retry_commit) begin
        retry_act_lo <= retry_lo;
        retry_act_hi <= retry_hi;
      end
      if (llr_commit) begin
        llr_act <= llr;
      end
    end
  end

  // Mark the first cycle of a new active retry table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_commit_q <= 1'b0;
    end else begin
      retry_commit_q <= retry_commit;
    end
  end

  assign reg_retry_commit = retry_commit_q;

  // Select the read data
  always @(*) begin
    table_rd_data = 32'd0;
    table_hit = 1'b1;
    if (bf_hit) begin
      table_rd_data = bf_value;
    end else if (retry_hit) begin
      table_rd_data = retry_value;
    end else if (llr_hit) begin
      table_rd_data = llr_value;
    end else if (retry_act_hit) begin
      table_rd_data = retry_high ?
          {{(32 - RETRY_HI_W) {1'b0}}, retry_act_hi[retry_index*RETRY_HI_W+:RETRY_HI_W]} :
          retry_act_lo[retry_index*RETRY_LO_W+:RETRY_LO_W];
    end else if (llr_act_hit) begin
      table_rd_data = llr_act[llr_index*32+:32];
    end else if (!commit_hit) begin
      table_hit = 1'b0;
    end
  end

  // Pack the active retry entries for the sequencer, level 1 in the low byte
  generate
    for (
        retry_entry = 0; retry_entry < RETRY_ENTRIES; retry_entry = retry_entry + 1
    ) begin : g_retry_act
      assign reg_retry_act[retry_entry*TKN_OFFSETS_W+:TKN_OFFSETS_W] = {
        retry_act_hi[retry_entry*RETRY_HI_W+:RETRY_HI_W],
        retry_act_lo[retry_entry*RETRY_LO_W+:RETRY_LO_W]
      };
    end
  endgenerate

  assign reg_llr_act = llr_act;

  // Pack the threshold entries for the decoder, {SWEEP, THR, WMAX} each
  genvar thr_entry;
  generate
    for (thr_entry = 0; thr_entry < TKN_THR_ENTRIES; thr_entry = thr_entry + 1) begin : g_bf_thr
      assign reg_bf_thr[thr_entry*TKN_THR_ENTRY_W+:TKN_THR_ENTRY_W] = {
        bf_sweep[thr_entry],
        bf_thr[thr_entry*TKN_THR_W+:TKN_THR_W],
        bf_wmax[thr_entry*WMAX_W+:WMAX_W]
      };
    end
  endgenerate

endmodule
