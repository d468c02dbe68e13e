// Bin spill queue and scratch bursts
module tkn_sfb_spill (
    clk,
    rst_n,
    spill_start,
    read_start,
    scratch_addr,
    queue_push,
    queue_bins,
    queue_count,
    sign_wr_en,
    sign_wr_idx,
    sign_wr_data,
    sign_rd_idx,
    sign_rd_data,
    read_stop,
    read_beat,
    spill_busy,
    spill_err,
    read_idle,
    sfb_reg_aw_valid,
    reg_sfb_aw_ready,
    sfb_reg_aw_addr,
    sfb_reg_aw_len,
    sfb_reg_w_valid,
    reg_sfb_w_ready,
    sfb_reg_w_data,
    sfb_reg_w_last,
    reg_sfb_b_valid,
    sfb_reg_b_ready,
    reg_sfb_b_err,
    sfb_reg_ar_valid,
    reg_sfb_ar_ready,
    sfb_reg_ar_addr,
    sfb_reg_ar_len
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer BYTE_LSB = 3;
  localparam integer BEAT_AW = AW - BYTE_LSB;
  localparam integer PAGE_BEAT_W = 9;
  localparam integer BINS_W = TKN_Z * TKN_BIN_W;
  localparam integer LEFT_W = 10;
  localparam integer PENDING_W = 10;
  localparam integer BURSTS_W = 6;
  localparam integer BURSTQ_DEPTH = 4;
  localparam integer BURSTQ_COUNT_W = 3;
  localparam integer BEAT_SHIFT = 6;
  localparam integer LAST_BEAT_INDEX = TKN_SPILL_COL_BEATS - 1;
  localparam [LEFT_W-1:0] SPILL_BEATS = TKN_SPILL_BEATS[LEFT_W-1:0];
  localparam [LEFT_W-1:0] BEATS_PER_4K = 10'd512;
  localparam [LEFT_W-1:0] BURST_BEATS = 10'd16;
  localparam [TKN_AXI_LEN_W-1:0] BURST_LEN_MAX = 4'd15;
  localparam [2:0] LAST_BEAT = LAST_BEAT_INDEX[2:0];

  input wire clk;
  input wire rst_n;
  input wire spill_start;
  input wire read_start;
  input wire [AW-1:0] scratch_addr;
  input wire queue_push;
  input wire [BINS_W-1:0] queue_bins;
  output wire [1:0] queue_count;
  input wire sign_wr_en;
  input wire sign_wr_idx;
  input wire [TKN_Z-1:0] sign_wr_data;
  input wire sign_rd_idx;
  output wire [TKN_Z-1:0] sign_rd_data;
  input wire read_stop;
  input wire read_beat;
  output wire spill_busy;
  output reg spill_err;
  output wire read_idle;

  output wire sfb_reg_aw_valid;
  input wire reg_sfb_aw_ready;
  output wire [AW-1:0] sfb_reg_aw_addr;
  output wire [TKN_AXI_LEN_W-1:0] sfb_reg_aw_len;
  output wire sfb_reg_w_valid;
  input wire reg_sfb_w_ready;
  output wire [DW-1:0] sfb_reg_w_data;
  output wire sfb_reg_w_last;
  input wire reg_sfb_b_valid;
  output wire sfb_reg_b_ready;
  input wire reg_sfb_b_err;
  output wire sfb_reg_ar_valid;
  input wire reg_sfb_ar_ready;
  output wire [AW-1:0] sfb_reg_ar_addr;
  output wire [TKN_AXI_LEN_W-1:0] sfb_reg_ar_len;

  // Queue of two columns of bins; during the read-back the low part of each
  // entry holds the signs of one column
  reg [BINS_W-1:0] sfb_entry[0:1];
  reg sfb_wr_ptr;
  reg sfb_rd_ptr;
  reg [1:0] sfb_count;
  reg [2:0] sfb_col_beat;
  wire sfb_pop;

  // Bursts
  reg sfb_read_mode;
  reg [BEAT_AW-1:0] sfb_base_beat;
  reg [BEAT_AW-1:0] sfb_addr_beat;
  reg [LEFT_W-1:0] sfb_left;
  wire [LEFT_W-1:0] sfb_to_4k;
  reg [TKN_AXI_LEN_W-1:0] sfb_burst_len;
  wire [LEFT_W-1:0] sfb_burst_beats;
  wire sfb_aw_fire;
  wire sfb_ar_fire;
  reg sfb_ar_hold;
  reg [PENDING_W-1:0] sfb_pending;
  reg [BURSTS_W-1:0] sfb_b_pending;

  // Write beats
  wire sfb_burstq_in_ready;
  wire sfb_burstq_out_valid;
  wire [TKN_AXI_LEN_W-1:0] sfb_burstq_out_len;
  wire [BURSTQ_COUNT_W-1:0] sfb_burstq_count;
  wire sfb_burstq_pop;
  reg [TKN_AXI_LEN_W-1:0] sfb_w_beat;
  wire sfb_w_fire;
  wire [BINS_W-1:0] sfb_head;

  // Queue entries
  always @(posedge clk) begin
    if (queue_push) begin
      sfb_entry[sfb_wr_ptr] <= queue_bins;
    end
    if (sign_wr_en) begin
      sfb_entry[sign_wr_idx][TKN_Z-1:0] <= sign_wr_data;
    end
  end

  assign sfb_pop = sfb_w_fire && (sfb_col_beat == LAST_BEAT);
  assign queue_count = sfb_count;
  assign sign_rd_data = sfb_entry[sign_rd_idx][TKN_Z-1:0];
  assign sfb_head = sfb_entry[sfb_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_wr_ptr   <= 1'b0;
      sfb_rd_ptr   <= 1'b0;
      sfb_count    <= 2'd0;
      sfb_col_beat <= 3'd0;
    end else begin
      if (queue_push) begin
        sfb_wr_ptr <= !sfb_wr_ptr;
      end
      if (sfb_pop) begin
        sfb_rd_ptr <= !sfb_rd_ptr;
      end
      if (queue_push && !sfb_pop) begin
        sfb_count <= sfb_count + 1'b1;
      end else if (sfb_pop && !queue_push) begin
        sfb_count <= sfb_count - 1'b1;
      end
      if (sfb_w_fire) begin
        sfb_col_beat <= (sfb_col_beat == LAST_BEAT) ? 3'd0 : sfb_col_beat + 1'b1;
      end
    end
  end

  // Burst length: at most 16 beats, never past a 4 KB boundary
  assign sfb_to_4k = BEATS_PER_4K - {1'b0, sfb_addr_beat[PAGE_BEAT_W-1:0]};

  always @(*) begin
    if ((sfb_left > BURST_BEATS) && (sfb_to_4k > BURST_BEATS)) begin
      sfb_burst_len = BURST_LEN_MAX;
    end else if (sfb_left <= sfb_to_4k) begin
      sfb_burst_len = sfb_left[TKN_AXI_LEN_W-1:0] - 1'b1;
    end else begin
      sfb_burst_len = sfb_to_4k[TKN_AXI_LEN_W-1:0] - 1'b1;
    end
  end

  assign sfb_burst_beats = {{(LEFT_W - TKN_AXI_LEN_W) {1'b0}}, sfb_burst_len} + 1'b1;

  // Spill writes run to the end even after an error response. A read address
  // that is on offer stays there after an error; no new one follows it.
  assign sfb_reg_aw_valid = !sfb_read_mode && (sfb_left != {LEFT_W{1'b0}}) && sfb_burstq_in_ready;
  assign sfb_reg_aw_addr = {sfb_addr_beat, {BYTE_LSB{1'b0}}};
  assign sfb_reg_aw_len = sfb_burst_len;
  assign sfb_reg_ar_valid = sfb_read_mode && (sfb_left != {LEFT_W{1'b0}}) &&
      (!read_stop || sfb_ar_hold);
  assign sfb_reg_ar_addr = {sfb_addr_beat, {BYTE_LSB{1'b0}}};
  assign sfb_reg_ar_len = sfb_burst_len;
  assign sfb_aw_fire = sfb_reg_aw_valid && reg_sfb_aw_ready;
  assign sfb_ar_fire = sfb_reg_ar_valid && reg_sfb_ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_read_mode <= 1'b0;
      sfb_base_beat <= {BEAT_AW{1'b0}};
      sfb_addr_beat <= {BEAT_AW{1'b0}};
      sfb_left      <= {LEFT_W{1'b0}};
      sfb_ar_hold   <= 1'b0;
    end else begin
      sfb_ar_hold <= sfb_reg_ar_valid && !reg_sfb_ar_ready;
      if (spill_start) begin
        sfb_read_mode <= 1'b0;
        sfb_base_beat <= scratch_addr[AW-1:BYTE_LSB];
        sfb_addr_beat <= scratch_addr[AW-1:BYTE_LSB];
        sfb_left      <= SPILL_BEATS;
      end else if (read_start) begin
        sfb_read_mode <= 1'b1;
        sfb_addr_beat <= sfb_base_beat;
        sfb_left      <= SPILL_BEATS;
      end else if (sfb_aw_fire || sfb_ar_fire) begin
        sfb_addr_beat <= sfb_addr_beat + {{(BEAT_AW - LEFT_W) {1'b0}}, sfb_burst_beats};
        sfb_left      <= sfb_left - sfb_burst_beats;
      end
    end
  end

  tkn_fifo #(
      .WIDTH(TKN_AXI_LEN_W),
      .DEPTH(BURSTQ_DEPTH)
  ) u_burstq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sfb_aw_fire),
      .in_ready (sfb_burstq_in_ready),
      .in_data  (sfb_burst_len),
      .out_valid(sfb_burstq_out_valid),
      .out_ready(sfb_burstq_pop),
      .out_data (sfb_burstq_out_len),
      .count    (sfb_burstq_count)
  );

  // Write beats follow their burst's address, six beats per column
  assign sfb_reg_w_valid = sfb_burstq_out_valid && (sfb_count != 2'd0);
  assign sfb_reg_w_data = sfb_head[{sfb_col_beat, {BEAT_SHIFT{1'b0}}}+:DW];
  assign sfb_reg_w_last = (sfb_w_beat == sfb_burstq_out_len);
  assign sfb_w_fire = sfb_reg_w_valid && reg_sfb_w_ready;
  assign sfb_burstq_pop = sfb_w_fire && sfb_reg_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_w_beat <= {TKN_AXI_LEN_W{1'b0}};
    end else if (sfb_w_fire) begin
      sfb_w_beat <= sfb_reg_w_last ? {TKN_AXI_LEN_W{1'b0}} : sfb_w_beat + 1'b1;
    end
  end

  // Responses and read beats still owed
  assign sfb_reg_b_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_b_pending <= {BURSTS_W{1'b0}};
      spill_err <= 1'b0;
      sfb_pending <= {PENDING_W{1'b0}};
    end else begin
      if (sfb_aw_fire && !reg_sfb_b_valid) begin
        sfb_b_pending <= sfb_b_pending + 1'b1;
      end else if (!sfb_aw_fire && reg_sfb_b_valid) begin
        sfb_b_pending <= sfb_b_pending - 1'b1;
      end
      if (spill_start) begin
        spill_err <= 1'b0;
      end else if (reg_sfb_b_valid && reg_sfb_b_err) begin
        spill_err <= 1'b1;
      end
      if (sfb_ar_fire && !read_beat) begin
        sfb_pending <= sfb_pending + sfb_burst_beats;
      end else if (sfb_ar_fire && read_beat) begin
        sfb_pending <= sfb_pending + sfb_burst_beats - 1'b1;
      end else if (read_beat) begin
        sfb_pending <= sfb_pending - 1'b1;
      end
    end
  end

  assign spill_busy = !sfb_read_mode && ((sfb_left != {LEFT_W{1'b0}}) || sfb_burstq_out_valid ||
      (sfb_count != 2'd0) || (sfb_b_pending != {BURSTS_W{1'b0}}));
  assign read_idle = sfb_read_mode && !sfb_reg_ar_valid && (sfb_pending == {PENDING_W{1'b0}});

  wire sfb_bits_unused;
  assign sfb_bits_unused = ^{sfb_burstq_count, scratch_addr[BYTE_LSB-1:0]};

endmodule
