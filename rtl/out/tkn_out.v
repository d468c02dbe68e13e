// Output unit: CRC check and buffer writes
module tkn_out (
    clk,
    rst_n,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_kind,
    cbm_out_dec_ok,
    cbm_out_job,
    cbm_out_cw,
    cbm_out_tag,
    cbm_out_code,
    cbm_out_iters,
    cbm_out_corr,
    cbm_out_weight,
    cbm_out_ones,
    out_cbm_rd_en,
    out_cbm_rd_col,
    cbm_out_rd_data,
    out_cbm_free,
    out_jt_id,
    jt_out_desc_addr,
    out_reg_ar_valid,
    reg_out_ar_ready,
    out_reg_ar_addr,
    out_reg_ar_len,
    reg_out_r_valid,
    out_reg_r_ready,
    reg_out_r_data,
    reg_out_r_err,
    reg_out_r_last,
    out_reg_aw_valid,
    reg_out_aw_ready,
    out_reg_aw_addr,
    out_reg_aw_len,
    out_reg_w_valid,
    reg_out_w_ready,
    out_reg_w_data,
    out_reg_w_last,
    reg_out_b_valid,
    out_reg_b_ready,
    reg_out_b_err,
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_tag,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    out_rrs_res_weight,
    out_rrs_res_ones,
    reg_out_stats_clear,
    reg_out_cnt_idx,
    out_reg_cnt_data,
    reg_out_cpl_event,
    reg_out_cpl_status,
    reg_out_cpl_corr,
    ing_stream_err,
    rrs_read_sent,
    rrs_read_fail,
    bfd_cbm_done,
    bfd_cbm_done_iters
);

  parameter integer TKN_ADDR_W = 40;

