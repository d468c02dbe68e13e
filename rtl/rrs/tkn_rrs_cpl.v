// Completion request builder
module tkn_rrs_cpl (
    clk,
    rst_n,
    batch_valid,
    batch_ready,
    batch_data,
    step_repeat,
    step_failed,
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    rrs_reg_cpl_valid,
    reg_rrs_cpl_ready,
    rrs_reg_cpl_job,
    rrs_reg_cpl_cw,
    rrs_reg_cpl_status,
    rrs_reg_cpl_flags,
    rrs_reg_cpl_decoder,
    rrs_reg_cpl_corr,
    rrs_reg_cpl_iters,
    rrs_reg_cpl_reads,
    rrs_reg_cpl_code,
    rrs_reg_cpl_offsets
);

`include "tkn_defs.vh"

  localparam integer BATCH_W = TKN_JOB_W + TKN_MASK_W + 1;
  localparam integer STEP_BITS = TKN_JOBS * TKN_CWS;
  localparam [TKN_READS_W-1:0] READS_NONE = 5'd0;
  localparam [TKN_READS_W-1:0] READS_FIRST = 5'd1;
  localparam [TKN_READS_W-1:0] READS_REPEAT = 5'd2;

  input wire clk;
  input wire rst_n;

  input wire batch_valid;
  output wire batch_ready;
  input wire [BATCH_W-1:0] batch_data;
  input wire [STEP_BITS-1:0] step_repeat;
  input wire [STEP_BITS-1:0] step_failed;

  input wire out_rrs_res_valid;
  output wire rrs_out_res_ready;
  input wire [TKN_RES_W-1:0] out_rrs_res_kind;
  input wire [TKN_JOB_W-1:0] out_rrs_res_job;
  input wire [TKN_CW_W-1:0] out_rrs_res_cw;
  input wire [TKN_CODE_W-1:0] out_rrs_res_code;
  input wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  input wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  input wire out_rrs_res_decoded;
  input wire out_rrs_res_bus_err;

  output reg rrs_reg_cpl_valid;
  input wire reg_rrs_cpl_ready;
  output reg [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  output reg [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  output reg [3:0] rrs_reg_cpl_status;
  output reg [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  output reg [1:0] rrs_reg_cpl_decoder;
  output reg [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  output reg [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  output reg [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  output reg [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  output wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  wire slot_open;
  wire take_result;
  wire take_batch;
  wire batch_given_up;
  wire [TKN_JOB_W-1:0] batch_job;
  wire [TKN_MASK_W-1:0] batch_mask;
  reg [TKN_MASK_W-1:0] batch_done;
  wire [TKN_MASK_W-1:0] batch_left;
  reg [TKN_CW_W-1:0] batch_cw;
  wire [TKN_MASK_W-1:0] batch_left_after;
  wire res_success;
  wire res_repeat;
  wire res_failed;
  wire bat_repeat;
  reg [3:0] res_status;

  integer index;

  assign slot_open = !rrs_reg_cpl_valid || reg_rrs_cpl_ready;
  assign take_result = slot_open && out_rrs_res_valid;
  assign take_batch = slot_open && !out_rrs_res_valid && batch_valid;
  assign rrs_out_res_ready = slot_open;

  // Walk the batch mask, lowest codeword first
  assign batch_given_up = batch_data[BATCH_W-1];
  assign batch_job = batch_data[BATCH_W-2:TKN_MASK_W];
  assign batch_mask = batch_data[TKN_MASK_W-1:0];
  assign batch_left = batch_mask & ~batch_done;

  always @(*) begin
    batch_cw = {TKN_CW_W{1'b0}};
    for (index = TKN_CWS - 1; index >= 0; index = index - 1) begin
      if (batch_left[index]) begin
        batch_cw = index[TKN_CW_W-1:0];
      end
    end
  end

  assign batch_left_after = batch_left & ~(8'd1 << batch_cw);
  assign batch_ready = take_batch && (batch_left_after == {TKN_MASK_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_done <= {TKN_MASK_W{1'b0}};
    end else if (take_batch) begin
      if (batch_ready) begin
        batch_done <= {TKN_MASK_W{1'b0}};
      end else begin
        batch_done <= batch_done | (8'd1 << batch_cw);
      end
    end
  end

  // Status of a decoded or erased codeword
  assign res_success = (out_rrs_res_kind == TKN_RES_WRITTEN) || (out_rrs_res_kind == TKN_RES_ERASED);
  assign res_repeat = step_repeat[{out_rrs_res_job, out_rrs_res_cw}];
  assign res_failed = step_failed[{out_rrs_res_job, out_rrs_res_cw}];
  assign bat_repeat = step_repeat[{batch_job, batch_cw}];

  always @(*) begin
    case (out_rrs_res_kind)
      TKN_RES_WRITTEN: res_status = out_rrs_res_decoded ? TKN_ST_CORRECTED : TKN_ST_CLEAN;
      TKN_RES_ERASED: res_status = TKN_ST_ERASED;
      TKN_RES_DEC_FAIL: res_status = TKN_ST_UNCORR;
      default: res_status = TKN_ST_CRC_MISMATCH;
    endcase
  end

  // Completion register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_reg_cpl_valid   <= 1'b0;
      rrs_reg_cpl_job     <= {TKN_JOB_W{1'b0}};
      rrs_reg_cpl_cw      <= {TKN_CW_W{1'b0}};
      rrs_reg_cpl_status  <= 4'd0;
      rrs_reg_cpl_flags   <= {TKN_FL_W{1'b0}};
      rrs_reg_cpl_decoder <= TKN_DEC_NONE;
      rrs_reg_cpl_corr    <= {TKN_CORR_W{1'b0}};
      rrs_reg_cpl_iters   <= {TKN_ITER_W{1'b0}};
      rrs_reg_cpl_reads   <= {TKN_READS_W{1'b0}};
      rrs_reg_cpl_code    <= TKN_CODE_NONE;
    end else if (take_result) begin
      rrs_reg_cpl_valid   <= 1'b1;
      rrs_reg_cpl_job     <= out_rrs_res_job;
      rrs_reg_cpl_cw      <= out_rrs_res_cw;
      rrs_reg_cpl_status  <= res_status;
      rrs_reg_cpl_flags   <= {TKN_FL_W{1'b0}};
      rrs_reg_cpl_flags[TKN_FL_BUS_ERR] <= out_rrs_res_bus_err;
      rrs_reg_cpl_flags[TKN_FL_READ_FAIL] <= !res_success && res_failed;
      rrs_reg_cpl_decoder <= out_rrs_res_decoded ? TKN_DEC_BF : TKN_DEC_NONE;
      rrs_reg_cpl_corr    <= (out_rrs_res_kind == TKN_RES_WRITTEN) ? out_rrs_res_corr :
                             {TKN_CORR_W{1'b0}};
      rrs_reg_cpl_iters   <= out_rrs_res_iters;
      rrs_reg_cpl_reads   <= res_repeat ? READS_REPEAT : READS_FIRST;
      rrs_reg_cpl_code    <= res_success ? out_rrs_res_code : TKN_CODE_NONE;
    end else if (take_batch) begin
      rrs_reg_cpl_valid   <= 1'b1;
      rrs_reg_cpl_job     <= batch_job;
      rrs_reg_cpl_cw      <= batch_cw;
      rrs_reg_cpl_status  <= TKN_ST_UNCORR;
      rrs_reg_cpl_flags   <= {TKN_FL_W{1'b0}};
      rrs_reg_cpl_flags[TKN_FL_READ_FAIL] <= batch_given_up;
      rrs_reg_cpl_flags[TKN_FL_UNSUPPORTED] <= !batch_given_up;
      rrs_reg_cpl_decoder <= TKN_DEC_NONE;
      rrs_reg_cpl_corr    <= {TKN_CORR_W{1'b0}};
      rrs_reg_cpl_iters   <= {TKN_ITER_W{1'b0}};
      rrs_reg_cpl_reads   <= !batch_given_up ? READS_NONE :
                             (bat_repeat ? READS_REPEAT : READS_FIRST);
      rrs_reg_cpl_code    <= TKN_CODE_NONE;
    end else if (reg_rrs_cpl_ready) begin
      rrs_reg_cpl_valid <= 1'b0;
    end
  end

  assign rrs_reg_cpl_offsets = {TKN_OFFSETS_W{1'b0}};

endmodule
