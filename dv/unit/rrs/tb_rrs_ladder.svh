// Scripted channel, outcome source and ladder cases of the sequencer testbench

  // Outcome of one codeword of a hard read
  typedef struct {
    logic [TKN_RES_W-1:0] kind;
    bit decoded;
    int iters;
    int corr;
    int weight;
    int ones;
    bit bus_err;
  } hard_out_t;

  // One expected request with the channel's answer to it
  typedef struct {
    int job;
    logic [1:0] op;
    logic [1:0] sense;
    logic [TKN_MASK_W-1:0] mask;
    logic [TKN_OFFSETS_W-1:0] offsets;
    logic [TKN_CODE_W-1:0] code;
    int pair;
    bit fail;
    logic [TKN_MASK_W-1:0] deliver;
    hard_out_t out[TKN_CWS];
    bit used;
    bit any_code;
    bit commit;
    int split_delay;
    logic [31:0] split_value;
    int out_wait;
    int commit_gap;
    bit levels_write;
    logic [31:0] levels_value;
  } step_t;

  // Decoder result of a soft sequence
  typedef struct {
    logic [TKN_RES_W-1:0] kind;
    int iters;
    int corr;
    bit missing;
    bit bus_err;
  } soft_res_t;

  typedef struct {
    int job;
    int die;
    int ptype;
    logic [TKN_MASK_W-1:0] mask;
    int policy;
    int lut;
    bit write;
  } sjob_t;

  typedef struct {
    int tag;
    int step;
    int phase;
    int next_cw;
    int wait_cycles;
  } chan_t;

  typedef struct {
    int job;
    int cw;
    int tag;
    logic [TKN_CODE_W-1:0] code;
    hard_out_t out;
    bit is_soft;
    int wait_cycles;
  } sout_t;

  typedef struct {
    int die;
    logic [TKN_ROW_W-1:0] row;
    int code;
  } update_t;

  typedef struct {
    int job;
    logic [TKN_MASK_W-1:0] bad;
    int wait_cycles;
  } enc_done_t;

  typedef struct {
    bit hit;
    int code;
    int wait_cycles;
  } lu_resp_t;

  typedef struct {
    int corr;
    bit missing;
    int wait_cycles;
  } rb_t;

  localparam int HARD_MAX_READS = 1 + TKN_HARD_REREADS_MAX;
  localparam logic [TKN_POLICY_W-1:0] POL_WRITE = 4'd15;

  bit script_mode = 1'b0;
  bit script_random = 1'b0;
  bit hold_channel = 1'b0;
  int s_p_req_ready;
  int s_p_cpl_ready;
  int s_p_res;
  int s_p_side_ready;
  int s_gap;
  int s_p_fail;
  int s_p_undeliver;

  step_t steps[$];
  sjob_t sjobs[$];
  chan_t chan[$];
  int ing_start_wait = -1;
  int ing_end_wait = -1;
  int ing_soft_reads = 0;
  sout_t souts[$];
  update_t exp_updates[$];
  enc_done_t enc_dones[$];
  lu_resp_t lu_resps[$];
  rb_t rbs[$];
  record_t s_exp[TB_JOBS][TKN_CWS];
  bit s_exp_valid[TB_JOBS][TKN_CWS];
  logic [TKN_MASK_W-1:0] s_pending[TB_JOBS];
  soft_res_t soft_results[TB_JOBS][TKN_CWS];
  bit s_job_write[TB_JOBS];
  int s_job_die[TB_JOBS];
  int s_job_policy[TB_JOBS];
  int reads_count[TB_JOBS][TKN_CWS];
  int job_requests[TB_JOBS];
  bit rlt_hit[TB_JOBS];
  int rlt_code[TB_JOBS];
  int lookups[TB_JOBS];
  int exp_lookups[TB_JOBS];
  logic [TKN_MASK_W-1:0] wr_bad[TB_JOBS];
  bit wr_rsp_first[TB_JOBS];
  bit enc_done[TB_JOBS];
  bit prog_sent[TB_JOBS];
  int prog_tag[TB_JOBS];
  bit s_tag_open[TB_TAGS];
  int tag_step[TB_TAGS];
  logic [TKN_MASK_W-1:0] s_tag_dlv[TB_TAGS];
  bit sws_busy;
  int sws_job;
  int sws_cw;
  logic [TKN_CODE_W-1:0] sws_code;
  bit rsp_driving;
  int s_serial;
  int s_admitted;
  int s_done;
  int s_requests;
  int s_soft_reads;
  int s_updates;
  int s_completions;
  int max_ctx_busy;

  // Retry-table commit made when the response of a step marked for it is accepted
  int commit_entry;
  logic [TKN_OFFSETS_W-1:0] commit_value;
  logic [TKN_OFFSETS_W-1:0] commit_values[$];
  int commits_done;

  // RR_SPLIT write made a number of cycles after the response of a step marked for it,
  // on a falling edge, so that delay 0 acts as a write whose access phase ends in the
  // cycle in which the response is accepted
  bit split_armed;
  int commit_again_wait;
  int split_wait;
  logic [31:0] split_next;

  // Retry-table commit made a number of cycles after the retry walk's table unit starts
  // the scan from a given entry; the whole table is replaced
  int scan_commit_code;
  int scan_commit_delay;
  int scan_commit_wait;
  bit scan_commit_armed;
  bit scan_commit_made;
  int scan_commit_hits;
  logic [TKN_RETRY_ALL_W-1:0] scan_commit_table;

  // Offset sets of the specification
  function automatic logic [TKN_OFFSETS_W-1:0] uniform_set(input int value);
    logic [TKN_OFFSETS_W-1:0] result;
    for (int level = 0; level < TKN_LEVELS; level++) result[8*level+:8] = 8'(value);
    return result;
  endfunction

  // Retry entry e after reset: -2, +2, -4, +4 and so on to +16
  function automatic logic [TKN_OFFSETS_W-1:0] reset_retry(input int entry);
    int magnitude = 2 * (entry / 2 + 1);
    return uniform_set((entry % 2 == 1) ? magnitude : -magnitude);
  endfunction

  function automatic logic [TKN_OFFSETS_W-1:0] level_bytes(input int ptype);
    logic [TKN_OFFSETS_W-1:0] result;
    for (int level = 0; level < TKN_LEVELS; level++) begin
      result[8*level+:8] = {8{reg_page_levels[8*ptype+level]}};
    end
    return result;
  endfunction

  function automatic logic [TKN_OFFSETS_W-1:0] used_only(input logic [TKN_OFFSETS_W-1:0] set,
                                                        input int ptype);
    return set & level_bytes(ptype);
  endfunction

  // Set level l (1 to 7) of a set
  function automatic logic [TKN_OFFSETS_W-1:0] with_level(input logic [TKN_OFFSETS_W-1:0] set,
                                                         input int level, input int value);
    logic [TKN_OFFSETS_W-1:0] result = set;
    result[8*(level-1)+:8] = 8'(value);
    return result;
  endfunction

  function automatic logic [TKN_OFFSETS_W-1:0] retry_set(input int entry, input int ptype);
    return used_only(reg_retry_act[TKN_OFFSETS_W*entry+:TKN_OFFSETS_W], ptype);
  endfunction

  // Soft read offsets: centre plus delta on the used levels, saturated
  function automatic logic [TKN_OFFSETS_W-1:0] soft_set(input logic [TKN_OFFSETS_W-1:0] centre,
                                                       input int ptype, input int delta);
    logic [TKN_OFFSETS_W-1:0] result = '0;
    int value;
    for (int level = 0; level < TKN_LEVELS; level++) begin
      if (reg_page_levels[8*ptype+level]) begin
        value = int'($signed(centre[8*level+:8])) + delta;
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        result[8*level+:8] = 8'(value);
      end
    end
    return result;
  endfunction

  function automatic int soft_delta(input int k);
    return int'(reg_soft_delta[8*(k-1)+:8]);
  endfunction

  // Job of a script: ids past the jobs of the build fold onto them
  function automatic int script_job(input int id);
    return id % TB_JOBS;
  endfunction

  function automatic logic [TKN_ROW_W-1:0] job_row(input int job);
    return {19'(1000 + job), 5'(job)};
  endfunction

  // Script building
  function automatic hard_out_t outcome(input logic [TKN_RES_W-1:0] kind, input bit decoded,
                                        input int iters, input int corr, input int weight,
                                        input int ones);
    hard_out_t result;
    result.kind = kind;
    result.decoded = decoded;
    result.iters = iters;
    result.corr = corr;
    result.weight = weight;
    result.ones = ones;
    result.bus_err = 1'b0;
    return result;
  endfunction

  function automatic hard_out_t dec_fail(input int weight, input int ones);
    return outcome(TKN_RES_DEC_FAIL, 1'b1, 8, 0, weight, ones);
  endfunction

  function automatic int add_step(input int job, input logic [1:0] sense,
                                  input logic [TKN_MASK_W-1:0] mask,
                                  input logic [TKN_OFFSETS_W-1:0] offsets,
                                  input logic [TKN_CODE_W-1:0] code, input bit fail,
                                  input logic [TKN_MASK_W-1:0] deliver);
    step_t item;
    item.job = job;
    item.op = (sense == TKN_SENSE_PROGRAM) ? TKN_REQ_OP_PROGRAM : TKN_REQ_OP_READ;
    item.sense = sense;
    item.mask = mask;
    item.offsets = offsets;
    item.code = code;
    item.pair = 0;
    item.fail = fail;
    item.deliver = deliver;
    item.used = 1'b0;
    item.any_code = 1'b0;
    item.commit = 1'b0;
    item.split_delay = -1;
    item.split_value = '0;
    item.out_wait = 0;
    item.commit_gap = 0;
    item.levels_write = 1'b0;
    item.levels_value = '0;
    for (int cw = 0; cw < TKN_CWS; cw++) item.out[cw] = dec_fail(100, 9000);
    steps.push_back(item);
    return steps.size() - 1;
  endfunction

  // A hard read delivered whole unless it fails
  function automatic int hard_read(input int job, input logic [TKN_MASK_W-1:0] mask,
                                   input logic [TKN_OFFSETS_W-1:0] offsets,
                                   input logic [TKN_CODE_W-1:0] code);
    return add_step(job, TKN_SENSE_HARD, mask, offsets, code, 1'b0, mask);
  endfunction

  function automatic void set_out(input int index, input int cw, input hard_out_t value);
    steps[index].out[cw] = value;
  endfunction

  // The soft reads of one codeword: centre, then the pairs; reads at or past fail_at FAIL
  function automatic void soft_reads(input int job, input int cw, input int ptype,
                                     input logic [TKN_OFFSETS_W-1:0] centre,
                                     input logic [TKN_CODE_W-1:0] code, input int reads,
                                     input int fail_at);
    int index;
    int delta;
    for (int position = 0; position < reads; position++) begin
      delta = (position == 0) ? 0 : soft_delta((position + 1) / 2);
      if (position % 2 == 1) delta = -delta;
      index = add_step(job, TKN_SENSE_SOFT, 8'd1 << cw, soft_set(centre, ptype, delta), code,
                       position == fail_at, (position == fail_at) ? 8'd0 : (8'd1 << cw));
      steps[index].pair = (position + 1) / 2;
    end
  endfunction

  function automatic void expect_record(input int job, input int cw, input logic [3:0] status,
                                        input logic [TKN_FL_W-1:0] flags, input logic [1:0] decoder,
                                        input int corr, input int iters, input int reads,
                                        input logic [TKN_CODE_W-1:0] code,
                                        input logic [TKN_OFFSETS_W-1:0] offsets);
    s_exp[job][cw] = '{
        status: status,
        flags: flags,
        decoder: decoder,
        corr: TKN_CORR_W'(corr),
        iters: TKN_ITER_W'(iters),
        reads: TKN_READS_W'(reads),
        code: code,
        offsets: offsets
    };
    s_exp_valid[job][cw] = 1'b1;
  endfunction

  function automatic void expect_update(input int job, input int code);
    if (TB_RLT == 0) return;
    exp_updates.push_back('{die: s_job_die[job], row: job_row(job), code: code});
  endfunction

  // Jobs of a script; the job table entry is written at admission
  function automatic void add_job(input int job, input int die, input int ptype,
                                  input logic [TKN_MASK_W-1:0] mask,
                                  input logic [TKN_POLICY_W-1:0] policy, input int lut);
    sjobs.push_back('{job: job, die: die, ptype: ptype, mask: mask, policy: int'(policy), lut: lut,
                      write: policy == POL_WRITE});
    s_job_die[job] = die;
  endfunction

  // Clear the scripted environment
  function automatic void script_clear();
    steps.delete();
    sjobs.delete();
    chan.delete();
    souts.delete();
    exp_updates.delete();
    enc_dones.delete();
    lu_resps.delete();
    rbs.delete();
    for (int job = 0; job < TB_JOBS; job++) begin
      s_pending[job] = '0;
      s_job_write[job] = 1'b0;
      s_job_policy[job] = 0;
      rlt_hit[job] = 1'b0;
      rlt_code[job] = 0;
      lookups[job] = 0;
      exp_lookups[job] = 0;
      wr_bad[job] = '0;
      wr_rsp_first[job] = 1'b0;
      enc_done[job] = 1'b0;
      prog_sent[job] = 1'b0;
      prog_tag[job] = -1;
      job_requests[job] = 0;
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        s_exp_valid[job][cw] = 1'b0;
        reads_count[job][cw] = 0;
        soft_results[job][cw] = '{kind: TKN_RES_DEC_FAIL, iters: 20, corr: 0, missing: 0, bus_err: 0};
      end
    end
    for (int tag = 0; tag < TB_TAGS; tag++) begin
      s_tag_open[tag] = 1'b0;
      tag_step[tag] = -1;
      s_tag_dlv[tag] = '0;
    end
    sws_busy = 1'b0;
    rsp_driving = 1'b0;
    s_admitted = 0;
    s_done = 0;
    s_requests = 0;
    s_soft_reads = 0;
    s_updates = 0;
    s_completions = 0;
    max_ctx_busy = 0;
    commit_entry = 0;
    commit_value = '0;
    commit_values.delete();
    commits_done = 0;
    commits_taken = 0;
    scan_commit_code = -1;
    scan_commit_delay = 0;
    scan_commit_wait = 0;
    scan_commit_armed = 1'b0;
    scan_commit_made = 1'b0;
    scan_commit_hits = 0;
    scan_commit_table = '0;
    split_armed = 1'b0;
    commit_again_wait = -1;
    split_wait = 0;
    split_next = '0;
  endfunction

  // Write the next value of the commit entry to the shadow and commit it
  function automatic void s_commit_entry();
    logic [TKN_RETRY_ALL_W-1:0] table_value;
    table_value = reg_retry_commit_pending ? retry_shadow : reg_retry_act;
    if (commit_values.size() != 0) commit_value = commit_values.pop_front();
    table_value[TKN_OFFSETS_W*commit_entry+:TKN_OFFSETS_W] = commit_value;
    write_commit(table_value);
    commits_done++;
  endfunction

  // Register values after reset
  task automatic registers_reset();
    for (int entry = 0; entry < TKN_RETRY_ENTRIES; entry++) begin
      reg_retry_act[TKN_OFFSETS_W*entry+:TKN_OFFSETS_W] = reset_retry(entry);
    end
    reg_retry_commit = 1'b0;
    retry_shadow = reg_retry_act;
    reg_retry_commit_pending = 1'b0;
    reg_retry_rd_data = '0;
    commit_request = 1'b0;
    reg_rlt_flush = 1'b0;
    reg_rlt_flush_die = '0;
    reg_rr_split = TKN_RR_SPLIT_RESET;
    reg_page_levels = TKN_PAGE_LEVELS_RESET;
    reg_soft_delta = TKN_SOFT_DELTA_RESET;
  endtask

  // Inputs the first-step model leaves idle
  task automatic drive_idle();
    if (!script_mode) begin
      rlt_rrs_lu_ready <= 1'b1;
      rlt_rrs_lu_resp <= 1'b0;
      rlt_rrs_lu_hit <= 1'b0;
      rlt_rrs_lu_code <= '0;
      rlt_rrs_up_ready <= 1'b1;
      enc_rrs_ready <= 1'b0;
      enc_rrs_done_valid <= 1'b0;
      enc_rrs_done_job <= '0;
      enc_rrs_done_bad <= '0;
      cbm_rrs_sws_ready <= 1'b0;
      sfb_rrs_conv_ready <= 1'b0;
      sfb_rrs_rb_valid <= 1'b0;
      sfb_rrs_rb_corr <= '0;
      sfb_rrs_rb_missing <= 1'b0;
      ing_sfb_start <= 1'b0;
      ing_sfb_end <= 1'b0;
      ing_rrs_soft_busy <= 1'b0;
      out_rrs_res_soft <= 1'b0;
    end
  endtask

  task automatic script_reset_step();
    rlt_rrs_lu_resp <= 1'b0;
    ing_sfb_start <= 1'b0;
    ing_sfb_end <= 1'b0;
    ing_rrs_soft_busy <= 1'b0;
    ing_start_wait = -1;
    ing_end_wait = -1;
    enc_rrs_done_valid <= 1'b0;
    sfb_rrs_rb_valid <= 1'b0;
    out_rrs_res_soft <= 1'b0;
    cbm_rrs_sws_ready <= 1'b0;
    sfb_rrs_conv_ready <= 1'b0;
    enc_rrs_ready <= 1'b0;
    rlt_rrs_lu_ready <= 1'b0;
    rlt_rrs_up_ready <= 1'b0;
    rsp_driving = 1'b0;
  endtask

  // A random step for a request of the random case
  function automatic int random_step(input int job);
    step_t item;
    item.job = job;
    item.op = m_req_op;
    item.sense = m_req_sense;
    item.mask = m_req_mask;
    item.offsets = m_req_offsets;
    item.code = '0;
    item.pair = -1;
    item.any_code = 1'b1;
    item.used = 1'b0;
    item.commit = 1'b0;
    item.split_delay = -1;
    item.split_value = '0;
    item.out_wait = 0;
    item.commit_gap = 0;
    item.levels_write = 1'b0;
    item.levels_value = '0;
    item.fail = chance(s_p_fail);
    item.deliver = '0;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      int choice = pick(0, 99);
      if (m_req_mask[cw] && !chance(s_p_undeliver)) item.deliver[cw] = 1'b1;
      if (choice < 30) item.out[cw] = outcome(TKN_RES_WRITTEN, chance(60), pick(1, 8), pick(0, 400),
                                               pick(0, 2047), pick(0, 32767));
      else if (choice < 34) item.out[cw] = outcome(TKN_RES_ERASED, 1'b0, 0, 0, pick(0, 2047),
                                                    pick(18400, 18560));
      else if (choice < 85) item.out[cw] = outcome(TKN_RES_DEC_FAIL, 1'b1, 8, 0, pick(0, 2047),
                                                    pick(0, 18560));
      else item.out[cw] = outcome(TKN_RES_CRC_FAIL, chance(50), pick(0, 8), 0, pick(0, 2047),
                                  pick(0, 18560));
      if (item.out[cw].kind == TKN_RES_WRITTEN && !item.out[cw].decoded) begin
        item.out[cw].iters = 0;
        item.out[cw].corr = 0;
      end
      item.out[cw].bus_err = (item.out[cw].kind == TKN_RES_WRITTEN) && chance(5);
    end
    steps.push_back(item);
    return steps.size() - 1;
  endfunction

  // Commit written at a set cycle after a walk scan from a given entry starts. A hit
  // counts a commit written while that scan still ran.
  task automatic scan_commit_step();
    if (scan_commit_code >= 0 && !scan_commit_armed && u_dut.u_lad.u_table.rrs_start &&
        (u_dut.u_lad.u_table.op_kind == 2'd1) && (int'(u_dut.u_lad.u_table.op_code) == scan_commit_code)) begin
      scan_commit_armed = 1'b1;
      scan_commit_wait = scan_commit_delay;
    end else if (scan_commit_armed && !scan_commit_made) begin
      if (scan_commit_wait == 0) begin
        write_commit(scan_commit_table);
        commits_done++;
        scan_commit_made = 1'b1;
        if (u_dut.u_lad.u_table.rrs_eng == 2'd3) scan_commit_hits++;
      end else begin
        scan_commit_wait--;
      end
    end
  endtask

  // A request handshake: match it with the next step of its job
  function automatic void s_take_request();
    int job;
    int tag;
    int found;
    job = int'(m_req_row[TKN_JOB_W-1:0]);
    tag = int'(m_req_tag);
    s_requests++;
    if (s_pending[job] == '0) begin
      fail_check($sformatf("request for row %h of no pending job", m_req_row));
      return;
    end
    if (m_req_die != table_die[job] || m_req_row != table_row[job] ||
        m_req_ptype != table_ptype[job]) begin
      fail_check($sformatf("request die %0d row %h ptype %0d for job %0d (%0d %h %0d)", m_req_die,
                           m_req_row, m_req_ptype, job, table_die[job], table_row[job],
                           table_ptype[job]));
    end
    if (s_tag_open[tag]) fail_check($sformatf("tag %0d reused while outstanding", m_req_tag));
    if (script_random) begin
      found = random_step(job);
    end else begin
      found = -1;
      foreach (steps[index]) begin
        if (found < 0 && !steps[index].used && steps[index].job == job) found = index;
      end
      if (found < 0) begin
        fail_check($sformatf("unexpected request %0d of job %0d: op %0d sense %0d mask %h offsets %h",
                             job_requests[job], job, m_req_op, m_req_sense, m_req_mask,
                             m_req_offsets));
        found = random_step(job);
        steps[found].fail = 1'b1;
      end else if (m_req_op != steps[found].op || m_req_sense != steps[found].sense ||
                   m_req_mask != steps[found].mask || m_req_offsets != steps[found].offsets) begin
        fail_check($sformatf(
            "request %0d of job %0d: op %0d sense %0d mask %h offsets %h, expected %0d %0d %h %h",
            job_requests[job], job, m_req_op, m_req_sense, m_req_mask, m_req_offsets,
            steps[found].op, steps[found].sense, steps[found].mask, steps[found].offsets));
      end
    end
    steps[found].used = 1'b1;
    job_requests[job]++;
    if (m_req_op == TKN_REQ_OP_READ) begin
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        if (m_req_mask[cw]) reads_count[job][cw]++;
      end
      if (m_req_sense == TKN_SENSE_SOFT) s_soft_reads++;
    end else begin
      prog_sent[job] = 1'b1;
      prog_tag[job] = int'(m_req_tag);
    end
    s_tag_open[tag] = 1'b1;
    tag_step[tag] = found;
    s_tag_dlv[tag] = '0;
    chan.push_back('{tag: tag, step: found, phase: 0, next_cw: 0,
                     wait_cycles: pick(0, s_gap)});
  endfunction

  // Ingest's lookup of an open tag, compared one cycle after the tag was
  // presented because the lookup is registered
  typedef struct {
    bit pending;
    int tag;
    bit open;
    step_t item;
    logic [TKN_MASK_W-1:0] dlv;
  } s_lookup_t;

  s_lookup_t s_look_q;

  function automatic void s_check_lookup();
    int tag;
    s_lookup_t last;
    step_t item;
    last = s_look_q;
    tag = int'(ing_rrs_tag);
    s_look_q.pending = 1'b1;
    s_look_q.tag = tag;
    s_look_q.open = s_tag_open[tag];
    s_look_q.dlv = s_tag_dlv[tag];
    if (s_tag_open[tag]) s_look_q.item = steps[tag_step[tag]];
    if (!last.pending || !last.open) return;
    tag = last.tag;
    item = last.item;
    lookups_checked++;
    if (item.op == TKN_REQ_OP_PROGRAM) begin
      if (rrs_ing_tag_valid) fail_check($sformatf("lookup of program tag %0d valid", tag));
      return;
    end
    if (!rrs_ing_tag_valid || int'(rrs_ing_tag_job) != item.job || rrs_ing_tag_mask != item.mask ||
        rrs_ing_tag_dlv != last.dlv || rrs_ing_tag_sense != item.sense ||
        (!item.any_code && rrs_ing_tag_code != item.code) ||
        (item.sense == TKN_SENSE_SOFT && item.pair >= 0 && int'(rrs_ing_tag_pair) != item.pair)) begin
      fail_check($sformatf(
          "lookup of tag %0d: valid %0d job %0d mask %h dlv %h sense %0d code %0d pair %0d, expected job %0d mask %h dlv %h sense %0d code %0d pair %0d",
          tag, rrs_ing_tag_valid, rrs_ing_tag_job, rrs_ing_tag_mask, rrs_ing_tag_dlv,
          rrs_ing_tag_sense, rrs_ing_tag_code, rrs_ing_tag_pair, item.job, item.mask,
          last.dlv, item.sense, item.code, item.pair));
    end
  endfunction

  // A completion request: compare with the script, or check the invariants of the random case
  function automatic void s_take_completion();
    int job;
    int cw;
    int want_reads;
    record_t want;
    job = int'(rrs_reg_cpl_job);
    cw = int'(rrs_reg_cpl_cw);
    s_completions++;
    if (!s_pending[job][cw]) begin
      fail_check($sformatf("completion for job %0d codeword %0d not pending", job, cw));
      return;
    end
    if (script_random) begin
      want_reads = s_job_write[job] ? 1 : reads_count[job][cw];
      if (int'(rrs_reg_cpl_reads) != want_reads) begin
        fail_check($sformatf("job %0d cw %0d: READS %0d, %0d requests included it", job, cw,
                             rrs_reg_cpl_reads, want_reads));
      end
      if (s_job_write[job] && (rrs_reg_cpl_code != TKN_CODE_NONE ||
                               (rrs_reg_cpl_status != TKN_ST_CLEAN &&
                                rrs_reg_cpl_status != TKN_ST_UNCORR))) begin
        fail_check($sformatf("write job %0d cw %0d: status %0d code %h", job, cw,
                             rrs_reg_cpl_status, rrs_reg_cpl_code));
      end
    end else if (!s_exp_valid[job][cw]) begin
      fail_check($sformatf("completion for job %0d codeword %0d not in the script", job, cw));
    end else begin
      want = s_exp[job][cw];
      if (rrs_reg_cpl_status != want.status || rrs_reg_cpl_flags != want.flags ||
          rrs_reg_cpl_decoder != want.decoder || rrs_reg_cpl_corr != want.corr ||
          rrs_reg_cpl_iters != want.iters || rrs_reg_cpl_reads != want.reads ||
          rrs_reg_cpl_code != want.code || rrs_reg_cpl_offsets != want.offsets) begin
        fail_check($sformatf(
            "job %0d cw %0d: got status %0d flags %b decoder %0d corr %0d iters %0d reads %0d code %0d offsets %h, expected %0d %b %0d %0d %0d %0d %0d %h",
            job, cw, rrs_reg_cpl_status, rrs_reg_cpl_flags, rrs_reg_cpl_decoder,
            rrs_reg_cpl_corr, rrs_reg_cpl_iters, rrs_reg_cpl_reads, rrs_reg_cpl_code,
            rrs_reg_cpl_offsets, want.status, want.flags, want.decoder, want.corr, want.iters,
            want.reads, want.code, want.offsets));
      end
      s_exp_valid[job][cw] = 1'b0;
    end
    s_pending[job][cw] = 1'b0;
    if (s_pending[job] == '0) s_done++;
  endfunction

  // A tracking update: it must be one the script expects
  function automatic void s_take_update();
    int found = -1;
    s_updates++;
    if (script_random) return;
    foreach (exp_updates[index]) begin
      if (found < 0 && exp_updates[index].die == int'(rrs_rlt_up_die) &&
          exp_updates[index].row == rrs_rlt_up_row && exp_updates[index].code == int'(rrs_rlt_up_code)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail_check($sformatf("unexpected tracking update die %0d row %h code %0d", rrs_rlt_up_die,
                           rrs_rlt_up_row, rrs_rlt_up_code));
    end else begin
      exp_updates.delete(found);
    end
  endfunction

  // Scripted step: sample this cycle's handshakes, update the environment, drive the next cycle
  task automatic script_step();
    bit job_fire;
    bit req_fire;
    bit rsp_fire;
    bit res_fire;
    bit cpl_fire;
    bit lu_fire;
    bit up_fire;
    bit enc_fire;
    bit conv_fire;
    bit sws_fire;
    bit marked;
    int job;
    int cw;
    int tag;
    int busy_now;
    chan_t head;
    step_t item;
    sjob_t next;
    sout_t result;
    soft_res_t soft_value;
    logic [TKN_MASK_W-1:0] deliverable;
    job_fire = reg_rrs_job_valid && rrs_reg_job_ready;
    req_fire = m_req_valid && m_req_ready;
    rsp_fire = s_rsp_valid && s_rsp_ready;
    res_fire = out_rrs_res_valid && rrs_out_res_ready;
    cpl_fire = rrs_reg_cpl_valid && reg_rrs_cpl_ready;
    lu_fire = rrs_rlt_lu_valid && rlt_rrs_lu_ready;
    up_fire = rrs_rlt_up_valid && rlt_rrs_up_ready;
    enc_fire = rrs_enc_valid && enc_rrs_ready;
    conv_fire = rrs_sfb_conv_valid && sfb_rrs_conv_ready;
    sws_fire = rrs_cbm_sws_valid && cbm_rrs_sws_ready;

    tag = int'(s_rsp_tag);
    s_check_lookup();
    sent_pulses += int'(rrs_read_sent);
    fail_pulses += int'(rrs_read_fail);
    busy_now = int'(rrs_reg_rctx_busy);
    if (busy_now > max_ctx_busy) max_ctx_busy = busy_now;

    // Handshakes of this cycle
    if (ing_rrs_dlv_valid) s_tag_dlv[int'(ing_rrs_dlv_tag)][ing_rrs_dlv_cw] = 1'b1;
    if (rsp_fire && tag_step[tag] >= 0 && steps[tag_step[tag]].commit) begin
      s_commit_entry();
      if (steps[tag_step[tag]].commit_gap > 0) commit_again_wait = steps[tag_step[tag]].commit_gap;
    end else if (commit_again_wait == 0) begin
      s_commit_entry();
      commit_again_wait = -1;
    end else if (commit_again_wait > 0) begin
      commit_again_wait--;
    end
    if (rsp_fire && tag_step[tag] >= 0 && steps[tag_step[tag]].levels_write) begin
      reg_page_levels = steps[tag_step[tag]].levels_value;
    end
    scan_commit_step();
    if (rsp_fire && tag_step[tag] >= 0 && steps[tag_step[tag]].split_delay >= 0) begin
      split_armed = 1'b1;
      split_wait = steps[tag_step[tag]].split_delay;
      split_next = steps[tag_step[tag]].split_value;
    end
    if (rsp_fire) begin
      if (chan.size() == 0 || chan[0].tag != int'(s_rsp_tag)) begin
        fail_check($sformatf("response for tag %0d accepted out of turn", s_rsp_tag));
      end else begin
        // Let ingest start and end a delivered soft read only after its response
        // Every third one waits in ingest for 20 more cycles, as behind a hard
        // codeword that waits for its slot, with the busy flag up
        if (steps[chan[0].step].sense == TKN_SENSE_SOFT && !s_rsp_fail) begin
          ing_start_wait = pick(0, 3);
          ing_soft_reads++;
          if (ing_soft_reads % 3 == 0) ing_start_wait += 20;
        end
        void'(chan.pop_front());
      end
      s_tag_open[tag] = 1'b0;
      fail_responses += int'(s_rsp_fail);
      rsp_driving = 1'b0;
    end
    if (req_fire) begin
      requests_sent += int'(m_req_op == TKN_REQ_OP_READ);
      s_take_request();
    end
    if (job_fire) begin
      job = int'(reg_rrs_job_id);
      s_pending[job] = reg_rrs_job_mask;
      s_admitted++;
      for (int index = 0; index < TKN_CWS; index++) reads_count[job][index] = 0;
    end
    if (res_fire) begin
      if (out_rrs_res_soft) begin
        soft_value = soft_results[int'(out_rrs_res_job)][out_rrs_res_cw];
        if (out_rrs_res_kind == TKN_RES_WRITTEN) begin
          rbs.push_back('{corr: soft_value.corr, missing: soft_value.missing, wait_cycles: pick(2, 12)});
        end else begin
          sws_busy = 1'b0;
        end
      end
    end
    if (cpl_fire) s_take_completion();
    if (lu_fire) begin
      job = int'(rrs_rlt_lu_row[TKN_JOB_W-1:0]);
      lookups[job]++;
      if (rrs_rlt_lu_die != table_die[job] || rrs_rlt_lu_row != table_row[job]) begin
        fail_check($sformatf("lookup die %0d row %h for job %0d", rrs_rlt_lu_die, rrs_rlt_lu_row, job));
      end
      if (script_random) begin
        lu_resps.push_back('{hit: chance(50), code: chance(90) ? pick(0, 17) : 40,
                             wait_cycles: pick(0, 3)});
      end else begin
        lu_resps.push_back('{hit: rlt_hit[job], code: rlt_code[job], wait_cycles: pick(0, 3)});
      end
    end
    if (up_fire) s_take_update();
    if (enc_fire) begin
      job = int'(rrs_enc_job);
      if (!prog_sent[job] || int'(rrs_enc_tag) != prog_tag[job] || rrs_enc_row != table_row[job]) begin
        fail_check($sformatf("encoder hand-off job %0d tag %0d row %h: program sent %0d tag %0d",
                             job, rrs_enc_tag, rrs_enc_row, prog_sent[job], prog_tag[job]));
      end
      enc_dones.push_back('{job: job, bad: wr_bad[job], wait_cycles: pick(10, 40)});
    end
    if (sws_fire) begin
      if (sws_busy) fail_check("soft working set granted twice");
      sws_busy = 1'b1;
      sws_job = int'(rrs_cbm_sws_job);
      sws_cw = int'(rrs_cbm_sws_cw);
      sws_code = rrs_cbm_sws_code;
    end
    if (rrs_cbm_sws_release) sws_busy = 1'b0;
    if (conv_fire) begin
      if (!sws_busy) fail_check("conversion without the working set");
      soft_value = soft_results[sws_job][sws_cw];
      if (script_random) begin
        soft_value.kind = (pick(0, 2) == 0) ? TKN_RES_WRITTEN : chance(70) ? TKN_RES_DEC_FAIL :
            TKN_RES_CRC_FAIL;
        soft_value.iters = pick(1, 20);
        soft_value.corr = pick(0, 300);
        soft_value.missing = chance(10);
        soft_value.bus_err = chance(5);
        soft_results[sws_job][sws_cw] = soft_value;
      end
      result.job = sws_job;
      result.cw = sws_cw;
      result.tag = 0;
      result.code = sws_code;
      result.out = outcome(soft_value.kind, 1'b1, soft_value.iters, 0, 0, 0);
      result.out.bus_err = soft_value.bus_err;
      result.is_soft = 1'b1;
      result.wait_cycles = pick(5, 30);
      souts.push_back(result);
    end

    // Admission
    if (!reg_rrs_job_valid || job_fire) begin
      reg_rrs_job_valid <= 1'b0;
      if (sjobs.size() != 0 && chance(p_job) && s_pending[sjobs[0].job] == '0) begin
        next = sjobs.pop_front();
        table_die[next.job] = TKN_DIE_W'(next.die);
        table_row[next.job] = job_row(next.job);
        table_ptype[next.job] = TKN_PTYPE_W'(next.ptype);
        table_mask[next.job] = next.mask;
        table_policy[next.job] = TKN_POLICY_W'(next.write ? 0 : next.policy);
        s_job_write[next.job] = next.write;
        s_job_policy[next.job] = next.policy;
        reg_rrs_job_valid <= 1'b1;
        reg_rrs_job_id <= TKN_JOB_W'(next.job);
        reg_rrs_job_write <= next.write;
        reg_rrs_job_die <= TKN_DIE_W'(next.die);
        reg_rrs_job_row <= job_row(next.job);
        reg_rrs_job_ptype <= TKN_PTYPE_W'(next.ptype);
        reg_rrs_job_mask <= next.mask;
        reg_rrs_job_policy <= TKN_POLICY_W'(next.write ? 0 : next.policy);
        reg_rrs_job_lut <= TKN_LUT_W'(next.lut);
      end
    end

    // Channel: reads are answered in request order, marks first, then the response
    ing_rrs_dlv_valid <= 1'b0;
    if (chan.size() != 0 && !hold_channel && !rsp_driving) begin
      head = chan[0];
      item = steps[head.step];
      deliverable = (item.fail || item.op == TKN_REQ_OP_PROGRAM) ? '0 : (item.deliver & item.mask);
      if (head.wait_cycles > 0) begin
        head.wait_cycles--;
      end else if (head.phase == 0) begin
        marked = 1'b0;
        for (cw = head.next_cw; cw < TKN_CWS && !marked; cw++) begin
          if (deliverable[cw]) begin
            ing_rrs_dlv_valid <= 1'b1;
            ing_rrs_dlv_tag <= TKN_TAG_W'(head.tag);
            ing_rrs_dlv_cw <= TKN_CW_W'(cw);
            if (item.sense == TKN_SENSE_HARD) begin
              souts.push_back('{job: item.job, cw: cw, tag: head.tag, code: item.code,
                                out: item.out[cw], is_soft: 1'b0,
                                wait_cycles: pick(0, 4 * s_gap) + item.out_wait});
            end
            head.next_cw = cw + 1;
            marked = 1'b1;
          end
        end
        if (!marked) head.phase = 1;
        head.wait_cycles = pick(0, s_gap);
      end else if (item.op != TKN_REQ_OP_PROGRAM || wr_rsp_first[item.job] || enc_done[item.job]) begin
        s_rsp_valid <= 1'b1;
        s_rsp_tag <= TKN_TAG_W'(head.tag);
        s_rsp_fail <= item.fail;
        rsp_driving = 1'b1;
      end
      chan[0] = head;
    end
    if (rsp_fire && !rsp_driving) s_rsp_valid <= 1'b0;

    // Outcomes from the output unit
    foreach (souts[index]) begin
      if (souts[index].wait_cycles > 0) souts[index].wait_cycles--;
    end
    if (!out_rrs_res_valid || res_fire) begin
      out_rrs_res_valid <= 1'b0;
      out_rrs_res_soft <= 1'b0;
      if (souts.size() != 0 && souts[0].wait_cycles == 0 && chance(s_p_res)) begin
        result = souts.pop_front();
        out_rrs_res_valid <= 1'b1;
        out_rrs_res_soft <= result.is_soft;
        out_rrs_res_kind <= result.out.kind;
        out_rrs_res_job <= TKN_JOB_W'(result.job);
        out_rrs_res_cw <= TKN_CW_W'(result.cw);
        out_rrs_res_tag <= TKN_TAG_W'(result.tag);
        out_rrs_res_code <= result.code;
        out_rrs_res_decoded <= result.out.decoded;
        out_rrs_res_iters <= TKN_ITER_W'(result.out.iters);
        out_rrs_res_corr <= TKN_CORR_W'(result.out.corr);
        out_rrs_res_bus_err <= result.out.bus_err;
        out_rrs_res_weight <= TKN_WEIGHT_W'(result.out.weight);
        out_rrs_res_ones <= TKN_ONES_W'(result.out.ones);
      end
    end

    // Tracking lookups answered in order
    rlt_rrs_lu_resp <= 1'b0;
    foreach (lu_resps[index]) begin
      if (lu_resps[index].wait_cycles > 0) lu_resps[index].wait_cycles--;
    end
    if (lu_resps.size() != 0 && lu_resps[0].wait_cycles == 0) begin
      rlt_rrs_lu_resp <= 1'b1;
      rlt_rrs_lu_hit <= lu_resps[0].hit;
      rlt_rrs_lu_code <= TKN_RLT_CODE_W'(lu_resps[0].code);
      void'(lu_resps.pop_front());
    end

    // Encoder: the page ends some cycles after the hand-off
    enc_rrs_done_valid <= 1'b0;
    foreach (enc_dones[index]) begin
      if (enc_dones[index].wait_cycles > 0) enc_dones[index].wait_cycles--;
    end
    if (enc_dones.size() != 0 && enc_dones[0].wait_cycles == 0) begin
      enc_rrs_done_valid <= 1'b1;
      enc_rrs_done_job <= TKN_JOB_W'(enc_dones[0].job);
      enc_rrs_done_bad <= enc_dones[0].bad;
      enc_done[enc_dones[0].job] = 1'b1;
      void'(enc_dones.pop_front());
    end

    // Ingest start and end of the last soft read
    ing_sfb_start <= 1'b0;
    ing_sfb_end <= 1'b0;
    if (ing_start_wait > 0) begin
      ing_start_wait--;
    end else if (ing_start_wait == 0) begin
      ing_sfb_start <= 1'b1;
      ing_start_wait = -1;
      ing_end_wait = pick(1, 5);
    end else if (ing_end_wait > 0) begin
      ing_end_wait--;
    end else if (ing_end_wait == 0) begin
      ing_sfb_end <= 1'b1;
      ing_end_wait = -1;
    end
    ing_rrs_soft_busy <= ing_start_wait >= 0 || ing_end_wait >= 0;

    // Read-back of the bins after a written soft decode
    sfb_rrs_rb_valid <= 1'b0;
    foreach (rbs[index]) begin
      if (rbs[index].wait_cycles > 0) rbs[index].wait_cycles--;
    end
    if (rbs.size() != 0 && rbs[0].wait_cycles == 0) begin
      sfb_rrs_rb_valid <= 1'b1;
      sfb_rrs_rb_corr <= rbs[0].missing ? '0 : TKN_CORR_W'(rbs[0].corr);
      sfb_rrs_rb_missing <= rbs[0].missing;
      sws_busy = 1'b0;
      void'(rbs.pop_front());
    end

    // Ready signals and the next lookup
    m_req_ready <= chance(s_p_req_ready);
    reg_rrs_cpl_ready <= chance(s_p_cpl_ready);
    rlt_rrs_lu_ready <= chance(s_p_side_ready);
    rlt_rrs_up_ready <= chance(s_p_side_ready);
    enc_rrs_ready <= chance(s_p_side_ready);
    cbm_rrs_sws_ready <= !sws_busy && chance(s_p_side_ready);
    sfb_rrs_conv_ready <= chance(s_p_side_ready);
    ing_rrs_tag <= s_lookup_choice();
  endtask

  function automatic logic [TKN_TAG_W-1:0] s_lookup_choice();
    int open_tags[$];
    for (int tag = 0; tag < TB_TAGS; tag++) if (s_tag_open[tag]) open_tags.push_back(tag);
    if (open_tags.size() != 0 && chance(70)) return TKN_TAG_W'(open_tags[pick(0, open_tags.size() - 1)]);
    return random_tag();
  endfunction

  // Scripted case control
  task automatic script_begin(input string name, input int seed);
    begin_case(name, seed);
    script_mode = 1'b1;
    script_random = 1'b0;
    hold_channel = 1'b0;
    s_p_req_ready = 70;
    s_p_cpl_ready = 70;
    s_p_res = 60;
    s_p_side_ready = 70;
    s_gap = 6;
    s_p_fail = 0;
    s_p_undeliver = 0;
    p_job = 100;
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    script_clear();
    registers_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // Wait for every scripted job to complete, then check that nothing is left over
  task automatic script_finish(input int budget);
    int waited = 0;
    while ((sjobs.size() != 0 || s_done != s_admitted || reg_rrs_job_valid) && waited < budget) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= budget) begin
      fail_check($sformatf("timeout: %0d of %0d jobs done, %0d waiting, %0d open reads, %0d contexts busy",
                           s_done, s_admitted, sjobs.size(), chan.size(), rrs_reg_rctx_busy));
      foreach (steps[index]) begin
        if (!steps[index].used) begin
          fail_check($sformatf("step %0d (job %0d sense %0d mask %h offsets %h) never requested",
                               index, steps[index].job, steps[index].sense, steps[index].mask,
                               steps[index].offsets));
          break;
        end
      end
    end
    repeat (40) @(negedge clk);
    foreach (steps[index]) begin
      if (!steps[index].used) begin
        fail_check($sformatf("step %0d of job %0d (sense %0d mask %h offsets %h) never requested",
                             index, steps[index].job, steps[index].sense, steps[index].mask,
                             steps[index].offsets));
      end
    end
    for (int job = 0; job < TB_JOBS; job++) begin
      for (int cw = 0; cw < TKN_CWS; cw++) begin
        if (s_exp_valid[job][cw]) fail_check($sformatf("job %0d cw %0d never completed", job, cw));
      end
      if (!script_random && lookups[job] != exp_lookups[job]) begin
        fail_check($sformatf("job %0d: %0d tracking lookups, expected %0d", job, lookups[job],
                             exp_lookups[job]));
      end
    end
    foreach (exp_updates[index]) begin
      fail_check($sformatf("tracking update die %0d row %h code %0d never sent",
                           exp_updates[index].die, exp_updates[index].row,
                           exp_updates[index].code));
    end
    if (chan.size() != 0) fail_check($sformatf("%0d reads still open", chan.size()));
    if (rrs_reg_busy) fail_check("busy after the last completion");
    if (rrs_reg_rctx_busy != 4'd0) fail_check("recovery contexts busy after the last completion");
    if (sent_pulses != requests_sent) begin
      fail_check($sformatf("%0d read-sent pulses for %0d read requests", sent_pulses, requests_sent));
    end
    if (fail_pulses != fail_responses) begin
      fail_check($sformatf("%0d read-fail pulses for %0d FAIL responses", fail_pulses,
                           fail_responses));
    end
  endtask

  function automatic string script_stats();
    return $sformatf("%0d jobs, %0d requests, %0d soft reads, %0d completions, %0d updates, max %0d contexts",
                     s_admitted, s_requests, s_soft_reads, s_completions, s_updates, max_ctx_busy);
  endfunction

  task automatic script_end();
    end_case(script_stats());
    script_mode = 1'b0;
  endtask

  function automatic logic [TKN_FL_W-1:0] flag(input int index);
    return TKN_FL_W'(1 << index);
  endfunction

  // Ladder: every codeword clean or corrected on its first read; the context is released
  task automatic case_ladder_first();
    int first;
    script_begin("ladder_first", 21);
    add_job(1, 3, 2, 8'h0F, TKN_POL_AUTO, 0);
    first = hard_read(1, 8'h0F, '0, TKN_CODE_DEFAULT);
    set_out(first, 0, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 9000));
    set_out(first, 1, outcome(TKN_RES_WRITTEN, 1'b1, 2, 7, 40, 9000));
    set_out(first, 2, outcome(TKN_RES_ERASED, 1'b0, 0, 0, 900, 18500));
    set_out(first, 3, outcome(TKN_RES_WRITTEN, 1'b1, 1, 3, 10, 9000));
    expect_record(1, 0, TKN_ST_CLEAN, '0, TKN_DEC_NONE, 0, 0, 1, TKN_CODE_DEFAULT, '0);
    expect_record(1, 1, TKN_ST_CORRECTED, '0, TKN_DEC_BF, 7, 2, 1, TKN_CODE_DEFAULT, '0);
    expect_record(1, 2, TKN_ST_ERASED, '0, TKN_DEC_NONE, 0, 0, 1, TKN_CODE_DEFAULT, '0);
    expect_record(1, 3, TKN_ST_CORRECTED, '0, TKN_DEC_BF, 3, 1, 1, TKN_CODE_DEFAULT, '0);
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: tracking hit recovers on the tracking read (retry entry 0 without the cache)
  task automatic case_ladder_track();
    int first;
    int second;
    logic [TKN_OFFSETS_W-1:0] set;
    script_begin("ladder_track", 22);
    add_job(3, 2, 1, 8'h03, TKN_POL_AUTO, 1);
    first = hard_read(3, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(first, 0, dec_fail(50, 9000));
    set_out(first, 1, outcome(TKN_RES_WRITTEN, 1'b1, 2, 5, 30, 9000));
    expect_record(3, 1, TKN_ST_CORRECTED, '0, TKN_DEC_BF, 5, 2, 1, TKN_CODE_DEFAULT, '0);
    if (TB_RLT != 0) begin
      rlt_hit[3] = 1'b1;
      rlt_code[3] = 5;
      exp_lookups[3] = 1;
      set = retry_set(5, 1);
      second = hard_read(3, 8'h01, set, 8'd5);
      expect_update(3, 5);
      expect_record(3, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 40, 3, 2, 8'd5, set);
    end else begin
      set = retry_set(0, 1);
      second = hard_read(3, 8'h01, set, 8'd0);
      expect_record(3, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 40, 3, 2, 8'd0, set);
    end
    set_out(second, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 40, 20, 9000));
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: a stale tracking entry; the retry walk skips the entry it names
  task automatic case_ladder_stale_track();
    int job;
    int index;
    script_begin("ladder_stale_track", 23);
    job = script_job(4);
    add_job(job, 1, 0, 8'h01, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(400, 9000));
    if (TB_RLT != 0) begin
      rlt_hit[job] = 1'b1;
      rlt_code[job] = 2;
      exp_lookups[job] = 1;
      index = hard_read(job, 8'h01, retry_set(2, 0), 8'd2);
      set_out(index, 0, dec_fail(380, 9000));
    end
    index = hard_read(job, 8'h01, retry_set(0, 0), 8'd0);
    set_out(index, 0, dec_fail(390, 9000));
    index = hard_read(job, 8'h01, retry_set(1, 0), 8'd1);
    set_out(index, 0, outcome(TKN_RES_CRC_FAIL, 1'b1, 5, 0, 300, 9000));
    if (TB_RLT == 0) begin
      index = hard_read(job, 8'h01, retry_set(2, 0), 8'd2);
      set_out(index, 0, dec_fail(380, 9000));
    end
    index = hard_read(job, 8'h01, retry_set(3, 0), 8'd3);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 4, 12, 200, 9000));
    expect_update(job, 3);
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 12, 4, 5, 8'd3, retry_set(3, 0));
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Valley search on an upper page: two retries, two levels of two probes, the final read.
  // The final read of codeword 2 fails when soft_after is set.
  task automatic valley_script(input int job, input bit soft_after);
    int index;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    logic [TKN_OFFSETS_W-1:0] centre;
    reg_rr_split = 32'h00040202;
    add_job(job, 5, 2, 8'h06, TKN_POL_AUTO, 5);
    index = hard_read(job, 8'h06, '0, TKN_CODE_DEFAULT);
    set_out(index, 1, dec_fail(300, 9300));
    set_out(index, 2, dec_fail(500, 8000));
    index = hard_read(job, 8'h06, retry_set(0, 2), 8'd0);
    set_out(index, 1, dec_fail(200, 9250));
    set_out(index, 2, dec_fail(450, 8000));
    index = hard_read(job, 8'h06, retry_set(1, 2), 8'd1);
    set_out(index, 1, dec_fail(250, 9280));
    set_out(index, 2, dec_fail(480, 8000));

    // Pilot codeword 1, base retry entry 0 (weight 200, ones 9250)
    base = retry_set(0, 2);
    index = hard_read(job, 8'h06, with_level(base, 3, -6), TKN_CODE_LEARNED);
    set_out(index, 1, dec_fail(260, 9400));
    index = hard_read(job, 8'h06, with_level(base, 3, 2), TKN_CODE_LEARNED);
    set_out(index, 1, dec_fail(260, 9240));
    index = hard_read(job, 8'h06, with_level(base, 7, -6), TKN_CODE_LEARNED);
    set_out(index, 1, dec_fail(260, 9240));
    index = hard_read(job, 8'h06, with_level(base, 7, 2), TKN_CODE_LEARNED);
    set_out(index, 1, dec_fail(260, 9400));

    // Level 3: smallest difference 10 on [-2, +2], so 0; level 7: 10 on [-6, -2], so -4
    valley = with_level(with_level(base, 3, 0), 7, -4);
    index = hard_read(job, 8'h06, valley, TKN_CODE_LEARNED);
    set_out(index, 1, outcome(TKN_RES_WRITTEN, 1'b1, 2, 9, 150, 9260));
    expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 9, 2, 8, TKN_CODE_LEARNED, valley);
    expect_update(job, 16);
    if (!soft_after) begin
      set_out(index, 2, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 8000));
      expect_record(job, 2, TKN_ST_RECOVERED, '0, TKN_DEC_NONE, 0, 0, 8, TKN_CODE_LEARNED, valley);
    end else if (TB_SOFT != 0) begin
      set_out(index, 2, outcome(TKN_RES_DEC_FAIL, 1'b1, 8, 0, 100, 8000));
      centre = valley;
      soft_reads(job, 2, 2, centre, TKN_CODE_LEARNED, 7, -1);
      soft_results[job][2] = '{kind: TKN_RES_WRITTEN, iters: 6, corr: 21, missing: 0, bus_err: 0};
      expect_record(job, 2, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 21, 6, 15, TKN_CODE_LEARNED, centre);
    end else begin
      set_out(index, 2, outcome(TKN_RES_DEC_FAIL, 1'b1, 8, 0, 100, 8000));
      expect_record(job, 2, TKN_ST_UNCORR, '0, TKN_DEC_BF, 0, 8, 8, TKN_CODE_NONE, '0);
    end
  endtask

  task automatic case_ladder_valley();
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_valley", 24);
    valley_script(script_job(6), 1'b0);
    script_finish(CASE_CYCLES);
    valley = with_level(with_level(retry_set(0, 2), 3, 0), 7, -4);
    if (rrs_reg_learned[5*TKN_OFFSETS_W+:TKN_OFFSETS_W] != valley) begin
      fail_check($sformatf("learned set of die 5 is %h, expected %h",
                           rrs_reg_learned[5*TKN_OFFSETS_W+:TKN_OFFSETS_W], valley));
    end
    script_end();
  endtask

  task automatic case_ladder_soft();
    script_begin("ladder_soft", 25);
    valley_script(script_job(7), 1'b1);
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: a retry read FAILs twice and moves the ladder on to valley search;
  // the soft sequence's centre read FAILs too
  task automatic case_ladder_fail_twice();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_fail_twice", 26);
    job = script_job(9);
    reg_rr_split = 32'h00040203;
    add_job(job, 0, 3, 8'h01, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(120, 9000));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(0, 3), 8'd0, 1'b1, 8'h00));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(0, 3), 8'd0, 1'b1, 8'h00));
    index = hard_read(job, 8'h01, with_level('0, 4, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(130, 9100));
    index = hard_read(job, 8'h01, with_level('0, 4, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(110, 8990));
    valley = with_level('0, 4, 2);
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(90, 9000));
    if (TB_SOFT != 0) begin
      soft_reads(job, 0, 3, valley, TKN_CODE_LEARNED, 1, 0);
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_BF, 0, 8, 7,
                    TKN_CODE_NONE, '0);
    end else begin
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_BF, 0, 8, 6,
                    TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    if (rrs_reg_learned[0+:TKN_OFFSETS_W] != valley) begin
      fail_check($sformatf("learned set of die 0 is %h, expected %h", rrs_reg_learned[0+:TKN_OFFSETS_W],
                           valley));
    end
    script_end();
  endtask

  // Ladder: the retry walk stops while valley search still has room (P = 4 on
  // three levels, 13 reads), valley search takes the pilot to 1 + 16 hard reads
  // with a probe that FAILs and is not repeated, and the soft sequence to 24
  task automatic case_ladder_caps();
    int job;
    int index;
    int entries;
    int levels[3];
    int probe_value;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_caps", 27);
    job = script_job(12);
    reg_rr_split = 32'h0104040F;
    add_job(job, 3, 1, 8'h01, TKN_POL_AUTO, 6);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(500, 9000));
    entries = 3;
    if (TB_RLT != 0) begin
      rlt_hit[job] = 1'b1;
      rlt_code[job] = 17;
      exp_lookups[job] = 1;
      index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
      set_out(index, 0, dec_fail(490, 9000));
      entries = 2;
    end
    for (int entry = 0; entry < entries; entry++) begin
      index = hard_read(job, 8'h01, retry_set(entry, 1), 8'(entry));
      set_out(index, 0, dec_fail((entry == 1) ? 100 : 300 + entry, 9000));
    end

    // Base retry entry 1 (+2 on levels 2, 4 and 6). Equal ones counts give every
    // level its lowest interval, [-6, -2], so -4; the FAILed point of level 6
    // only makes its upper interval the largest.
    base = retry_set(1, 1);
    valley = base;
    levels = '{2, 4, 6};
    foreach (levels[level]) begin
      for (int m = -2; m <= 2; m++) begin
        if (m == 0) continue;
        probe_value = 2 + 4 * m;
        if (level == 2 && m == 2) begin
          void'(add_step(job, TKN_SENSE_HARD, 8'h01, with_level(base, levels[level], probe_value),
                         TKN_CODE_LEARNED, 1'b1, 8'h00));
        end else begin
          index = hard_read(job, 8'h01, with_level(base, levels[level], probe_value), TKN_CODE_LEARNED);
          set_out(index, 0, dec_fail(300, 9000));
        end
      end
      valley = with_level(valley, levels[level], -4);
    end
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(200, 9000));
    if (TB_SOFT != 0) begin
      soft_reads(job, 0, 1, valley, TKN_CODE_LEARNED, 7, -1);
      soft_results[job][0] = '{kind: TKN_RES_DEC_FAIL, iters: 20, corr: 0, missing: 0, bus_err: 0};
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_LSD, 0, 20, 24,
                    TKN_CODE_NONE, '0);
    end else begin
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_BF, 0, 8, 17,
                    TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    if (rrs_reg_learned[3*TKN_OFFSETS_W+:TKN_OFFSETS_W] != valley) begin
      fail_check($sformatf("learned set of die 3 is %h, expected %h",
                           rrs_reg_learned[3*TKN_OFFSETS_W+:TKN_OFFSETS_W], valley));
    end
    script_end();
  endtask

  // Ladder: two pages of one die in valley search at once, with different results
  task automatic case_ladder_two_pages();
    int first_job;
    int second_job;
    int index;
    logic [TKN_OFFSETS_W-1:0] first_valley;
    logic [TKN_OFFSETS_W-1:0] second_valley;
    logic [TKN_OFFSETS_W-1:0] learned;
    script_begin("ladder_two_pages", 28);
    first_job = script_job(10);
    second_job = script_job(11);
    reg_rr_split = 32'h00040200;
    s_gap = 20;
    add_job(first_job, 4, 0, 8'h01, TKN_POL_AUTO, 0);
    add_job(second_job, 4, 0, 8'h01, TKN_POL_AUTO, 0);
    index = hard_read(first_job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    index = hard_read(first_job, 8'h01, with_level('0, 1, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9500));
    index = hard_read(first_job, 8'h01, with_level('0, 1, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9010));
    index = hard_read(first_job, 8'h01, with_level('0, 5, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9005));
    index = hard_read(first_job, 8'h01, with_level('0, 5, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9500));
    first_valley = with_level(with_level('0, 1, 2), 5, -2);
    index = hard_read(first_job, 8'h01, first_valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 11, 80, 9000));
    expect_record(first_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 11, 3, 6, TKN_CODE_LEARNED, first_valley);
    expect_update(first_job, 16);

    index = hard_read(second_job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 7000));
    index = hard_read(second_job, 8'h01, with_level('0, 1, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 7003));
    index = hard_read(second_job, 8'h01, with_level('0, 1, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 7100));
    index = hard_read(second_job, 8'h01, with_level('0, 5, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 7100));
    index = hard_read(second_job, 8'h01, with_level('0, 5, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 7001));
    second_valley = with_level(with_level('0, 1, -2), 5, 2);
    index = hard_read(second_job, 8'h01, second_valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 7000));
    expect_record(second_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_NONE, 0, 0, 6, TKN_CODE_LEARNED, second_valley);
    expect_update(second_job, 16);
    script_finish(CASE_CYCLES);
    learned = rrs_reg_learned[4*TKN_OFFSETS_W+:TKN_OFFSETS_W];
    if (learned != first_valley && learned != second_valley) begin
      fail_check($sformatf("learned set of die 4 is %h, neither valley result", learned));
    end
    if (max_ctx_busy < 2) fail_check("the two pages were never in recovery together");
    script_end();
  endtask

  // Soft policy: codewords 2 and 5 with two pairs and LUT 2, centred on the tracking entry
  task automatic case_ladder_soft_policy();
    int job;
    logic [TKN_OFFSETS_W-1:0] centre;
    logic [TKN_CODE_W-1:0] code;
    script_begin("ladder_soft_policy", 29);
    job = script_job(14);
    add_job(job, 6, 1, 8'h24, TKN_POL_SOFT2, 2);
    if (TB_SOFT == 0) begin
      expect_record(job, 2, TKN_ST_UNCORR, flag(TKN_FL_UNSUPPORTED), TKN_DEC_NONE, 0, 0, 0,
                    TKN_CODE_NONE, '0);
      expect_record(job, 5, TKN_ST_UNCORR, flag(TKN_FL_UNSUPPORTED), TKN_DEC_NONE, 0, 0, 0,
                    TKN_CODE_NONE, '0);
    end else begin
      if (TB_RLT != 0) begin
        rlt_hit[job] = 1'b1;
        rlt_code[job] = 4;
        exp_lookups[job] = 1;
        centre = retry_set(4, 1);
        code = 8'd4;
        expect_update(job, 4);
      end else begin
        centre = '0;
        code = TKN_CODE_DEFAULT;
      end
      soft_reads(job, 2, 1, centre, code, 5, -1);
      soft_reads(job, 5, 1, centre, code, 3, 2);
      soft_results[job][2] = '{kind: TKN_RES_WRITTEN, iters: 5, corr: 17, missing: 1, bus_err: 0};
      soft_results[job][5] = '{kind: TKN_RES_DEC_FAIL, iters: 20, corr: 0, missing: 0, bus_err: 0};
      expect_record(job, 2, TKN_ST_RECOVERED, flag(TKN_FL_STATS_MISSING), TKN_DEC_LSD, 0, 5, 5,
                    code, centre);
      expect_record(job, 5, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_LSD, 0, 20, 3,
                    TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Write jobs: program OK with a misframed sector, program FAIL answered before the page ends
  task automatic case_ladder_write();
    int first_job;
    int second_job;
    script_begin("ladder_write", 30);
    first_job = script_job(20);
    second_job = script_job(21);
    add_job(first_job, 7, 2, 8'hFF, POL_WRITE, 0);
    add_job(second_job, 7, 0, 8'hFF, POL_WRITE, 0);
    void'(add_step(first_job, TKN_SENSE_PROGRAM, 8'hFF, '0, TKN_CODE_NONE, 1'b0, 8'h00));
    void'(add_step(second_job, TKN_SENSE_PROGRAM, 8'hFF, '0, TKN_CODE_NONE, 1'b1, 8'h00));
    wr_bad[first_job] = 8'h04;
    wr_bad[second_job] = 8'h81;
    wr_rsp_first[second_job] = 1'b1;
    for (int cw = 0; cw < TKN_CWS; cw++) begin
      expect_record(first_job, cw, (cw == 2) ? TKN_ST_UNCORR : TKN_ST_CLEAN,
                    (cw == 2) ? flag(TKN_FL_INVALID) : '0, TKN_DEC_NONE, 0, 0, 1, TKN_CODE_NONE, '0);
      expect_record(second_job, cw, TKN_ST_UNCORR,
                    flag(TKN_FL_READ_FAIL) | ((cw == 0 || cw == 7) ? flag(TKN_FL_INVALID) : '0),
                    TKN_DEC_NONE, 0, 0, 1, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: codewords not delivered intact on recovery reads are asked for once more
  task automatic case_ladder_undelivered();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] base;
    script_begin("ladder_undelivered", 31);
    job = script_job(15);
    reg_rr_split = 32'h00040202;
    add_job(job, 2, 3, 8'h03, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(200, 9000));
    set_out(index, 1, dec_fail(200, 9000));
    index = add_step(job, TKN_SENSE_HARD, 8'h03, retry_set(0, 3), 8'd0, 1'b0, 8'h01);
    set_out(index, 0, dec_fail(150, 9100));
    index = hard_read(job, 8'h02, retry_set(0, 3), 8'd0);
    set_out(index, 1, outcome(TKN_RES_WRITTEN, 1'b1, 2, 4, 70, 9000));
    expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 4, 2, 3, 8'd0, retry_set(0, 3));
    expect_update(job, 0);
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(1, 3), 8'd1, 1'b0, 8'h00));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(1, 3), 8'd1, 1'b0, 8'h00));
    base = retry_set(0, 3);
    index = hard_read(job, 8'h01, with_level(base, 4, -6), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9150));
    index = hard_read(job, 8'h01, with_level(base, 4, 2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9120));
    index = hard_read(job, 8'h01, with_level(base, 4, 0), TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 1, 2, 30, 9100));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 2, 1, 7, TKN_CODE_LEARNED,
                  with_level(base, 4, 0));
    expect_update(job, 16);
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: one failing page more than there are contexts, each read first without a
  // context; the last waits for one. Pages past the first-step entries (jobs less
  // contexts) wait for an entry before their first read.
  task automatic case_ladder_all_busy();
    int index;
    int waited;
    int entries;
    script_begin("ladder_all_busy", 32);
    hold_channel = 1'b1;
    for (int job = 0; job <= TB_CONTEXTS; job++) begin
      add_job(job, job % TKN_DIES, 3, 8'h01, TKN_POL_AUTO, 0);
      index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
      set_out(index, 0, dec_fail(100, 9000));
      if (TB_RLT != 0) begin
        rlt_hit[job] = 1'b1;
        rlt_code[job] = 0;
        exp_lookups[job] = 1;
      end
      index = hard_read(job, 8'h01, retry_set(0, 3), 8'd0);
      set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 50, 9000));
      expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 2, 8'd0, retry_set(0, 3));
      expect_update(job, 0);
    end
    waited = 0;
    while (s_admitted < TB_CONTEXTS + 1 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    repeat (200) @(negedge clk);
    if (rrs_reg_rctx_busy != 4'd0) fail_check($sformatf("%0d contexts busy before any outcome, expected 0", rrs_reg_rctx_busy));
    entries = TB_JOBS - TB_CONTEXTS;
    for (int job = 0; job <= TB_CONTEXTS; job++) begin
      if (job < entries && job_requests[job] != 1) begin
        fail_check($sformatf("first read of page %0d not sent", job));
      end else if (job >= entries && job_requests[job] != 0) begin
        fail_check($sformatf("first read of page %0d sent with all %0d first-step entries held", job, entries));
      end
    end
    hold_channel = 1'b0;
    script_finish(CASE_CYCLES);
    if (max_ctx_busy != TB_CONTEXTS) begin
      fail_check($sformatf("at most %0d contexts busy, expected %0d", max_ctx_busy, TB_CONTEXTS));
    end
    script_end();
  endtask

  // Ladder: a failing page whose recovery read ends late; its second read recovers
  function automatic void recovered_page(input int job, input int die, input int out_wait);
    int index;
    add_job(job, die, 3, 8'h01, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    if (TB_RLT != 0) begin
      rlt_hit[job] = 1'b1;
      rlt_code[job] = 0;
      exp_lookups[job] = 1;
    end
    index = hard_read(job, 8'h01, retry_set(0, 3), 8'd0);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 50, 9000));
    steps[index].out_wait = out_wait;
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 2, 8'd0, retry_set(0, 3));
    expect_update(job, 0);
  endfunction

  // Ladder: with every context busy, the other jobs in flight, one for each first-step
  // entry, all send their first reads
  task automatic case_ladder_first_entries();
    int waited;
    script_begin("ladder_first_entries", 153);
    for (int job = 0; job < TB_JOBS; job++) begin
      recovered_page(job, job % TKN_DIES, (job < TB_CONTEXTS) ? 4000 : 0);
    end
    waited = 0;
    while (s_admitted < TB_JOBS && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (1500) @(negedge clk);
    for (int job = 0; job < TB_JOBS; job++) begin
      if (job_requests[job] == 0) fail_check($sformatf("first read of job %0d not sent while contexts are busy", job));
    end
    if (int'(rrs_reg_rctx_busy) != TB_CONTEXTS) begin
      fail_check($sformatf("%0d contexts busy, expected %0d", rrs_reg_rctx_busy, TB_CONTEXTS));
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: a soft-policy job waiting for a context holds back no later first read
  task automatic case_ladder_soft_waits();
    int index;
    int waited;
    logic [TKN_OFFSETS_W-1:0] centre;
    logic [TKN_CODE_W-1:0] code;
    int soft_job;
    int hard_job;
    script_begin("ladder_soft_waits", 154);
    soft_job = TB_CONTEXTS;
    hard_job = TB_CONTEXTS + 1;
    for (int job = 0; job < TB_CONTEXTS; job++) recovered_page(job, job, 3000);
    index = hard_read(hard_job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 9000));
    expect_record(hard_job, 0, TKN_ST_CLEAN, '0, TKN_DEC_NONE, 0, 0, 1, TKN_CODE_DEFAULT, '0);
    if (TB_SOFT == 0) begin
      expect_record(soft_job, 0, TKN_ST_UNCORR, flag(TKN_FL_UNSUPPORTED), TKN_DEC_NONE, 0, 0, 0,
                    TKN_CODE_NONE, '0);
    end else begin
      if (TB_RLT != 0) begin
        rlt_hit[soft_job] = 1'b1;
        rlt_code[soft_job] = 4;
        exp_lookups[soft_job] = 1;
        centre = retry_set(4, 1);
        code = 8'd4;
      end else begin
        centre = '0;
        code = TKN_CODE_DEFAULT;
      end
      soft_reads(soft_job, 0, 1, centre, code, 7, -1);
      soft_results[soft_job][0] = '{kind: TKN_RES_WRITTEN, iters: 5, corr: 17, missing: 1, bus_err: 0};
      expect_record(soft_job, 0, TKN_ST_RECOVERED, flag(TKN_FL_STATS_MISSING), TKN_DEC_LSD, 0, 5, 7,
                    code, centre);
    end
    waited = 0;
    while (int'(rrs_reg_rctx_busy) != TB_CONTEXTS && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (int'(rrs_reg_rctx_busy) != TB_CONTEXTS) fail_check("the recovering pages never held every context");
    add_job(soft_job, 0, 1, 8'h01, TKN_POL_SOFT3, 2);
    add_job(hard_job, 1, 3, 8'h01, TKN_POL_AUTO, 0);

    // Expect the update after add_job, which sets the die it carries
    if (TB_SOFT != 0) expect_update(soft_job, 4);
    repeat (400) @(negedge clk);
    if (job_requests[hard_job] != 1) fail_check("the first read behind a waiting soft job was not sent");
    if (int'(rrs_reg_rctx_busy) != TB_CONTEXTS) fail_check("a context was freed before the check");
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Ladder: a page still in its first step holds back no later page whose first step failed
  task automatic case_ladder_first_order();
    int index;
    int repeat_read;
    int second;
    int waited;
    script_begin("ladder_first_order", 155);
    add_job(0, 0, 3, 8'h01, TKN_POL_AUTO, 0);
    void'(add_step(0, TKN_SENSE_HARD, 8'h01, '0, TKN_CODE_DEFAULT, 1'b1, 8'h00));
    repeat_read = hard_read(0, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(repeat_read, 0, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 9000));
    expect_record(0, 0, TKN_ST_CLEAN, '0, TKN_DEC_NONE, 0, 0, 2, TKN_CODE_DEFAULT, '0);
    add_job(1, 1, 3, 8'h01, TKN_POL_AUTO, 0);
    index = hard_read(1, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    if (TB_RLT != 0) begin
      rlt_hit[1] = 1'b1;
      rlt_code[1] = 0;
      exp_lookups[1] = 1;
    end
    second = hard_read(1, 8'h01, retry_set(0, 3), 8'd0);
    set_out(second, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 50, 9000));
    expect_record(1, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 2, 8'd0, retry_set(0, 3));
    expect_update(1, 0);

    // Keep the older page's repeat unanswered while the later page ends its first step
    waited = 0;
    while (!steps[repeat_read].used && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    foreach (chan[slot]) begin
      if (chan[slot].step == repeat_read) chan[slot].wait_cycles = 1000;
    end
    repeat (500) @(negedge clk);
    if (!steps[second].used) fail_check("the failing page waited for an older page in its first step");
    if (rrs_reg_rctx_busy != 4'd1) fail_check($sformatf("%0d contexts busy, expected 1", rrs_reg_rctx_busy));
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Retry-table commit in the middle of the walk: the next retry read uses the new table
  task automatic case_ladder_commit();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_commit", 33);
    job = script_job(16);
    reg_rr_split = 32'h00040202;
    add_job(job, 1, 3, 8'h01, TKN_POL_AUTO, 3);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = hard_read(job, 8'h01, retry_set(0, 3), 8'd0);
    set_out(index, 0, dec_fail(100, 9100));
    steps[index].commit = 1'b1;
    commit_entry = 1;
    commit_value = uniform_set(10);
    index = hard_read(job, 8'h01, with_level('0, 4, 10), 8'd1);
    set_out(index, 0, dec_fail(200, 9000));

    // Base retry entry 0 (-2), which the commit left alone; points 9200, 9100, 9110
    base = retry_set(0, 3);
    index = hard_read(job, 8'h01, with_level(base, 4, -6), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9200));
    index = hard_read(job, 8'h01, with_level(base, 4, 2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9110));
    valley = with_level(base, 4, 0);
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 3, 60, 9100));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 3, 2, 6, TKN_CODE_LEARNED, valley);
    expect_update(job, 16);
    script_finish(CASE_CYCLES);
    if (commits_done != 1) fail_check($sformatf("%0d commits made, expected 1", commits_done));
    script_end();
  endtask

  // Retry-table commit during a soft sequence centred on a retry entry: the
  // sequence keeps the centre it copied, and its tracking update is dropped
  // because the code no longer names the offsets that were read
  task automatic case_ladder_commit_soft();
    int job;
    logic [TKN_OFFSETS_W-1:0] centre;
    logic [TKN_CODE_W-1:0] code;
    script_begin("ladder_commit_soft", 34);
    job = script_job(18);
    add_job(job, 3, 0, 8'h02, TKN_POL_SOFT1, 4);
    if (TB_SOFT == 0) begin
      expect_record(job, 1, TKN_ST_UNCORR, flag(TKN_FL_UNSUPPORTED), TKN_DEC_NONE, 0, 0, 0,
                    TKN_CODE_NONE, '0);
    end else begin
      if (TB_RLT != 0) begin
        rlt_hit[job] = 1'b1;
        rlt_code[job] = 5;
        exp_lookups[job] = 1;
        centre = retry_set(5, 0);
        code = 8'd5;
      end else begin
        centre = '0;
        code = TKN_CODE_DEFAULT;
      end
      soft_reads(job, 1, 0, centre, code, 3, -1);
      steps[steps.size()-3].commit = 1'b1;
      commit_entry = 5;
      commit_value = uniform_set(40);
      soft_results[job][1] = '{kind: TKN_RES_WRITTEN, iters: 4, corr: 9, missing: 0, bus_err: 0};
      expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 9, 4, 3, code, centre);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Retry walk on a one-level page with a commit written at a chosen cycle of the scan
  // for the entry after 3. Entries 4 to 12 repeat entry 3 and entry 13 holds 50, so the
  // scan compares about 60 entries. The commit puts 10, the set of entry 0, into entry 13
  // and 60 into entry 14. The scan runs on the old table to its end and chooses entry 13
  // at 50, whose read fails. The commit is taken after that scan, so the scan from entry
  // 14 runs on the new table, compares the tried entries 0 to 3 and 13 from the kept copy
  // and reads entry 14 at 60. The success updates the tracking entry, because the commit
  // came before the scan that chose entry 14.
  task automatic commit_scan_script(input int job, input int delay);
    int index;
    reg_rr_split = 32'h0104020F;
    for (int entry = 0; entry < TKN_RETRY_ENTRIES; entry++) begin
      reg_retry_act[TKN_OFFSETS_W*entry+:TKN_OFFSETS_W] =
          uniform_set((entry < 3) ? 10 * (entry + 1) : (entry < 13) ? 40 : (entry == 13) ? 50 : 70);
    end
    retry_shadow = reg_retry_act;
    scan_commit_table = reg_retry_act;
    scan_commit_table[TKN_OFFSETS_W*13+:TKN_OFFSETS_W] = uniform_set(10);
    scan_commit_table[TKN_OFFSETS_W*14+:TKN_OFFSETS_W] = uniform_set(60);
    scan_commit_code = 4;
    scan_commit_delay = delay;
    add_job(job, 2, 3, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[job] = (TB_RLT != 0) ? 1 : 0;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(400, 9000));
    for (int entry = 0; entry < 4; entry++) begin
      index = hard_read(job, 8'h01, used_only(uniform_set(10 * (entry + 1)), 3), TKN_CODE_W'(entry));
      set_out(index, 0, dec_fail(300 + entry, 9000));
    end
    index = hard_read(job, 8'h01, used_only(uniform_set(50), 3), 8'd13);
    set_out(index, 0, dec_fail(350, 9000));
    index = hard_read(job, 8'h01, used_only(uniform_set(60), 3), 8'd14);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 17, 80, 9000));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 17, 3, 7, 8'd14, used_only(uniform_set(60), 3));
    expect_update(job, 14);
  endtask

  // A commit written in every cycle of the scan from entry 4, which reads 50 entries,
  // and in the cycles after it until the read of entry 13 is sent
  task automatic case_ladder_commit_scan();
    int hits = 0;
    int last_delay;
    last_delay = 63;
    for (int delay = 0; delay <= last_delay; delay++) begin
      script_begin($sformatf("ladder_commit_scan_%0d", delay), 40 + delay);
      commit_scan_script(script_job(20), delay);
      script_finish(CASE_CYCLES);
      if (commits_done != 1 || commits_taken != 1) begin
        fail_check($sformatf("%0d commits written and %0d taken, expected 1", commits_done, commits_taken));
      end
      hits += scan_commit_hits;

      // Check the count within the last case, so that a shortfall fails it
      if (delay == last_delay) begin
        $display("[unit_rrs] commit written inside the scan in %0d of %0d runs, longest wait for a take %0d cycles",
                 hits, last_delay + 1, commit_wait_max);
        if (hits < 50) fail_check($sformatf("only %0d commits fell inside the scan", hits));
        if (commit_wait_max > RRS_COMMIT_TAKE_BOUND) begin
          fail_check($sformatf("a commit waited %0d cycles for its take, bound %0d", commit_wait_max,
                               RRS_COMMIT_TAKE_BOUND));
        end
      end
      script_end();
    end
  endtask

  // Soft centre after commits. Codeword 1 makes its best read at retry entry 0, and one
  // to three commits then rewrite entry 0, at the responses of the reads of entries 0
  // and 1 and of the first probe. The pilot, codeword 0, succeeds on that probe, so
  // valley search ends without a result and codeword 1 is centred on its own best read:
  // entry 0 as it was read, whatever the number of commits. Its tracking update is
  // dropped, because the commits follow that read.
  task automatic case_ladder_commit_centre(input int commits);
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] read_set;
    logic [TKN_OFFSETS_W-1:0] probe;
    script_begin($sformatf("ladder_commit_centre_%0d", commits), 90 + commits);
    job = script_job(26);
    reg_rr_split = 32'h00040202;
    read_set = retry_set(0, 2);
    commit_entry = 0;
    commit_values.push_back(uniform_set(30));
    commit_values.push_back(uniform_set(-30));
    commit_values.push_back(uniform_set(50));
    add_job(job, 2, 2, 8'h03, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    set_out(index, 1, dec_fail(200, 8000));
    index = hard_read(job, 8'h03, read_set, 8'd0);
    set_out(index, 0, dec_fail(150, 9000));
    set_out(index, 1, dec_fail(120, 8000));
    steps[index].commit = 1'b1;
    index = hard_read(job, 8'h03, retry_set(1, 2), 8'd1);
    set_out(index, 0, dec_fail(160, 9000));
    set_out(index, 1, dec_fail(130, 8000));
    steps[index].commit = (commits >= 2);
    probe = with_level('0, 3, -4);
    index = hard_read(job, 8'h03, probe, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 4, 20, 90, 9500));
    set_out(index, 1, dec_fail(150, 8000));
    steps[index].commit = (commits >= 3);
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 20, 4, 4, TKN_CODE_LEARNED, probe);
    expect_update(job, 16);
    if (TB_SOFT != 0) begin
      soft_reads(job, 1, 2, read_set, 8'd0, 7, -1);
      soft_results[job][1] = '{kind: TKN_RES_WRITTEN, iters: 6, corr: 25, missing: 0, bus_err: 0};
      expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 25, 6, 11, 8'd0, read_set);
    end else begin
      expect_record(job, 1, TKN_ST_UNCORR, '0, TKN_DEC_BF, 0, 8, 4, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    if (commits_done != commits || commits_taken != commits) begin
      fail_check($sformatf("%0d commits written and %0d taken, expected %0d", commits_done, commits_taken, commits));
    end
    script_end();
  endtask

  // Tracking read at retry entry 0 that gets a FAIL, with a commit at its response that puts
  // an untried set into entry 0. Entry 1 already holds the failed set. The repeat keeps the
  // failed set and code 0. When it wins, its tracking update is dropped, because its set was
  // read before the commit. Otherwise the walk reads the new entry 0, skips entry 1 as tried
  // and reads entry 2.
  task automatic case_ladder_commit_track_repeat(input bit repeat_wins);
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] failed_set;
    logic [TKN_OFFSETS_W-1:0] moved_set;
    if (TB_RLT == 0) begin
      $display("[unit_rrs] ladder_commit_track_repeat_%0d not run: this build has no tracking cache",
               repeat_wins);
      return;
    end
    script_begin($sformatf("ladder_commit_track_repeat_%0d", repeat_wins), 80 + int'(repeat_wins));
    job = script_job(24);
    reg_retry_act[TKN_OFFSETS_W*1+:TKN_OFFSETS_W] = reg_retry_act[0+:TKN_OFFSETS_W];
    failed_set = retry_set(0, 0);
    moved_set = used_only(uniform_set(10), 0);
    add_job(job, 2, 0, 8'h01, TKN_POL_AUTO, 0);
    rlt_hit[job] = 1'b1;
    rlt_code[job] = 0;
    exp_lookups[job] = 1;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = add_step(job, TKN_SENSE_HARD, 8'h01, failed_set, 8'd0, 1'b1, 8'h00);
    steps[index].commit = 1'b1;
    commit_entry = 0;
    commit_value = uniform_set(10);
    index = hard_read(job, 8'h01, failed_set, 8'd0);
    if (repeat_wins) begin
      set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 11, 50, 9000));
      expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 11, 3, 3, 8'd0, failed_set);
    end else begin
      set_out(index, 0, dec_fail(290, 9000));
      index = hard_read(job, 8'h01, moved_set, 8'd0);
      set_out(index, 0, dec_fail(280, 9000));
      index = hard_read(job, 8'h01, retry_set(2, 0), 8'd2);
      set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 40, 9000));
      expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 5, 8'd2, retry_set(2, 0));
      expect_update(job, 2);
    end
    script_finish(CASE_CYCLES);
    if (commits_done != 1) fail_check($sformatf("%0d commits made, expected 1", commits_done));
    script_end();
  endtask

  // Retry read at entry 0 that gets a FAIL, with a commit at its response that changes entry
  // 0. The repeat reads the failed set and wins, and its tracking update is dropped.
  task automatic case_ladder_commit_retry_repeat();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] failed_set;
    script_begin("ladder_commit_retry_repeat", 82);
    job = script_job(25);
    failed_set = retry_set(0, 0);
    add_job(job, 5, 0, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[job] = (TB_RLT != 0) ? 1 : 0;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = add_step(job, TKN_SENSE_HARD, 8'h01, failed_set, 8'd0, 1'b1, 8'h00);
    steps[index].commit = 1'b1;
    commit_entry = 0;
    commit_value = uniform_set(10);
    index = hard_read(job, 8'h01, failed_set, 8'd0);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 4, 9, 60, 9000));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 9, 4, 3, 8'd0, failed_set);
    script_finish(CASE_CYCLES);
    if (commits_done != 1) fail_check($sformatf("%0d commits made, expected 1", commits_done));
    script_end();
  endtask

  // Ladder ending in a CRC mismatch, with a soft read that is not delivered intact
  task automatic case_ladder_crc_end();
    int job;
    int index;
    int delta;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_crc_end", 35);
    job = script_job(17);
    reg_rr_split = 32'h00040201;
    add_job(job, 6, 3, 8'h01, TKN_POL_AUTO, 1);
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(400, 9000));
    index = hard_read(job, 8'h01, retry_set(0, 3), 8'd0);
    set_out(index, 0, outcome(TKN_RES_CRC_FAIL, 1'b1, 3, 0, 350, 9050));

    // Base retry entry 0 (ones 9050): 9060 below, 9000 above, so the valley is -6 + 2
    base = retry_set(0, 3);
    index = hard_read(job, 8'h01, with_level(base, 4, -6), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(360, 9060));
    index = hard_read(job, 8'h01, with_level(base, 4, 2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(360, 9000));
    valley = with_level(base, 4, -4);
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(300, 9000));
    if (TB_SOFT != 0) begin
      for (int position = 0; position < 3; position++) begin
        delta = (position == 0) ? 0 : soft_delta(1);
        if (position == 1) delta = -delta;
        index = add_step(job, TKN_SENSE_SOFT, 8'h01, soft_set(valley, 3, delta), TKN_CODE_LEARNED,
                         1'b0, (position == 2) ? 8'h00 : 8'h01);
        steps[index].pair = (position + 1) / 2;
      end
      soft_results[job][0] = '{kind: TKN_RES_CRC_FAIL, iters: 12, corr: 0, missing: 0, bus_err: 0};
      expect_record(job, 0, TKN_ST_CRC_MISMATCH, flag(TKN_FL_READ_FAIL), TKN_DEC_LSD, 0, 12, 8,
                    TKN_CODE_NONE, '0);
    end else begin
      expect_record(job, 0, TKN_ST_CRC_MISMATCH, '0, TKN_DEC_BF, 0, 8, 5, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // The pilot succeeds in its first probe: valley search ends at once, with no
  // further probe and no final read, and the probe's offsets are learned. Codeword 1
  // goes on to the soft step, centred on its own best set, since probes are no tried
  // sets. A later page of the die with tracking code 16 reads the probe's offsets.
  task automatic case_ladder_pilot_done();
    int job;
    int later_job;
    int index;
    logic [TKN_OFFSETS_W-1:0] probe;
    script_begin("ladder_pilot_done", 36);
    job = script_job(19);
    later_job = script_job(20);
    reg_rr_split = 32'h00040200;
    add_job(job, 2, 2, 8'h03, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    set_out(index, 1, dec_fail(200, 8000));
    probe = with_level('0, 3, -4);
    index = hard_read(job, 8'h03, probe, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 4, 20, 90, 9500));
    set_out(index, 1, dec_fail(150, 8000));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 20, 4, 2, TKN_CODE_LEARNED, probe);
    expect_update(job, 16);
    if (TB_SOFT != 0) begin
      soft_reads(job, 1, 2, '0, TKN_CODE_DEFAULT, 7, -1);
      soft_results[job][1] = '{kind: TKN_RES_WRITTEN, iters: 5, corr: 30, missing: 0, bus_err: 0};
      expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 30, 5, 9, TKN_CODE_DEFAULT, '0);
      expect_update(job, 17);
    end else begin
      expect_record(job, 1, TKN_ST_UNCORR, '0, TKN_DEC_BF, 0, 8, 2, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    if (rrs_reg_learned[2*TKN_OFFSETS_W+:TKN_OFFSETS_W] != probe) begin
      fail_check($sformatf("learned set of die 2 is %h, expected the probe's %h",
                           rrs_reg_learned[2*TKN_OFFSETS_W+:TKN_OFFSETS_W], probe));
    end
    if (TB_RLT != 0) begin
      reg_rr_split = 32'h01040200;
      add_job(later_job, 2, 2, 8'h01, TKN_POL_AUTO, 0);
      index = hard_read(later_job, 8'h01, '0, TKN_CODE_DEFAULT);
      set_out(index, 0, dec_fail(120, 9000));
      rlt_hit[later_job] = 1'b1;
      rlt_code[later_job] = 16;
      exp_lookups[later_job] = 1;
      index = hard_read(later_job, 8'h01, probe, TKN_CODE_LEARNED);
      set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 8, 60, 9000));
      expect_update(later_job, 16);
      expect_record(later_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 8, 3, 2, TKN_CODE_LEARNED, probe);
      script_finish(CASE_CYCLES);
    end
    script_end();
  endtask

  // A codeword other than the pilot succeeds on a probe of level 1. Its offsets are
  // learned at once, the search goes on with level 5 from the base, and the final
  // valley read replaces them with the valley result.
  task automatic case_ladder_probe_learn();
    int job;
    int index;
    int level5;
    int waited;
    logic [TKN_OFFSETS_W-1:0] probe;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_probe_learn", 38);
    job = script_job(23);
    reg_rr_split = 32'h00040200;
    add_job(job, 6, 0, 8'h03, TKN_POL_AUTO, 0);
    index = hard_read(job, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    set_out(index, 1, dec_fail(150, 8000));
    index = hard_read(job, 8'h03, with_level('0, 1, -4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9100));
    set_out(index, 1, dec_fail(160, 8000));
    probe = with_level('0, 1, 4);
    index = hard_read(job, 8'h03, probe, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9050));
    set_out(index, 1, outcome(TKN_RES_WRITTEN, 1'b1, 3, 9, 40, 8000));
    expect_record(job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 9, 3, 3, TKN_CODE_LEARNED, probe);
    expect_update(job, 16);

    // Level 1: smallest difference 50 on [0, +4], so 2; level 5: 10 on [-4, 0], so -2
    level5 = hard_read(job, 8'h01, with_level('0, 5, -4), TKN_CODE_LEARNED);
    set_out(level5, 0, dec_fail(100, 9010));
    index = hard_read(job, 8'h01, with_level('0, 5, 4), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(100, 9300));
    valley = with_level(with_level('0, 1, 2), 5, -2);
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 30, 9000));
    // The context has sent code 16 already, so the final read's success sends no update
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 6, TKN_CODE_LEARNED, valley);

    waited = 0;
    while (!steps[level5].used && waited < CASE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (rrs_reg_learned[6*TKN_OFFSETS_W+:TKN_OFFSETS_W] != probe) begin
      fail_check($sformatf("learned set of die 6 is %h at the first probe of level 5, expected the probe's %h",
                           rrs_reg_learned[6*TKN_OFFSETS_W+:TKN_OFFSETS_W], probe));
    end
    script_finish(CASE_CYCLES);
    if (rrs_reg_learned[6*TKN_OFFSETS_W+:TKN_OFFSETS_W] != valley) begin
      fail_check($sformatf("learned set of die 6 is %h, expected the valley result %h",
                           rrs_reg_learned[6*TKN_OFFSETS_W+:TKN_OFFSETS_W], valley));
    end
    script_end();
  endtask

  // No read ever delivers the pilot: valley search has no base and does not run,
  // and the soft sequence centres on the default levels
  task automatic case_ladder_no_weight();
    int job;
    script_begin("ladder_no_weight", 37);
    job = script_job(22);
    reg_rr_split = 32'h00040201;
    add_job(job, 5, 3, 8'h01, TKN_POL_AUTO, 2);
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, '0, TKN_CODE_DEFAULT, 1'b1, 8'h00));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, '0, TKN_CODE_DEFAULT, 1'b1, 8'h00));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(0, 3), 8'd0, 1'b1, 8'h00));
    void'(add_step(job, TKN_SENSE_HARD, 8'h01, retry_set(0, 3), 8'd0, 1'b1, 8'h00));
    if (TB_SOFT != 0) begin
      soft_reads(job, 0, 3, '0, TKN_CODE_DEFAULT, 1, 0);
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_NONE, 0, 0, 5,
                    TKN_CODE_NONE, '0);
    end else begin
      expect_record(job, 0, TKN_ST_UNCORR, flag(TKN_FL_READ_FAIL), TKN_DEC_NONE, 0, 0, 4,
                    TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // RR_SPLIT written around the response that ends a step, while the outcomes of that
  // read are held back, so that the next step starts long after the write. A write
  // that lands in the cycle after the response is accepted is not seen by the next
  // step, one in the cycle of the response is. Job 27 changes STEP after its retry
  // read (probes stay at 4), job 28 makes the same write one cycle earlier (probes
  // at 8), job 29 raises RETRY_MAX after its first read (the walk stays at one entry).
  task automatic case_ladder_split_latch();
    int index;
    int job;
    int step;
    int write_delay;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_split_latch", 39);
    for (int variant = 0; variant < 3; variant++) begin
      job = script_job(27 + variant);
      step = (variant == 1) ? 8 : 4;
      write_delay = (variant == 1) ? 0 : 1;
      reg_rr_split = 32'h00040201;
      add_job(job, 4, 3, 8'h01, TKN_POL_AUTO, 0);
      index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
      set_out(index, 0, dec_fail(400, 9000));
      if (variant == 2) begin
        steps[index].split_delay = write_delay;
        steps[index].split_value = 32'h00040203;
        steps[index].out_wait = 100;
      end
      index = hard_read(job, 8'h01, retry_set(0, 3), 8'd0);
      set_out(index, 0, dec_fail(350, 9050));
      if (variant != 2) begin
        steps[index].split_delay = write_delay;
        steps[index].split_value = 32'h00080201;
        steps[index].out_wait = 100;
      end

      // Base retry entry 0 (ones 9050): 9060 below, 9000 above, so the valley is the lower interval
      base = retry_set(0, 3);
      index = hard_read(job, 8'h01, with_level(base, 4, -2 - step), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(360, 9060));
      index = hard_read(job, 8'h01, with_level(base, 4, -2 + step), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(360, 9000));
      valley = with_level(base, 4, -2 - step + step / 2);
      index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
      set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 7, 120, 9020));
      expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 7, 3, 5, TKN_CODE_LEARNED, valley);
      expect_update(job, 16);
      script_finish(CASE_CYCLES);
      if (split_armed) fail_check($sformatf("job %0d: RR_SPLIT write never made", job));
    end
    script_end();
  endtask

  // Valley base on other levels than the walk's. The walk reads entries 0 and 1 on
  // levels 1 and 5; at the response of entry 0 PAGE_LEVELS moves the lower page to
  // levels 2 and 6, which valley search takes. The base is entry 0 as it was read
  // (-2 on every level) on levels 2 and 6, and levels 1 and 5 are sent as 0.
  task automatic case_ladder_base_levels();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] valley;
    script_begin("ladder_base_levels", 150);
    job = script_job(30);
    reg_rr_split = 32'h00040202;
    add_job(job, 4, 0, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[job] = 0;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = hard_read(job, 8'h01, retry_set(0, 0), 8'd0);
    set_out(index, 0, dec_fail(200, 9100));
    steps[index].levels_write = 1'b1;
    steps[index].levels_value = 32'h08442A22;
    index = hard_read(job, 8'h01, retry_set(1, 0), 8'd1);
    set_out(index, 0, dec_fail(250, 9000));

    // Level 2 from -2: 9110 at -6 and 9300 at +2, so the valley is -4; level 6 alike
    index = hard_read(job, 8'h01, with_level(with_level('0, 2, -6), 6, -2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9110));
    index = hard_read(job, 8'h01, with_level(with_level('0, 2, 2), 6, -2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9300));
    index = hard_read(job, 8'h01, with_level(with_level('0, 2, -2), 6, -6), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9110));
    index = hard_read(job, 8'h01, with_level(with_level('0, 2, -2), 6, 2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9300));
    valley = with_level(with_level('0, 2, -4), 6, -4);
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 7, 60, 9000));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 7, 3, 8, TKN_CODE_LEARNED, valley);
    expect_update(job, 16);
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Soft record after a change of levels. Valley search runs on levels 1, 3 and 5 from
  // entry 0 (-2 on every level) and its final read fails; PAGE_LEVELS then moves the
  // lower page to levels 1 and 5, which the soft sequence latches. Its centre is the
  // valley set on levels 1 and 5, and the record reports it so.
  task automatic case_ladder_soft_levels();
    int job;
    int index;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    logic [TKN_OFFSETS_W-1:0] centre;
    script_begin("ladder_soft_levels", 151);
    job = script_job(31);
    reg_rr_split = 32'h00040201;
    reg_page_levels = 32'h08442A15;
    add_job(job, 4, 0, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[job] = 0;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = hard_read(job, 8'h01, retry_set(0, 0), 8'd0);
    set_out(index, 0, dec_fail(200, 9100));

    // Each level from -2, the others at the base: 9110 at -6 and 9300 at +2, so every
    // valley is -4
    base = with_level(with_level(with_level('0, 1, -2), 3, -2), 5, -2);
    valley = base;
    for (int level = 1; level <= 5; level += 2) begin
      index = hard_read(job, 8'h01, with_level(base, level, -6), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(260, 9110));
      if (level == 1) begin
        steps[index].levels_write = 1'b1;
        steps[index].levels_value = 32'h08442A11;
      end
      index = hard_read(job, 8'h01, with_level(base, level, 2), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(260, 9300));
      valley = with_level(valley, level, -4);
    end
    index = hard_read(job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9050));
    if (TB_SOFT != 0) begin
      // The soft reads are built on the levels that the sequence latches
      reg_page_levels = 32'h08442A11;
      centre = with_level(with_level(uniform_set(-2), 1, -4), 5, -4);
      soft_reads(job, 0, 0, centre, TKN_CODE_LEARNED, 7, -1);
      reg_page_levels = 32'h08442A15;
      soft_results[job][0] = '{kind: TKN_RES_WRITTEN, iters: 5, corr: 30, missing: 0, bus_err: 0};
      expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 30, 5, 16, TKN_CODE_LEARNED,
                    with_level(with_level('0, 1, -4), 5, -4));
      expect_update(job, 16);
    end else begin
      expect_record(job, 0, TKN_ST_UNCORR, '0, TKN_DEC_BF, 0, 8, 9, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Walk after two commits. Entries 0 and 1 both hold -2. Entry 0 is read, and two
  // commits, 60 cycles apart, put -9 and then -7 into entry 0 before the read's outcome.
  // Entry 1 still equals the set that was read, so the walk skips it and reads entry 2.
  task automatic case_ladder_commit_twice();
    int job;
    int index;
    script_begin("ladder_commit_twice", 152);
    job = script_job(30);
    reg_rr_split = 32'h00040204;
    reg_retry_act[TKN_OFFSETS_W*1+:TKN_OFFSETS_W] = reg_retry_act[0+:TKN_OFFSETS_W];
    retry_shadow = reg_retry_act;
    commit_entry = 0;
    commit_values.push_back(uniform_set(-9));
    commit_values.push_back(uniform_set(-7));
    add_job(job, 6, 0, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[job] = 0;
    index = hard_read(job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = hard_read(job, 8'h01, retry_set(0, 0), 8'd0);
    set_out(index, 0, dec_fail(280, 9000));
    steps[index].commit = 1'b1;
    steps[index].commit_gap = 60;
    steps[index].out_wait = 300;
    index = hard_read(job, 8'h01, retry_set(2, 0), 8'd2);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 2, 6, 40, 9000));
    expect_record(job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 6, 2, 3, 8'd2, retry_set(2, 0));
    expect_update(job, 2);
    script_finish(CASE_CYCLES);
    if (commits_done != 2 || commits_taken != 2) begin
      fail_check($sformatf("%0d commits written and %0d taken, expected 2", commits_done, commits_taken));
    end
    script_end();
  endtask

  // Tracking read sent at all-zero offsets. A middle page of die 2 learns -6 on levels 2,
  // 4 and 6 through valley search at STEP 12. Two lower pages of the die then hit code 16
  // in the tracking cache, so their tracking reads send 0 on levels 1 and 5 and still keep
  // the learned set and code 16. In the first, PAGE_LEVELS moves the lower page to levels
  // 2 and 6 at the tracking read's response; the tracking read is the best read, so the
  // valley base is -6 on levels 2 and 6 and the first probe is at -10. In the second, the
  // pilot succeeds on its first probe and codeword 1, whose best read is the tracking
  // read, is soft-centred on it and reports code 16, with no second tracking update.
  task automatic case_ladder_track_zero();
    int learn_job;
    int base_job;
    int centre_job;
    int index;
    logic [TKN_OFFSETS_W-1:0] learned;
    logic [TKN_OFFSETS_W-1:0] base;
    logic [TKN_OFFSETS_W-1:0] valley;
    logic [TKN_OFFSETS_W-1:0] probe;
    if (TB_RLT == 0) begin
      $display("[unit_rrs] case ladder_track_zero: skipped, no tracking cache in this build");
      return;
    end
    script_begin("ladder_track_zero", 153);
    learn_job = script_job(24);
    base_job = script_job(25);
    centre_job = script_job(26);

    // Learn -6 on levels 2, 4 and 6 of die 2
    reg_rr_split = 32'h000C0200;
    add_job(learn_job, 2, 1, 8'h01, TKN_POL_AUTO, 0);
    exp_lookups[learn_job] = 0;
    index = hard_read(learn_job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9100));
    learned = '0;
    for (int level = 2; level <= 6; level += 2) begin
      index = hard_read(learn_job, 8'h01, with_level('0, level, -12), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(260, 9110));
      index = hard_read(learn_job, 8'h01, with_level('0, level, 12), TKN_CODE_LEARNED);
      set_out(index, 0, dec_fail(260, 9300));
      learned = with_level(learned, level, -6);
    end
    index = hard_read(learn_job, 8'h01, learned, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 7, 60, 9000));
    expect_record(learn_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 7, 3, 8, TKN_CODE_LEARNED, learned);
    expect_update(learn_job, 16);
    script_finish(CASE_CYCLES);
    if (rrs_reg_learned[2*TKN_OFFSETS_W+:TKN_OFFSETS_W] != learned) begin
      fail_check($sformatf("learned set of die 2 is %h, expected %h",
                           rrs_reg_learned[2*TKN_OFFSETS_W+:TKN_OFFSETS_W], learned));
    end

    // Valley base from the tracking read on levels 2 and 6
    reg_rr_split = 32'h01040200;
    add_job(base_job, 2, 0, 8'h01, TKN_POL_AUTO, 0);
    rlt_hit[base_job] = 1'b1;
    rlt_code[base_job] = 16;
    exp_lookups[base_job] = 1;
    index = hard_read(base_job, 8'h01, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(300, 9000));
    index = hard_read(base_job, 8'h01, '0, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(200, 9100));
    steps[index].levels_write = 1'b1;
    steps[index].levels_value = 32'h08442A22;
    base = with_level(with_level('0, 2, -6), 6, -6);
    index = hard_read(base_job, 8'h01, with_level(base, 2, -10), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9110));
    index = hard_read(base_job, 8'h01, with_level(base, 2, -2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9300));
    index = hard_read(base_job, 8'h01, with_level(base, 6, -10), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9110));
    index = hard_read(base_job, 8'h01, with_level(base, 6, -2), TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(260, 9300));
    valley = with_level(with_level('0, 2, -8), 6, -8);
    index = hard_read(base_job, 8'h01, valley, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 3, 7, 60, 9000));
    expect_record(base_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 7, 3, 7, TKN_CODE_LEARNED, valley);
    expect_update(base_job, 16);
    script_finish(CASE_CYCLES);
    reg_page_levels = TKN_PAGE_LEVELS_RESET;

    // Soft centre on the tracking read after the pilot succeeds on a probe
    add_job(centre_job, 2, 0, 8'h03, TKN_POL_AUTO, 0);
    rlt_hit[centre_job] = 1'b1;
    rlt_code[centre_job] = 16;
    exp_lookups[centre_job] = 1;
    index = hard_read(centre_job, 8'h03, '0, TKN_CODE_DEFAULT);
    set_out(index, 0, dec_fail(100, 9000));
    set_out(index, 1, dec_fail(300, 8000));
    index = hard_read(centre_job, 8'h03, '0, TKN_CODE_LEARNED);
    set_out(index, 0, dec_fail(150, 9000));
    set_out(index, 1, dec_fail(200, 8100));
    probe = with_level('0, 1, -4);
    index = hard_read(centre_job, 8'h03, probe, TKN_CODE_LEARNED);
    set_out(index, 0, outcome(TKN_RES_WRITTEN, 1'b1, 4, 20, 90, 9500));
    set_out(index, 1, dec_fail(250, 8000));
    expect_record(centre_job, 0, TKN_ST_RECOVERED, '0, TKN_DEC_BF, 20, 4, 3, TKN_CODE_LEARNED, probe);
    expect_update(centre_job, 16);
    if (TB_SOFT != 0) begin
      soft_reads(centre_job, 1, 0, '0, TKN_CODE_LEARNED, 7, -1);
      soft_results[centre_job][1] = '{kind: TKN_RES_WRITTEN, iters: 5, corr: 30, missing: 0, bus_err: 0};
      expect_record(centre_job, 1, TKN_ST_RECOVERED, '0, TKN_DEC_LSD, 30, 5, 10, TKN_CODE_LEARNED, '0);
    end else begin
      expect_record(centre_job, 1, TKN_ST_UNCORR, '0, TKN_DEC_BF, 0, 8, 3, TKN_CODE_NONE, '0);
    end
    script_finish(CASE_CYCLES);
    script_end();
  endtask

  // Random mix of policies, FAILs and missing codewords, checked by invariants
  task automatic case_ladder_random(input int seed, input int count, input bit reset_midway);
    int job;
    int waited;
    int cut;
    string name;
    name = reset_midway ? $sformatf("ladder_reset_%0d", seed) : $sformatf("ladder_random_%0d", seed);
    script_begin(name, 200 + seed);
    script_random = 1'b1;
    s_p_fail = pick(0, 20);
    s_p_undeliver = pick(0, 20);
    s_p_req_ready = pick(30, 100);
    s_p_cpl_ready = pick(20, 100);
    s_p_res = pick(30, 100);
    s_p_side_ready = pick(30, 100);
    s_gap = pick(1, 8);
    reg_rr_split = {7'd0, 1'(pick(0, 1)), 8'(pick(1, 12)), 5'd0, (pick(0, 1) != 0) ? 3'd4 : 3'd2,
                    4'd0, 4'(pick(0, 10))};
    for (int index = 0; index < count; index++) begin
      int choice = pick(0, 99);
      job = index % TB_JOBS;
      if (choice < 55) add_job(job, pick(0, 7), pick(0, 3), 8'(pick(1, 255)), TKN_POL_AUTO, pick(0, 7));
      else if (choice < 70) add_job(job, pick(0, 7), pick(0, 3), 8'(pick(1, 255)), TKN_POL_HARD, 0);
      else if (choice < 85) begin
        add_job(job, pick(0, 7), pick(0, 3), 8'(pick(1, 255)), TKN_POLICY_W'(pick(2, 4)), pick(0, 7));
      end else begin
        add_job(job, pick(0, 7), pick(0, 3), 8'hFF, POL_WRITE, 0);
        wr_bad[job] = chance(20) ? 8'(1 << pick(0, 7)) : '0;
        wr_rsp_first[job] = chance(30);
      end
    end
    if (reset_midway) begin
      cut = pick(2000, 20000);
      repeat (cut) @(negedge clk);
      if (s_admitted == 0) fail_check("no traffic when reset came");
      rst_n = 1'b0;
      model_reset();
      script_clear();
      repeat (3) @(negedge clk);
      script_random = 1'b0;
      s_p_req_ready = 100;
      s_p_side_ready = 100;
      registers_reset();
      rst_n = 1'b1;
      add_job(3, 2, 1, 8'h03, TKN_POL_AUTO, 1);
      job = hard_read(3, 8'h03, '0, TKN_CODE_DEFAULT);
      set_out(job, 0, outcome(TKN_RES_WRITTEN, 1'b1, 1, 1, 10, 9000));
      set_out(job, 1, outcome(TKN_RES_WRITTEN, 1'b0, 0, 0, 0, 9000));
      expect_record(3, 0, TKN_ST_CORRECTED, '0, TKN_DEC_BF, 1, 1, 1, TKN_CODE_DEFAULT, '0);
      expect_record(3, 1, TKN_ST_CLEAN, '0, TKN_DEC_NONE, 0, 0, 1, TKN_CODE_DEFAULT, '0);
      waited = 0;
      while (job_requests[3] == 0 && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (waited > 12) fail_check($sformatf("first read %0d cycles after reset", waited));
    end
    script_finish(20 * CASE_CYCLES);
    if (reset_midway) end_case($sformatf("reset after %0d cycles; %s", cut, script_stats()));
    else end_case(script_stats());
    script_mode = 1'b0;
  endtask
