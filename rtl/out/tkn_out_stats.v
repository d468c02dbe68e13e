// Statistics counters
module tkn_out_stats (
    clk,
    rst_n,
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

  `include "tkn_defs.vh"

  localparam integer CNT_W = 32;

  // Without the soft decoder its two counters are not built and read 0
  localparam integer CNT_USED = (TKN_SOFT != 0) ? TKN_CNT_N : TKN_CNT_SOFT_DECODES;

  input wire clk;
  input wire rst_n;
  input wire reg_out_stats_clear;
  input wire [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  output reg [31:0] out_reg_cnt_data;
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

  reg [CNT_W-1:0] out_cnt_q[0:CNT_USED-1];
  reg [CNT_W-1:0] out_cnt_mux;
  reg [CNT_W-1:0] out_cnt_step[0:TKN_CNT_N-1];
  reg [CNT_W:0] out_cnt_sum[0:CNT_USED-1];

  integer step_index;
  integer sum_index;
  integer count_index;
  integer read_index;

  // Increment of each counter this cycle
  always @(*) begin
    for (step_index = 0; step_index < TKN_CNT_N; step_index = step_index + 1) begin
      out_cnt_step[step_index] = {CNT_W{1'b0}};
    end
    if (reg_out_cpl_event) begin
      case (reg_out_cpl_status)
        TKN_ST_CLEAN: out_cnt_step[TKN_CNT_CLEAN] = 32'd1;
        TKN_ST_CORRECTED: out_cnt_step[TKN_CNT_CORRECTED] = 32'd1;
        TKN_ST_RECOVERED: out_cnt_step[TKN_CNT_RECOVERED] = 32'd1;
        TKN_ST_ERASED: out_cnt_step[TKN_CNT_ERASED] = 32'd1;
        TKN_ST_UNCORR: out_cnt_step[TKN_CNT_UNCORR] = 32'd1;
        default: out_cnt_step[TKN_CNT_CRC_MISMATCH] = 32'd1;
      endcase
      out_cnt_step[TKN_CNT_CORR_BITS] = {{(CNT_W - TKN_CORR_W) {1'b0}}, reg_out_cpl_corr};
    end
    if (bfd_cbm_done) begin
      out_cnt_step[TKN_CNT_BF_DECODES] = 32'd1;
      out_cnt_step[TKN_CNT_BF_ITERS]   = {{(CNT_W - TKN_ITER_W) {1'b0}}, bfd_cbm_done_iters};
    end
    if (lsd_cbm_done) begin
      out_cnt_step[TKN_CNT_SOFT_DECODES] = 32'd1;
      out_cnt_step[TKN_CNT_SOFT_ITERS]   = {{(CNT_W - TKN_ITER_W) {1'b0}}, lsd_cbm_done_iters};
    end
    out_cnt_step[TKN_CNT_READS]      = {{(CNT_W - 1) {1'b0}}, rrs_read_sent};
    out_cnt_step[TKN_CNT_STREAM_ERR] = {{(CNT_W - 1) {1'b0}}, ing_stream_err};
    out_cnt_step[TKN_CNT_READ_FAIL]  = {{(CNT_W - 1) {1'b0}}, rrs_read_fail};
  end

  // Saturating sums
  always @(*) begin
    for (sum_index = 0; sum_index < CNT_USED; sum_index = sum_index + 1) begin
      out_cnt_sum[sum_index] = {1'b0, out_cnt_q[sum_index]} + {1'b0, out_cnt_step[sum_index]};
    end
  end

  // Counters; a clear wins over an increment
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (count_index = 0; count_index < CNT_USED; count_index = count_index + 1) begin
        out_cnt_q[count_index] <= {CNT_W{1'b0}};
      end
    end else if (reg_out_stats_clear) begin
      for (count_index = 0; count_index < CNT_USED; count_index = count_index + 1) begin
        out_cnt_q[count_index] <= {CNT_W{1'b0}};
      end
    end else begin
      for (count_index = 0; count_index < CNT_USED; count_index = count_index + 1) begin
        out_cnt_q[count_index] <= out_cnt_sum[count_index][CNT_W] ? {CNT_W{1'b1}} :
            out_cnt_sum[count_index][CNT_W-1:0];
      end
    end
  end

  // Read port, an AND-OR tree over one-hot selects
  always @(*) begin
    out_cnt_mux = {CNT_W{1'b0}};
    for (read_index = 0; read_index < CNT_USED; read_index = read_index + 1) begin
      out_cnt_mux = out_cnt_mux |
          ({CNT_W{reg_out_cnt_idx == read_index[TKN_CNT_IDX_W-1:0]}} & out_cnt_q[read_index]);
    end
  end

  // Register the selected counter, one cycle after its index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_reg_cnt_data <= {CNT_W{1'b0}};
    end else begin
      out_reg_cnt_data <= out_cnt_mux;
    end
  end

  // The soft counters' inputs are unused without the soft decoder
  generate
    if (TKN_SOFT == 0) begin : g_no_soft
      wire out_soft_unused;
      assign out_soft_unused = ^{out_cnt_step[TKN_CNT_SOFT_DECODES],
          out_cnt_step[TKN_CNT_SOFT_ITERS]};
    end
  endgenerate

endmodule
