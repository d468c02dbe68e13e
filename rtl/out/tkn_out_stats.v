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
    bfd_cbm_done_iters
);

`include "tkn_defs.vh"

  localparam integer CNT_W = 32;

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

  reg [CNT_W-1:0] count[0:TKN_CNT_N-1];
  reg [CNT_W-1:0] step[0:TKN_CNT_N-1];
  reg [CNT_W:0] sum[0:TKN_CNT_N-1];

  integer step_index;
  integer sum_index;
  integer count_index;

  // Increment of each counter this cycle
  always @(*) begin
    for (step_index = 0; step_index < TKN_CNT_N; step_index = step_index + 1) begin
      step[step_index] = {CNT_W{1'b0}};
    end
    if (reg_out_cpl_event) begin
      case (reg_out_cpl_status)
        TKN_ST_CLEAN: step[TKN_CNT_CLEAN] = 32'd1;
        TKN_ST_CORRECTED: step[TKN_CNT_CORRECTED] = 32'd1;
        TKN_ST_RECOVERED: step[TKN_CNT_RECOVERED] = 32'd1;
        TKN_ST_ERASED: step[TKN_CNT_ERASED] = 32'd1;
        TKN_ST_UNCORR: step[TKN_CNT_UNCORR] = 32'd1;
        default: step[TKN_CNT_CRC_MISMATCH] = 32'd1;
      endcase
      step[TKN_CNT_CORR_BITS] = {{(CNT_W - TKN_CORR_W) {1'b0}}, reg_out_cpl_corr};
    end
    if (bfd_cbm_done) begin
      step[TKN_CNT_BF_DECODES] = 32'd1;
      step[TKN_CNT_BF_ITERS]   = {{(CNT_W - TKN_ITER_W) {1'b0}}, bfd_cbm_done_iters};
    end
    step[TKN_CNT_READS]      = {{(CNT_W - 1) {1'b0}}, rrs_read_sent};
    step[TKN_CNT_STREAM_ERR] = {{(CNT_W - 1) {1'b0}}, ing_stream_err};
    step[TKN_CNT_READ_FAIL]  = {{(CNT_W - 1) {1'b0}}, rrs_read_fail};
  end

  // Saturating sums
  always @(*) begin
    for (sum_index = 0; sum_index < TKN_CNT_N; sum_index = sum_index + 1) begin
      sum[sum_index] = {1'b0, count[sum_index]} + {1'b0, step[sum_index]};
    end
  end

  // Counters; a clear wins over an increment
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (count_index = 0; count_index < TKN_CNT_N; count_index = count_index + 1) begin
        count[count_index] <= {CNT_W{1'b0}};
      end
    end else if (reg_out_stats_clear) begin
      for (count_index = 0; count_index < TKN_CNT_N; count_index = count_index + 1) begin
        count[count_index] <= {CNT_W{1'b0}};
      end
    end else begin
      for (count_index = 0; count_index < TKN_CNT_N; count_index = count_index + 1) begin
        count[count_index] <= sum[count_index][CNT_W] ? {CNT_W{1'b1}} : sum[count_index][CNT_W-1:0];
      end
    end
  end

  // Read port
  always @(*) begin
    out_reg_cnt_data = 32'd0;
    if ({28'd0, reg_out_cnt_idx} < TKN_CNT_N) begin
      out_reg_cnt_data = count[reg_out_cnt_idx];
    end
  end

endmodule
