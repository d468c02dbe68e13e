// Completion arbiter checker

module tkn_rrs_cpl_chk #(
    parameter int SRC_N = 5,
    parameter int CPL_W = 120
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      SRC_N-1:0] src_valid,
    input logic [      SRC_N-1:0] src_take,
    input logic [SRC_N*CPL_W-1:0] src_record,
    input logic                   rrs_reg_cpl_valid,
    input logic                   reg_rrs_cpl_ready,
    input logic [      CPL_W-1:0] presented
);

  // A waiting source sees every other source taken once at most
  localparam int MAX_PASSED = SRC_N - 1;

  logic slot_open;
  logic [CPL_W-1:0] taken_record;
  logic [CPL_W-1:0] expected;
  int takes;
  int passed[SRC_N];
  logic waits_in_bound;

  assign slot_open = !rrs_reg_cpl_valid || reg_rrs_cpl_ready;

  // Record of the source taken in this cycle
  always_comb begin
    taken_record = '0;
    takes = 0;
    for (int source = 0; source < SRC_N; source++) begin
      takes += int'(src_take[source]);
      if (src_take[source]) taken_record = src_record[source*CPL_W+:CPL_W];
    end
  end

  // Last record taken, and takes of others while each source waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
      for (int source = 0; source < SRC_N; source++) passed[source] <= 0;
    end else begin
      if (src_take != '0) expected <= taken_record;
      for (int source = 0; source < SRC_N; source++) begin
        if (!src_valid[source] || src_take[source]) begin
          passed[source] <= 0;
        end else if (src_take != '0 && passed[source] < 7) begin
          passed[source] <= passed[source] + 1;
        end
      end
    end
  end

  always_comb begin
    waits_in_bound = 1'b1;
    for (int source = 0; source < SRC_N; source++) begin
      if (passed[source] > MAX_PASSED) waits_in_bound = 1'b0;
    end
  end

  // One take per cycle, of a valid source, whenever the output slot is open
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) takes <= 1)
  else $error("tkn_rrs_cpl_chk: %0d sources taken in one cycle", takes);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (src_take & ~src_valid) == '0)
  else $error("tkn_rrs_cpl_chk: source taken without a record");

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n) src_take != '0 |-> slot_open)
  else $error("tkn_rrs_cpl_chk: source taken while the output holds a record");

  a_take_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) slot_open && src_valid != '0 |-> src_take != '0)
  else $error("tkn_rrs_cpl_chk: open output slot left empty with a source waiting");

  // The record offered is the one last taken, and it holds until accepted
  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rrs_reg_cpl_valid |-> presented == expected)
  else $error("tkn_rrs_cpl_chk: offered record differs from the one taken");

  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_reg_cpl_valid && !reg_rrs_cpl_ready |=> rrs_reg_cpl_valid && $stable(presented))
  else $error("tkn_rrs_cpl_chk: record dropped or changed before it was accepted");

  // Fairness among the sources
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waits_in_bound)
  else $error("tkn_rrs_cpl_chk: source passed over more than %0d times", MAX_PASSED);

endmodule
