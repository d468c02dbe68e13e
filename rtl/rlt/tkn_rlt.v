// Read-level tracking cache
module tkn_rlt (
    clk,
    rst_n,
    rrs_rlt_lu_valid,
    rlt_rrs_lu_ready,
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    rrs_rlt_up_valid,
    rlt_rrs_up_ready,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    rrs_rlt_up_code,
    reg_rlt_shift,
    reg_rlt_flush,
    reg_rlt_flush_die,
    reg_rlt_age_period,
    reg_rlt_age_now,
    reg_retry_commit,
    rlt_reg_busy
);

  `include "tkn_defs.vh"

  // Four entries share a RAM word, so the word address is the die and the
  // upper five bits of the block group
  localparam integer LANES = 4;
  localparam integer LANE_W = 2;
  localparam integer WORDS = TKN_RLT_ENTRIES / LANES;
  localparam integer WORD_ADDR_W = TKN_RLT_ADDR_W - LANE_W;
  localparam integer RAM_W = LANES * TKN_RLT_ENTRY_W;
  localparam integer DIE_WORD_W = WORD_ADDR_W - TKN_DIE_W;
  localparam [DIE_WORD_W-1:0] LAST_DIE_WORD = {DIE_WORD_W{1'b1}};
  localparam [WORD_ADDR_W-1:0] LAST_WORD = {WORD_ADDR_W{1'b1}};
  localparam integer PERIOD_W = 32;
  localparam integer ROW_PAD_W = TKN_ROW_W + TKN_RLT_GROUP_W;
  localparam [TKN_CODE_W-1:0] RETRY_CODES = TKN_RETRY_ENTRIES[TKN_CODE_W-1:0];

  // Entry fields
  localparam integer E_VALID = TKN_RLT_ENTRY_W - 1;
  localparam integer E_OLD = TKN_RLT_ENTRY_W - 2;

  // Sweep kinds and phases
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_AGE = 2'd0;
  localparam [KIND_W-1:0] KIND_COMMIT = 2'd1;
  localparam [KIND_W-1:0] KIND_FLUSH = 2'd2;
  localparam [TKN_DIES-1:0] ALL_DIES = {TKN_DIES{1'b1}};
  localparam integer LEAD_W = 2;
  localparam [LEAD_W-1:0] LEAD_CYCLES = 2'd2;

  input wire clk;
  input wire rst_n;

  input wire rrs_rlt_lu_valid;
  output wire rlt_rrs_lu_ready;
  input wire [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  input wire [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  output wire rlt_rrs_lu_resp;
  output wire rlt_rrs_lu_hit;
  output wire [TKN_CODE_W-1:0] rlt_rrs_lu_code;

  input wire rrs_rlt_up_valid;
  output wire rlt_rrs_up_ready;
  input wire [TKN_DIE_W-1:0] rrs_rlt_up_die;
  input wire [TKN_ROW_W-1:0] rrs_rlt_up_row;
  input wire [TKN_CODE_W-1:0] rrs_rlt_up_code;

  input wire [TKN_RLT_SHIFT_W-1:0] reg_rlt_shift;
  input wire reg_rlt_flush;
  input wire [TKN_DIE_W-1:0] reg_rlt_flush_die;
  input wire [PERIOD_W-1:0] reg_rlt_age_period;
  input wire reg_rlt_age_now;
  input wire reg_retry_commit;
  output wire rlt_reg_busy;

  reg rlt_live_q;

  // Sweep requests waiting and the sweep running
  reg rlt_pend_age_q;
  reg rlt_pend_commit_q;
  reg [TKN_DIES-1:0] rlt_pend_flush_q;
  reg rlt_win_active_q;
  reg [KIND_W-1:0] rlt_win_kind_q;
  reg [TKN_DIES-1:0] rlt_win_dies_q;
  reg [LEAD_W-1:0] rlt_win_lead_q;
  reg [TKN_DIES-1:0] rlt_walk_left_q;
  reg [WORD_ADDR_W-1:0] rlt_walk_addr_q;
  reg rlt_walk_write_q;
  reg [PERIOD_W-1:0] rlt_age_count_q;

  // Update waiting or in its read-modify-write
  reg rlt_up_valid_q;
  reg rlt_up_wait_q;
  reg rlt_up_write_q;
  reg [WORD_ADDR_W-1:0] rlt_up_addr_q;
  reg [LANE_W-1:0] rlt_up_lane_q;
  reg [TKN_RLT_CODE_W-1:0] rlt_up_code_q;

  // Lookup pipeline
  reg rlt_lu_valid_s1;
  reg rlt_lu_miss_s1;
  reg [LANE_W-1:0] rlt_lu_lane_s1;
  reg rlt_lu_resp_s2;
  reg rlt_lu_hit_s2;
  reg [TKN_CODE_W-1:0] rlt_lu_code_s2;

  reg [TKN_DIE_W-1:0] rlt_walk_first_die;
  reg [TKN_DIE_W-1:0] rlt_walk_next_die;
  reg [RAM_W-1:0] rlt_sweep_data;
  reg [RAM_W-1:0] rlt_up_data;
  reg [TKN_RLT_ENTRY_W-1:0] rlt_lu_entry;
  reg [TKN_RLT_ENTRY_W-1:0] rlt_lane_entry;

  reg rlt_ram_en;
  reg rlt_ram_we;
  reg [WORD_ADDR_W-1:0] rlt_ram_addr;
  reg [RAM_W-1:0] rlt_ram_wdata;

  wire [RAM_W-1:0] rlt_ram_rdata;
  wire [ROW_PAD_W-1:0] rlt_lu_row_wide;
  wire [ROW_PAD_W-1:0] rlt_up_row_wide;
  wire [TKN_RLT_GROUP_W-1:0] rlt_lu_group;
  wire [TKN_RLT_GROUP_W-1:0] rlt_up_group;
  wire [ROW_PAD_W-TKN_RLT_GROUP_W-1:0] rlt_lu_row_high_unused;
  wire [ROW_PAD_W-TKN_RLT_GROUP_W-1:0] rlt_up_row_high_unused;
  wire [TKN_CODE_W-TKN_RLT_CODE_W-1:0] rlt_up_code_high_unused;
  wire rlt_win_all;
  wire rlt_lu_take;
  wire rlt_up_take;
  wire rlt_up_retry;
  wire rlt_up_drop_now;
  wire rlt_up_read;
  wire rlt_age_tick;
  wire rlt_req_age;
  wire [TKN_DIES-1:0] rlt_req_flush;
  wire rlt_pend_age_next;
  wire rlt_pend_commit_next;
  wire [TKN_DIES-1:0] rlt_pend_flush_next;
  wire rlt_walking;
  wire rlt_rmw_sweep;
  wire rlt_walk_die_end;
  wire rlt_win_last;
  wire rlt_win_start;
  wire [PERIOD_W-1:0] rlt_age_count_next;

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlt_live_q <= 1'b0;
    end else begin
      rlt_live_q <= 1'b1;
    end
  end

  // Block group of each request
  assign rlt_lu_row_wide = {{TKN_RLT_GROUP_W{1'b0}}, rrs_rlt_lu_row} >> reg_rlt_shift;
  assign rlt_up_row_wide = {{TKN_RLT_GROUP_W{1'b0}}, rrs_rlt_up_row} >> reg_rlt_shift;
  assign rlt_lu_group = rlt_lu_row_wide[TKN_RLT_GROUP_W-1:0];
  assign rlt_up_group = rlt_up_row_wide[TKN_RLT_GROUP_W-1:0];
  assign rlt_lu_row_high_unused = rlt_lu_row_wide[ROW_PAD_W-1:TKN_RLT_GROUP_W];
  assign rlt_up_row_high_unused = rlt_up_row_wide[ROW_PAD_W-1:TKN_RLT_GROUP_W];
  assign rlt_up_code_high_unused = rrs_rlt_up_code[TKN_CODE_W-1:TKN_RLT_CODE_W];
  assign rlt_up_retry = (rrs_rlt_up_code < RETRY_CODES);

  // Sweep of every entry: aging, commit or a flush of every die
  assign rlt_win_all = (rlt_win_dies_q == ALL_DIES);

  // Read an update's word in the cycle after it is taken, or after the last
  // cycle of the sweep it waits for, and write the word in the next cycle
  assign rlt_up_read = rlt_up_valid_q && !rlt_up_write_q && !rlt_up_wait_q;

  // Both readies come from flops alone, so that no path crosses the block
  // from the sequencer's die or code back to the sequencer. A flush of some
  // dies therefore holds off every lookup and update, not only those of the
  // other dies, and a held update holds off every further one.

  // A lookup outside a sweep reads the RAM in the cycle it is taken, so it
  // waits out an update's read-modify-write. During a sweep of every die it
  // is taken and misses without a read.
  assign rlt_rrs_lu_ready = rlt_live_q && (rlt_win_active_q ? rlt_win_all :
      !(rlt_up_read || rlt_up_write_q));
  assign rlt_lu_take = rrs_rlt_lu_valid && rlt_rrs_lu_ready;

  // One update is held at a time. During a sweep of every die it waits, or a
  // commit sweep drops it at once.
  assign rlt_up_drop_now = rlt_win_active_q && (rlt_win_kind_q == KIND_COMMIT) && rlt_up_retry;
  assign rlt_rrs_up_ready = rlt_live_q && !rlt_up_valid_q && (!rlt_win_active_q || rlt_win_all);
  assign rlt_up_take = rrs_rlt_up_valid && rlt_rrs_up_ready;

  // Release a waiting update in the last cycle of its sweep. Its
  // read-modify-write then falls in the two lead cycles of a sweep that
  // starts right after, ahead of that sweep's walk, so the update never
  // waits for a second sweep and the next sweep keeps its start cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlt_up_valid_q <= 1'b0;
      rlt_up_wait_q  <= 1'b0;
      rlt_up_write_q <= 1'b0;
      rlt_up_addr_q  <= {WORD_ADDR_W{1'b0}};
      rlt_up_lane_q  <= {LANE_W{1'b0}};
      rlt_up_code_q  <= {TKN_RLT_CODE_W{1'b0}};
    end else begin
      rlt_up_write_q <= rlt_up_read;
      if (rlt_up_take && !rlt_up_drop_now) begin
        rlt_up_valid_q <= 1'b1;
        rlt_up_wait_q  <= rlt_win_active_q && !rlt_win_last;
        rlt_up_addr_q  <= {rrs_rlt_up_die, rlt_up_group[TKN_RLT_GROUP_W-1:LANE_W]};
        rlt_up_lane_q  <= rlt_up_group[LANE_W-1:0];
        rlt_up_code_q  <= rrs_rlt_up_code[TKN_RLT_CODE_W-1:0];
      end else if (rlt_up_write_q) begin
        rlt_up_valid_q <= 1'b0;
        rlt_up_wait_q  <= 1'b0;
      end else if (rlt_up_read || rlt_win_last) begin
        rlt_up_wait_q <= 1'b0;
      end
    end
  end

  // Aging period
  assign rlt_age_count_next = rlt_age_count_q + 1'b1;
  assign rlt_age_tick = (reg_rlt_age_period != {PERIOD_W{1'b0}}) &&
      (rlt_age_count_next >= reg_rlt_age_period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlt_age_count_q <= {PERIOD_W{1'b0}};
    end else if (rlt_age_tick || reg_rlt_age_period == {PERIOD_W{1'b0}}) begin
      rlt_age_count_q <= {PERIOD_W{1'b0}};
    end else begin
      rlt_age_count_q <= rlt_age_count_next;
    end
  end

  // Merge requests into the waiting ones
  assign rlt_req_age = reg_rlt_age_now || rlt_age_tick;
  assign rlt_req_flush = reg_rlt_flush ? ({{(TKN_DIES - 1) {1'b0}}, 1'b1} << reg_rlt_flush_die) :
      {TKN_DIES{1'b0}};
  assign rlt_pend_age_next = rlt_pend_age_q || rlt_req_age;
  assign rlt_pend_commit_next = rlt_pend_commit_q || reg_retry_commit;
  assign rlt_pend_flush_next = rlt_pend_flush_q | rlt_req_flush;

  // Walk position: two lead cycles for an update under way or released, then
  // one word per cycle for a flush, or a read and a write per word
  assign rlt_walking = rlt_win_active_q && (rlt_win_lead_q == {LEAD_W{1'b0}});
  assign rlt_rmw_sweep = (rlt_win_kind_q != KIND_FLUSH);
  assign rlt_walk_die_end = (rlt_walk_addr_q[DIE_WORD_W-1:0] == LAST_DIE_WORD);

  // Last cycle of the running sweep
  assign rlt_win_last = rlt_walking && (rlt_rmw_sweep ? (rlt_walk_write_q &&
      rlt_walk_addr_q == LAST_WORD) : (rlt_walk_die_end && (rlt_walk_left_q == {TKN_DIES{1'b0}})));

  // Lowest die of a flush mask
  integer die;
  always @(*) begin
    rlt_walk_first_die = {TKN_DIE_W{1'b0}};
    rlt_walk_next_die  = {TKN_DIE_W{1'b0}};
    for (die = TKN_DIES - 1; die >= 0; die = die - 1) begin
      if (rlt_pend_flush_next[die]) begin
        rlt_walk_first_die = die[TKN_DIE_W-1:0];
      end
      if (rlt_walk_left_q[die]) begin
        rlt_walk_next_die = die[TKN_DIE_W-1:0];
      end
    end
  end

  // Start the next sweep in the cycle after a request or after the last
  // cycle of the running sweep: commit first, then flush, then aging
  assign rlt_win_start = (!rlt_win_active_q || rlt_win_last) &&
      (rlt_pend_commit_next || rlt_pend_flush_next != {TKN_DIES{1'b0}} || rlt_pend_age_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // The RAM holds no reset value, so a flush of every die runs first
      rlt_pend_age_q    <= 1'b0;
      rlt_pend_commit_q <= 1'b0;
      rlt_pend_flush_q  <= {TKN_DIES{1'b0}};
      rlt_win_active_q  <= 1'b1;
      rlt_win_kind_q    <= KIND_FLUSH;
      rlt_win_dies_q    <= ALL_DIES;
      rlt_win_lead_q    <= LEAD_CYCLES;
      rlt_walk_left_q   <= {ALL_DIES[TKN_DIES-1:1], 1'b0};
      rlt_walk_addr_q   <= {WORD_ADDR_W{1'b0}};
      rlt_walk_write_q  <= 1'b0;
    end else begin
      rlt_pend_age_q    <= rlt_pend_age_next;
      rlt_pend_commit_q <= rlt_pend_commit_next;
      rlt_pend_flush_q  <= rlt_pend_flush_next;

      if (rlt_win_start) begin
        rlt_win_active_q <= 1'b1;
        rlt_win_lead_q   <= LEAD_CYCLES;
        rlt_walk_write_q <= 1'b0;
        if (rlt_pend_commit_next) begin
          rlt_pend_commit_q <= 1'b0;
          rlt_win_kind_q    <= KIND_COMMIT;
          rlt_win_dies_q    <= ALL_DIES;
          rlt_walk_left_q   <= {TKN_DIES{1'b0}};
          rlt_walk_addr_q   <= {WORD_ADDR_W{1'b0}};
        end else if (rlt_pend_flush_next != {TKN_DIES{1'b0}}) begin
          rlt_pend_flush_q <= {TKN_DIES{1'b0}};
          rlt_win_kind_q <= KIND_FLUSH;
          rlt_win_dies_q <= rlt_pend_flush_next;
          rlt_walk_left_q  <= rlt_pend_flush_next &
              ~({{(TKN_DIES - 1) {1'b0}}, 1'b1} << rlt_walk_first_die);
          rlt_walk_addr_q <= {rlt_walk_first_die, {DIE_WORD_W{1'b0}}};
        end else begin
          rlt_pend_age_q  <= 1'b0;
          rlt_win_kind_q  <= KIND_AGE;
          rlt_win_dies_q  <= ALL_DIES;
          rlt_walk_left_q <= {TKN_DIES{1'b0}};
          rlt_walk_addr_q <= {WORD_ADDR_W{1'b0}};
        end
      end else if (rlt_win_last) begin
        rlt_win_active_q <= 1'b0;
        rlt_win_dies_q   <= {TKN_DIES{1'b0}};
      end else if (rlt_win_active_q && !rlt_walking) begin
        rlt_win_lead_q <= rlt_win_lead_q - 1'b1;
      end else if (rlt_walking) begin
        if (rlt_rmw_sweep) begin
          rlt_walk_write_q <= !rlt_walk_write_q;
          if (rlt_walk_write_q) begin
            rlt_walk_addr_q <= rlt_walk_addr_q + 1'b1;
          end
        end else if (rlt_walk_die_end) begin
          rlt_walk_addr_q <= {rlt_walk_next_die, {DIE_WORD_W{1'b0}}};
          rlt_walk_left_q <= rlt_walk_left_q & ~({{(TKN_DIES - 1) {1'b0}}, 1'b1} << rlt_walk_next_die);
        end else begin
          rlt_walk_addr_q <= rlt_walk_addr_q + 1'b1;
        end
      end
    end
  end

  // Entry changes of a sweep, lane by lane
  integer lane;
  always @(*) begin
    rlt_sweep_data = {RAM_W{1'b0}};
    rlt_up_data = rlt_ram_rdata;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rlt_lane_entry = rlt_ram_rdata[lane*TKN_RLT_ENTRY_W+:TKN_RLT_ENTRY_W];
      if (rlt_win_kind_q == KIND_AGE) begin
        if (rlt_lane_entry[E_VALID] && !rlt_lane_entry[E_OLD]) begin
          rlt_lane_entry[E_OLD] = 1'b1;
        end else begin
          rlt_lane_entry = {TKN_RLT_ENTRY_W{1'b0}};
        end
      end else if (rlt_win_kind_q == KIND_COMMIT) begin
        if (rlt_lane_entry[TKN_RLT_CODE_W-1:0] < RETRY_CODES[TKN_RLT_CODE_W-1:0]) begin
          rlt_lane_entry = {TKN_RLT_ENTRY_W{1'b0}};
        end
      end else begin
        rlt_lane_entry = {TKN_RLT_ENTRY_W{1'b0}};
      end
      rlt_sweep_data[lane*TKN_RLT_ENTRY_W+:TKN_RLT_ENTRY_W] = rlt_lane_entry;
      if (rlt_up_lane_q == lane[LANE_W-1:0]) begin
        rlt_up_data[lane*TKN_RLT_ENTRY_W+:TKN_RLT_ENTRY_W] = {1'b1, 1'b0, rlt_up_code_q};
      end
    end
  end

  // RAM port: the walk, an update's read-modify-write, or a lookup; the
  // ready rules above keep them in separate cycles
  always @(*) begin
    rlt_ram_en    = 1'b0;
    rlt_ram_we    = 1'b0;
    rlt_ram_addr  = {rrs_rlt_lu_die, rlt_lu_group[TKN_RLT_GROUP_W-1:LANE_W]};
    rlt_ram_wdata = rlt_up_data;
    if (rlt_walking) begin
      rlt_ram_en    = 1'b1;
      rlt_ram_we    = !rlt_rmw_sweep || rlt_walk_write_q;
      rlt_ram_addr  = rlt_walk_addr_q;
      rlt_ram_wdata = rlt_sweep_data;
    end else if (rlt_up_write_q) begin
      rlt_ram_en   = 1'b1;
      rlt_ram_we   = 1'b1;
      rlt_ram_addr = rlt_up_addr_q;
    end else if (rlt_up_read) begin
      rlt_ram_en   = 1'b1;
      rlt_ram_addr = rlt_up_addr_q;
    end else if (rlt_lu_take && !rlt_win_active_q) begin
      rlt_ram_en = 1'b1;
    end
  end

  tkn_ram_1p #(
      .DEPTH (WORDS),
      .WIDTH (RAM_W),
      .ADDR_W(WORD_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (rlt_ram_en),
      .we   (rlt_ram_we),
      .addr (rlt_ram_addr),
      .wdata(rlt_ram_wdata),
      .rdata(rlt_ram_rdata)
  );

  // Lookup response two cycles after the lookup is taken
  integer lu_lane;
  always @(*) begin
    rlt_lu_entry = {TKN_RLT_ENTRY_W{1'b0}};
    for (lu_lane = 0; lu_lane < LANES; lu_lane = lu_lane + 1) begin
      if (rlt_lu_lane_s1 == lu_lane[LANE_W-1:0]) begin
        rlt_lu_entry = rlt_ram_rdata[lu_lane*TKN_RLT_ENTRY_W+:TKN_RLT_ENTRY_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlt_lu_valid_s1 <= 1'b0;
      rlt_lu_miss_s1  <= 1'b0;
      rlt_lu_lane_s1  <= {LANE_W{1'b0}};
      rlt_lu_resp_s2  <= 1'b0;
      rlt_lu_hit_s2   <= 1'b0;
      rlt_lu_code_s2  <= {TKN_CODE_W{1'b0}};
    end else begin
      rlt_lu_valid_s1 <= rlt_lu_take;
      if (rlt_lu_take) begin
        rlt_lu_miss_s1 <= rlt_win_active_q;
        rlt_lu_lane_s1 <= rlt_lu_group[LANE_W-1:0];
      end
      rlt_lu_resp_s2 <= rlt_lu_valid_s1;
      if (rlt_lu_valid_s1) begin
        rlt_lu_hit_s2 <= !rlt_lu_miss_s1 && rlt_lu_entry[E_VALID];
        rlt_lu_code_s2 <= (!rlt_lu_miss_s1 && rlt_lu_entry[E_VALID]) ?
            {{(TKN_CODE_W - TKN_RLT_CODE_W) {1'b0}}, rlt_lu_entry[TKN_RLT_CODE_W-1:0]} :
            {TKN_CODE_W{1'b0}};
      end
    end
  end

  assign rlt_rrs_lu_resp = rlt_lu_resp_s2;
  assign rlt_rrs_lu_hit = rlt_lu_hit_s2;
  assign rlt_rrs_lu_code = rlt_lu_code_s2;
  assign rlt_reg_busy = rlt_win_active_q || rlt_pend_age_q || rlt_pend_commit_q ||
      (rlt_pend_flush_q != {TKN_DIES{1'b0}});

endmodule
