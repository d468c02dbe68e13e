// Tracking cache checker

module tkn_rlt_chk (
    clk,
    rst_n,
    rrs_rlt_lu_valid,
    rlt_rrs_lu_ready,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    rrs_rlt_up_valid,
    rlt_rrs_up_ready,
    rrs_rlt_up_code,
    rlt_reg_busy,
    sweep_active,
    walking,
    up_read,
    up_write,
    lu_read,
    held_valid
);

`include "tkn_defs.vh"

  localparam int MAX_CODE = 17;

  // An update taken in the first cycle of a full sweep is held through the
  // sweep's remaining 513 cycles and its own read and write cycles
  localparam int FULL_SWEEP_CYCLES = 514;
  localparam int MAX_HELD_CYCLES = FULL_SWEEP_CYCLES + 1;

  input logic clk;
  input logic rst_n;
  input logic rrs_rlt_lu_valid;
  input logic rlt_rrs_lu_ready;
  input logic rlt_rrs_lu_resp;
  input logic rlt_rrs_lu_hit;
  input logic [TKN_CODE_W-1:0] rlt_rrs_lu_code;
  input logic rrs_rlt_up_valid;
  input logic rlt_rrs_up_ready;
  input logic [TKN_CODE_W-1:0] rrs_rlt_up_code;
  input logic rlt_reg_busy;
  input logic sweep_active;
  input logic walking;
  input logic up_read;
  input logic up_write;
  input logic lu_read;
  input logic held_valid;

  logic lu_take;
  logic up_take;
  logic [1:0] lu_take_history;
  logic [9:0] held_cycles;

  assign lu_take = rrs_rlt_lu_valid && rlt_rrs_lu_ready;
  assign up_take = rrs_rlt_up_valid && rlt_rrs_up_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lu_take_history <= '0;
      held_cycles <= '0;
    end else begin
      lu_take_history <= {lu_take_history[0], lu_take};
      if (!held_valid) held_cycles <= '0;
      else if (held_cycles != '1) held_cycles <= held_cycles + 1'b1;
    end
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Nothing is taken or answered in reset
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !rlt_rrs_lu_ready && !rlt_rrs_up_ready && !rlt_rrs_lu_resp)
  else $error("tkn_rlt_chk: port open in reset");

  // One response per lookup, exactly two cycles after it is taken
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rlt_rrs_lu_resp == lu_take_history[1])
  else $error("tkn_rlt_chk: lookup response not two cycles after its lookup");

  // A hit carries an offset code of the specification, a miss carries 0
  a_lookup_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rlt_rrs_lu_resp |-> (rlt_rrs_lu_hit ? int'(rlt_rrs_lu_code) <= MAX_CODE : rlt_rrs_lu_code == '0))
  else $error("tkn_rlt_chk: lookup code %0d with hit %0d", rlt_rrs_lu_code, rlt_rrs_lu_hit);

  // Updates carry the winning offset code of a successful read
  a_update_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrs_rlt_up_valid |-> int'(rrs_rlt_up_code) <= MAX_CODE)
  else $error("tkn_rlt_chk: update with offset code %0d", rrs_rlt_up_code);

  // The RAM serves one user per cycle, and the walk of a sweep is never interrupted
  a_ram_one_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({walking, up_read, up_write, lu_read}))
  else $error("tkn_rlt_chk: two users of the RAM in one cycle");

  a_walk_inside_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> sweep_active)
  else $error("tkn_rlt_chk: walk outside a sweep");

  a_walk_continues :
  assert property (@(posedge clk) disable iff (!rst_n) walking && $past(walking) |-> !lu_read)
  else $error("tkn_rlt_chk: lookup read during a walk");

  // No RAM lookup during a sweep: a taken lookup then is a covered miss
  a_lookup_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) lu_read |-> !sweep_active)
  else $error("tkn_rlt_chk: lookup read the RAM during a sweep");

  // Busy covers every sweep
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> rlt_reg_busy)
  else $error("tkn_rlt_chk: sweep running while not busy");

  // While an update is held, only updates that a commit sweep drops are taken
  a_held_one :
  assert property (@(posedge clk) disable iff (!rst_n) up_take && held_valid |-> sweep_active)
  else $error("tkn_rlt_chk: second update taken while one is held");

  // A held update is written within one sweep, even when sweeps run back to back
  a_held_one_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_cycles) <= MAX_HELD_CYCLES)
  else $error("tkn_rlt_chk: update held for %0d cycles", held_cycles);

  c_covered_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) lu_take && sweep_active);

  c_held_update :
  cover property (@(posedge clk) disable iff (!rst_n) up_take && sweep_active);

  c_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) lu_take && up_take);

  c_write_in_lead :
  cover property (@(posedge clk) disable iff (!rst_n) up_write && sweep_active && !walking);

endmodule

bind tkn_rlt tkn_rlt_chk u_rlt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rrs_rlt_lu_valid(rrs_rlt_lu_valid),
    .rlt_rrs_lu_ready(rlt_rrs_lu_ready),
    .rlt_rrs_lu_resp (rlt_rrs_lu_resp),
    .rlt_rrs_lu_hit  (rlt_rrs_lu_hit),
    .rlt_rrs_lu_code (rlt_rrs_lu_code),
    .rrs_rlt_up_valid(rrs_rlt_up_valid),
    .rlt_rrs_up_ready(rlt_rrs_up_ready),
    .rrs_rlt_up_code (rrs_rlt_up_code),
    .rlt_reg_busy    (rlt_reg_busy),
    .sweep_active    (rlt_win_active_q),
    .walking         (rlt_walking),
    .up_read         (rlt_up_read),
    .up_write        (rlt_up_write_q),
    .lu_read         (rlt_lu_take && !rlt_win_active_q),
    .held_valid      (rlt_up_valid_q)
);
