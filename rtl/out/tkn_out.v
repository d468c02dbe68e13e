// Output unit: CRC check and buffer writes
module tkn_out (
    clk,
    rst_n,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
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
    out_cbm_free_rb,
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
    out_rrs_res_soft,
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
    bfd_cbm_done_iters,
    lsd_cbm_done,
    lsd_cbm_done_iters
);

  parameter integer TKN_SOFT = 1;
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
  input wire cbm_out_soft;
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
  output reg out_cbm_free_rb;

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
  output wire out_rrs_res_soft;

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
  input wire lsd_cbm_done;
  input wire [TKN_ITER_W-1:0] lsd_cbm_done_iters;

  reg [2:0] out_state;

  // Codeword being handled
  reg out_cur_soft;
  reg [TKN_KIND_W-1:0] out_cur_kind;
  reg [TKN_JOB_W-1:0] out_cur_job;
  reg [TKN_CW_W-1:0] out_cur_cw;
  reg [TKN_TAG_W-1:0] out_cur_tag;
  reg [TKN_CODE_W-1:0] out_cur_code;
  reg [TKN_ITER_W-1:0] out_cur_iters;
  reg [TKN_CORR_W-1:0] out_cur_corr;
  reg [TKN_WEIGHT_W-1:0] out_cur_weight;
  reg [TKN_ONES_W-1:0] out_cur_ones;

  // Descriptor re-read
  reg out_desc_lookup;
  reg out_desc_load;
  reg out_desc_ar_pending;
  reg [AW-1:0] out_desc_addr;
  reg out_desc_r_pending;
  reg out_desc_beat;
  reg out_desc_err;
  reg [AW-1:0] out_data_base;
  reg [AW-1:0] out_meta_base;

  // CRC pass
  reg [TKN_COL_W-1:0] out_crc_col;
  reg out_crc_issue_done;
  reg out_crc_vld_s1;
  reg out_crc_vld_s2;
  reg out_crc_vld_s3;
  reg out_crc_vld_s4;
  reg out_crc_vld_s5;
  reg out_crc_last_s1;
  reg out_crc_last_s2;
  reg out_crc_last_s3;
  reg out_crc_last_s4;
  reg out_crc_last_s5;
  reg out_crc_done;
  wire [31:0] out_crc_state;
  reg [31:0] out_crc_stored;
  wire out_crc_match;

  // Write pass
  reg [TKN_COL_W-1:0] out_wr_col;
  reg out_wr_issue_done;
  reg out_wr_vld_s1;
  reg out_wr_vld_s2;
  reg out_wr_vld_s3;
  reg out_wr_vld_s4;
  reg out_wr_last_s1;
  reg out_wr_last_s2;
  reg out_wr_last_s3;
  reg out_wr_last_s4;
  reg [2:0] out_wr_inflight;
  wire out_wr_issue;
  wire out_colq_in_valid;
  wire out_colq_in_ready;
  wire out_colq_out_valid;
  wire out_colq_out_ready;
  wire [TKN_Z-1:0] out_colq_out_data;
  wire [2:0] out_colq_count;

  // Burst generation
  reg out_aw_meta;
  reg out_aw_done;
  reg [AW-1:0] out_aw_addr;
  reg [BEAT_CNT_W-1:0] out_aw_left;
  wire [BEAT_CNT_W:0] out_aw_to_4k;
  reg [TKN_AXI_LEN_W-1:0] out_aw_len;
  wire out_aw_fire;
  wire out_burstq_in_ready;
  wire out_burstq_out_valid;
  wire [TKN_AXI_LEN_W-1:0] out_burstq_out_len;
  wire [2:0] out_burstq_count;
  wire out_burstq_pop;

  // Write data and responses
  reg out_w_half;
  reg [TKN_AXI_LEN_W-1:0] out_w_beat;
  wire out_w_fire;
  reg [BEAT_CNT_W:0] out_w_sent;
  reg [5:0] out_b_pending;
  reg out_b_err;
  wire out_b_fire;
  wire out_write_done;

  wire out_take;
  wire out_zero_syndrome;

  // Take the oldest queued slot
  assign out_cbm_ready = (out_state == ST_IDLE);
  assign out_take = cbm_out_valid && out_cbm_ready;
  assign out_zero_syndrome = (cbm_out_kind == TKN_KIND_CLEAN) ||
      ((cbm_out_kind == TKN_KIND_DECODE) && cbm_out_dec_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cur_soft   <= 1'b0;
      out_cur_kind   <= TKN_KIND_ERASED;
      out_cur_job    <= {TKN_JOB_W{1'b0}};
      out_cur_cw     <= {TKN_CW_W{1'b0}};
      out_cur_tag    <= {TKN_TAG_W{1'b0}};
      out_cur_code   <= {TKN_CODE_W{1'b0}};
      out_cur_iters  <= {TKN_ITER_W{1'b0}};
      out_cur_corr   <= {TKN_CORR_W{1'b0}};
      out_cur_weight <= {TKN_WEIGHT_W{1'b0}};
      out_cur_ones   <= {TKN_ONES_W{1'b0}};
    end else if (out_take) begin
      out_cur_soft   <= (TKN_SOFT != 0) && cbm_out_soft;
      out_cur_kind   <= cbm_out_kind;
      out_cur_job    <= cbm_out_job;
      out_cur_cw     <= cbm_out_cw;
      out_cur_tag    <= cbm_out_tag;
      out_cur_code   <= cbm_out_code;
      out_cur_iters  <= cbm_out_iters;
      out_cur_corr   <= cbm_out_corr;
      out_cur_weight <= cbm_out_weight;
      out_cur_ones   <= cbm_out_ones;
    end
  end

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state           <= ST_IDLE;
      out_cbm_free        <= 1'b0;
      out_cbm_free_rb     <= 1'b0;
      out_rrs_res_valid   <= 1'b0;
      out_rrs_res_kind    <= TKN_RES_WRITTEN;
      out_rrs_res_bus_err <= 1'b0;
    end else begin
      out_cbm_free    <= 1'b0;
      out_cbm_free_rb <= 1'b0;
      case (out_state)
        ST_IDLE: begin
          if (out_take) begin
            if (out_zero_syndrome) begin
              out_state <= ST_CRC;
            end else begin
              out_cbm_free <= 1'b1;
              out_rrs_res_valid <= 1'b1;
              out_rrs_res_kind    <= (cbm_out_kind == TKN_KIND_ERASED) ? TKN_RES_ERASED :
                                     TKN_RES_DEC_FAIL;
              out_rrs_res_bus_err <= 1'b0;
              out_state <= ST_REPORT;
            end
          end
        end
        ST_CRC: begin
          if (out_crc_done) begin
            out_state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!out_desc_lookup && !out_desc_load && !out_desc_ar_pending && !out_desc_r_pending) begin
            if (!out_crc_match || out_desc_err) begin
              out_cbm_free        <= 1'b1;
              out_cbm_free_rb     <= out_cur_soft && out_crc_match;
              out_rrs_res_valid   <= 1'b1;
              out_rrs_res_kind    <= out_crc_match ? TKN_RES_WRITTEN : TKN_RES_CRC_FAIL;
              out_rrs_res_bus_err <= out_crc_match && out_desc_err;
              out_state           <= ST_REPORT;
            end else begin
              out_state <= ST_WRITE;
            end
          end
        end
        ST_WRITE: begin
          if (out_wr_vld_s4 && out_wr_last_s4) begin
            out_cbm_free    <= 1'b1;
            out_cbm_free_rb <= out_cur_soft;
          end
          if (out_write_done) begin
            out_rrs_res_valid   <= 1'b1;
            out_rrs_res_kind    <= TKN_RES_WRITTEN;
            out_rrs_res_bus_err <= out_b_err || (out_b_fire && reg_out_b_err);
            out_state           <= ST_REPORT;
          end
        end
        ST_REPORT: begin
          if (rrs_out_res_ready) begin
            out_rrs_res_valid <= 1'b0;
            out_state         <= ST_IDLE;
          end
        end
        default: out_state <= ST_IDLE;
      endcase
    end
  end

  assign out_rrs_res_job     = out_cur_job;
  assign out_rrs_res_cw      = out_cur_cw;
  assign out_rrs_res_tag     = out_cur_tag;
  assign out_rrs_res_code    = out_cur_code;
  assign out_rrs_res_iters   = out_cur_iters;
  assign out_rrs_res_corr    = out_cur_corr;
  assign out_rrs_res_decoded = (out_cur_kind == TKN_KIND_DECODE);
  assign out_rrs_res_weight  = out_cur_weight;
  assign out_rrs_res_ones    = out_cur_ones;
  assign out_rrs_res_soft    = out_cur_soft;

  // Descriptor words 2 and 3, fetched while the CRC pass runs. The job table
  // answers the lookup from a register one cycle after the job is presented,
  // and the address is registered here again before the request, so that no
  // path runs from the job table through this unit to the AXI arbiter.
  assign out_jt_id           = out_cur_job;
  assign out_reg_ar_valid    = out_desc_ar_pending;
  assign out_reg_ar_addr     = out_desc_addr;
  assign out_reg_ar_len      = DESC_LEN;
  assign out_reg_r_ready     = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_desc_lookup     <= 1'b0;
      out_desc_load       <= 1'b0;
      out_desc_ar_pending <= 1'b0;
      out_desc_addr       <= {AW{1'b0}};
      out_desc_r_pending  <= 1'b0;
      out_desc_beat       <= 1'b0;
      out_desc_err        <= 1'b0;
      out_data_base       <= {AW{1'b0}};
      out_meta_base       <= {AW{1'b0}};
    end else begin
      out_desc_lookup <= out_take && out_zero_syndrome;
      out_desc_load   <= out_desc_lookup;
      if (out_take && out_zero_syndrome) begin
        out_desc_r_pending <= 1'b1;
        out_desc_beat      <= 1'b0;
        out_desc_err       <= 1'b0;
      end
      if (out_desc_load) begin
        out_desc_ar_pending <= 1'b1;
        out_desc_addr       <= jt_out_desc_addr;
      end
      if (out_desc_ar_pending && reg_out_ar_ready) begin
        out_desc_ar_pending <= 1'b0;
      end
      if (reg_out_r_valid && out_desc_r_pending) begin
        out_desc_beat <= 1'b1;
        out_desc_err  <= out_desc_err || reg_out_r_err;
        if (!out_desc_beat) begin
          out_data_base <= reg_out_r_data[AW-1:0];
        end else begin
          out_meta_base <= reg_out_r_data[AW-1:0];
        end
        if (reg_out_r_last) begin
          out_desc_r_pending <= 1'b0;
        end
      end
    end
  end

  // CRC pass over bytes 0 to 2,075. A slot read returns its column four
  // cycles later, in stage 4. The column's own term is registered first and
  // the loop only folds the state, both as constant XOR matrices, so the
  // loop stays a few XOR levels deep.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_crc_col        <= {TKN_COL_W{1'b0}};
      out_crc_issue_done <= 1'b0;
      out_crc_vld_s1     <= 1'b0;
      out_crc_vld_s2     <= 1'b0;
      out_crc_vld_s3     <= 1'b0;
      out_crc_vld_s4     <= 1'b0;
      out_crc_vld_s5     <= 1'b0;
      out_crc_last_s1    <= 1'b0;
      out_crc_last_s2    <= 1'b0;
      out_crc_last_s3    <= 1'b0;
      out_crc_last_s4    <= 1'b0;
      out_crc_last_s5    <= 1'b0;
      out_crc_done       <= 1'b0;
      out_crc_stored     <= 32'd0;
    end else begin
      out_crc_vld_s1  <= (out_state == ST_CRC) && !out_crc_issue_done;
      out_crc_last_s1 <= (out_crc_col == LAST_CRC_COL[TKN_COL_W-1:0]);
      out_crc_vld_s2  <= out_crc_vld_s1;
      out_crc_last_s2 <= out_crc_last_s1;
      out_crc_vld_s3  <= out_crc_vld_s2;
      out_crc_last_s3 <= out_crc_last_s2;
      out_crc_vld_s4  <= out_crc_vld_s3;
      out_crc_last_s4 <= out_crc_last_s3;
      out_crc_vld_s5  <= out_crc_vld_s4;
      out_crc_last_s5 <= out_crc_last_s4;
      out_crc_done    <= out_crc_vld_s5 && out_crc_last_s5;
      if (out_crc_vld_s4 && out_crc_last_s4) begin
        out_crc_stored <= cbm_out_rd_data[TKN_Z-1:TKN_Z-32];
      end
      if (out_take) begin
        out_crc_col        <= {TKN_COL_W{1'b0}};
        out_crc_issue_done <= 1'b0;
      end else if ((out_state == ST_CRC) && !out_crc_issue_done) begin
        out_crc_col <= out_crc_col + 1'b1;
        if (out_crc_col == LAST_CRC_COL[TKN_COL_W-1:0]) begin
          out_crc_issue_done <= 1'b1;
        end
      end
    end
  end

  tkn_crc32 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_term_en  (out_crc_vld_s4),
      .crc_term_tail(out_crc_last_s4),
      .crc_data     (cbm_out_rd_data),
      .crc_fold_en  (out_crc_vld_s5),
      .crc_fold_tail(out_crc_last_s5),
      .crc_init     (out_take),
      .crc_state    (out_crc_state)
  );

  assign out_crc_match = (~out_crc_state == out_crc_stored);

  // Slot reads of both passes
  assign out_wr_issue = (out_state == ST_WRITE) && !out_wr_issue_done &&
      ({1'b0, out_colq_count} + {1'b0, out_wr_inflight} < COLQ_LIMIT);
  assign out_cbm_rd_en = ((out_state == ST_CRC) && !out_crc_issue_done) || out_wr_issue;
  assign out_cbm_rd_col = (out_state == ST_CRC) ? out_crc_col : out_wr_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_col        <= {TKN_COL_W{1'b0}};
      out_wr_issue_done <= 1'b0;
      out_wr_vld_s1     <= 1'b0;
      out_wr_vld_s2     <= 1'b0;
      out_wr_vld_s3     <= 1'b0;
      out_wr_vld_s4     <= 1'b0;
      out_wr_last_s1    <= 1'b0;
      out_wr_last_s2    <= 1'b0;
      out_wr_last_s3    <= 1'b0;
      out_wr_last_s4    <= 1'b0;
      out_wr_inflight   <= 3'd0;
    end else begin
      out_wr_vld_s1  <= out_wr_issue;
      out_wr_last_s1 <= out_wr_issue && (out_wr_col == LAST_CRC_COL[TKN_COL_W-1:0]);
      out_wr_vld_s2  <= out_wr_vld_s1;
      out_wr_last_s2 <= out_wr_last_s1;
      out_wr_vld_s3  <= out_wr_vld_s2;
      out_wr_last_s3 <= out_wr_last_s2;
      out_wr_vld_s4  <= out_wr_vld_s3;
      out_wr_last_s4 <= out_wr_last_s3;
      if (out_wr_issue && !out_wr_vld_s4) begin
        out_wr_inflight <= out_wr_inflight + 1'b1;
      end else if (!out_wr_issue && out_wr_vld_s4) begin
        out_wr_inflight <= out_wr_inflight - 1'b1;
      end
      if (out_take) begin
        out_wr_col        <= {TKN_COL_W{1'b0}};
        out_wr_issue_done <= 1'b0;
      end else if (out_wr_issue) begin
        out_wr_col <= out_wr_col + 1'b1;
        if (out_wr_col == LAST_CRC_COL[TKN_COL_W-1:0]) begin
          out_wr_issue_done <= 1'b1;
        end
      end
    end
  end

  assign out_colq_in_valid = out_wr_vld_s4;

  tkn_fifo #(
      .WIDTH(TKN_Z),
      .DEPTH(COLQ_DEPTH)
  ) u_colq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_colq_in_valid),
      .in_ready (out_colq_in_ready),
      .in_data  (cbm_out_rd_data),
      .out_valid(out_colq_out_valid),
      .out_ready(out_colq_out_ready),
      .out_data (out_colq_out_data),
      .count    (out_colq_count)
  );

  // Bursts: sector first, then metadata, never crossing 4 KB
  assign out_aw_to_4k = BEATS_PER_4K - {1'b0, out_aw_addr[11:3]};

  always @(*) begin
    if (({1'b0, out_aw_left} > BURST_BEATS) && (out_aw_to_4k > BURST_BEATS)) begin
      out_aw_len = BURST_LEN_MAX;
    end else if ({1'b0, out_aw_left} <= out_aw_to_4k) begin
      out_aw_len = out_aw_left[TKN_AXI_LEN_W-1:0] - 1'b1;
    end else begin
      out_aw_len = out_aw_to_4k[TKN_AXI_LEN_W-1:0] - 1'b1;
    end
  end

  assign out_reg_aw_valid = (out_state == ST_WRITE) && !out_aw_done && out_burstq_in_ready;
  assign out_reg_aw_addr  = out_aw_addr;
  assign out_reg_aw_len   = out_aw_len;
  assign out_aw_fire      = out_reg_aw_valid && reg_out_aw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_aw_meta <= 1'b0;
      out_aw_done <= 1'b0;
      out_aw_addr <= {AW{1'b0}};
      out_aw_left <= {BEAT_CNT_W{1'b0}};
    end else begin
      if ((out_state == ST_CHECK) && !out_desc_r_pending) begin
        out_aw_meta <= 1'b0;
        out_aw_done <= 1'b0;
        out_aw_addr <= out_data_base + ({{(AW - TKN_CW_W) {1'b0}}, out_cur_cw} << SECTOR_SHIFT);
        out_aw_left <= SECTOR_BEATS[BEAT_CNT_W-1:0];
      end else if (out_aw_fire) begin
        if (out_aw_left == {5'd0, out_aw_len} + 1'b1) begin
          if (out_aw_meta) begin
            out_aw_done <= 1'b1;
          end else begin
            out_aw_meta <= 1'b1;
            out_aw_addr <= out_meta_base + ({{(AW - TKN_CW_W) {1'b0}}, out_cur_cw} << META_SHIFT);
            out_aw_left <= META_BEATS[BEAT_CNT_W-1:0];
          end
        end else begin
          out_aw_addr <= out_aw_addr + {{(AW - 8) {1'b0}}, {1'b0, out_aw_len} + 5'd1, 3'd0};
          out_aw_left <= out_aw_left - {5'd0, out_aw_len} - 1'b1;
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
      .in_valid (out_aw_fire),
      .in_ready (out_burstq_in_ready),
      .in_data  (out_aw_len),
      .out_valid(out_burstq_out_valid),
      .out_ready(out_burstq_pop),
      .out_data (out_burstq_out_len),
      .count    (out_burstq_count)
  );

  // Write beats follow their burst's address, low half of a column first
  assign out_reg_w_valid = out_burstq_out_valid && out_colq_out_valid;
  assign out_reg_w_data = out_w_half ? out_colq_out_data[TKN_Z-1:DW] : out_colq_out_data[DW-1:0];
  assign out_reg_w_last = (out_w_beat == out_burstq_out_len);
  assign out_w_fire = out_reg_w_valid && reg_out_w_ready;
  assign out_colq_out_ready = out_w_fire && out_w_half;
  assign out_burstq_pop = out_w_fire && out_reg_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_w_half <= 1'b0;
      out_w_beat <= {TKN_AXI_LEN_W{1'b0}};
      out_w_sent <= {(BEAT_CNT_W + 1) {1'b0}};
    end else begin
      if (out_take) begin
        out_w_half <= 1'b0;
        out_w_beat <= {TKN_AXI_LEN_W{1'b0}};
        out_w_sent <= {(BEAT_CNT_W + 1) {1'b0}};
      end else if (out_w_fire) begin
        out_w_half <= !out_w_half;
        out_w_beat <= out_reg_w_last ? {TKN_AXI_LEN_W{1'b0}} : out_w_beat + 1'b1;
        out_w_sent <= out_w_sent + 1'b1;
      end
    end
  end

  // Write responses
  assign out_reg_b_ready = 1'b1;
  assign out_b_fire = reg_out_b_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_b_pending <= 6'd0;
      out_b_err     <= 1'b0;
    end else begin
      if (out_take) begin
        out_b_err <= 1'b0;
      end else if (out_b_fire && reg_out_b_err) begin
        out_b_err <= 1'b1;
      end
      if (out_aw_fire && !out_b_fire) begin
        out_b_pending <= out_b_pending + 1'b1;
      end else if (!out_aw_fire && out_b_fire) begin
        out_b_pending <= out_b_pending - 1'b1;
      end
    end
  end

  assign out_write_done = out_aw_done && (out_w_sent == TOTAL_BEATS) &&
      ((out_b_pending == 6'd0) || ((out_b_pending == 6'd1) && out_b_fire));

  // Statistics
  tkn_out_stats #(
      .TKN_SOFT(TKN_SOFT)
  ) u_stats (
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
      .bfd_cbm_done_iters (bfd_cbm_done_iters),
      .lsd_cbm_done       (lsd_cbm_done),
      .lsd_cbm_done_iters (lsd_cbm_done_iters)
  );

  wire out_fill_unused;
  assign out_fill_unused = ^{out_colq_in_ready, out_burstq_count, reg_out_r_data[DW-1:AW]};

endmodule
