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
    reg_table_wait,
    reg_bf_thr_wr_en,
    reg_bf_thr_wr_idx,
    reg_bf_thr_wr_data,
    reg_retry_commit_pending,
    rrs_retry_commit_take,
    reg_retry_commit,
    rrs_retry_rd_en,
    rrs_retry_rd_idx,
    reg_retry_rd_data,
    sfb_llr_rd_en,
    sfb_llr_rd_idx,
    reg_llr_rd_data
);

  `include "tkn_defs.vh"

  localparam integer WMAX_W = TKN_WEIGHT_W;
  localparam integer THR_LSB = 16;
  localparam integer SWEEP_BIT = 20;
  localparam integer RETRY_ENTRIES = TKN_RETRY_ENTRIES;
  localparam integer ENTRY_W = TKN_OFFSETS_W;
  localparam integer RETRY_LO_W = 32;
  localparam integer RETRY_HI_W = ENTRY_W - RETRY_LO_W;
  localparam integer LLR_TABLES = TKN_LLR_TABLES;
  localparam integer LLR_W = TKN_LLR_TABLE_W;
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
  output wire reg_table_wait;

  // Threshold table and its write forward
  output reg reg_bf_thr_wr_en;
  output reg [TKN_THR_IDX_W-1:0] reg_bf_thr_wr_idx;
  output reg [TKN_THR_ENTRY_W-1:0] reg_bf_thr_wr_data;

  // Retry table, commit and read port
  output wire reg_retry_commit_pending;
  input wire rrs_retry_commit_take;
  output wire reg_retry_commit;
  input wire rrs_retry_rd_en;
  input wire [TKN_RETRY_IDX_W-1:0] rrs_retry_rd_idx;
  output reg [ENTRY_W-1:0] reg_retry_rd_data;

  // LLR tables and read port
  input wire sfb_llr_rd_en;
  input wire [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  output reg [LLR_W-1:0] reg_llr_rd_data;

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
  wire [TKN_THR_IDX_W-1:0] reg_bf_index;
  wire [TKN_RETRY_IDX_W-1:0] reg_retry_index;
  wire reg_retry_high;
  wire [TKN_LUT_W-1:0] reg_llr_index;
  wire reg_bf_hit;
  wire reg_retry_hit;
  wire reg_llr_hit;
  wire reg_commit_hit;
  wire reg_retry_act_hit;
  wire reg_llr_act_hit;
  wire reg_retry_commit_req;
  wire reg_llr_commit_req;
  wire reg_retry_take;
  reg reg_retry_pending_q;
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
  localparam [TKN_THR_IDX_W-1:0] BF_BASE_INDEX = TKN_R_BF_THR[4:2];
  wire [1:0] reg_paddr_byte_unused;

  assign reg_paddr_byte_unused = paddr[1:0];
  assign reg_bf_index = paddr[4:2] - BF_BASE_INDEX;
  assign reg_retry_index = paddr[6:3];
  assign reg_retry_high = paddr[2];
  assign reg_llr_index = paddr[4:2];

  // A write to the retry shadow waits while a commit is pending, so that the
  // commit copies the shadow as it was when TABLE_COMMIT was written
  assign reg_table_wait = reg_retry_hit && reg_retry_pending_q;

  reg [TKN_THR_ENTRIES*WMAX_W-1:0] reg_bf_wmax_q;
  reg [TKN_THR_ENTRIES*TKN_THR_W-1:0] reg_bf_thr_q;
  reg [TKN_THR_ENTRIES-1:0] reg_bf_sweep_q;
  reg [TKN_RETRY_ALL_W-1:0] reg_retry_q;
  reg [TKN_RETRY_ALL_W-1:0] reg_retry_act_q;
  reg [TKN_LLR_ALL_W-1:0] reg_llr_q;
  reg [TKN_LLR_ALL_W-1:0] reg_llr_act_q;

  reg [31:0] reg_bf_value;
  reg [ENTRY_W-1:0] reg_retry_entry;
  reg [ENTRY_W-1:0] reg_retry_act_entry;
  reg [LLR_W-1:0] reg_llr_value;
  reg [LLR_W-1:0] reg_llr_act_value;
  wire [31:0] reg_retry_value;
  wire [31:0] reg_retry_act_value;
  wire [31:0] reg_bf_merged;
  wire [31:0] reg_retry_merged;
  wire [31:0] reg_llr_merged;

  // Read the APB side as AND-ORs over the decoded index
  integer thr_slot;
  integer retry_slot;
  integer llr_slot;
  integer retry_port_slot;
  integer llr_port_slot;

  always @(*) begin
    reg_bf_value = 32'd0;
    for (thr_slot = 0; thr_slot < TKN_THR_ENTRIES; thr_slot = thr_slot + 1) begin
      reg_bf_value = reg_bf_value | ({32{reg_bf_index == thr_slot[TKN_THR_IDX_W-1:0]}} & {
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
    reg_retry_entry = {ENTRY_W{1'b0}};
    reg_retry_act_entry = {ENTRY_W{1'b0}};
    for (retry_slot = 0; retry_slot < RETRY_ENTRIES; retry_slot = retry_slot + 1) begin
      reg_retry_entry = reg_retry_entry |
          ({ENTRY_W{reg_retry_index == retry_slot[TKN_RETRY_IDX_W-1:0]}} &
          reg_retry_q[retry_slot*ENTRY_W+:ENTRY_W]);
      reg_retry_act_entry = reg_retry_act_entry |
          ({ENTRY_W{reg_retry_index == retry_slot[TKN_RETRY_IDX_W-1:0]}} &
          reg_retry_act_q[retry_slot*ENTRY_W+:ENTRY_W]);
    end
  end

  always @(*) begin
    reg_llr_value = {LLR_W{1'b0}};
    reg_llr_act_value = {LLR_W{1'b0}};
    for (llr_slot = 0; llr_slot < LLR_TABLES; llr_slot = llr_slot + 1) begin
      reg_llr_value = reg_llr_value |
          ({LLR_W{reg_llr_index == llr_slot[TKN_LUT_W-1:0]}} & reg_llr_q[llr_slot*LLR_W+:LLR_W]);
      reg_llr_act_value = reg_llr_act_value |
          ({LLR_W{reg_llr_index == llr_slot[TKN_LUT_W-1:0]}} &
          reg_llr_act_q[llr_slot*LLR_W+:LLR_W]);
    end
  end

  assign reg_retry_value = reg_retry_high ?
      {{(32 - RETRY_HI_W) {1'b0}}, reg_retry_entry[ENTRY_W-1:RETRY_LO_W]} :
      reg_retry_entry[RETRY_LO_W-1:0];
  assign reg_retry_act_value = reg_retry_high ?
      {{(32 - RETRY_HI_W) {1'b0}}, reg_retry_act_entry[ENTRY_W-1:RETRY_LO_W]} :
      reg_retry_act_entry[RETRY_LO_W-1:0];

  assign reg_bf_merged = merge(reg_bf_value, pwdata, pstrb);
  assign reg_retry_merged = merge(reg_retry_value, pwdata, pstrb);
  assign reg_llr_merged = merge(reg_llr_value, pwdata, pstrb);

  wire [16:0] reg_bf_merged_unused;
  wire [31-RETRY_HI_W:0] reg_retry_merged_unused;

  assign reg_bf_merged_unused = {
    reg_bf_merged[31:SWEEP_BIT+1],
    reg_bf_merged[SWEEP_BIT-1:THR_LSB+TKN_THR_W],
    reg_bf_merged[THR_LSB-1:WMAX_W]
  };
  assign reg_retry_merged_unused = reg_retry_merged[31:RETRY_HI_W];

  // Reset retry offsets: -2, +2, -4, +4 and so on to +16
  wire [TKN_RETRY_ALL_W-1:0] reg_retry_reset;

  genvar retry_entry;
  generate
    for (
        retry_entry = 0; retry_entry < RETRY_ENTRIES; retry_entry = retry_entry + 1
    ) begin : g_retry_reset
      localparam integer MAGNITUDE = 2 * ((retry_entry >> 1) + 1);
      localparam integer SIGNED_OFFSET = (retry_entry % 2 == 1) ? MAGNITUDE : 256 - MAGNITUDE;
      localparam [TKN_OFS_W-1:0] OFFSET = SIGNED_OFFSET[TKN_OFS_W-1:0];

      assign reg_retry_reset[retry_entry*ENTRY_W+:ENTRY_W] = {(ENTRY_W / TKN_OFS_W) {OFFSET}};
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

  // Write the shadows and the threshold table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_bf_wmax_q <= WMAX_RESET;
      reg_bf_thr_q <= THR_RESET;
      reg_bf_sweep_q <= SWEEP_RESET;
      reg_retry_q <= reg_retry_reset;
      reg_llr_q <= {LLR_TABLES{TKN_LLR_RESET}};
    end else if (reg_apb_wr_en) begin
      if (reg_bf_hit) begin
        reg_bf_wmax_q[reg_bf_index*WMAX_W+:WMAX_W] <= reg_bf_merged[WMAX_W-1:0];
        reg_bf_thr_q[reg_bf_index*TKN_THR_W+:TKN_THR_W] <= reg_bf_merged[THR_LSB+:TKN_THR_W];
        reg_bf_sweep_q[reg_bf_index] <= reg_bf_merged[SWEEP_BIT];
      end
      if (reg_retry_hit && reg_retry_high) begin
        reg_retry_q[reg_retry_index*ENTRY_W+RETRY_LO_W+:RETRY_HI_W] <=
            reg_retry_merged[RETRY_HI_W-1:0];
      end
      if (reg_retry_hit && !reg_retry_high) begin
        reg_retry_q[reg_retry_index*ENTRY_W+:RETRY_LO_W] <= reg_retry_merged;
      end
      if (reg_llr_hit) begin
        reg_llr_q[reg_llr_index*LLR_W+:LLR_W] <= reg_llr_merged;
      end
    end
  end

  // Pass each threshold write on to the decoder's own copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_bf_thr_wr_en   <= 1'b0;
      reg_bf_thr_wr_idx  <= {TKN_THR_IDX_W{1'b0}};
      reg_bf_thr_wr_data <= {TKN_THR_ENTRY_W{1'b0}};
    end else begin
      reg_bf_thr_wr_en <= reg_apb_wr_en && reg_bf_hit;
      if (reg_apb_wr_en && reg_bf_hit) begin
        reg_bf_thr_wr_idx  <= reg_bf_index;
        reg_bf_thr_wr_data <= {
          reg_bf_merged[SWEEP_BIT], reg_bf_merged[THR_LSB+:TKN_THR_W], reg_bf_merged[WMAX_W-1:0]
        };
      end
    end
  end

  // Hold a retry commit pending until the sequencer takes it. A commit
  // written in the cycle of the take merges with it, because the shadow
  // cannot change while one is pending.
  assign reg_retry_take = reg_retry_pending_q && rrs_retry_commit_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_retry_pending_q <= 1'b0;
      reg_retry_commit_q  <= 1'b0;
    end else begin
      if (reg_retry_take) begin
        reg_retry_pending_q <= 1'b0;
      end else if (reg_retry_commit_req) begin
        reg_retry_pending_q <= 1'b1;
      end
      reg_retry_commit_q <= reg_retry_take;
    end
  end

  assign reg_retry_commit_pending = reg_retry_pending_q;
  assign reg_retry_commit = reg_retry_commit_q;

  // Copy the shadow into the active table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_retry_act_q <= reg_retry_reset;
      reg_llr_act_q   <= {LLR_TABLES{TKN_LLR_RESET}};
    end else begin
      if (reg_retry_take) begin
        reg_retry_act_q <= reg_retry_q;
      end
      if (reg_llr_commit_req) begin
        reg_llr_act_q <= reg_llr_q;
      end
    end
  end

  // Serve one active retry entry a cycle after its index
  reg [ENTRY_W-1:0] reg_retry_port_entry;

  always @(*) begin
    reg_retry_port_entry = {ENTRY_W{1'b0}};
    for (retry_port_slot = 0; retry_port_slot < RETRY_ENTRIES; retry_port_slot = retry_port_slot + 1) begin
      reg_retry_port_entry = reg_retry_port_entry |
          ({ENTRY_W{rrs_retry_rd_idx == retry_port_slot[TKN_RETRY_IDX_W-1:0]}} &
          reg_retry_act_q[retry_port_slot*ENTRY_W+:ENTRY_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_retry_rd_data <= {ENTRY_W{1'b0}};
    end else if (rrs_retry_rd_en) begin
      reg_retry_rd_data <= reg_retry_port_entry;
    end
  end

  // Serve one active LLR table a cycle after its index
  reg [LLR_W-1:0] reg_llr_port_table;

  always @(*) begin
    reg_llr_port_table = {LLR_W{1'b0}};
    for (llr_port_slot = 0; llr_port_slot < LLR_TABLES; llr_port_slot = llr_port_slot + 1) begin
      reg_llr_port_table = reg_llr_port_table |
          ({LLR_W{sfb_llr_rd_idx == llr_port_slot[TKN_LUT_W-1:0]}} &
          reg_llr_act_q[llr_port_slot*LLR_W+:LLR_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_llr_rd_data <= {LLR_W{1'b0}};
    end else if (sfb_llr_rd_en) begin
      reg_llr_rd_data <= reg_llr_port_table;
    end
  end

  // Select the APB read data; TABLE_COMMIT shows the pending retry commit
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
    end else if (reg_commit_hit) begin
      reg_table_rd_data[COMMIT_RETRY] = reg_retry_pending_q;
    end else begin
      reg_table_hit = 1'b0;
    end
  end

endmodule
