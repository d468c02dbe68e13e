// Tracking cache unit testbench

module tb_rlt;

  `include "tkn_defs.vh"

  // Figures of the tracking cache section of the specification
  localparam int ENTRIES = 1024;
  localparam int GROUPS = 128;
  localparam int RETRY_CODES = 16;
  localparam int MAX_CODE = 17;
  localparam int LOOKUP_LATENCY = 2;
  localparam int FULL_SWEEP_CYCLES = 514;
  localparam int FLUSH_LEAD_CYCLES = 2;
  localparam int FLUSH_DIE_CYCLES = 32;
  localparam int UPDATE_WRITE_CYCLES = 2;
  localparam int MAX_UPDATE_WAIT = FULL_SWEEP_CYCLES + 1;
  localparam int TIMEOUT_CYCLES = 20000;

  localparam int KIND_AGE = 0;
  localparam int KIND_COMMIT = 1;
  localparam int KIND_FLUSH = 2;

  typedef struct {
    bit valid;
    bit old;
    int code;
  } entry_t;

  typedef struct {
    int index;
    int code;
  } update_t;

  typedef struct {
    longint unsigned due;
    bit hit;
    int code;
    int index;
  } response_t;

  typedef struct {
    int die;
    int row;
    int code;
  } request_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Ports
  logic lu_valid;
  wire lu_ready;
  logic [TKN_DIE_W-1:0] lu_die;
  logic [TKN_ROW_W-1:0] lu_row;
  wire lu_resp;
  wire lu_hit;
  wire [TKN_CODE_W-1:0] lu_code;
  logic up_valid;
  wire up_ready;
  logic [TKN_DIE_W-1:0] up_die;
  logic [TKN_ROW_W-1:0] up_row;
  logic [TKN_CODE_W-1:0] up_code;
  logic [TKN_RLT_SHIFT_W-1:0] shift;
  logic flush;
  logic [TKN_DIE_W-1:0] flush_die;
  logic [31:0] age_period;
  logic age_now;
  logic retry_commit;
  wire busy;

  tkn_rlt u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rrs_rlt_lu_valid  (lu_valid),
      .rlt_rrs_lu_ready  (lu_ready),
      .rrs_rlt_lu_die    (lu_die),
      .rrs_rlt_lu_row    (lu_row),
      .rlt_rrs_lu_resp   (lu_resp),
      .rlt_rrs_lu_hit    (lu_hit),
      .rlt_rrs_lu_code   (lu_code),
      .rrs_rlt_up_valid  (up_valid),
      .rlt_rrs_up_ready  (up_ready),
      .rrs_rlt_up_die    (up_die),
      .rrs_rlt_up_row    (up_row),
      .rrs_rlt_up_code   (up_code),
      .reg_rlt_shift     (shift),
      .reg_rlt_flush     (flush),
      .reg_rlt_flush_die (flush_die),
      .reg_rlt_age_period(age_period),
      .reg_rlt_age_now   (age_now),
      .reg_retry_commit  (retry_commit),
      .rlt_reg_busy      (busy)
  );

  // Test state
  int passed = 0;
  int failed = 0;
  int case_errors;
  string case_name;
  longint unsigned cycle;

  // Reference model of the specification's rules
  entry_t model[ENTRIES];
  update_t waiting[$];
  response_t responses[$];
  bit sweep_on;
  int sweep_kind;
  bit [TKN_DIES-1:0] sweep_dies;
  longint unsigned sweep_end;
  bit pend_age;
  bit pend_commit;
  bit [TKN_DIES-1:0] pend_flush;
  longint unsigned age_count;
  bit update_held;
  longint unsigned update_done;

  // Statistics of the case
  int lookups;
  int hits;
  int covered_misses;
  int updates;
  int dropped;
  int waited;
  int sweeps[3];
  int same_cycle;
  int longest_wait;
  longint unsigned up_offered;

  // Stimulus
  request_t lu_queue[$];
  request_t up_queue[$];
  bit lu_fired;
  bit up_fired;
  int lu_rate_pct = 0;
  int up_rate_pct = 0;
  int die_span = 2;
  int group_span = 8;

  task automatic fail_check(input string what);
    case_errors++;
    if (case_errors <= 10) $display("ERROR %s: %s at cycle %0d", case_name, what, cycle);
  endtask

  // Entry of a die and row under the current shift
  function automatic int entry_index(int die, int row);
    return die * GROUPS + ((row >> shift) % GROUPS);
  endfunction

  function automatic bit covers(int index);
    return sweep_on && sweep_dies[index/GROUPS];
  endfunction

  function automatic int sweep_length(int kind, bit [TKN_DIES-1:0] dies);
    if (kind != KIND_FLUSH) return FULL_SWEEP_CYCLES;
    return FLUSH_LEAD_CYCLES + FLUSH_DIE_CYCLES * $countones(dies);
  endfunction

  // Apply a finished sweep to every entry it covers
  function automatic void apply_sweep();
    for (int index = 0; index < ENTRIES; index++) begin
      if (sweep_dies[index/GROUPS]) begin
        case (sweep_kind)
          KIND_AGE: begin
            if (model[index].valid && model[index].old) model[index].valid = 1'b0;
            else if (model[index].valid) model[index].old = 1'b1;
          end
          KIND_COMMIT: begin
            if (model[index].code < RETRY_CODES) model[index].valid = 1'b0;
          end
          default: model[index].valid = 1'b0;
        endcase
      end
    end
    sweeps[sweep_kind]++;
  endfunction

  function automatic void write_entry(update_t update);
    model[update.index].valid = 1'b1;
    model[update.index].old = 1'b0;
    model[update.index].code = update.code;
  endfunction

  // Model state after reset: a flush of every die starts in the first cycle
  function automatic void model_reset();
    for (int index = 0; index < ENTRIES; index++) model[index] = '{valid: 1'b0, old: 1'b0, code: 0};
    waiting.delete();
    responses.delete();
    sweep_on = 1'b1;
    sweep_kind = KIND_FLUSH;
    sweep_dies = '1;
    sweep_end = 64'(sweep_length(KIND_FLUSH, '1) - 1);
    pend_age = 1'b0;
    pend_commit = 1'b0;
    pend_flush = '0;
    age_count = 0;
    update_held = 1'b0;
    update_done = 0;
    cycle = 0;
    lu_queue.delete();
    up_queue.delete();
  endfunction

  // One cycle of the model, with the handshakes and requests of that cycle
  task automatic model_cycle();
    bit lu_take;
    bit up_take;
    int lu_index;
    int up_index;
    bit tick;
    bit drop_now;
    bit sweep_all;
    bit lu_ready_model;
    bit up_ready_model;

    lu_take = lu_valid && lu_ready;
    up_take = up_valid && up_ready;
    lu_fired = lu_take;
    up_fired = up_take;
    lu_index = entry_index(int'(lu_die), int'(lu_row));
    up_index = entry_index(int'(up_die), int'(up_row));

    // Ports open from the second cycle after reset. A held update is written
    // in the two cycles after it is taken, or after the last cycle of the
    // sweep it waits for, and lookups outside a sweep are held off then. A
    // held update holds off every further one, and a flush of fewer than
    // every die holds off every request.
    if (update_held && cycle > update_done) update_held = 1'b0;
    sweep_all = sweep_on && sweep_dies == '1;
    drop_now = covers(up_index) && sweep_kind == KIND_COMMIT && int'(up_code) < RETRY_CODES;
    lu_ready_model = cycle != 0 && (sweep_on ? sweep_all : !update_held);
    up_ready_model = cycle != 0 && !update_held && (!sweep_on || sweep_all);
    if (lu_valid && lu_ready != lu_ready_model) begin
      fail_check($sformatf("lookup ready %0d for entry %0d, model %0d", lu_ready, lu_index,
                           lu_ready_model));
    end
    if (up_valid && up_ready != up_ready_model) begin
      fail_check($sformatf("update ready %0d for entry %0d, model %0d", up_ready, up_index,
                           up_ready_model));
    end

    // Responses due in this cycle
    if (responses.size() != 0 && responses[0].due == cycle) begin
      response_t expected;
      expected = responses.pop_front();
      if (!lu_resp) begin
        fail_check($sformatf("no response for the lookup of entry %0d", expected.index));
      end else if (lu_hit != expected.hit || int'(lu_code) != expected.code) begin
        fail_check($sformatf("entry %0d: hit %0d code %0d, model hit %0d code %0d", expected.index,
                             lu_hit, lu_code, expected.hit, expected.code));
      end
    end else if (lu_resp) begin
      fail_check("response without a lookup due");
    end

    // Busy while a sweep runs or waits
    if (busy != (sweep_on || pend_age || pend_commit || pend_flush != '0)) begin
      fail_check($sformatf("busy %0d, model sweep %0d waiting %0d%0d%02h", busy, sweep_on, pend_age,
                           pend_commit, pend_flush));
    end

    // A lookup sees the entry before a same-cycle update
    if (lu_take) begin
      response_t response;
      response.due = cycle + 64'(LOOKUP_LATENCY);
      response.index = lu_index;
      response.hit = !covers(lu_index) && model[lu_index].valid;
      response.code = response.hit ? model[lu_index].code : 0;
      responses.push_back(response);
      lookups++;
      if (response.hit) hits++;
      if (covers(lu_index)) covered_misses++;
    end

    if (up_take) begin
      update_t update;
      update.index = up_index;
      update.code = int'(up_code);
      updates++;
      if (int'(cycle - up_offered) > longest_wait) longest_wait = int'(cycle - up_offered);
      if (lu_take && lu_index == up_index) same_cycle++;
      if (!covers(up_index)) begin
        write_entry(update);
        update_held = 1'b1;
        update_done = cycle + 64'(UPDATE_WRITE_CYCLES);
      end else if (drop_now) begin
        dropped++;
      end else begin
        waiting.push_back(update);
        waited++;
        update_held = 1'b1;
        update_done = sweep_end + 64'(UPDATE_WRITE_CYCLES);
      end
    end

    // Aging period
    tick = 1'b0;
    if (age_period == 0) begin
      age_count = 0;
    end else if (age_count + 1 >= longint'(age_period)) begin
      tick = 1'b1;
      age_count = 0;
    end else begin
      age_count++;
    end

    // Requests wait, merged by kind
    pend_age = pend_age || tick || age_now;
    pend_commit = pend_commit || retry_commit;
    if (flush) pend_flush[flush_die] = 1'b1;

    // End of the running sweep, then the update that waited for it, ahead
    // of any sweep that waits
    if (sweep_on && cycle == sweep_end) begin
      apply_sweep();
      sweep_on = 1'b0;
      foreach (waiting[n]) write_entry(waiting[n]);
      waiting.delete();
    end

    // Next sweep from the next cycle: commit, then flush, then aging
    if (!sweep_on && (pend_commit || pend_flush != '0 || pend_age)) begin
      sweep_on = 1'b1;
      if (pend_commit) begin
        sweep_kind  = KIND_COMMIT;
        sweep_dies  = '1;
        pend_commit = 1'b0;
      end else if (pend_flush != '0) begin
        sweep_kind = KIND_FLUSH;
        sweep_dies = pend_flush;
        pend_flush = '0;
      end else begin
        sweep_kind = KIND_AGE;
        sweep_dies = '1;
        pend_age   = 1'b0;
      end
      sweep_end = cycle + 64'(sweep_length(sweep_kind, sweep_dies));
    end
    cycle++;
  endtask

  always @(posedge clk) begin
    if (rst_n) model_cycle();
  end

  // Lookup and update drivers: queued requests first, then random traffic
  function automatic request_t random_request();
    request_t request;
    request.die  = $urandom_range(die_span - 1);
    request.row  = ($urandom_range(group_span - 1) << shift) | ($urandom & ((1 << shift) - 1));
    request.row  = request.row & 32'h00FF_FFFF;
    request.code = ($urandom_range(2) == 0) ? $urandom_range(RETRY_CODES, MAX_CODE) :
        $urandom_range(RETRY_CODES - 1);
    return request;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      lu_valid <= 1'b0;
      up_valid <= 1'b0;
    end else begin
      if (!lu_valid || lu_fired) begin
        request_t request;
        lu_valid <= 1'b0;
        if (lu_queue.size() != 0) begin
          request = lu_queue.pop_front();
          lu_valid <= 1'b1;
        end else if ($urandom_range(99) < lu_rate_pct) begin
          request = random_request();
          lu_valid <= 1'b1;
        end
        lu_die <= TKN_DIE_W'(request.die);
        lu_row <= TKN_ROW_W'(request.row);
      end
      if (!up_valid || up_fired) begin
        request_t request;
        up_valid <= 1'b0;
        if (up_queue.size() != 0) begin
          request = up_queue.pop_front();
          up_valid <= 1'b1;
        end else if ($urandom_range(99) < up_rate_pct) begin
          request = random_request();
          up_valid <= 1'b1;
        end
        up_offered = cycle;
        up_die  <= TKN_DIE_W'(request.die);
        up_row  <= TKN_ROW_W'(request.row);
        up_code <= TKN_CODE_W'(request.code);
      end
      lu_fired = 1'b0;
      up_fired = 1'b0;
    end
  end

  // Register pulses, each for one cycle
  task automatic pulse_flush(input int die);
    @(negedge clk);
    flush <= 1'b1;
    flush_die <= TKN_DIE_W'(die);
    @(negedge clk);
    flush <= 1'b0;
  endtask

  task automatic pulse_age();
    @(negedge clk);
    age_now <= 1'b1;
    @(negedge clk);
    age_now <= 1'b0;
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    retry_commit <= 1'b1;
    @(negedge clk);
    retry_commit <= 1'b0;
  endtask

  function automatic void queue_lookup(int die, int row);
    request_t request;
    request = '{die: die, row: row, code: 0};
    lu_queue.push_back(request);
  endfunction

  function automatic void queue_update(int die, int row, int code);
    request_t request;
    request = '{die: die, row: row, code: code};
    up_queue.push_back(request);
  endfunction

  // Wait until every queued request is taken, every response checked and no sweep runs
  task automatic settle();
    int waited_cycles;
    waited_cycles = 0;
    while ((lu_queue.size() != 0 || up_queue.size() != 0 || lu_valid || up_valid ||
            responses.size() != 0 || busy || waiting.size() != 0) && waited_cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      waited_cycles++;
    end
    if (waited_cycles >= TIMEOUT_CYCLES) fail_check("timeout while settling");
    repeat (4) @(posedge clk);
  endtask

  // Look up every entry of the dies and groups in use against the model
  task automatic scan(input int dies);
    for (int die = 0; die < dies; die++) begin
      for (int group = 0; group < GROUPS; group++) queue_lookup(die, group << shift);
    end
    settle();
  endtask

  task automatic begin_case(input string name);
    case_name = name;
    case_errors = 0;
    lookups = 0;
    hits = 0;
    covered_misses = 0;
    updates = 0;
    dropped = 0;
    waited = 0;
    same_cycle = 0;
    longest_wait = 0;
    sweeps = '{0, 0, 0};
    lu_rate_pct = 0;
    up_rate_pct = 0;
    $display("[%0d] case %s", cycle, name);
  endtask

  task automatic end_case();
    string summary;
    summary = $sformatf(
        "%0d lookups (%0d hits, %0d covered misses), %0d updates (%0d waited, %0d dropped, %0d same-cycle, longest wait %0d), sweeps: %0d aging, %0d commit, %0d flush",
        lookups, hits, covered_misses, updates, waited, dropped, same_cycle, longest_wait, sweeps[KIND_AGE],
        sweeps[KIND_COMMIT], sweeps[KIND_FLUSH]);
    if (case_errors == 0) begin
      passed++;
      $display("[%0d] case %s passed: %s", cycle, case_name, summary);
    end else begin
      failed++;
      $display("[%0d] case %s FAILED with %0d errors: %s", cycle, case_name, case_errors, summary);
    end
  endtask

  // Offer the first queued lookup and update at once, in the first cycle after reset
  task automatic present_first();
    if (lu_queue.size() != 0) begin
      request_t request;
      request = lu_queue.pop_front();
      lu_valid = 1'b1;
      lu_die = TKN_DIE_W'(request.die);
      lu_row = TKN_ROW_W'(request.row);
    end
    if (up_queue.size() != 0) begin
      request_t request;
      request = up_queue.pop_front();
      up_valid = 1'b1;
      up_offered = 0;
      up_die = TKN_DIE_W'(request.die);
      up_row = TKN_ROW_W'(request.row);
      up_code = TKN_CODE_W'(request.code);
    end
  endtask

  // Release reset just after a falling edge, with the first requests already
  // offered; the model counts cycles from the next rising edge
  task automatic release_reset();
    model_reset();
    @(negedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Lookups and an update offered in the first cycle after reset, during
  // the flush that clears the RAM
  task automatic case_reset_flush();
    begin_case("reset_flush");
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (lu_ready || up_ready || lu_resp) fail_check("port open in reset");
    repeat (3) @(negedge clk);
    model_reset();
    @(negedge clk);
    #1;
    queue_lookup(0, 0);
    queue_lookup(1, 5 << shift);
    queue_update(0, 0, 3);
    present_first();
    rst_n = 1'b1;
    settle();
    queue_lookup(0, 0);
    queue_lookup(1, 5 << shift);
    settle();
    end_case();
  endtask

  // Updates and lookups without sweeps, with same-cycle pairs
  task automatic case_basic();
    begin_case("basic");
    for (int n = 0; n < 40; n++) begin
      int die;
      int row;
      die = $urandom_range(3);
      row = $urandom_range(GROUPS - 1) << shift;
      queue_update(die, row, $urandom_range(MAX_CODE));
      queue_lookup(die, row);
      settle();
      queue_lookup(die, row);
      queue_update(die, row, $urandom_range(MAX_CODE));
      settle();
      queue_lookup(die, row);
    end
    settle();
    end_case();
  endtask

  // Random traffic on few entries so that requests meet
  task automatic case_random(input string name, input int cycles, input int lu_rate,
                             input int up_rate, input int request_rate, input int period);
    begin_case(name);
    age_period <= 32'(period);
    lu_rate_pct = lu_rate;
    up_rate_pct = up_rate;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      flush <= 1'b0;
      age_now <= 1'b0;
      retry_commit <= 1'b0;
      if ($urandom_range(9999) < request_rate) begin
        case ($urandom_range(2))
          0: begin
            flush <= 1'b1;
            flush_die <= TKN_DIE_W'($urandom_range(die_span - 1));
          end
          1: age_now <= 1'b1;
          default: retry_commit <= 1'b1;
        endcase
      end
    end
    @(negedge clk);
    flush <= 1'b0;
    age_now <= 1'b0;
    retry_commit <= 1'b0;
    age_period <= '0;
    lu_rate_pct = 0;
    up_rate_pct = 0;
    settle();
    scan(die_span);
    end_case();
  endtask

  // Aging: young to old to invalid, by the period and by RLT_AGE_NOW
  task automatic case_aging();
    begin_case("aging");
    for (int group = 0; group < 16; group++) queue_update(group % 4, group << shift, group);
    settle();
    pulse_age();
    settle();
    scan(4);
    for (int group = 0; group < 8; group++) queue_update(group % 4, group << shift, 17 - group);
    settle();
    age_period <= 32'd700;
    repeat (800) @(posedge clk);
    age_period <= '0;
    settle();
    scan(4);
    end_case();
  endtask

  // Flush of one die, which holds off lookups and updates of every die;
  // merged flushes of two dies
  task automatic case_flush();
    begin_case("flush");
    for (int group = 0; group < 32; group++) begin
      for (int die = 0; die < 4; die++) queue_update(die, group << shift, (group + die) % 18);
    end
    settle();
    pulse_flush(1);
    for (int n = 0; n < 20; n++) begin
      queue_lookup(n % 4, n << shift);
      queue_update(1, n << shift, 17);
    end
    settle();
    scan(4);

    // Two flushes wait behind an aging sweep and become one sweep
    pulse_age();
    pulse_flush(2);
    pulse_flush(3);
    pulse_flush(2);
    settle();
    scan(4);
    end_case();
  endtask

  // Commit sweep: retry codes invalidated, an update naming a retry entry
  // dropped when taken, others applied after the sweep
  task automatic case_commit();
    begin_case("commit");
    for (int group = 0; group < 36; group++) queue_update(group % 2, group << shift, group % 18);
    settle();
    pulse_commit();
    queue_update(0, 40 << shift, 5);
    queue_update(0, 41 << shift, 16);
    queue_update(1, 42 << shift, 17);
    queue_update(1, 43 << shift, 0);
    queue_lookup(0, 3 << shift);
    settle();
    scan(2);

    // An update that waits through an aging sweep lands before the commit
    // behind it, which invalidates it when it names a retry entry
    pulse_age();
    repeat (10) @(posedge clk);
    pulse_commit();
    queue_update(0, 50 << shift, 7);
    queue_update(0, 51 << shift, 17);
    settle();
    scan(2);

    // Same kind requested while it runs: a second sweep follows
    pulse_commit();
    repeat (20) @(posedge clk);
    pulse_commit();
    pulse_commit();
    queue_update(1, 52 << shift, 2);
    settle();
    scan(2);
    end_case();
  endtask

  // RLT_AGE far below the sweep length, so aging sweeps run back to back,
  // under updates and lookups in every cycle. Each update must be taken
  // within one sweep of being offered, and the model checks both ready
  // signals cycle by cycle, so an update that waits for a second sweep fails.
  task automatic case_back_to_back();
    begin_case("back_to_back");
    die_span = 2;
    group_span = 4;
    age_period <= 32'd40;
    lu_rate_pct = 100;
    up_rate_pct = 100;
    repeat (8 * FULL_SWEEP_CYCLES) @(posedge clk);
    if (!busy) fail_check("no sweep running under a short aging period");
    lu_rate_pct = 0;
    up_rate_pct = 0;
    age_period <= '0;
    settle();
    if (sweeps[KIND_AGE] < 8) fail_check($sformatf("only %0d aging sweeps", sweeps[KIND_AGE]));
    if (updates < sweeps[KIND_AGE]) fail_check($sformatf("only %0d updates in %0d sweeps", updates,
                                                         sweeps[KIND_AGE]));
    if (longest_wait > MAX_UPDATE_WAIT) begin
      fail_check($sformatf("an update waited %0d cycles to be taken, limit %0d", longest_wait,
                           MAX_UPDATE_WAIT));
    end
    scan(die_span);
    end_case();
  endtask

  // Reset in the middle of a sweep with traffic, then an access in the
  // first cycle after reset
  task automatic case_reset_traffic();
    begin_case("reset_traffic");
    lu_rate_pct = 40;
    up_rate_pct = 30;
    pulse_age();
    repeat ($urandom_range(50, 400)) @(posedge clk);
    lu_rate_pct = 0;
    up_rate_pct = 0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    @(negedge clk);
    #1;
    queue_lookup(0, 0);
    queue_update(0, 0, 9);
    present_first();
    rst_n = 1'b1;
    settle();
    queue_lookup(0, 0);
    settle();
    scan(2);
    end_case();
  endtask

  // Reset falls before the first clock edge so that the asynchronous reset takes effect
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    lu_valid = 1'b0;
    up_valid = 1'b0;
    lu_die = '0;
    lu_row = '0;
    up_die = '0;
    up_row = '0;
    up_code = '0;
    shift = 5'd3;
    flush = 1'b0;
    flush_die = '0;
    age_period = '0;
    age_now = 1'b0;
    retry_commit = 1'b0;
    lu_fired = 1'b0;
    up_fired = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    release_reset();
    settle();

    case_reset_flush();
    case_basic();
    case_aging();
    case_flush();
    case_commit();
    die_span = 2;
    group_span = 6;
    case_random("random_dense", 12000, 50, 40, 12, 0);
    die_span = 8;
    group_span = 128;
    shift <= 5'd16;
    case_random("random_wide", 12000, 40, 30, 6, 2500);
    shift <= 5'd0;
    die_span = 3;
    group_span = 4;
    case_random("random_period", 12000, 60, 50, 0, 1300);
    case_random("random_merging", 4000, 60, 50, 40, 37);
    case_back_to_back();
    case_reset_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit_rlt: %0d cases failed", failed);
    $finish;
  end

endmodule
