// Tracking cache proof properties

module tkn_rlt_props (
    clk,
    rst_n,
    rlt_walking,
    rlt_up_read,
    rlt_up_write_q,
    rlt_lu_take,
    rlt_up_take,
    rlt_win_active_q,
    rlt_win_last,
    rlt_win_start,
    rlt_win_kind_q,
    rlt_win_dies_q,
    rlt_up_valid_q,
    rlt_up_wait_q,
    rlt_up_drop_now,
    rrs_rlt_lu_die,
    rrs_rlt_up_die,
    rlt_rrs_lu_ready,
    rlt_rrs_up_ready,
    rlt_pend_commit_next,
    rlt_pend_flush_next,
    rlt_pend_age_next,
    reg_retry_commit,
    reg_rlt_flush,
    reg_rlt_age_now,
    rlt_rrs_lu_resp,
    rlt_rrs_lu_hit,
    rlt_rrs_lu_code,
    rlt_reg_busy
);

  localparam int DIES = 8;
  localparam int DIE_W = 3;
  localparam int KIND_W = 2;
  localparam int CODE_W = 8;
  localparam logic [KIND_W-1:0] KIND_COMMIT = 2'd1;
  localparam logic [KIND_W-1:0] KIND_FLUSH = 2'd2;
  localparam logic [DIES-1:0] ALL_DIES = {DIES{1'b1}};

  input logic clk;
  input logic rst_n;
  input logic rlt_walking;
  input logic rlt_up_read;
  input logic rlt_up_write_q;
  input logic rlt_lu_take;
  input logic rlt_up_take;
  input logic rlt_win_active_q;
  input logic rlt_win_last;
  input logic rlt_win_start;
  input logic [KIND_W-1:0] rlt_win_kind_q;
  input logic [DIES-1:0] rlt_win_dies_q;
  input logic rlt_up_valid_q;
  input logic rlt_up_wait_q;
  input logic rlt_up_drop_now;
  input logic [DIE_W-1:0] rrs_rlt_lu_die;
  input logic [DIE_W-1:0] rrs_rlt_up_die;
  input logic rlt_rrs_lu_ready;
  input logic rlt_rrs_up_ready;
  input logic rlt_pend_commit_next;
  input logic [DIES-1:0] rlt_pend_flush_next;
  input logic rlt_pend_age_next;
  input logic reg_retry_commit;
  input logic reg_rlt_flush;
  input logic reg_rlt_age_now;
  input logic rlt_rrs_lu_resp;
  input logic rlt_rrs_lu_hit;
  input logic [CODE_W-1:0] rlt_rrs_lu_code;
  input logic rlt_reg_busy;

  logic [2:0] ram_users;
  logic rlt_lu_covered;
  logic rlt_up_covered;
  logic partial_flush;

  // Entries of the running sweep, and a flush of fewer than every die
  assign rlt_lu_covered = rlt_win_active_q && rlt_win_dies_q[rrs_rlt_lu_die];
  assign rlt_up_covered = rlt_win_active_q && rlt_win_dies_q[rrs_rlt_up_die];
  assign partial_flush = rlt_win_active_q && rlt_win_dies_q != ALL_DIES;

  assign ram_users = 3'(rlt_walking) + 3'(rlt_up_read) + 3'(rlt_up_write_q) +
      3'(rlt_lu_take && !rlt_win_active_q);

  // Earlier cycles, all cleared by reset
  logic past_valid;
  logic [1:0] lu_take_history;
  logic [1:0] lu_covered_history;
  logic dropped_alone_q;
  logic released_q;
  logic request_idle_q;
  logic started_q;
  logic start_commit_q;
  logic start_flush_q;
  logic read_q;
  logic write_q;
  logic [DIES-1:0] start_dies_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      lu_take_history <= '0;
      lu_covered_history <= '0;
      dropped_alone_q <= 1'b0;
      released_q <= 1'b0;
      request_idle_q <= 1'b0;
      started_q <= 1'b0;
      start_commit_q <= 1'b0;
      start_flush_q <= 1'b0;
      start_dies_q <= '0;
      read_q <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q <= rlt_up_read;
      write_q <= rlt_up_write_q;
      past_valid <= 1'b1;
      lu_take_history <= {lu_take_history[0], rlt_lu_take};
      lu_covered_history <= {lu_covered_history[0], rlt_lu_take && rlt_win_active_q};
      dropped_alone_q <= rlt_up_take && rlt_up_drop_now && !rlt_up_valid_q;
      released_q <= rlt_up_wait_q && rlt_win_last;
      request_idle_q <= !rlt_win_active_q && (reg_retry_commit || reg_rlt_flush || reg_rlt_age_now);
      started_q <= rlt_win_start;
      start_commit_q <= rlt_pend_commit_next;
      start_flush_q <= !rlt_pend_commit_next && rlt_pend_flush_next != '0;
      start_dies_q <= rlt_pend_flush_next;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // The RAM serves the walk, an update's read and write, or a lookup,
      // one per cycle, and the walk only inside a sweep
      a_ram_one_user : assert (ram_users <= 3'd1);
      a_walk_in_sweep : assert (!rlt_walking || rlt_win_active_q);

      // During a sweep only covered requests are taken
      a_lookup_covered : assert (!(rlt_lu_take && rlt_win_active_q) || rlt_lu_covered);
      a_update_covered : assert (!(rlt_up_take && rlt_win_active_q) || rlt_up_covered);

      // One update is held, and no other is taken meanwhile
      a_one_update : assert (!rlt_up_valid_q || !rlt_rrs_up_ready);

      // A flush of fewer than every die holds off every lookup and update
      a_partial_flush_closed : assert (!partial_flush || (!rlt_rrs_lu_ready && !rlt_rrs_up_ready));
      a_drop_retry_commit :
      assert (!rlt_up_drop_now || (rlt_win_active_q && rlt_win_kind_q == KIND_COMMIT));

      // An update waits only for the sweep that runs, and is read in the
      // cycle after that sweep's last cycle
      a_wait_in_sweep : assert (!rlt_up_wait_q || (rlt_win_active_q && rlt_up_valid_q));

      // Busy covers every sweep
      a_busy_sweep : assert (!rlt_win_active_q || rlt_reg_busy);
    end

    if (rst_n && past_valid) begin
      a_lookup_latency : assert (rlt_rrs_lu_resp == lu_take_history[1]);
      a_lookup_covered_miss :
      assert (!lu_covered_history[1] || (!rlt_rrs_lu_hit && rlt_rrs_lu_code == '0));
      a_miss_code : assert (!rlt_rrs_lu_resp || rlt_rrs_lu_hit || rlt_rrs_lu_code == '0);
      a_drop_leaves_nothing : assert (!dropped_alone_q || !rlt_up_valid_q);
      // A held update that does not wait is read at once, written in the
      // next cycle and then gone, so it is held for one sweep at most
      a_update_read :
      assert (!(rlt_up_valid_q && !rlt_up_wait_q && !rlt_up_write_q) || rlt_up_read);
      a_update_write : assert (rlt_up_write_q == read_q);
      a_update_done : assert (!write_q || !rlt_up_valid_q || rlt_up_take);
      a_release_after_sweep : assert (!released_q || (rlt_up_read && !rlt_walking));
      a_sweep_starts_next_cycle : assert (!request_idle_q || rlt_win_active_q);
      a_commit_first : assert (!started_q || ((rlt_win_kind_q == KIND_COMMIT) == start_commit_q));
      a_flush_next :
      assert (!(started_q && start_flush_q) ||
                             (rlt_win_kind_q == KIND_FLUSH && rlt_win_dies_q == start_dies_q));
      a_full_sweeps : assert (!(started_q && !start_flush_q) || rlt_win_dies_q == ALL_DIES);
    end
  end

endmodule

bind tkn_rlt tkn_rlt_props u_rlt_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rlt_walking         (rlt_walking),
    .rlt_up_read         (rlt_up_read),
    .rlt_up_write_q      (rlt_up_write_q),
    .rlt_lu_take         (rlt_lu_take),
    .rlt_up_take         (rlt_up_take),
    .rlt_win_active_q    (rlt_win_active_q),
    .rlt_win_last        (rlt_win_last),
    .rlt_win_start       (rlt_win_start),
    .rlt_win_kind_q      (rlt_win_kind_q),
    .rlt_win_dies_q      (rlt_win_dies_q),
    .rlt_up_valid_q      (rlt_up_valid_q),
    .rlt_up_wait_q       (rlt_up_wait_q),
    .rlt_up_drop_now     (rlt_up_drop_now),
    .rrs_rlt_lu_die      (rrs_rlt_lu_die),
    .rrs_rlt_up_die      (rrs_rlt_up_die),
    .rlt_rrs_lu_ready    (rlt_rrs_lu_ready),
    .rlt_rrs_up_ready    (rlt_rrs_up_ready),
    .rlt_pend_commit_next(rlt_pend_commit_next),
    .rlt_pend_flush_next (rlt_pend_flush_next),
    .rlt_pend_age_next   (rlt_pend_age_next),
    .reg_retry_commit    (reg_retry_commit),
    .reg_rlt_flush       (reg_rlt_flush),
    .reg_rlt_age_now     (reg_rlt_age_now),
    .rlt_rrs_lu_resp     (rlt_rrs_lu_resp),
    .rlt_rrs_lu_hit      (rlt_rrs_lu_hit),
    .rlt_rrs_lu_code     (rlt_rrs_lu_code),
    .rlt_reg_busy        (rlt_reg_busy)
);
