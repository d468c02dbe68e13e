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
  reg [BINS_W-1:0] entry[0:1];
  reg wr_ptr;
  reg rd_ptr;
  reg [1:0] count;
  reg [2:0] col_beat;
  wire pop;

  // Bursts
  reg read_mode;
  reg [BEAT_AW-1:0] base_beat;
  reg [BEAT_AW-1:0] addr_beat;
  reg [LEFT_W-1:0] left;
  wire [LEFT_W-1:0] to_4k;
  reg [TKN_AXI_LEN_W-1:0] burst_len;
  wire [LEFT_W-1:0] burst_beats;
  wire aw_fire;
  wire ar_fire;
  reg ar_hold;
  reg [PENDING_W-1:0] pending;
  reg [BURSTS_W-1:0] b_pending;

  // Write beats
  wire burstq_in_ready;
  wire burstq_out_valid;
  wire [TKN_AXI_LEN_W-1:0] burstq_out_len;
  wire [BURSTQ_COUNT_W-1:0] burstq_count;
  wire burstq_pop;
  reg [TKN_AXI_LEN_W-1:0] w_beat;
  wire w_fire;
  wire [BINS_W-1:0] head;

  // Queue entries
  always @(posedge clk) begin
    if (queue_push) begin
      entry[wr_ptr] <= queue_bins;
    end
    if (sign_wr_en) begin
      entry[sign_wr_idx][TKN_Z-1:0] <= sign_wr_data;
    end
  end

  assign pop = w_fire && (col_beat == LAST_BEAT);
  assign queue_count = count;
  assign sign_rd_data = entry[sign_rd_idx][TKN_Z-1:0];
  assign head = entry[rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= 1'b0;
      rd_ptr   <= 1'b0;
      count    <= 2'd0;
      col_beat <= 3'd0;
    end else begin
      if (queue_push) begin
        wr_ptr <= !wr_ptr;
      end
      if (pop) begin
        rd_ptr <= !rd_ptr;
      end
      if (queue_push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !queue_push) begin
        count <= count - 1'b1;
      end
      if (w_fire) begin
        col_beat <= (col_beat == LAST_BEAT) ? 3'd0 : col_beat + 1'b1;
      end
    end
  end

  // Burst length: at most 16 beats, never past a 4 KB boundary
  assign to_4k = BEATS_PER_4K - {1'b0, addr_beat[PAGE_BEAT_W-1:0]};

  always @(*) begin
    if ((left > BURST_BEATS) && (to_4k > BURST_BEATS)) begin
      burst_len = BURST_LEN_MAX;
    end else if (left <= to_4k) begin
      burst_len = left[TKN_AXI_LEN_W-1:0] - 1'b1;
    end else begin
      burst_len = to_4k[TKN_AXI_LEN_W-1:0] - 1'b1;
    end
  end

  assign burst_beats = {{(LEFT_W - TKN_AXI_LEN_W) {1'b0}}, burst_len} + 1'b1;

  // Spill writes run to the end even after an error response. A read address
  // that is on offer stays there after an error; no new one follows it.
  assign sfb_reg_aw_valid = !read_mode && (left != {LEFT_W{1'b0}}) && burstq_in_ready;
  assign sfb_reg_aw_addr = {addr_beat, {BYTE_LSB{1'b0}}};
  assign sfb_reg_aw_len = burst_len;
  assign sfb_reg_ar_valid = read_mode && (left != {LEFT_W{1'b0}}) && (!read_stop || ar_hold);
  assign sfb_reg_ar_addr = {addr_beat, {BYTE_LSB{1'b0}}};
  assign sfb_reg_ar_len = burst_len;
  assign aw_fire = sfb_reg_aw_valid && reg_sfb_aw_ready;
  assign ar_fire = sfb_reg_ar_valid && reg_sfb_ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mode <= 1'b0;
      base_beat <= {BEAT_AW{1'b0}};
      addr_beat <= {BEAT_AW{1'b0}};
      left      <= {LEFT_W{1'b0}};
      ar_hold   <= 1'b0;
    end else begin
      ar_hold <= sfb_reg_ar_valid && !reg_sfb_ar_ready;
      if (spill_start) begin
        read_mode <= 1'b0;
        base_beat <= scratch_addr[AW-1:BYTE_LSB];
        addr_beat <= scratch_addr[AW-1:BYTE_LSB];
        left      <= SPILL_BEATS;
      end else if (read_start) begin
        read_mode <= 1'b1;
        addr_beat <= base_beat;
        left      <= SPILL_BEATS;
      end else if (aw_fire || ar_fire) begin
        addr_beat <= addr_beat + {{(BEAT_AW - LEFT_W) {1'b0}}, burst_beats};
        left      <= left - burst_beats;
      end
    end
  end

  tkn_fifo #(
      .WIDTH(TKN_AXI_LEN_W),
      .DEPTH(BURSTQ_DEPTH)
  ) u_burstq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (burstq_in_ready),
      .in_data  (burst_len),
      .out_valid(burstq_out_valid),
      .out_ready(burstq_pop),
      .out_data (burstq_out_len),
      .count    (burstq_count)
  );

  // Write beats follow their burst's address, six beats per column
  assign sfb_reg_w_valid = burstq_out_valid && (count != 2'd0);
  assign sfb_reg_w_data = head[{col_beat, {BEAT_SHIFT{1'b0}}}+:DW];
  assign sfb_reg_w_last = (w_beat == burstq_out_len);
  assign w_fire = sfb_reg_w_valid && reg_sfb_w_ready;
  assign burstq_pop = w_fire && sfb_reg_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= {TKN_AXI_LEN_W{1'b0}};
    end else if (w_fire) begin
      w_beat <= sfb_reg_w_last ? {TKN_AXI_LEN_W{1'b0}} : w_beat + 1'b1;
    end
  end

  // Responses and read beats still owed
  assign sfb_reg_b_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending <= {BURSTS_W{1'b0}};
      spill_err <= 1'b0;
      pending   <= {PENDING_W{1'b0}};
    end else begin
      if (aw_fire && !reg_sfb_b_valid) begin
        b_pending <= b_pending + 1'b1;
      end else if (!aw_fire && reg_sfb_b_valid) begin
        b_pending <= b_pending - 1'b1;
      end
      if (spill_start) begin
        spill_err <= 1'b0;
      end else if (reg_sfb_b_valid && reg_sfb_b_err) begin
        spill_err <= 1'b1;
      end
      if (ar_fire && !read_beat) begin
        pending <= pending + burst_beats;
      end else if (ar_fire && read_beat) begin
        pending <= pending + burst_beats - 1'b1;
      end else if (read_beat) begin
        pending <= pending - 1'b1;
      end
    end
  end

  assign spill_busy = !read_mode && ((left != {LEFT_W{1'b0}}) || burstq_out_valid ||
      (count != 2'd0) || (b_pending != {BURSTS_W{1'b0}}));
  assign read_idle = read_mode && !sfb_reg_ar_valid && (pending == {PENDING_W{1'b0}});

  wire unused_bits;
  assign unused_bits = ^{burstq_count, scratch_addr[BYTE_LSB-1:0]};

endmodule
