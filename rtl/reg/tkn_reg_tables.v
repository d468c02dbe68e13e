// Threshold, retry and LLR tables

module tkn_reg_tables (
    clk,
    rst_n,
    reg_apb_wr_en,
    paddr,
    pwdata,
    pstrb,
    reg_table_rd_data,
    reg_table_hit,
    reg_bf_thr,
    reg_retry_act,
    reg_retry_commit,
    reg_retry_kept,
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
  input wire reg_apb_wr_en;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  output reg [31:0] reg_table_rd_data;
  output reg reg_table_hit;
  output wire [THR_TABLE_W-1:0] reg_bf_thr;
  output wire [TKN_RETRY_ALL_W-1:0] reg_retry_act;
  output wire reg_retry_commit;
  output reg [TKN_RETRY_ALL_W-1:0] reg_retry_kept;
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

  wire [11:0] reg_offset;
  wire [2:0] reg_bf_index;
  wire [3:0] reg_retry_index;
  wire reg_retry_high;
  wire [2:0] reg_llr_index;
  wire reg_bf_hit;
  wire reg_retry_hit;
  wire reg_llr_hit;
  wire reg_commit_hit;
  wire reg_retry_act_hit;
  wire reg_llr_act_hit;
  wire reg_retry_commit_req;
  wire reg_llr_commit_req;
  reg reg_retry_commit_q;

  assign reg_offset = {paddr[11:2], 2'b00};
  assign reg_bf_hit = (reg_offset >= TKN_R_BF_THR) && (reg_offset < BF_THR_END);
  assign reg_retry_hit = (reg_offset >= TKN_R_RETRY) && (reg_offset < RETRY_END);
  assign reg_llr_hit = (reg_offset >= TKN_R_LLR) && (reg_offset < LLR_END);
  assign reg_commit_hit = (reg_offset == TKN_R_TABLE_COMMIT);
  assign reg_retry_act_hit = (reg_offset >= TKN_R_RETRY_ACT) && (reg_offset < RETRY_ACT_END);
  assign reg_llr_act_hit = (reg_offset >= TKN_R_LLR_ACT) && (reg_offset < LLR_ACT_END);
  assign reg_retry_commit_req = reg_apb_wr_en && reg_commit_hit && pstrb[0] && pwdata[COMMIT_RETRY];
  assign reg_llr_commit_req = reg_apb_wr_en && reg_commit_hit && pstrb[0] && pwdata[COMMIT_LLR];

  // The windows are aligned to their size except BF_THR, whose index wraps
  localparam [2:0] BF_BASE_INDEX = TKN_R_BF_THR[4:2];
  wire [1:0] reg_paddr_byte_unused;

  assign reg_paddr_byte_unused = paddr[1:0];
  assign reg_bf_index = paddr[4:2] - BF_BASE_INDEX;
  assign reg_retry_index = paddr[6:3];
  assign reg_retry_high = paddr[2];
  assign reg_llr_index = paddr[4:2];

  reg [TKN_THR_ENTRIES*WMAX_W-1:0] reg_bf_wmax_q;
  reg [TKN_THR_ENTRIES*TKN_THR_W-1:0] reg_bf_thr_q;
  reg [TKN_THR_ENTRIES-1:0] reg_bf_sweep_q;
  reg [RETRY_ENTRIES*RETRY_LO_W-1:0] reg_retry_lo_q;
  reg [RETRY_ENTRIES*RETRY_HI_W-1:0] reg_retry_hi_q;
  reg [RETRY_ENTRIES*RETRY_LO_W-1:0] reg_retry_act_lo_q;
  reg [RETRY_ENTRIES*RETRY_HI_W-1:0] reg_retry_act_hi_q;
  reg [LLR_TABLES*32-1:0] reg_llr_q;
  reg [LLR_TABLES*32-1:0] reg_llr_act_q;

  reg [31:0] reg_bf_value;
  reg [RETRY_LO_W-1:0] reg_retry_lo_value;
  reg [RETRY_HI_W-1:0] reg_retry_hi_value;
  reg [RETRY_LO_W-1:0] reg_retry_act_lo_value;
  reg [RETRY_HI_W-1:0] reg_retry_act_hi_value;
  reg [31:0] reg_llr_value;
  reg [31:0] reg_llr_act_value;
  wire [31:0] reg_retry_value;
  wire [31:0] reg_retry_act_value;
  wire [31:0] reg_bf_merged;
  wire [31:0] reg_retry_merged;
  wire [31:0] reg_llr_merged;

  // Read the entries as AND-ORs over the decoded index
  integer thr_slot;
  integer retry_slot;
  integer llr_slot;

  always @(*) begin
    reg_bf_value = 32'd0;
    for (thr_slot = 0; thr_slot < TKN_THR_ENTRIES; thr_slot = thr_slot + 1) begin
      reg_bf_value = reg_bf_value | ({32{reg_bf_index == thr_slot[2:0]}} & {
        {(31 - SWEEP_BIT) {1'b0}},
        reg_bf_sweep_q[thr_slot],
        {(SWEEP_BIT - THR_LSB - TKN_THR_W) {1'b0}},
        reg_bf_thr_q[thr_slot*TKN_THR_W+:TKN_THR_W],
        {(THR_LSB - WMAX_W) {1'b0}},
        reg_bf_wmax_q[thr_slot*WMAX_W+:WMAX_W]
      });
    end
  end

  always @(*) begin
    reg_retry_lo_value = {RETRY_LO_W{1'b0}};
    reg_retry_hi_value = {RETRY_HI_W{1'b0}};
    reg_retry_act_lo_value = {RETRY_LO_W{1'b0}};
    reg_retry_act_hi_value = {RETRY_HI_W{1'b0}};
    for (retry_slot = 0; retry_slot < RETRY_ENTRIES; retry_slot = retry_slot + 1) begin
      reg_retry_lo_value = reg_retry_lo_value | ({RETRY_LO_W{reg_retry_index == retry_slot[3:0]}} &
          reg_retry_lo_q[retry_slot*RETRY_LO_W+:RETRY_LO_W]);
      reg_retry_hi_value = reg_retry_hi_value | ({RETRY_HI_W{reg_retry_index == retry_slot[3:0]}} &
          reg_retry_hi_q[retry_slot*RETRY_HI_W+:RETRY_HI_W]);
      reg_retry_act_lo_value = reg_retry_act_lo_value |
          ({RETRY_LO_W{reg_retry_index == retry_slot[3:0]}} &
          reg_retry_act_lo_q[retry_slot*RETRY_LO_W+:RETRY_LO_W]);
      reg_retry_act_hi_value = reg_retry_act_hi_value |
          ({RETRY_HI_W{reg_retry_index == retry_slot[3:0]}} &
          reg_retry_act_hi_q[retry_slot*RETRY_HI_W+:RETRY_HI_W]);
    end
  end

  always @(*) begin
    reg_llr_value = 32'd0;
    reg_llr_act_value = 32'd0;
    for (llr_slot = 0; llr_slot < LLR_TABLES; llr_slot = llr_slot + 1) begin
      reg_llr_value = reg_llr_value |
          ({32{reg_llr_index == llr_slot[2:0]}} & reg_llr_q[llr_slot*32+:32]);
      reg_llr_act_value = reg_llr_act_value |
          ({32{reg_llr_index == llr_slot[2:0]}} & reg_llr_act_q[llr_slot*32+:32]);
    end
  end

  assign reg_retry_value = reg_retry_high ? {{(32 - RETRY_HI_W) {1'b0}}, reg_retry_hi_value} :
      reg_retry_lo_value;
  assign reg_retry_act_value = reg_retry_high ?
      {{(32 - RETRY_HI_W) {1'b0}}, reg_retry_act_hi_value} : reg_retry_act_lo_value;

  assign reg_bf_merged = merge(reg_bf_value, pwdata, pstrb);
  assign reg_retry_merged = merge(reg_retry_value, pwdata, pstrb);
  assign reg_llr_merged = merge(reg_llr_value, pwdata, pstrb);

  wire [16:0] reg_bf_merged_unused;

  assign reg_bf_merged_unused = {
    reg_bf_merged[31:SWEEP_BIT+1],
    reg_bf_merged[SWEEP_BIT-1:THR_LSB+TKN_THR_W],
    reg_bf_merged[THR_LSB-1:WMAX_W]
  };

  // Reset retry offsets: -2, +2, -4, +4 and so on to +16
  wire [RETRY_ENTRIES*RETRY_LO_W-1:0] reg_retry_lo_reset;
  wire [RETRY_ENTRIES*RETRY_HI_W-1:0] reg_retry_hi_reset;

  genvar retry_entry;
  generate
    for (
        retry_entry = 0; retry_entry < RETRY_ENTRIES; retry_entry = retry_entry + 1
    ) begin : g_retry_reset
      localparam integer MAGNITUDE = 2 * ((retry_entry >> 1) + 1);
      localparam integer SIGNED_OFFSET = (retry_entry % 2 == 1) ? MAGNITUDE : 256 - MAGNITUDE;
      localparam [TKN_OFS_W-1:0] OFFSET = SIGNED_OFFSET[TKN_OFS_W-1:0];

      assign reg_retry_lo_reset[retry_entry*RETRY_LO_W+:RETRY_LO_W] = {4{OFFSET}};
      assign reg_retry_hi_reset[retry_entry*RETRY_HI_W+:RETRY_HI_W] = {3{OFFSET}};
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
      reg_bf_wmax_q <= WMAX_RESET;
      reg_bf_thr_q <= THR_RESET;
      reg_bf_sweep_q <= SWEEP_RESET;
      reg_retry_lo_q <= reg_retry_lo_reset;
      reg_retry_hi_q <= reg_retry_hi_reset;
      reg_retry_act_lo_q <= reg_retry_lo_reset;
      reg_retry_act_hi_q <= reg_retry_hi_reset;
      reg_llr_q <= {LLR_TABLES{TKN_LLR_RESET}};
      reg_llr_act_q <= {LLR_TABLES{TKN_LLR_RESET}};
    end else if (reg_apb_wr_en) begin
      if (reg_bf_hit) begin
        reg_bf_wmax_q[reg_bf_index*WMAX_W+:WMAX_W] <= reg_bf_merged[WMAX_W-1:0];
        reg_bf_thr_q[reg_bf_index*TKN_THR_W+:TKN_THR_W] <= reg_bf_merged[THR_LSB+:TKN_THR_W];
        reg_bf_sweep_q[reg_bf_index] <= reg_bf_merged[SWEEP_BIT];
      end
      if (reg_retry_hit && reg_retry_high) begin
        reg_retry_hi_q[reg_retry_index*RETRY_HI_W+:RETRY_HI_W] <= reg_retry_merged[RETRY_HI_W-1:0];
      end
      if (reg_retry_hit && !reg_retry_high) begin
        reg_retry_lo_q[reg_retry_index*RETRY_LO_W+:RETRY_LO_W] <= reg_retry_merged;
      end
      if (reg_llr_hit) begin
        reg_llr_q[reg_llr_index*32+:32] <= reg_llr_merged;
      end
      if (reg_retry_commit_req) begin
        reg_retry_act_lo_q <= reg_retry_lo_q;
        reg_retry_act_hi_q <= reg_retry_hi_q;
      end
      if (reg_llr_commit_req) begin
        reg_llr_act_q <= reg_llr_q;
      end
    end
  end

  // Mark the first cycle of a new active retry table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_retry_commit_q <= 1'b0;
    end else begin
      reg_retry_commit_q <= reg_retry_commit_req;
    end
  end

  assign reg_retry_commit = reg_retry_commit_q;

  // Keep the active retry table of before the commit
  always @(posedge clk) begin
    if (reg_retry_commit_req) begin
      reg_retry_kept <= reg_retry_act;
    end
  end

  // Select the read data
  always @(*) begin
    reg_table_rd_data = 32'd0;
    reg_table_hit = 1'b1;
    if (reg_bf_hit) begin
      reg_table_rd_data = reg_bf_value;
    end else if (reg_retry_hit) begin
      reg_table_rd_data = reg_retry_value;
    end else if (reg_llr_hit) begin
      reg_table_rd_data = reg_llr_value;
    end else if (reg_retry_act_hit) begin
      reg_table_rd_data = reg_retry_act_value;
    end else if (reg_llr_act_hit) begin
      reg_table_rd_data = reg_llr_act_value;
    end else if (!reg_commit_hit) begin
      reg_table_hit = 1'b0;
    end
  end

  // Pack the active retry entries for the sequencer, level 1 in the low byte
  generate
    for (
        retry_entry = 0; retry_entry < RETRY_ENTRIES; retry_entry = retry_entry + 1
    ) begin : g_retry_act
      assign reg_retry_act[retry_entry*TKN_OFFSETS_W+:TKN_OFFSETS_W] = {
        reg_retry_act_hi_q[retry_entry*RETRY_HI_W+:RETRY_HI_W],
        reg_retry_act_lo_q[retry_entry*RETRY_LO_W+:RETRY_LO_W]
      };
    end
  endgenerate

  assign reg_llr_act = reg_llr_act_q;

  // Pack the threshold entries for the decoder, {SWEEP, THR, WMAX} each
  genvar thr_entry;
  generate
    for (thr_entry = 0; thr_entry < TKN_THR_ENTRIES; thr_entry = thr_entry + 1) begin : g_bf_thr
      assign reg_bf_thr[thr_entry*TKN_THR_ENTRY_W+:TKN_THR_ENTRY_W] = {
        reg_bf_sweep_q[thr_entry],
        reg_bf_thr_q[thr_entry*TKN_THR_W+:TKN_THR_W],
        reg_bf_wmax_q[thr_entry*WMAX_W+:WMAX_W]
      };
    end
  endgenerate

endmodule
