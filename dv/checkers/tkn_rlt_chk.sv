// Tracking cache checker

// Meetings on one entry, read by the top-level tests
package tkn_rlt_chk_pkg;
  int same_entry_meets = 0;
  bit both_held = 1'b0;
  bit meet_hit = 1'b0;
endpackage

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
    rrs_rlt_lu_die,
    rrs_rlt_lu_row,
    rrs_rlt_up_die,
    rrs_rlt_up_row,
    reg_rlt_shift,
    rlt_reg_busy,
    sweep_active,
    walking,
    up_read,
    up_write,
    lu_read,
    held_valid,
    lu_take,
    up_take,
    up_wait,
    up_drop_now,
    sweep_kind,
    sweep_dies,
    sweep_last,
    sweep_start,
    pend_commit_next,
    pend_flush_next,
    reg_retry_commit,
    reg_rlt_flush,
    reg_rlt_age_now
);

`include "tkn_defs.vh"

  localparam int MAX_CODE = 17;
  localparam int KIND_W = 2;
  localparam logic [KIND_W-1:0] KIND_COMMIT = 2'd1;
  localparam logic [KIND_W-1:0] KIND_FLUSH = 2'd2;
  localparam logic [TKN_DIES-1:0] ALL_DIES = {TKN_DIES{1'b1}};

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
  input logic [TKN_DIE_W-1:0] rrs_rlt_lu_die;
  input logic [TKN_ROW_W-1:0] rrs_rlt_lu_row;
  input logic [TKN_DIE_W-1:0] rrs_rlt_up_die;
  input logic [TKN_ROW_W-1:0] rrs_rlt_up_row;
  input logic [TKN_RLT_SHIFT_W-1:0] reg_rlt_shift;
  input logic rlt_reg_busy;
  input logic sweep_active;
  input logic walking;
  input logic up_read;
  input logic up_write;
  input logic lu_read;
  input logic held_valid;
  input logic lu_take;
  input logic up_take;
  input logic up_wait;
  input logic up_drop_now;
  input logic [KIND_W-1:0] sweep_kind;
  input logic [TKN_DIES-1:0] sweep_dies;
  input logic sweep_last;
  input logic sweep_start;
  input logic pend_commit_next;
  input logic [TKN_DIES-1:0] pend_flush_next;
  input logic reg_retry_commit;
  input logic reg_rlt_flush;
  input logic reg_rlt_age_now;

  logic [1:0] lu_take_history;
  logic [9:0] held_cycles;
  logic same_entry;
  logic lu_covered;
  logic up_covered;
  logic partial_flush;

  // Entries of the running sweep, and a flush of fewer than every die
  assign lu_covered = sweep_active && sweep_dies[rrs_rlt_lu_die];
  assign up_covered = sweep_active && sweep_dies[rrs_rlt_up_die];
  assign partial_flush = sweep_active && sweep_dies != ALL_DIES;

  // Lookup and update name one entry: same die and block group
  assign same_entry = rrs_rlt_lu_die == rrs_rlt_up_die &&
      7'(rrs_rlt_lu_row >> reg_rlt_shift) == 7'(rrs_rlt_up_row >> reg_rlt_shift);

  // Count meetings on one entry, keep whether the lookup of the last one
  // hit, and show when both requests are held off
  logic [1:0] meet_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meet_history <= '0;
    end else begin
      meet_history <= {meet_history[0], lu_take && up_take && same_entry && !sweep_active};
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && lu_take && up_take && same_entry && !sweep_active) begin
      tkn_rlt_chk_pkg::same_entry_meets <= tkn_rlt_chk_pkg::same_entry_meets + 1;
    end
    if (rst_n && meet_history[1] && rlt_rrs_lu_resp) begin
      tkn_rlt_chk_pkg::meet_hit <= rlt_rrs_lu_hit;
    end
    tkn_rlt_chk_pkg::both_held <= rst_n && rrs_rlt_lu_valid && !rlt_rrs_lu_ready &&
        rrs_rlt_up_valid && !rlt_rrs_up_ready && same_entry;
  end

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

  // No update is taken while one is held
  a_held_one :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !rlt_rrs_up_ready)
  else $error("tkn_rlt_chk: update port open while an update is held");

  // A flush of fewer than every die holds off every lookup and update
  a_partial_flush_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      partial_flush |-> !rlt_rrs_lu_ready && !rlt_rrs_up_ready)
  else $error("tkn_rlt_chk: request port open during a flush of dies %b", sweep_dies);

  // A held update is written within one sweep, even when sweeps run back to back
  a_held_one_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_cycles) <= MAX_HELD_CYCLES)
  else $error("tkn_rlt_chk: update held for %0d cycles", held_cycles);

  // Takes seen at the ports are the ones the cache acts on
  a_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      lu_take == (rrs_rlt_lu_valid && rlt_rrs_lu_ready) &&
      up_take == (rrs_rlt_up_valid && rlt_rrs_up_ready))
  else $error("tkn_rlt_chk: take differs from its handshake");

  // A sweep is atomic for its entries: only covered requests are taken, and
  // a covered lookup misses
  a_lookup_covered :
  assert property (@(posedge clk) disable iff (!rst_n) lu_take && sweep_active |-> lu_covered)
  else $error("tkn_rlt_chk: lookup of an uncovered entry taken during a sweep");

  a_update_covered :
  assert property (@(posedge clk) disable iff (!rst_n) up_take && sweep_active |-> up_covered)
  else $error("tkn_rlt_chk: update of an uncovered entry taken during a sweep");

  a_lookup_covered_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      lu_take && sweep_active |-> ##2 !rlt_rrs_lu_hit && rlt_rrs_lu_code == '0)
  else $error("tkn_rlt_chk: covered lookup did not miss");

  a_drop_retry_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_drop_now |-> sweep_active && sweep_kind == KIND_COMMIT)
  else $error("tkn_rlt_chk: update dropped outside a commit sweep");

  a_drop_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_take && up_drop_now && !held_valid |=> !held_valid)
  else $error("tkn_rlt_chk: dropped update was held");

  // An update waits only for the sweep that runs, is read right after its
  // last cycle, and is written in the cycle after its read
  a_wait_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) up_wait |-> sweep_active && held_valid)
  else $error("tkn_rlt_chk: update waits outside a sweep");

  a_update_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && !up_wait && !up_write |-> up_read)
  else $error("tkn_rlt_chk: held update neither waits nor is read");

  a_update_write :
  assert property (@(posedge clk) disable iff (!rst_n) up_read |=> up_write)
  else $error("tkn_rlt_chk: update read without its write");

  a_update_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && up_write |-> $past(up_read))
  else $error("tkn_rlt_chk: update written without its read");

  a_update_done :
  assert property (@(posedge clk) disable iff (!rst_n) up_write |=> !held_valid || up_take)
  else $error("tkn_rlt_chk: written update still held");

  a_release_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) up_wait && sweep_last |=> up_read && !walking)
  else $error("tkn_rlt_chk: waiting update not read right after its sweep");

  // Sweeps start in the cycle after their request, commit first, then the
  // flush of every die that waits, then aging
  a_sweep_starts_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_active && (reg_retry_commit || reg_rlt_flush || reg_rlt_age_now) |=> sweep_active)
  else $error("tkn_rlt_chk: idle cache did not start a requested sweep");

  a_commit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start |=> (sweep_kind == KIND_COMMIT) == $past(pend_commit_next))
  else $error("tkn_rlt_chk: commit sweep not started first");

  a_flush_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start && !pend_commit_next && pend_flush_next != '0 |=>
      sweep_kind == KIND_FLUSH && sweep_dies == $past(pend_flush_next))
  else $error("tkn_rlt_chk: waiting flushes not merged into the next sweep");

  a_full_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start && (pend_commit_next || pend_flush_next == '0) |=> sweep_dies == ALL_DIES)
  else $error("tkn_rlt_chk: commit or aging sweep does not cover every die");

  c_covered_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) lu_take && sweep_active);

  c_held_update :
  cover property (@(posedge clk) disable iff (!rst_n) up_take && sweep_active);

  c_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) lu_take && up_take);

  c_same_entry :
  cover property (@(posedge clk) disable iff (!rst_n) lu_take && up_take && same_entry && !sweep_active);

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
    .rrs_rlt_lu_die  (rrs_rlt_lu_die),
    .rrs_rlt_lu_row  (rrs_rlt_lu_row),
    .rrs_rlt_up_die  (rrs_rlt_up_die),
    .rrs_rlt_up_row  (rrs_rlt_up_row),
    .reg_rlt_shift   (reg_rlt_shift),
    .rlt_reg_busy    (rlt_reg_busy),
    .sweep_active    (rlt_win_active_q),
    .walking         (rlt_walking),
    .up_read         (rlt_up_read),
    .up_write        (rlt_up_write_q),
    .lu_read         (rlt_lu_take && !rlt_win_active_q),
    .held_valid      (rlt_up_valid_q),
    .lu_take         (rlt_lu_take),
    .up_take         (rlt_up_take),
    .up_wait         (rlt_up_wait_q),
    .up_drop_now     (rlt_up_drop_now),
    .sweep_kind      (rlt_win_kind_q),
    .sweep_dies      (rlt_win_dies_q),
    .sweep_last      (rlt_win_last),
    .sweep_start     (rlt_win_start),
    .pend_commit_next(rlt_pend_commit_next),
    .pend_flush_next (rlt_pend_flush_next),
    .reg_retry_commit(reg_retry_commit),
    .reg_rlt_flush   (reg_rlt_flush),
    .reg_rlt_age_now (reg_rlt_age_now)
);