`include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer LAST_CRC_COL = TKN_INFO_COLS - 1;
  localparam integer SECTOR_BEATS = 256;
  localparam integer SECTOR_SHIFT = 11;
  localparam integer META_SHIFT = 5;
  localparam integer META_BEATS = 4;
  localparam integer BEAT_CNT_W = 9;
  localparam integer COLQ_DEPTH = 4;
  localparam [3:0] COLQ_LIMIT = 4'd4;
  localparam [9:0] TOTAL_BEATS = 10'd260;
  localparam integer BURSTQ_DEPTH = 4;
  localparam [TKN_AXI_LEN_W-1:0] DESC_LEN = 4'd1;
  localparam [9:0] BEATS_PER_4K = 10'd512;
  localparam [9:0] BURST_BEATS = 10'd16;
  localparam [TKN_AXI_LEN_W-1:0] BURST_LEN_MAX = 4'd15;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CRC = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_WRITE = 3'd3;
  localparam [2:0] ST_REPORT = 3'd4;

  input wire clk;
  input wire rst_n;

  input wire cbm_out_valid;
  output wire out_cbm_ready;
  input wire [TKN_KIND_W-1:0] cbm_out_kind;
  input wire cbm_out_dec_ok;
  input wire [TKN_JOB_W-1:0] cbm_out_job;
  input wire [TKN_CW_W-1:0] cbm_out_cw;
  input wire [TKN_TAG_W-1:0] cbm_out_tag;
  input wire [TKN_CODE_W-1:0] cbm_out_code;
  input wire [TKN_ITER_W-1:0] cbm_out_iters;
  input wire [TKN_CORR_W-1:0] cbm_out_corr;
  input wire [TKN_WEIGHT_W-1:0] cbm_out_weight;
  input wire [TKN_ONES_W-1:0] cbm_out_ones;
  output wire out_cbm_rd_en;
  output wire [TKN_COL_W-1:0] out_cbm_rd_col;
  input wire [TKN_Z-1:0] cbm_out_rd_data;
  output reg out_cbm_free;

  output wire [TKN_JOB_W-1:0] out_jt_id;
  input wire [AW-1:0] jt_out_desc_addr;

  output wire out_reg_ar_valid;
  input wire reg_out_ar_ready;
  output wire [AW-1:0] out_reg_ar_addr;
  output wire [TKN_AXI_LEN_W-1:0] out_reg_ar_len;
  input wire reg_out_r_valid;
  output wire out_reg_r_ready;
  input wire [DW-1:0] reg_out_r_data;
  input wire reg_out_r_err;
  input wire reg_out_r_last;

  output wire out_reg_aw_valid;
  input wire reg_out_aw_ready;
  output wire [AW-1:0] out_reg_aw_addr;
  output wire [TKN_AXI_LEN_W-1:0] out_reg_aw_len;
  output wire out_reg_w_valid;
  input wire reg_out_w_ready;
  output wire [DW-1:0] out_reg_w_data;
  output wire out_reg_w_last;
  input wire reg_out_b_valid;
  output wire out_reg_b_ready;
  input wire reg_out_b_err;

  output reg out_rrs_res_valid;
  input wire rrs_out_res_ready;
  output reg [TKN_RES_W-1:0] out_rrs_res_kind;
  output wire [TKN_JOB_W-1:0] out_rrs_res_job;
  output wire [TKN_CW_W-1:0] out_rrs_res_cw;
  output wire [TKN_TAG_W-1:0] out_rrs_res_tag;
  output wire [TKN_CODE_W-1:0] out_rrs_res_code;
  output wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  output wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  output wire out_rrs_res_decoded;
  output reg out_rrs_res_bus_err;
  output wire [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  output wire [TKN_ONES_W-1:0] out_rrs_res_ones;

  input wire reg_out_stats_clear;
  input wire [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  output wire [31:0] out_reg_cnt_data;
  input wire reg_out_cpl_event;
  input wire [3:0] reg_out_cpl_status;
  input wire [TKN_CORR_W-1:0] reg_out_cpl_corr;
  input wire ing_stream_err;
  input wire rrs_read_sent;
  input wire rrs_read_fail;
  input wire bfd_cbm_done;
  input wire [TKN_ITER_W-1:0] bfd_cbm_done_iters;

  reg [2:0] state;

  // Codeword being handled
  reg [TKN_KIND_W-1:0] cur_kind;
  reg [TKN_JOB_W-1:0] cur_job;
  reg [TKN_CW_W-1:0] cur_cw;
  reg [TKN_TAG_W-1:0] cur_tag;
  reg [TKN_CODE_W-1:0] cur_code;
  reg [TKN_ITER_W-1:0] cur_iters;
  reg [TKN_CORR_W-1:0] cur_corr;
  reg [TKN_WEIGHT_W-1:0] cur_weight;
  reg [TKN_ONES_W-1:0] cur_ones;

  // Descriptor re-read
  reg desc_ar_pending;
  reg desc_r_pending;
  reg desc_beat;
  reg desc_err;
  reg [AW-1:0] data_base;
  reg [AW-1:0] meta_base;

  // CRC pass
  reg [TKN_COL_W-1:0] crc_col;
  reg crc_issue_done;
  reg crc_vld_s1;
  reg crc_vld_s2;
  reg crc_vld_s3;
  reg crc_last_s1;
  reg crc_last_s2;
  reg crc_last_s3;
  reg crc_done;
  wire [31:0] crc_state;
  reg [31:0] crc_stored;
  wire crc_match;

  // Write pass
  reg [TKN_COL_W-1:0] wr_col;
  reg wr_issue_done;
  reg wr_vld_s1;
  reg wr_vld_s2;
  reg wr_last_s1;
  reg wr_last_s2;
  reg [2:0] wr_inflight;
  wire wr_issue;
  wire colq_in_valid;
  wire colq_in_ready;
  wire colq_out_valid;
  wire colq_out_ready;
  wire [TKN_Z-1:0] colq_out_data;
  wire [2:0] colq_count;

  // Burst generation
  reg aw_meta;
  reg aw_done;
  reg [AW-1:0] aw_addr;
  reg [BEAT_CNT_W-1:0] aw_left;
  wire [BEAT_CNT_W:0] aw_to_4k;
  reg [TKN_AXI_LEN_W-1:0] aw_len;
  wire aw_fire;
  wire burstq_in_ready;
  wire burstq_out_valid;
  wire [TKN_AXI_LEN_W-1:0] burstq_out_len;
  wire [2:0] burstq_count;
  wire burstq_pop;

  // Write data and responses
  reg w_half;
  reg [TKN_AXI_LEN_W-1:0] w_beat;
  wire w_fire;
  reg [BEAT_CNT_W:0] w_sent;
  reg [5:0] b_pending;
  reg b_err;
  wire b_fire;
  wire write_done;

  wire take;
  wire zero_syndrome;

  // Take the oldest queued slot
  assign out_cbm_ready = (state == ST_IDLE);
  assign take = cbm_out_valid && out_cbm_ready;
  assign zero_syndrome = (cbm_out_kind == TKN_KIND_CLEAN) ||
      ((cbm_out_kind == TKN_KIND_DECODE) && cbm_out_dec_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_kind   <= TKN_KIND_ERASED;
      cur_job    <= {TKN_JOB_W{1'b0}};
      cur_cw     <= {TKN_CW_W{1'b0}};
      cur_tag    <= {TKN_TAG_W{1'b0}};
      cur_code   <= {TKN_CODE_W{1'b0}};
      cur_iters  <= {TKN_ITER_W{1'b0}};
      cur_corr   <= {TKN_CORR_W{1'b0}};
      cur_weight <= {TKN_WEIGHT_W{1'b0}};
      cur_ones   <= {TKN_ONES_W{1'b0}};
    end else if (take) begin
      cur_kind   <= cbm_out_kind;
      cur_job    <= cbm_out_job;
      cur_cw     <= cbm_out_cw;
      cur_tag    <= cbm_out_tag;
      cur_code   <= cbm_out_code;
      cur_iters  <= cbm_out_iters;
      cur_corr   <= cbm_out_corr;
      cur_weight <= cbm_out_weight;
      cur_ones   <= cbm_out_ones;
    end
  end

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state               <= ST_IDLE;
      out_cbm_free        <= 1'b0;
      out_rrs_res_valid   <= 1'b0;
      out_rrs_res_kind    <= TKN_RES_WRITTEN;
      out_rrs_res_bus_err <= 1'b0;
    end else begin
      out_cbm_free <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (take) begin
            if (zero_syndrome) begin
              state <= ST_CRC;
            end else begin
              out_cbm_free        <= 1'b1;
              out_rrs_res_valid   <= 1'b1;
              out_rrs_res_kind    <= (cbm_out_kind == TKN_KIND_ERASED) ? TKN_RES_ERASED :
                                     TKN_RES_DEC_FAIL;
              out_rrs_res_bus_err <= 1'b0;
              state               <= ST_REPORT;
            end
          end
        end
        ST_CRC: begin
          if (crc_done) begin
            state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!desc_ar_pending && !desc_r_pending) begin
            if (!crc_match || desc_err) begin
              out_cbm_free        <= 1'b1;
              out_rrs_res_valid   <= 1'b1;
              out_rrs_res_kind    <= crc_match ? TKN_RES_WRITTEN : TKN_RES_CRC_FAIL;
              out_rrs_res_bus_err <= crc_match && desc_err;
              state               <= ST_REPORT;
            end else begin
              state <= ST_WRITE;
            end
          end
        end
        ST_WRITE: begin
          if (wr_vld_s2 && wr_last_s2) begin
            out_cbm_free <= 1'b1;
          end
          if (write_done) begin
            out_rrs_res_valid   <= 1'b1;
            out_rrs_res_kind    <= TKN_RES_WRITTEN;
            out_rrs_res_bus_err <= b_err || (b_fire && reg_out_b_err);
            state               <= ST_REPORT;
          end
        end
        ST_REPORT: begin
          if (rrs_out_res_ready) begin
            out_rrs_res_valid <= 1'b0;
            state             <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign out_rrs_res_job     = cur_job;
  assign out_rrs_res_cw      = cur_cw;
  assign out_rrs_res_tag     = cur_tag;
  assign out_rrs_res_code    = cur_code;
  assign out_rrs_res_iters   = cur_iters;
  assign out_rrs_res_corr    = cur_corr;
  assign out_rrs_res_decoded = (cur_kind == TKN_KIND_DECODE);
  assign out_rrs_res_weight  = cur_weight;
  assign out_rrs_res_ones    = cur_ones;

  // Descriptor words 2 and 3, fetched while the CRC pass runs
  assign out_jt_id        = cur_job;
  assign out_reg_ar_valid = desc_ar_pending;
  assign out_reg_ar_addr  = jt_out_desc_addr;
  assign out_reg_ar_len   = DESC_LEN;
  assign out_reg_r_ready  = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_ar_pending <= 1'b0;
      desc_r_pending  <= 1'b0;
      desc_beat       <= 1'b0;
      desc_err        <= 1'b0;
      data_base       <= {AW{1'b0}};
      meta_base       <= {AW{1'b0}};
    end else begin
      if (take && zero_syndrome) begin
        desc_ar_pending <= 1'b1;
        desc_r_pending  <= 1'b1;
        desc_beat       <= 1'b0;
        desc_err        <= 1'b0;
      end
      if (desc_ar_pending && reg_out_ar_ready) begin
        desc_ar_pending <= 1'b0;
      end
      if (reg_out_r_valid && desc_r_pending) begin
        desc_beat <= 1'b1;
        desc_err  <= desc_err || reg_out_r_err;
        if (!desc_beat) begin
          data_base <= reg_out_r_data[AW-1:0];
        end else begin
          meta_base <= reg_out_r_data[AW-1:0];
        end
        if (reg_out_r_last) begin
          desc_r_pending <= 1'b0;
        end
      end
    end
  end

  // CRC pass over bytes 0 to 2,075. The column's own term is registered first
  // and the loop only folds the state, both as constant XOR matrices, so the
  // loop stays a few XOR levels deep.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_col        <= {TKN_COL_W{1'b0}};
      crc_issue_done <= 1'b0;
      crc_vld_s1     <= 1'b0;
      crc_vld_s2     <= 1'b0;
      crc_vld_s3     <= 1'b0;
      crc_last_s1    <= 1'b0;
      crc_last_s2    <= 1'b0;
      crc_last_s3    <= 1'b0;
      crc_done       <= 1'b0;
      crc_stored     <= 32'd0;
    end else begin
      crc_vld_s1  <= (state == ST_CRC) && !crc_issue_done;
      crc_last_s1 <= (crc_col == LAST_CRC_COL[TKN_COL_W-1:0]);
      crc_vld_s2  <= crc_vld_s1;
      crc_last_s2 <= crc_last_s1;
      crc_vld_s3  <= crc_vld_s2;
      crc_last_s3 <= crc_last_s2;
      crc_done    <= crc_vld_s3 && crc_last_s3;
      if (crc_vld_s2 && crc_last_s2) begin
        crc_stored <= cbm_out_rd_data[TKN_Z-1:TKN_Z-32];
      end
      if (take) begin
        crc_col        <= {TKN_COL_W{1'b0}};
        crc_issue_done <= 1'b0;
      end else if ((state == ST_CRC) && !crc_issue_done) begin
        crc_col <= crc_col + 1'b1;
        if (crc_col == LAST_CRC_COL[TKN_COL_W-1:0]) begin
          crc_issue_done <= 1'b1;
        end
      end
    end
  end

  tkn_out_crc u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .term_en  (crc_vld_s2),
      .term_tail(crc_last_s2),
      .data     (cbm_out_rd_data),
      .fold_en  (crc_vld_s3),
      .fold_tail(crc_last_s3),
      .init     (take),
      .crc_state(crc_state)
  );

  assign crc_match = (~crc_state == crc_stored);

  // Slot reads of both passes
  assign wr_issue = (state == ST_WRITE) && !wr_issue_done &&
      ({1'b0, colq_count} + {1'b0, wr_inflight} < COLQ_LIMIT);
  assign out_cbm_rd_en = ((state == ST_CRC) && !crc_issue_done) || wr_issue;
  assign out_cbm_rd_col = (state == ST_CRC) ? crc_col : wr_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_col        <= {TKN_COL_W{1'b0}};
      wr_issue_done <= 1'b0;
      wr_vld_s1     <= 1'b0;
      wr_vld_s2     <= 1'b0;
      wr_last_s1    <= 1'b0;
      wr_last_s2    <= 1'b0;
      wr_inflight   <= 3'd0;
    end else begin
      wr_vld_s1  <= wr_issue;
      wr_last_s1 <= wr_issue && (wr_col == LAST_CRC_COL[TKN_COL_W-1:0]);
      wr_vld_s2  <= wr_vld_s1;
      wr_last_s2 <= wr_last_s1;
      if (wr_issue && !wr_vld_s2) begin
        wr_inflight <= wr_inflight + 1'b1;
      end else if (!wr_issue && wr_vld_s2) begin
        wr_inflight <= wr_inflight - 1'b1;
      end
      if (take) begin
        wr_col        <= {TKN_COL_W{1'b0}};
        wr_issue_done <= 1'b0;
      end else if (wr_issue) begin
        wr_col <= wr_col + 1'b1;
        if (wr_col == LAST_CRC_COL[TKN_COL_W-1:0]) begin
          wr_issue_done <= 1'b1;
        end
      end
    end
  end

  assign colq_in_valid = wr_vld_s2;

  tkn_fifo #(
      .WIDTH(TKN_Z),
      .DEPTH(COLQ_DEPTH)
  ) u_colq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (colq_in_valid),
      .in_ready (colq_in_ready),
      .in_data  (cbm_out_rd_data),
      .out_valid(colq_out_valid),
      .out_ready(colq_out_ready),
      .out_data (colq_out_data),
      .count    (colq_count)
  );

  // Bursts: sector first, then metadata, never crossing 4 KB
  assign aw_to_4k = BEATS_PER_4K - {1'b0, aw_addr[11:3]};

  always @(*) begin
    if (({1'b0, aw_left} > BURST_BEATS) && (aw_to_4k > BURST_BEATS)) begin
      aw_len = BURST_LEN_MAX;
    end else if ({1'b0, aw_left} <= aw_to_4k) begin
      aw_len = aw_left[TKN_AXI_LEN_W-1:0] - 1'b1;
    end else begin
      aw_len = aw_to_4k[TKN_AXI_LEN_W-1:0] - 1'b1;
    end
  end

  assign out_reg_aw_valid = (state == ST_WRITE) && !aw_done && burstq_in_ready;
  assign out_reg_aw_addr  = aw_addr;
  assign out_reg_aw_len   = aw_len;
  assign aw_fire          = out_reg_aw_valid && reg_out_aw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_meta <= 1'b0;
      aw_done <= 1'b0;
      aw_addr <= {AW{1'b0}};
      aw_left <= {BEAT_CNT_W{1'b0}};
    end else begin
      if ((state == ST_CHECK) && !desc_r_pending) begin
        aw_meta <= 1'b0;
        aw_done <= 1'b0;
        aw_addr <= data_base + ({{(AW - TKN_CW_W) {1'b0}}, cur_cw} << SECTOR_SHIFT);
        aw_left <= SECTOR_BEATS[BEAT_CNT_W-1:0];
      end else if (aw_fire) begin
        if (aw_left == {5'd0, aw_len} + 1'b1) begin
          if (aw_meta) begin
            aw_done <= 1'b1;
          end else begin
            aw_meta <= 1'b1;
            aw_addr <= meta_base + ({{(AW - TKN_CW_W) {1'b0}}, cur_cw} << META_SHIFT);
            aw_left <= META_BEATS[BEAT_CNT_W-1:0];
          end
        end else begin
          aw_addr <= aw_addr + {{(AW - 8) {1'b0}}, {1'b0, aw_len} + 5'd1, 3'd0};
          aw_left <= aw_left - {5'd0, aw_len} - 1'b1;
        end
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
      .in_data  (aw_len),
      .out_valid(burstq_out_valid),
      .out_ready(burstq_pop),
      .out_data (burstq_out_len),
      .count    (burstq_count)
  );

  // Write beats follow their burst's address, low half of a column first
  assign out_reg_w_valid = burstq_out_valid && colq_out_valid;
  assign out_reg_w_data  = w_half ? colq_out_data[TKN_Z-1:DW] : colq_out_data[DW-1:0];
  assign out_reg_w_last  = (w_beat == burstq_out_len);
  assign w_fire          = out_reg_w_valid && reg_out_w_ready;
  assign colq_out_ready  = w_fire && w_half;
  assign burstq_pop      = w_fire && out_reg_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_half <= 1'b0;
      w_beat <= {TKN_AXI_LEN_W{1'b0}};
      w_sent <= {(BEAT_CNT_W + 1) {1'b0}};
    end else begin
      if (take) begin
        w_half <= 1'b0;
        w_beat <= {TKN_AXI_LEN_W{1'b0}};
        w_sent <= {(BEAT_CNT_W + 1) {1'b0}};
      end else if (w_fire) begin
        w_half <= !w_half;
        w_beat <= out_reg_w_last ? {TKN_AXI_LEN_W{1'b0}} : w_beat + 1'b1;
        w_sent <= w_sent + 1'b1;
      end
    end
  end

  // Write responses
  assign out_reg_b_ready = 1'b1;
  assign b_fire = reg_out_b_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending <= 6'd0;
      b_err     <= 1'b0;
    end else begin
      if (take) begin
        b_err <= 1'b0;
      end else if (b_fire && reg_out_b_err) begin
        b_err <= 1'b1;
      end
      if (aw_fire && !b_fire) begin
        b_pending <= b_pending + 1'b1;
      end else if (!aw_fire && b_fire) begin
        b_pending <= b_pending - 1'b1;
      end
    end
  end

  assign write_done = aw_done && (w_sent == TOTAL_BEATS) &&
      ((b_pending == 6'd0) || ((b_pending == 6'd1) && b_fire));

  // Statistics
  tkn_out_stats u_stats (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_out_stats_clear(reg_out_stats_clear),
      .reg_out_cnt_idx    (reg_out_cnt_idx),
      .out_reg_cnt_data   (out_reg_cnt_data),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr),
      .ing_stream_err     (ing_stream_err),
      .rrs_read_sent      (rrs_read_sent),
      .rrs_read_fail      (rrs_read_fail),
      .bfd_cbm_done       (bfd_cbm_done),
      .bfd_cbm_done_iters (bfd_cbm_done_iters)
  );

  wire unused_fill;
  assign unused_fill = ^{colq_in_ready, burstq_count, reg_out_r_data[DW-1:AW]};

endmodule
