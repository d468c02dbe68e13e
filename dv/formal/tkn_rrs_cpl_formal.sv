// Completion arbiter proof harness

module tkn_rrs_cpl_formal (
    clk,
    rst_n,
    src_valid,
    src_record,
    reg_rrs_cpl_ready
);

  `include "tkn_defs.vh"

  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer SRC_N = 4;

  // Takes of other sources a waiting source can see: one of each
  localparam logic [2:0] MAX_PASSED = 3'(SRC_N - 1);

  input logic clk;
  input logic rst_n;
  input logic [SRC_N-1:0] src_valid;
  input logic [SRC_N*CPL_W-1:0] src_record;
  input logic reg_rrs_cpl_ready;

  logic [SRC_N-1:0] src_take;
  logic rrs_reg_cpl_valid;
  logic [TKN_JOB_W-1:0] rrs_reg_cpl_job;
  logic [TKN_CW_W-1:0] rrs_reg_cpl_cw;
  logic [3:0] rrs_reg_cpl_status;
  logic [TKN_FL_W-1:0] rrs_reg_cpl_flags;
  logic [1:0] rrs_reg_cpl_decoder;
  logic [TKN_CORR_W-1:0] rrs_reg_cpl_corr;
  logic [TKN_ITER_W-1:0] rrs_reg_cpl_iters;
  logic [TKN_READS_W-1:0] rrs_reg_cpl_reads;
  logic [TKN_CODE_W-1:0] rrs_reg_cpl_code;
  logic [TKN_OFFSETS_W-1:0] rrs_reg_cpl_offsets;

  tkn_rrs_cpl u_cpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .src_valid          (src_valid),
      .src_take           (src_take),
      .src_record         (src_record),
      .rrs_reg_cpl_valid  (rrs_reg_cpl_valid),
      .reg_rrs_cpl_ready  (reg_rrs_cpl_ready),
      .rrs_reg_cpl_job    (rrs_reg_cpl_job),
      .rrs_reg_cpl_cw     (rrs_reg_cpl_cw),
      .rrs_reg_cpl_status (rrs_reg_cpl_status),
      .rrs_reg_cpl_flags  (rrs_reg_cpl_flags),
      .rrs_reg_cpl_decoder(rrs_reg_cpl_decoder),
      .rrs_reg_cpl_corr   (rrs_reg_cpl_corr),
      .rrs_reg_cpl_iters  (rrs_reg_cpl_iters),
      .rrs_reg_cpl_reads  (rrs_reg_cpl_reads),
      .rrs_reg_cpl_code   (rrs_reg_cpl_code),
      .rrs_reg_cpl_offsets(rrs_reg_cpl_offsets)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  logic [CPL_W-1:0] presented;
  logic [CPL_W-1:0] expected;
  logic [CPL_W-1:0] taken_record;
  logic offer_q;
  logic [CPL_W-1:0] offer_record_q;
  logic slot_open;
  logic [2:0] takes;

  assign presented = {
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
  };
  assign slot_open = !rrs_reg_cpl_valid || reg_rrs_cpl_ready;

  // Record of the source taken in this cycle
  always @(*) begin
    taken_record = '0;
    takes = '0;
    for (int source = 0; source < SRC_N; source++) begin
      takes = takes + 3'(src_take[source]);
      if (src_take[source]) begin
        taken_record = src_record[source*CPL_W+:CPL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
      offer_q <= 1'b0;
      offer_record_q <= '0;
    end else begin
      if (src_take != '0) begin
        expected <= taken_record;
      end
      offer_q <= rrs_reg_cpl_valid && !reg_rrs_cpl_ready;
      offer_record_q <= presented;
    end
  end

  // Properties of the whole arbiter
  always @(posedge clk) begin
    if (rst_n) begin
      a_take_one : assert (takes <= 3'd1);
      a_take_valid : assert ((src_take & ~src_valid) == '0);
      a_take_open : assert (src_take == '0 || slot_open);
      a_take_when_open : assert (!(slot_open && src_valid != '0) || src_take != '0);
      a_record_taken : assert (!rrs_reg_cpl_valid || presented == expected);
      a_offer_hold : assert (!offer_q || (rrs_reg_cpl_valid && presented == offer_record_q));
    end
  end

  // A source that stays valid is taken before any other source is taken twice
  for (genvar source = 0; source < SRC_N; source++) begin : g_source
    logic [2:0] passed;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed <= '0;
      end else if (!src_valid[source] || src_take[source]) begin
        passed <= '0;
      end else if (src_take != '0 && passed != 3'd7) begin
        passed <= passed + 3'd1;
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_wait_bound : assert (passed <= MAX_PASSED);
      end
    end
  end

endmodule
