// Completion request arbiter
module tkn_rrs_cpl (
    clk,
    rst_n,
    src_valid,
    src_take,
    src_record,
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

  // Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer R_OFFSETS = 0;
  localparam integer R_CODE = R_OFFSETS + TKN_OFFSETS_W;
  localparam integer R_READS = R_CODE + TKN_CODE_W;
  localparam integer R_ITERS = R_READS + TKN_READS_W;
  localparam integer R_CORR = R_ITERS + TKN_ITER_W;
  localparam integer R_DECODER = R_CORR + TKN_CORR_W;
  localparam integer R_FLAGS = R_DECODER + 2;
  localparam integer R_STATUS = R_FLAGS + TKN_FL_W;
  localparam integer R_CW = R_STATUS + 4;
  localparam integer R_JOB = R_CW + TKN_CW_W;

  // Sources: outcomes of hard jobs, the recovery engine, write jobs, batches
  localparam integer SRC_N = 4;
  localparam integer SRC_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [SRC_N-1:0] src_valid;
  output wire [SRC_N-1:0] src_take;
  input wire [SRC_N*CPL_W-1:0] src_record;

  output reg rrs_reg_cpl_valid;
  input wire reg_rrs_cpl_ready;
  output wire [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  output wire [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  output wire [3:0] rrs_reg_cpl_status;
  output wire [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  output wire [1:0] rrs_reg_cpl_decoder;
  output wire [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  output wire [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  output wire [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  output wire [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  output wire [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  reg [CPL_W-1:0] rrs_record;
  reg [SRC_W-1:0] rrs_last;
  wire rrs_slot_open;
  reg [SRC_N-1:0] rrs_above;
  reg rrs_found;
  reg [SRC_W-1:0] rrs_pick;

  integer index;
  integer pick_index;

  // Rotating priority: sources above the last one served go first
  assign rrs_slot_open = !rrs_reg_cpl_valid || reg_rrs_cpl_ready;
  always @(*) begin
    for (index = 0; index < SRC_N; index = index + 1) begin
      rrs_above[index] = src_valid[index] && (index[SRC_W-1:0] > rrs_last);
    end
  end

  always @(*) begin
    rrs_found = 1'b0;
    rrs_pick  = {SRC_W{1'b0}};
    for (pick_index = SRC_N - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (src_valid[pick_index]) begin
        rrs_found = 1'b1;
        rrs_pick  = pick_index[SRC_W-1:0];
      end
    end
    for (pick_index = SRC_N - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (rrs_above[pick_index]) begin
        rrs_pick = pick_index[SRC_W-1:0];
      end
    end
  end

  assign src_take = (rrs_slot_open && rrs_found) ? (4'd1 << rrs_pick) : {SRC_N{1'b0}};

  // Completion register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_reg_cpl_valid <= 1'b0;
      rrs_last <= {SRC_W{1'b0}};
    end else if (rrs_slot_open && rrs_found) begin
      rrs_reg_cpl_valid <= 1'b1;
      rrs_last <= rrs_pick;
    end else if (reg_rrs_cpl_ready) begin
      rrs_reg_cpl_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_record <= {CPL_W{1'b0}};
    end else if (rrs_slot_open && rrs_found) begin
      rrs_record <= src_record[rrs_pick*CPL_W+:CPL_W];
    end
  end

  assign rrs_reg_cpl_job = rrs_record[R_JOB+:TKN_JOB_W];
  assign rrs_reg_cpl_cw = rrs_record[R_CW+:TKN_CW_W];
  assign rrs_reg_cpl_status = rrs_record[R_STATUS+:4];
  assign rrs_reg_cpl_flags = rrs_record[R_FLAGS+:TKN_FL_W];
  assign rrs_reg_cpl_decoder = rrs_record[R_DECODER+:2];
  assign rrs_reg_cpl_corr = rrs_record[R_CORR+:TKN_CORR_W];
  assign rrs_reg_cpl_iters = rrs_record[R_ITERS+:TKN_ITER_W];
  assign rrs_reg_cpl_reads = rrs_record[R_READS+:TKN_READS_W];
  assign rrs_reg_cpl_code = rrs_record[R_CODE+:TKN_CODE_W];
  assign rrs_reg_cpl_offsets = rrs_record[R_OFFSETS+:TKN_OFFSETS_W];

endmodule
