// Takin-ECC top-level testbench package

package tkn_tb_pkg;

`include "tkn_model_dpi.svh"
`include "tkn_tb_rec_dpi.svh"

  import "DPI-C" function int tkn_tb_reg(input string name, input int index);
  import "DPI-C" function int tkn_tb_const(input string name);
  import "DPI-C" function longint tkn_tb_desc_word0(input int op, input int die, input int row,
                                                    input int ptype, input int mask,
                                                    input int policy, input int lut);
  import "DPI-C" function void tkn_tb_cpl_fields(input longint w0, input longint w1,
                                                 output int fields[16]);

  localparam int CW_WORDS = 1160;
  localparam int CW_BITS = 18560;
  localparam int SECTOR_BYTES = 2080;
  localparam int DATA_BYTES = 2048;
  localparam int META_BYTES = 32;
  localparam int MAX_BEATS = 1240;

  // Run state
  string test_name;
  longint unsigned cycle;
  longint unsigned last_progress;
  longint unsigned max_cycles = 3_000_000;
  longint unsigned stall_cycles = 200_000;
  int unsigned error_count;
  int unsigned error_limit = 40;
  bit verbose;

  // Read stream measurement
  bit measure_tready;
  longint unsigned tready_drops;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= error_limit) $display("[%0d] ERROR %s", cycle, msg);
    if (error_count == error_limit) $display("[%0d] further errors are counted, not shown", cycle);
  endfunction

  // Summary line and exit status
  function automatic void finish_run(int unsigned seed);
    if (error_count == 0) begin
      $display("RESULT %s PASSED (seed %0d, %0d cycles)", test_name, seed, cycle);
      $finish;
    end else begin
      $display("RESULT %s FAILED with %0d errors (seed %0d, %0d cycles)", test_name, error_count,
               seed, cycle);
      $fatal(1, "test failed");
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_debug(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  // Header constants
  int ST_CLEAN, ST_CORRECTED, ST_RECOVERED, ST_ERASED, ST_UNCORR, ST_CRC;
  int FL_READ_FAIL, FL_BUS_ERR, FL_INVALID, FL_UNSUPPORTED, FL_STATS_MISSING;
  int DEC_NONE, DEC_BF, DEC_LSD;
  int CODE_DEFAULT, CODE_NONE;
  int POL_AUTO, POL_HARD, POL_SOFT1, POL_SOFT2, POL_SOFT3;
  int OP_READ, OP_WRITE;

  function automatic int tb_const(string name);
    int value = tkn_tb_const(name);
    if (value == -1) tb_error($sformatf("register header has no %s", name));
    return value;
  endfunction

  function automatic int unsigned reg_addr(string name, int index = 0);
    int value = tkn_tb_reg(name, index);
    if (value < 0) tb_error($sformatf("register header has no register %s[%0d]", name, index));
    return value;
  endfunction

  function automatic void tb_consts_init();
    ST_CLEAN = tb_const("TKN_ST_CLEAN");
    ST_CORRECTED = tb_const("TKN_ST_CORRECTED");
    ST_RECOVERED = tb_const("TKN_ST_RECOVERED");
    ST_ERASED = tb_const("TKN_ST_ERASED");
    ST_UNCORR = tb_const("TKN_ST_UNCORRECTABLE");
    ST_CRC = tb_const("TKN_ST_CRC_MISMATCH");
    FL_READ_FAIL = tb_const("TKN_FL_READ_FAIL");
    FL_BUS_ERR = tb_const("TKN_FL_BUS_ERR");
    FL_INVALID = tb_const("TKN_FL_INVALID");
    FL_UNSUPPORTED = tb_const("TKN_FL_UNSUPPORTED");
    FL_STATS_MISSING = tb_const("TKN_FL_STATS_MISSING");
    DEC_NONE = tb_const("TKN_DEC_NONE");
    DEC_BF = tb_const("TKN_DEC_BF");
    DEC_LSD = tb_const("TKN_DEC_LSD");
    CODE_DEFAULT = tb_const("TKN_CODE_DEFAULT");
    CODE_NONE = tb_const("TKN_CODE_NONE");
    POL_AUTO = tb_const("TKN_POLICY_AUTO");
    POL_HARD = tb_const("TKN_POLICY_HARD");
    POL_SOFT1 = tb_const("TKN_POLICY_SOFT1");
    POL_SOFT2 = tb_const("TKN_POLICY_SOFT2");
    POL_SOFT3 = tb_const("TKN_POLICY_SOFT3");
    OP_READ = tb_const("TKN_OP_READ");
    OP_WRITE = tb_const("TKN_OP_WRITE");
  endfunction

  function automatic string status_name(int status);
    if (status == ST_CLEAN) return "CLEAN";
    if (status == ST_CORRECTED) return "CORRECTED";
    if (status == ST_RECOVERED) return "RECOVERED";
    if (status == ST_ERASED) return "ERASED";
    if (status == ST_UNCORR) return "UNCORRECTABLE";
    if (status == ST_CRC) return "CRC_MISMATCH";
    return $sformatf("status%0d", status);
  endfunction

  function automatic bit [31:0] page_key(int die, int row, int ptype);
    return (32'(die & 7) << 26) | (32'(ptype & 3) << 24) | 32'(row & 32'hFF_FFFF);
  endfunction

  // Random numbers, one stream per component
  class tb_rand;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(int per_mille);
      if (per_mille >= 1000) return 1;
      if (per_mille <= 0) return 0;
      return below(1000) < 32'(per_mille);
    endfunction
  endclass

  // Sparse memory behind the AXI slave
  class tb_mem;
    bit [63:0] words[bit [63:0]];

    function bit [63:0] background(bit [63:0] index);
      bit [63:0] mixed = (index + 64'h0123_4567) * 64'h9E37_79B9_7F4A_7C15;
      return mixed ^ (mixed >> 31);
    endfunction

    function bit [63:0] read64(bit [63:0] addr);
      bit [63:0] index = addr >> 3;
      if (words.exists(index)) return words[index];
      return background(index);
    endfunction

    function void write64(bit [63:0] addr, bit [63:0] data);
      words[addr >> 3] = data;
    endfunction

    function byte unsigned read8(bit [63:0] addr);
      bit [63:0] word = read64(addr);
      return word[8*addr[2:0]+:8];
    endfunction
  endclass

  // Codeword images served by the channel model
  class tb_image;
    shortint unsigned words[CW_WORDS];
  endclass

  class tb_page;
    int die;
    int row;
    int ptype;
    bit tlc;
    tb_image image[8];
    byte unsigned sector[8][SECTOR_BYTES];
    bit have_sector[8];
    // Extra flips on every soft read and offset read of an image page
    real soft_noise;
    // Images of one codeword read at one offset set, by {codeword, offsets}
    tb_image at_offsets[bit [58:0]];
  endclass

  // Planned channel faults
  typedef enum int {
    F_NONE,
    F_FAIL,
    F_SHORT,
    F_LONG,
    F_BADTAG,
    F_BADIDX,
    F_EXTRA_BADTAG,
    F_EXTRA_BADIDX,
    F_REPEAT
  } tb_fault_kind;

  class tb_fault;
    bit [31:0] key;
    int read_number;
    int cw;
    tb_fault_kind kind;
    int beats;
    bit used;
  endclass

  class tb_late;
    bit [31:0] key;
    int read_number;
    int delay;
  endclass

  class tb_chan_cfg;
    int req_ready_pm = 1000;
    int latency_min = 20;
    int latency_max = 120;
    int rsp_latency_min = 0;
    int rsp_latency_max = 6;
    int gap_pm = 0;
    int wr_ready_pm = 1000;
    bit side_noise = 1;
    bit interleave = 1;
    bit hold_requests;
    bit hold_stream;
    int fail_pm;
    int stream_err_pm;
    int gap_after_last[$];
    tb_fault faults[$];
    // Codewords naming no outstanding read, offered as soon as the model runs
    int orphans;

    // Response timing: hard-read responses held until a bunch of them is ready, a hold set by
    // the test, and fixed delays after a read's last beat
    int rsp_bunch;
    int rsp_bunch_wait = 4000;
    bit rsp_hold;
    tb_late late[$];
    int soft_fail_pm;

    function void add_rsp_delay(int die, int row, int ptype, int read_number, int delay);
      tb_late entry = new;
      entry.key = page_key(die, row, ptype);
      entry.read_number = read_number;
      entry.delay = delay;
      late.push_back(entry);
    endfunction

    // Planned response delay of a read, or -1
    function int rsp_delay(bit [31:0] key, int read_number);
      foreach (late[i]) if (late[i].key == key && late[i].read_number == read_number) return late[i].delay;
      return -1;
    endfunction

    // A short codeword has the given number of beats, or a random number for 0
    function void add_fault(int die, int row, int ptype, int read_number, int cw,
                            tb_fault_kind kind, int beats = 0);
      tb_fault fault = new;
      fault.key = page_key(die, row, ptype);
      fault.read_number = read_number;
      fault.cw = cw;
      fault.kind = kind;
      fault.beats = beats;
      faults.push_back(fault);
    endfunction

    // Take the planned fault for one read or one codeword of a read, and its length
    int taken_beats;

    function tb_fault_kind take(bit [31:0] key, int read_number, int cw);
      taken_beats = 0;
      foreach (faults[i]) begin
        if (!faults[i].used && faults[i].key == key && faults[i].read_number == read_number &&
            faults[i].cw == cw) begin
          faults[i].used = 1;
          taken_beats = faults[i].beats;
          return faults[i].kind;
        end
      end
      return F_NONE;
    endfunction

    function int unused_faults();
      int count = 0;
      foreach (faults[i]) if (!faults[i].used) count++;
      return count;
    endfunction
  endclass

  // AXI slave settings and error rules
  class tb_axi_rule;
    bit write;
    bit [63:0] low;
    bit [63:0] high;
    int skip;
    int count;
  endclass

  class tb_axi_cfg;
    int ar_ready_pm = 1000;
    int aw_ready_pm = 1000;
    int w_ready_pm = 1000;
    int r_gap_pm = 0;
    int b_gap_pm = 0;
    int rd_latency_min = 1;
    int rd_latency_max = 8;
    int b_latency_min = 0;
    int b_latency_max = 8;
    bit reorder;
    tb_axi_rule rules[$];

    function void add_rule(bit write, bit [63:0] low, bit [63:0] high, int skip, int count);
      tb_axi_rule rule = new;
      rule.write = write;
      rule.low = low;
      rule.high = high;
      rule.skip = skip;
      rule.count = count;
      rules.push_back(rule);
    endfunction

    // Decide whether one accepted burst gets an error response
    function bit inject(bit write, bit [63:0] addr, int bytes);
      foreach (rules[i]) begin
        if (rules[i].write == write && rules[i].count > 0 && addr < rules[i].high &&
            addr + 64'(bytes) > rules[i].low) begin
          if (rules[i].skip > 0) begin
            rules[i].skip--;
          end else begin
            rules[i].count--;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function int unused_rules();
      int count = 0;
      foreach (rules[i]) count += rules[i].count;
      return count;
    endfunction
  endclass

  // Bus model records
  class tb_burst;
    int id;
    bit [63:0] addr;
    int beats;
    int beat;
    bit err;
    longint unsigned ready_at;
  endclass

  typedef class tb_req;

  class tb_xfer;
    shortint unsigned words[CW_WORDS];
    int beats;
    int tid;
    int tuser;
    bit intact;
    bit bad_tag;
    bit garbage;
    int cw;
    tb_req req;
  endclass

  class tb_req;
    int tag;
    int op;
    int die;
    int row;
    int ptype;
    int sense;
    int mask;
    bit [55:0] offsets;
    bit [31:0] key;
    int read_number;
    bit fail;
    bit built;
    longint unsigned ready_at;
    tb_xfer xfers[$];
    int program_beats;
  endclass

  class tb_rsp;
    int tag;
    bit fail;
    bit is_program;
    longint unsigned ready_at;
    int die = -1;
    bit bunch;
  endclass

  typedef class tb_job;

  // One expected completion
  class tb_cw;
    tb_job job;
    int index;
    byte unsigned sector[SECTOR_BYTES];
    byte unsigned decoded[SECTOR_BYTES];
    int info[8];
    bit have_outcome;
    int reads;
    int fails;
    int misses;
    bit step_failed;
    bit decided;
    bit bus_err;
    bit reread_err;
    bit completed;
    int writes;
    int recovery_reads;
    int last_status;
    // LEVEL_CODE and LEVEL_OFFSETS of the record
    int last_code;
    bit [55:0] last_offsets;

    // Soft decode of the codeword, with its spill and read-back
    bit soft_decoded;
    int soft_result[21];
    byte unsigned soft_sector[SECTOR_BYTES];
    bit soft_spill_err;
    int soft_spill_beats;
    int soft_rb_rounds;
    bit soft_rb_err[3];
    int soft_rb_beats;

    // How the model's decode and the design's ended
    bit soft_check;
    int lsd_ends;
    bit lsd_check;

    longint unsigned record_cycle;

    // Write jobs: host sector framing and the expected program stream
    int host_beats;
    tb_image prog;
    bit prog_done;
    bit prog_fail;
  endclass

  class tb_job;
    int id;
    int ring_index;
    int op;
    int die;
    int row;
    int ptype;
    int mask;
    int policy;
    int lut;
    int tag;
    bit [63:0] data_addr;
    bit [63:0] meta_addr;
    bit [63:0] desc[4];
    bit invalid;
    bit unsupported;
    tb_cw cw[8];
    int records;
    int records_left;
    bit first_sent;
    int repeat_mask;
    bit fetch_ok;
    longint unsigned fetch_end;
    int fetch_errs;
    int rereads;
    int reread_errs;
    bit started;
    bit done;
    bit rec;
    bit [64:0] host_beats[$];
    // Requests of the job: cycle, sense and mask in one word, and offsets
    longint unsigned req_cycle[$];
    int req_sense[$];
    int req_mask[$];
    bit [55:0] req_offsets[$];
    // Cycles each response of the job waited for s_rsp_ready, in the order taken, and whether
    // the batch queue state that allows a wait of one cycle held when it was offered or taken
    int rsp_waits[$];
    bit rsp_batch_state[$];
  endclass

  class tb_read;
    int tag;
    tb_job job;
    int mask;
    int delivered;
    int sense;
    int pair;
    bit is_program;
    int program_beats;
  endclass

  typedef struct {
    int status;
    int flags;
    int decoder;
    int corr;
    int iters;
    int reads;
    int code;
    bit written;
    bit loose;
  } tb_pred_t;

  // Scoreboard
  class tb_sb;
    tb_mem mem;
    tb_job jobs[$];
    tb_job by_page[bit [31:0]];
    tb_job by_id[int];
    tb_job by_ring[int];
    tb_cw expect_q[$];
    tb_read open_reads[int];
    int region[bit [63:0]];
    bit [63:0] jq_base;
    bit [63:0] cq_base;
    int jq_entries;
    int cq_entries;
    int cq_head;
    int cq_ok_writes[int];
    int records_expected;
    int records_done;
    int cq_write_errors;
    int data_write_errors;

    // Set once policy auto recovers, so that its failing codewords are checked loosely
    bit auto_recovers;
    int erased_code;
    int block_from_id = -1;

    // Expected counters
    int cnt_status[8];
    longint cnt_corr_bits;
    int cnt_bf_decodes;
    longint cnt_bf_iters;
    int cnt_reads;
    int cnt_stream_err;
    int cnt_read_fail;
    int finished_bf;
    int iters_seen[8][32];
    int flags_seen[5];
    int cq_record_writes;

    // Soft path and statistics
    int cnt_soft_decodes;
    longint cnt_soft_iters;
    longint bin_bits[8];
    longint bin_flips[8];
    int soft_seen;
    int soft_ok_seen;
    int soft_iters_worst;
    int soft_missing_seen;
    int soft_check_seen;
    int lsd_check_seen;
    int lsd_done_seen;
    int sws_busy_requests;
    int sws_waiting_grants;
    int hard_held_decode_cycles;
    int hard_held_soft_done;
    bit [63:0] scratch;
    tb_cw soft_owner;
    longint unsigned spill_expect[870];
    int spill_mismatches;
    int records_by_decoder[4];
    int recovered_by_code[256];
    int rec_desync;
    int late_responses;
    int program_mismatches;
    int programs_done;
    longint unsigned cq_write_cycle[int];

    // Soft prediction held until the design starts its conversion, and the
    // conversion starts and LLR table reads seen
    bit llr_hold;
    tb_job llr_held_job;
    int llr_held_index;
    realtime conv_start_time[$];
    realtime llr_read_time[$];
    int llr_read_index[$];

    function new(tb_mem memory);
      mem = memory;
      erased_code = -1;
    endfunction

    function void clear();
      jobs.delete();
      by_page.delete();
      by_id.delete();
      by_ring.delete();
      expect_q.delete();
      open_reads.delete();
      region.delete();
      cq_ok_writes.delete();
      cq_head = 0;
      records_expected = 0;
      records_done = 0;
      cq_write_errors = 0;
      data_write_errors = 0;
      block_from_id = -1;
      llr_held_job = null;
      conv_start_time.delete();
      llr_read_time.delete();
      llr_read_index.delete();
      clear_counts();
    endfunction

    function void clear_counts();
      foreach (cnt_status[i]) cnt_status[i] = 0;
      cnt_corr_bits = 0;
      cnt_bf_decodes = 0;
      cnt_bf_iters = 0;
      cnt_reads = 0;
      cnt_stream_err = 0;
      cnt_read_fail = 0;
      finished_bf = 0;
      cq_record_writes = 0;
      cnt_soft_decodes = 0;
      cnt_soft_iters = 0;
      foreach (bin_bits[i]) begin
        bin_bits[i] = 0;
        bin_flips[i] = 0;
      end
      soft_seen = 0;
      soft_ok_seen = 0;
      soft_iters_worst = 0;
      soft_missing_seen = 0;
      soft_check_seen = 0;
      lsd_check_seen = 0;
      lsd_done_seen = 0;
      sws_busy_requests = 0;
      sws_waiting_grants = 0;
      hard_held_decode_cycles = 0;
      hard_held_soft_done = 0;
      foreach (records_by_decoder[i]) records_by_decoder[i] = 0;
      foreach (recovered_by_code[i]) recovered_by_code[i] = 0;
      programs_done = 0;
      for (int i = 0; i < 8; i++) for (int j = 0; j < 32; j++) iters_seen[i][j] = 0;
      foreach (flags_seen[i]) flags_seen[i] = 0;
    endfunction

    function int outstanding();
      return records_expected - records_done;
    endfunction

    // Batch queue full while a repeat of a hard job's first read still waits for a codeword, the
    // state in which every response waits one cycle. A given-up record counts as waiting until
    // it is published, so the count of given-up responses is an upper bound.
    function bit batch_wait_state();
      bit repeat_open = 0;
      bit given_up[int];
      foreach (open_reads[t]) begin
        tb_read read = open_reads[t];
        if (!read.is_program && read.job.policy == POL_HARD && read.job.req_cycle.size() >= 2 &&
            (read.mask & ~read.delivered) != 0)
          repeat_open = 1;
      end
      if (!repeat_open) return 0;
      foreach (expect_q[i]) begin
        tb_job job = expect_q[i].job;
        if ((job.policy == POL_HARD && expect_q[i].step_failed) || job.unsupported) given_up[job.id] = 1;
      end
      return given_up.size() >= 8;
    endfunction

    function bit in_jq(bit [63:0] addr);
      return jq_entries != 0 && addr >= jq_base && addr < jq_base + 64'(jq_entries) * 32;
    endfunction

    function bit in_cq(bit [63:0] addr);
      return cq_entries != 0 && addr >= cq_base && addr < cq_base + 64'(cq_entries) * 16;
    endfunction

    // Register a posted job and the records it must produce
    function void add_job(tb_job job);
      int count = 0;
      jobs.push_back(job);
      by_id[job.id] = job;
      by_ring[job.ring_index] = job;
      job.started = 0;
      job.done = 0;
      if (job.invalid && job.mask == 0) begin
        job.cw[0] = new;
        job.cw[0].job = job;
        job.cw[0].index = 0;
        job.cw[0].decided = 1;
        expect_q.push_back(job.cw[0]);
        count = 1;
      end else begin
        for (int k = 0; k < 8; k++) begin
          if (job.mask[k]) begin
            if (job.cw[k] == null) job.cw[k] = new;
            job.cw[k].job = job;
            job.cw[k].index = k;
            job.cw[k].decided = job.invalid || job.unsupported;
            expect_q.push_back(job.cw[k]);
            count++;
          end
        end
      end
      job.rec = job.op == OP_READ && !job.invalid && !job.unsupported && job.policy != POL_HARD;
      if (job.rec) begin
        tkn_rec_time(longint'(cycle));
        void'(tkn_rec_job(job.id, job.die, job.row, job.ptype, job.mask, job.policy, job.lut));
      end
      if (!job.invalid && !job.unsupported) begin
        bit [31:0] key = page_key(job.die, job.row, job.ptype);
        if (by_page.exists(key)) tb_error($sformatf("test reuses page of job %0d", job.id));
        by_page[key] = job;
        for (int k = 0; k < 8; k++) begin
          if (job.mask[k] && job.op == OP_READ) begin
            for (int w = 0; w < DATA_BYTES / 8; w++)
              region[(job.data_addr >> 3) + 64'(k * 256 + w)] = job.id * 16 + k * 2;
            for (int w = 0; w < META_BYTES / 8; w++)
              region[(job.meta_addr >> 3) + 64'(k * 4 + w)] = job.id * 16 + k * 2 + 1;
          end
        end
      end
      job.records = count;
      job.records_left = count;
      records_expected += count;
    endfunction

    // AXI read burst accepted by the slave
    function bit in_scratch(bit [63:0] addr);
      return scratch != 0 && addr >= scratch && addr < scratch + 6960;
    endfunction

    function void on_mem_read(bit [63:0] addr, int bytes, bit err);
      int entry;
      tb_job job;
      if (in_scratch(addr)) begin
        on_readback(addr, bytes, err);
        return;
      end
      if (!in_jq(addr) || !in_jq(addr + 64'(bytes) - 1)) begin
        tb_error($sformatf("AXI read outside the job ring: addr 0x%0h, %0d bytes", addr, bytes));
        return;
      end
      entry = int'((addr - jq_base) >> 5);
      if (((addr - jq_base) >> 5) != ((addr + 64'(bytes) - 1 - jq_base) >> 5))
        tb_debug($sformatf("descriptor read spans entries at 0x%0h", addr));
      if (!by_ring.exists(entry) || by_ring[entry].done) begin
        tb_error($sformatf("AXI read of job ring entry %0d, which holds no posted job", entry));
        return;
      end
      job = by_ring[entry];
      if (!job.fetch_ok) begin
        if (err) job.fetch_errs++;
        else job.fetch_ok = 1;
      end else begin
        if ((addr - jq_base) % 32 < 16)
          tb_error($sformatf("descriptor of job %0d read again from word %0d, not from word 2", job.id,
                             ((addr - jq_base) % 32) / 8));
        if (err) job.reread_errs++;
        else job.rereads++;
      end
    endfunction

    // Last beat of a read burst taken by the block; a fetch ends with its descriptor's last word
    function void on_read_end(bit [63:0] addr, int bytes);
      int entry;
      if (!in_jq(addr) || (addr - jq_base) % 32 != 0) return;
      entry = int'((addr - jq_base) >> 5);
      if (by_ring.exists(entry) && !by_ring[entry].done) by_ring[entry].fetch_end = cycle;
    endfunction

    // AXI write beat committed to memory
    function void on_mem_write(bit [63:0] addr, bit [63:0] data);
      bit [63:0] index = addr >> 3;
      int code;
      tb_cw entry_cw;
      if (in_scratch(addr)) begin
        on_spill(addr, data);
        return;
      end
      if (in_cq(addr)) begin
        int entry = int'((addr - cq_base) >> 4);
        int distance = (entry - cq_head + cq_entries) % cq_entries;
        int window = outstanding() < cq_entries - 1 ? outstanding() : cq_entries - 1;
        if (addr[3] == 0) begin
          if (distance >= window)
            tb_error($sformatf("record written to completion entry %0d, which is not reserved", entry));
          if (cq_ok_writes.exists(entry) && cq_ok_writes[entry] > 0)
            tb_error($sformatf("completion entry %0d written twice", entry));
          cq_ok_writes[entry] = cq_ok_writes.exists(entry) ? cq_ok_writes[entry] + 1 : 1;
          cq_record_writes++;
          cq_write_cycle[entry] = cycle;
        end
        return;
      end
      if (!region.exists(index)) begin
        tb_error($sformatf("AXI write outside every buffer and ring: addr 0x%0h", addr));
        return;
      end
      code = region[index];
      entry_cw = by_id[code / 16].cw[(code / 2) % 8];
      if (entry_cw.completed)
        tb_error($sformatf("job %0d cw %0d buffer written after its completion", code / 16,
                           (code / 2) % 8));
      entry_cw.writes++;
    endfunction

    // AXI write burst answered with an error
    function void on_write_error(bit [63:0] addr, int bytes);
      bit [63:0] index = addr >> 3;
      int code;
      if (in_scratch(addr)) begin
        if (soft_owner == null) begin
          if (rec_desync == 0) tb_error($sformatf("spill write error at 0x%0h with no soft decode", addr));
        end else begin
          soft_owner.soft_spill_err = 1;
          soft_owner.soft_spill_beats += bytes / 8;
        end
        return;
      end
      if (in_cq(addr)) begin
        cq_write_errors++;
        return;
      end
      if (!region.exists(index)) begin
        tb_error($sformatf("AXI write outside every buffer and ring: addr 0x%0h", addr));
        return;
      end
      code = region[index];
      by_id[code / 16].cw[(code / 2) % 8].bus_err = 1;
      data_write_errors++;
    endfunction

    // Request accepted by the channel controller
    function void on_request(int tag, int op, int die, int row, int ptype, bit [55:0] offsets,
                             int sense, int mask, longint unsigned since = 0);
      bit [31:0] key = page_key(die, row, ptype);
      tb_job job;
      tb_read read;
      bit recovery;
      if (op == 0) cnt_reads++;
      if (open_reads.exists(tag)) tb_error($sformatf("request tag %0d reused while outstanding", tag));
      if (!by_page.exists(key)) begin
        tb_error($sformatf("request for page die %0d row 0x%0h type %0d of no job", die, row, ptype));
        return;
      end
      job = by_page[key];
      job.started = 1;
      if (block_from_id >= 0 && job.id >= block_from_id)
        tb_error($sformatf("job %0d started after the drain", job.id));
      read = new;
      read.tag = tag;
      read.job = job;
      read.mask = mask;
      read.sense = sense;
      read.pair = -1;
      open_reads[tag] = read;
      job.req_cycle.push_back(cycle);
      job.req_sense.push_back(sense);
      job.req_mask.push_back(mask);
      job.req_offsets.push_back(offsets);
      if (job.op == OP_WRITE) begin
        program_request(read, op, offsets, sense, mask);
        return;
      end
      if (op != 0) tb_error($sformatf("job %0d: program request for a read job", job.id));
      recovery = 0;
      if (job.rec) begin
        rec_request(read, offsets, since);
        return;
      end
      if (!job.first_sent) begin
        if (mask != job.mask)
          tb_error($sformatf("job %0d: first read mask 0x%02h, expected 0x%02h", job.id, mask, job.mask));
        job.first_sent = 1;
      end else if (job.repeat_mask != 0) begin
        if (mask != job.repeat_mask)
          tb_error($sformatf("job %0d: repeat read mask 0x%02h, expected 0x%02h", job.id, mask,
                             job.repeat_mask));
        job.repeat_mask = 0;
      end else if (auto_recovers && job.policy == POL_AUTO) begin
        recovery = 1;
      end else begin
        tb_error($sformatf("job %0d: unexpected read request, mask 0x%02h", job.id, mask));
      end
      if (!recovery) begin
        if (sense != 0) tb_error($sformatf("job %0d: first-step read with sense %0d", job.id, sense));
        if (offsets != 0) tb_error($sformatf("job %0d: first-step read with offsets 0x%014h", job.id, offsets));
      end
      for (int k = 0; k < 8; k++) begin
        if (mask[k]) begin
          if (job.cw[k] == null || !job.mask[k]) begin
            tb_error($sformatf("job %0d: read asks for codeword %0d outside the mask", job.id, k));
          end else begin
            job.cw[k].reads++;
            if (recovery) job.cw[k].recovery_reads++;
            if (job.cw[k].completed)
              tb_error($sformatf("job %0d cw %0d read after its completion", job.id, k));
            else if (job.cw[k].decided && !recovery)
              tb_error($sformatf("job %0d cw %0d read again after its outcome was known", job.id, k));
            if (job.cw[k].reads > 24)
              tb_error($sformatf("job %0d cw %0d read %0d times", job.id, k, job.cw[k].reads));
          end
        end
      end
    endfunction

    // Codeword delivered intact by the channel controller
    function void on_deliver(int tag, int index, shortint unsigned words[CW_WORDS]);
      tb_read read;
      tb_cw entry;
      int info[8];
      byte unsigned decoded[SECTOR_BYTES];
      int kind;
      if (!open_reads.exists(tag)) begin
        tb_error($sformatf("channel delivered tag %0d with no open read", tag));
        return;
      end
      read = open_reads[tag];
      read.delivered |= 1 << index;
      entry = read.job.cw[index];
      if (entry == null) return;
      if (read.job.rec) begin
        rec_deliver(read, index, words);
        return;
      end
      kind = tkn_model_read_outcome(words, read.job.row, index, decoded, info);
      entry.have_outcome = 1;
      entry.info = info;
      entry.decoded = decoded;
      if (kind == 2 || kind == 3) begin
        cnt_bf_decodes++;
        cnt_bf_iters += info[2];
      end
      if (!(auto_recovers && read.job.policy == POL_AUTO && !outcome_done(entry))) entry.decided = 1;
      tb_debug($sformatf("job %0d cw %0d delivered: kind %0d crc %0d iters %0d corr %0d", read.job.id,
                         index, info[0], info[1], info[2], info[3]));
    endfunction

    function bit outcome_done(tb_cw entry);
      return entry.info[0] == 0 || (entry.info[0] <= 2 && entry.info[1] != 0);
    endfunction

    function void on_stream_error();
      cnt_stream_err++;
    endfunction

    // Response accepted by the block
    function void on_response(int tag, bit fail);
      tb_read read;
      tb_job job;
      if (!open_reads.exists(tag)) begin
        tb_error($sformatf("response for tag %0d with no open read", tag));
        return;
      end
      read = open_reads[tag];
      open_reads.delete(tag);
      job = read.job;
      if (fail) cnt_read_fail++;
      if (read.is_program) begin
        program_response(read, fail);
        return;
      end
      // The channel may answer after the page's last record; the page's state must expect it
      if (job.rec) begin
        rec_response(read, fail);
        return;
      end
      if (job.done && (fail || (read.mask & ~read.delivered) != 0))
        tb_error($sformatf("job %0d: response to tag %0d after the last record, with codewords of mask 0x%02h not delivered",
                           job.id, tag, read.mask & ~read.delivered));
      for (int k = 0; k < 8; k++) begin
        if (read.mask[k] && job.cw[k] != null && (fail || !read.delivered[k])) begin
          tb_cw entry = job.cw[k];
          if (fail) entry.fails++;
          else entry.misses++;
          if (entry.recovery_reads != 0) begin
            // Recovery reads are judged by the final record only
          end else if (entry.reads < 2) begin
            job.repeat_mask |= 1 << k;
          end else begin
            entry.step_failed = 1;
            if (!(auto_recovers && job.policy == POL_AUTO)) entry.decided = 1;
          end
        end
      end
    endfunction

    // Requests of pages that the recovery-policy model follows
    function void rec_request(tb_read read, bit [55:0] offsets, longint unsigned since);
      tb_job job = read.job;
      tkn_rec_time(longint'(cycle));
      tkn_rec_stamp(rec_stamp_now() - (since != 0 && since <= cycle ? longint'(cycle - since) * REC_EDGE_PS : 0));
      if (tkn_rec_request(job.id, read.tag, read.sense, read.mask, longint'(offsets),
                          longint'(since == 0 ? cycle : since)) != 0) begin
        rec_desync++;
        soft_owner = null;
        tb_error($sformatf("job %0d die %0d row 0x%0h type %0d: %s", job.id, job.die, job.row,
                           job.ptype, tkn_rec_message()));
      end
      if (read.sense == 1) begin
        read.pair = tkn_rec_soft_pair(job.id);
        if (read.pair == 0) tkn_model_sfb_start();
      end else if (read.sense != 0) begin
        tb_error($sformatf("job %0d: read request with sense %0d", job.id, read.sense));
      end
      for (int k = 0; k < 8; k++) begin
        if (read.mask[k]) begin
          if (job.cw[k] == null || !job.mask[k]) begin
            tb_error($sformatf("job %0d: read asks for codeword %0d outside the mask", job.id, k));
          end else begin
            job.cw[k].reads++;
            if (job.cw[k].completed)
              tb_error($sformatf("job %0d cw %0d read after its completion", job.id, k));
            if (job.cw[k].reads > 24)
              tb_error($sformatf("job %0d cw %0d read %0d times, above the cap of 1 + 16 + 7", job.id,
                                 k, job.cw[k].reads));
          end
        end
      end
      tb_debug($sformatf("job %0d: request tag %0d sense %0d mask 0x%02h offsets 0x%014h pair %0d",
                         job.id, read.tag, read.sense, read.mask, offsets, read.pair));
    endfunction

    function void rec_deliver(tb_read read, int index, shortint unsigned words[CW_WORDS]);
      tb_job job = read.job;
      tb_cw entry = job.cw[index];
      int info[8];
      byte unsigned decoded[SECTOR_BYTES];
      int kind;
      if (read.sense == 1) begin
        tkn_rec_soft_read(words, job.row, index, read.pair);
        tkn_rec_soft_delivered(job.id, read.tag, index);
        return;
      end
      kind = tkn_model_read_outcome(words, job.row, index, decoded, info);
      if (kind == 2 || kind == 3) begin
        cnt_bf_decodes++;
        cnt_bf_iters += info[2];
      end
      entry.have_outcome = 1;
      entry.info = info;
      if ((kind == 1 || kind == 2) && info[1] != 0) entry.decoded = decoded;
      tkn_rec_hard_outcome(job.id, read.tag, index, info);
      tb_debug($sformatf("job %0d cw %0d delivered: kind %0d crc %0d iters %0d corr %0d weight %0d ones %0d",
                         job.id, index, info[0], info[1], info[2], info[3], info[5], info[4]));
    endfunction

    function void rec_response(tb_read read, bit fail);
      int result;
      tkn_rec_time(longint'(cycle));
      tkn_rec_stamp(rec_stamp_now());
      result = tkn_rec_response(read.job.id, read.tag, fail);
      if (read.job.done) late_responses++;
      if (result < 0) begin
        rec_desync++;
        tb_error($sformatf("job %0d: %s", read.job.id, tkn_rec_message()));
      end else if ((result & REC_RSP_DECODE) != 0) begin
        if (llr_hold) begin
          if (llr_held_job != null) tb_error($sformatf("job %0d: soft decode due while one waits for its table read", read.job.id));
          llr_held_job = read.job;
          llr_held_index = result & 7;
        end else begin
          soft_decode(read.job, result & 7);
        end
      end
    endfunction

    // Soft decode of the merged reads with the job's active LLR table
    function void soft_decode(tb_job job, int index);
      int result[21];
      byte unsigned sector[SECTOR_BYTES];
      longint unsigned spill[870];
      tb_cw entry = job.cw[index];
      int unsigned table_word = tkn_model_get_reg(int'(reg_addr("TKN_LLR_ACT", job.lut)));
      tkn_rec_soft_decode(table_word, result, sector, spill);
      entry.soft_decoded = 1;
      entry.soft_result = result;
      entry.soft_sector = sector;
      entry.soft_spill_err = 0;
      entry.soft_spill_beats = 0;
      entry.soft_rb_rounds = 0;
      entry.soft_rb_err = '{default: 0};
      entry.soft_rb_beats = 0;
      entry.soft_check = tkn_model_lms_check_pass() != 0;
      entry.lsd_ends = 0;
      entry.lsd_check = 0;
      if (entry.soft_check) soft_check_seen++;
      spill_expect = spill;
      soft_owner = entry;
      cnt_soft_decodes++;
      cnt_soft_iters += result[2];
      soft_seen++;
      if (result[0] != 0 && result[1] != 0) soft_ok_seen++;
      if (result[2] > soft_iters_worst) soft_iters_worst = result[2];
      tkn_rec_soft_result(job.id, index, result[0], result[1], result[2], result[3]);
      tb_info($sformatf("job %0d cw %0d: soft decode with table 0x%08h: success %0d, CRC %0d, %0d iterations, %0d corrected%s",
                        job.id, index, table_word, result[0], result[1], result[2], result[3],
                        entry.soft_check ? ", decided by the check pass" : ""));
    endfunction

    // Conversion request accepted by tkn_sfb
    function void on_conv_start();
      conv_start_time.push_back($realtime);
    endfunction

    // LLR table read of a conversion at the port of tkn_reg
    function void on_llr_read(int index);
      llr_read_time.push_back($realtime);
      llr_read_index.push_back(index);
    endfunction

    // End of a layered decode at the design's decoder port
    function void on_lsd_done(bit ok, int iters, bit check);
      lsd_done_seen++;
      if (soft_owner == null) begin
        if (rec_desync == 0) tb_error($sformatf("layered decoder done (ok %0d, %0d iterations) with no soft decode", ok, iters));
        return;
      end
      soft_owner.lsd_ends++;
      soft_owner.lsd_check = check;
      if (check) lsd_check_seen++;
      tb_debug($sformatf("job %0d cw %0d: layered decoder done, ok %0d, %0d iterations, %s",
                         soft_owner.job.id, soft_owner.index, ok, iters,
                         check ? "after the check pass" : "on the flags"));
    endfunction

    // The design's decode must end as the model's did: on the flags or at the check pass
    function void check_soft_end(tb_cw expected, string where);
      if (expected.lsd_ends != 1) begin
        tb_error($sformatf("%s: %0d layered decoder ends for one soft decode", where, expected.lsd_ends));
        return;
      end
      if (expected.lsd_check != expected.soft_check)
        tb_error($sformatf("%s: the layered decoder ended %s, the model %s", where,
                           expected.lsd_check ? "at the check pass" : "on the flags",
                           expected.soft_check ? "at the check pass" : "on the flags"));
    endfunction

    // Bin spill writes, compared beat by beat with the model's bins
    function void on_spill(bit [63:0] addr, bit [63:0] data);
      int beat = int'((addr - scratch) >> 3);
      // A page that left the recovery model was reported then, and its soft decodes are not followed
      if (soft_owner == null) begin
        if (rec_desync == 0) tb_error($sformatf("spill write at 0x%0h with no soft decode", addr));
        return;
      end
      soft_owner.soft_spill_beats++;
      if (data != spill_expect[beat]) begin
        spill_mismatches++;
        if (spill_mismatches <= 5)
          tb_error($sformatf("job %0d cw %0d: spill beat %0d is 0x%016h, the model's bins give 0x%016h",
                             soft_owner.job.id, soft_owner.index, beat, data, spill_expect[beat]));
      end
    endfunction

    function void on_readback(bit [63:0] addr, int bytes, bit err);
      if (soft_owner == null) begin
        if (rec_desync == 0) tb_error($sformatf("read-back at 0x%0h with no soft decode", addr));
        return;
      end
      if (soft_owner.soft_spill_err)
        tb_error($sformatf("job %0d cw %0d: bins read back after a spill write error", soft_owner.job.id,
                           soft_owner.index));
      if (addr == scratch) soft_owner.soft_rb_rounds++;
      if (soft_owner.soft_rb_rounds > 2)
        tb_error($sformatf("job %0d cw %0d: read-back started a third time", soft_owner.job.id,
                           soft_owner.index));
      if (err && soft_owner.soft_rb_rounds <= 2) soft_owner.soft_rb_err[soft_owner.soft_rb_rounds] = 1;
      soft_owner.soft_rb_beats += bytes / 8;
    endfunction

    // Expected statistics-missing flag of a soft success
    function bit stats_missing(tb_cw entry);
      return entry.soft_spill_err || (entry.soft_rb_err[1] && entry.soft_rb_err[2]);
    endfunction

    function string rec_diff(tb_cw expected, int want[12], int fields[16], bit [63:0] w1, bit missing);
      string diff = "";
      int flags = want[REC_F_FLAGS];
      int corr = want[REC_F_CORR];
      bit [55:0] offsets = {want[REC_F_OFF_HI][23:0], want[REC_F_OFF_LO]};
      if (expected.bus_err || expected.reread_err) flags |= FL_BUS_ERR;
      if (want[REC_F_SOFT] != 0 && missing) begin
        flags |= FL_STATS_MISSING;
        corr = 0;
      end
      if (fields[2] != want[REC_F_STATUS])
        diff = {diff, $sformatf(" STATUS %s (expected %s)", status_name(fields[2]), status_name(want[REC_F_STATUS]))};
      if (fields[3] != flags) diff = {diff, $sformatf(" FLAGS 0x%02h (expected 0x%02h)", fields[3], flags)};
      if (fields[4] != want[REC_F_DECODER])
        diff = {diff, $sformatf(" DECODER %0d (expected %0d)", fields[4], want[REC_F_DECODER])};
      if (fields[5] != corr) diff = {diff, $sformatf(" CORR_BITS %0d (expected %0d)", fields[5], corr)};
      if (fields[6] != want[REC_F_ITERS])
        diff = {diff, $sformatf(" ITERS %0d (expected %0d)", fields[6], want[REC_F_ITERS])};
      if (fields[7] != want[REC_F_READS])
        diff = {diff, $sformatf(" READS %0d (expected %0d)", fields[7], want[REC_F_READS])};
      if (fields[8] != want[REC_F_CODE])
        diff = {diff, $sformatf(" LEVEL_CODE 0x%02h (expected 0x%02h)", fields[8], want[REC_F_CODE])};
      if (w1[63:8] != offsets)
        diff = {diff, $sformatf(" LEVEL_OFFSETS 0x%014h (expected 0x%014h)", w1[63:8], offsets)};
      return diff;
    endfunction

    // Record of a page that the recovery-policy model follows
    function void rec_record(tb_cw expected, int fields[16], bit [63:0] w0, bit [63:0] w1, string where);
      tb_job job = expected.job;
      int want[12];
      int count;
      int matched = -1;
      string first_diff = "";
      bit missing = 0;
      want = '{default: 0};
      count = tkn_rec_record(job.id, expected.index, want);
      if (count == 0) begin
        tb_error($sformatf("%s: %s completion before the recovery policy decided the codeword", where,
                           status_name(fields[2])));
        return;
      end
      if (expected.soft_decoded && expected.soft_result[0] != 0 && expected.soft_result[1] != 0) begin
        missing = stats_missing(expected);
        if (expected.soft_spill_beats != 870)
          tb_error($sformatf("%s: %0d spill beats, expected 870", where, expected.soft_spill_beats));
        if (!expected.soft_spill_err && expected.soft_rb_rounds == 0)
          tb_error($sformatf("%s: soft success completed without a read-back of the bins", where));
        if (expected.soft_rb_err[1] && expected.soft_rb_rounds < 2)
          tb_error($sformatf("%s: read-back error not followed by a second read-back", where));
      end
      if (expected.soft_decoded) check_soft_end(expected, where);
      if ((fields[3] & FL_BUS_ERR) != 0 && !expected.bus_err && job.reread_errs > 0) begin
        job.reread_errs--;
        expected.reread_err = 1;
      end
      for (int c = 0; c < count && matched < 0; c++) begin
        string diff;
        want = '{default: 0};
        want[0] = c;
        void'(tkn_rec_record(job.id, expected.index, want));
        diff = rec_diff(expected, want, fields, w1, missing);
        if (diff == "") matched = c;
        else if (c == 0) first_diff = diff;
      end
      if (matched < 0) begin
        tb_error($sformatf("%s:%s%s", where, first_diff,
                           count > 1 ? $sformatf(" (none of %0d allowed records match)", count) : ""));
        want = '{default: 0};
        void'(tkn_rec_record(job.id, expected.index, want));
      end
      tb_debug($sformatf("%s: %s flags 0x%02h decoder %0d iters %0d corr %0d reads %0d code 0x%02h",
                         where, status_name(fields[2]), fields[3], fields[4], fields[6], fields[5], fields[7],
                         fields[8]));
      tkn_rec_keep(job.id, expected.index, fields[2], fields[7], fields[8]);
      tkn_rec_published(job.id, expected.index);
      if (want[REC_F_SOFT] != 0 && !missing && fields[2] == ST_RECOVERED) begin
        for (int b = 0; b < 8; b++) begin
          bin_bits[b] += expected.soft_result[4 + b];
          bin_flips[b] += expected.soft_result[12 + b];
        end
      end
      if (missing && fields[2] == ST_RECOVERED) soft_missing_seen++;
      if (expected.bus_err) begin
        // The data is not valid after a write error
      end else if (expected.reread_err) begin
        if (expected.writes != 0)
          tb_error($sformatf("%s: %0d buffer beats written after a descriptor re-read error", where,
                             expected.writes));
      end else if (want[REC_F_WRITTEN] != 0 && (fields[3] & FL_BUS_ERR) == 0) begin
        check_data(expected, where, fields[2] == ST_RECOVERED);
      end else if (want[REC_F_WRITTEN] == 0 && expected.writes != 0) begin
        tb_error($sformatf("%s: %0d buffer beats written for a %s completion", where, expected.writes,
                           status_name(fields[2])));
      end
    endfunction

    // Write jobs
    function void program_request(tb_read read, int op, bit [55:0] offsets, int sense, int mask);
      tb_job job = read.job;
      read.is_program = 1;
      if (op != 1) tb_error($sformatf("job %0d: read request for a write job", job.id));
      if (sense != 2) tb_error($sformatf("job %0d: program request with sense %0d", job.id, sense));
      if (mask != 8'hFF) tb_error($sformatf("job %0d: program request with mask 0x%02h", job.id, mask));
      if (offsets != 0) tb_error($sformatf("job %0d: program request with offsets 0x%014h", job.id, offsets));
      if (job.first_sent) tb_error($sformatf("job %0d: second program request", job.id));
      job.first_sent = 1;
      for (int k = 0; k < 8; k++) job.cw[k].reads++;
    endfunction

    // One beat of the channel write stream
    function void on_program_beat(int tag, int position, shortint unsigned data);
      tb_read read;
      tb_cw entry;
      int word = position % CW_WORDS;
      if (!open_reads.exists(tag) || !open_reads[tag].is_program) begin
        tb_error($sformatf("channel write stream beat for tag %0d, which has no open program", tag));
        return;
      end
      read = open_reads[tag];
      entry = read.job.cw[position / CW_WORDS];
      if (data != entry.prog.words[word]) begin
        program_mismatches++;
        if (program_mismatches <= 5)
          tb_error($sformatf("job %0d cw %0d: write stream word %0d is 0x%04h, the model encodes 0x%04h",
                             read.job.id, position / CW_WORDS, word, data, entry.prog.words[word]));
      end
      read.program_beats++;
    endfunction

    function void program_response(tb_read read, bit fail);
      tb_job job = read.job;
      if (read.program_beats != 8 * CW_WORDS)
        tb_error($sformatf("job %0d: program response after %0d of %0d write stream beats", job.id,
                           read.program_beats, 8 * CW_WORDS));
      for (int k = 0; k < 8; k++) begin
        job.cw[k].prog_done = 1;
        job.cw[k].prog_fail = fail;
        job.cw[k].decided = 1;
      end
      programs_done++;
    endfunction

    function void write_record(tb_cw expected, int fields[16], bit [63:0] w0, bit [63:0] w1, string where);
      int status = ST_CLEAN;
      int flags = 0;
      string diff = "";
      if (!expected.prog_done) begin
        tb_error($sformatf("%s: write completion before the program response", where));
        return;
      end
      if (expected.prog_fail) flags |= FL_READ_FAIL;
      if (expected.host_beats != 260) flags |= FL_INVALID;
      if (flags != 0) status = ST_UNCORR;
      if (fields[2] != status)
        diff = {diff, $sformatf(" STATUS %s (expected %s)", status_name(fields[2]), status_name(status))};
      if (fields[3] != flags) diff = {diff, $sformatf(" FLAGS 0x%02h (expected 0x%02h)", fields[3], flags)};
      if (fields[4] != DEC_NONE) diff = {diff, $sformatf(" DECODER %0d (expected 0)", fields[4])};
      if (fields[5] != 0) diff = {diff, $sformatf(" CORR_BITS %0d (expected 0)", fields[5])};
      if (fields[6] != 0) diff = {diff, $sformatf(" ITERS %0d (expected 0)", fields[6])};
      if (fields[7] != 1) diff = {diff, $sformatf(" READS %0d (expected 1)", fields[7])};
      if (fields[8] != CODE_NONE) diff = {diff, $sformatf(" LEVEL_CODE 0x%02h (expected 0xff)", fields[8])};
      if (w1[63:8] != 0) diff = {diff, $sformatf(" LEVEL_OFFSETS 0x%014h (expected 0)", w1[63:8])};
      if (diff != "") tb_error($sformatf("%s:%s", where, diff));
      tb_debug($sformatf("%s: write %s flags 0x%02h", where, status_name(fields[2]), fields[3]));
    endfunction

    function void predict(tb_cw entry, output tb_pred_t pred);
      tb_job job = entry.job;
      pred = '{default: 0};
      pred.reads = entry.reads;
      pred.code = CODE_NONE;
      pred.status = ST_UNCORR;
      if (job.invalid) begin
        pred.flags = FL_INVALID;
        pred.reads = 0;
        return;
      end
      if (job.unsupported) begin
        pred.flags = FL_UNSUPPORTED;
        pred.reads = 0;
        return;
      end
      if (!entry.have_outcome) begin
        pred.flags = FL_READ_FAIL;
      end else if (entry.info[0] == 0) begin
        pred.status = ST_ERASED;
        pred.code = erased_code < 0 ? CODE_DEFAULT : erased_code;
      end else if (entry.info[0] == 1) begin
        if (entry.info[1] != 0) begin
          pred.status = ST_CLEAN;
          pred.code = CODE_DEFAULT;
          pred.written = 1;
        end else begin
          pred.status = ST_CRC;
        end
      end else if (entry.info[0] == 2) begin
        pred.decoder = DEC_BF;
        pred.iters = entry.info[2];
        if (entry.info[1] != 0) begin
          pred.status = ST_CORRECTED;
          pred.corr = entry.info[3];
          pred.code = CODE_DEFAULT;
          pred.written = 1;
        end else begin
          pred.status = ST_CRC;
        end
      end else begin
        pred.decoder = DEC_BF;
        pred.iters = entry.info[2];
      end
      if ((pred.status == ST_UNCORR || pred.status == ST_CRC) && (entry.fails > 0 || entry.misses > 0))
        pred.flags |= FL_READ_FAIL;
      if (auto_recovers && job.policy == POL_AUTO && pred.status != ST_CLEAN &&
          pred.status != ST_CORRECTED && pred.status != ST_ERASED)
        pred.loose = 1;
    endfunction

    // Record read by the host from completion entry 'entry'
    function void on_record(int entry, bit [63:0] w0, bit [63:0] w1);
      int fields[16];
      tb_cw expected;
      tb_job job;
      tb_pred_t pred;
      string where;
      string diff;
      int flags_expected;
      records_done++;
      cq_ok_writes[entry] = 0;
      cq_head = (entry + 1) % cq_entries;
      tkn_tb_cpl_fields(w0, w1, fields);
      if (fields[2] < 8) cnt_status[fields[2]]++;
      cnt_corr_bits += fields[5];
      if (fields[2] == ST_CLEAN || fields[4] == DEC_BF) finished_bf++;
      if (fields[2] < 8) iters_seen[fields[2]][fields[6]]++;
      foreach (flags_seen[i]) if (fields[3][i]) flags_seen[i]++;
      if (expect_q.size() == 0) begin
        tb_error($sformatf("unexpected completion in entry %0d: tag %0d cw %0d status %0d", entry,
                           fields[0], fields[1], fields[2]));
        return;
      end
      expected = expect_q.pop_front();
      job = expected.job;
      expected.record_cycle = cq_write_cycle.exists(entry) ? cq_write_cycle[entry] : cycle;
      where = $sformatf("entry %0d job %0d cw %0d", entry, job.id, expected.index);
      if (fields[0] != (job.tag & 16'hFFFF) || fields[1] != expected.index) begin
        tb_error($sformatf("%s: record is for tag %0d cw %0d, expected tag %0d cw %0d (job order)",
                           where, fields[0], fields[1], job.tag & 16'hFFFF, expected.index));
        return;
      end
      if (w0[19] || w0[31] || w0[47] || w0[55:53] != 0 || w0[63:61] != 0)
        tb_error($sformatf("%s: reserved record bits set, word 0 0x%016h", where, w0));
      if (fields[4] < 4) records_by_decoder[fields[4]]++;
      if (fields[2] == ST_RECOVERED) recovered_by_code[fields[8] & 255]++;
      expected.last_code = fields[8];
      expected.last_offsets = w1[63:8];
      if ((job.op == OP_WRITE && !job.invalid) || job.rec) begin
        if (job.op == OP_WRITE) write_record(expected, fields, w0, w1, where);
        else rec_record(expected, fields, w0, w1, where);
        expected.completed = 1;
        expected.last_status = fields[2] & 7;
        job.records_left--;
        if (job.records_left == 0) retire(job);
        return;
      end
      if (!expected.decided)
        tb_error($sformatf("%s: completed while its first-step reads were still open", where));
      predict(expected, pred);
      flags_expected = pred.flags;
      if (expected.bus_err) flags_expected |= FL_BUS_ERR;
      if ((fields[3] & FL_BUS_ERR) != 0 && !expected.bus_err && pred.written && job.reread_errs > 0) begin
        job.reread_errs--;
        expected.reread_err = 1;
        flags_expected |= FL_BUS_ERR;
      end
      diff = "";
      if (pred.loose) begin
        if (fields[2] == ST_RECOVERED) pred.written = 1;
        if (fields[2] != ST_RECOVERED && fields[2] != ST_UNCORR && fields[2] != ST_CRC)
          diff = {diff, $sformatf(" STATUS %s", status_name(fields[2]))};
      end else begin
        if (fields[2] != pred.status)
          diff = {diff, $sformatf(" STATUS %s (expected %s)", status_name(fields[2]), status_name(pred.status))};
        if (fields[3] != flags_expected)
          diff = {diff, $sformatf(" FLAGS 0x%02h (expected 0x%02h)", fields[3], flags_expected)};
        if (fields[4] != pred.decoder)
          diff = {diff, $sformatf(" DECODER %0d (expected %0d)", fields[4], pred.decoder)};
        if (fields[5] != pred.corr)
          diff = {diff, $sformatf(" CORR_BITS %0d (expected %0d)", fields[5], pred.corr)};
        if (fields[6] != pred.iters)
          diff = {diff, $sformatf(" ITERS %0d (expected %0d)", fields[6], pred.iters)};
        if (fields[7] != pred.reads)
          diff = {diff, $sformatf(" READS %0d (expected %0d)", fields[7], pred.reads)};
        if (fields[8] != pred.code)
          diff = {diff, $sformatf(" LEVEL_CODE 0x%02h (expected 0x%02h)", fields[8], pred.code)};
        if (pred.code == CODE_DEFAULT || pred.code == CODE_NONE) begin
          if (w1[63:8] != 0) diff = {diff, $sformatf(" LEVEL_OFFSETS 0x%014h (expected 0)", w1[63:8])};
        end
      end
      if (diff != "") tb_error($sformatf("%s:%s", where, diff));
      tb_debug($sformatf("%s: %s flags 0x%02h iters %0d corr %0d reads %0d", where,
                         status_name(fields[2]), fields[3], fields[6], fields[5], fields[7]));
      if (expected.bus_err) begin
        // Skip the data, which is not valid after a write error
      end else if (expected.reread_err) begin
        if (expected.writes != 0)
          tb_error($sformatf("%s: %0d buffer beats written after a descriptor re-read error", where,
                             expected.writes));
      end else if (pred.written && (fields[3] & FL_BUS_ERR) == 0) begin
        check_data(expected, where, fields[2] == ST_RECOVERED);
      end else if (!pred.written && expected.writes != 0) begin
        tb_error($sformatf("%s: %0d buffer beats written for a %s completion", where, expected.writes,
                           status_name(fields[2])));
      end
      expected.completed = 1;
      expected.last_status = fields[2] & 7;
      job.records_left--;
      if (job.records_left == 0) retire(job);
    endfunction

    // Compare the written sector and metadata with the model's decision
    function void check_data(tb_cw entry, string where, bit original);
      tb_job job = entry.job;
      bit [63:0] base = job.data_addr + 64'(entry.index) * DATA_BYTES;
      bit [63:0] meta = job.meta_addr + 64'(entry.index) * META_BYTES;
      int bad = 0;
      int first = -1;
      for (int b = 0; b < SECTOR_BYTES; b++) begin
        byte unsigned seen;
        byte unsigned want = original ? entry.sector[b] : entry.decoded[b];
        seen = b < DATA_BYTES ? mem.read8(base + 64'(b)) : mem.read8(meta + 64'(b - DATA_BYTES));
        if (seen != want) begin
          bad++;
          if (first < 0) first = b;
        end
      end
      if (bad != 0)
        tb_error($sformatf("%s: %0d written bytes differ from the model, first at sector byte %0d", where,
                           bad, first));
      if (entry.writes < (DATA_BYTES + META_BYTES) / 8)
        tb_error($sformatf("%s: only %0d of 260 buffer beats written", where, entry.writes));
    endfunction

    function void retire(tb_job job);
      string summary = "";
      int counts[8];
      foreach (counts[i]) counts[i] = 0;
      for (int k = 0; k < 8; k++) if (job.cw[k] != null && job.cw[k].completed) counts[job.cw[k].last_status]++;
      foreach (counts[i]) if (counts[i] != 0) summary = {summary, $sformatf(" %s %0d", status_name(i), counts[i])};
      tb_info($sformatf("job %0d complete (%0d of %0d records):%s", job.id, records_done, records_expected,
                        summary));
      job.done = 1;
      if (!job.invalid && !job.unsupported) begin
        by_page.delete(page_key(job.die, job.row, job.ptype));
        for (int k = 0; k < 8; k++) begin
          if (job.mask[k]) begin
            for (int w = 0; w < DATA_BYTES / 8; w++)
              region.delete((job.data_addr >> 3) + 64'(k * 256 + w));
            for (int w = 0; w < META_BYTES / 8; w++)
              region.delete((job.meta_addr >> 3) + 64'(k * 4 + w));
          end
        end
      end
      if (job.reread_errs != 0)
        tb_error($sformatf("job %0d: %0d descriptor re-read errors without a bus-error completion", job.id,
                           job.reread_errs));
      if (job.repeat_mask != 0)
        tb_error($sformatf("job %0d: repeat read of mask 0x%02h never requested", job.id, job.repeat_mask));
    endfunction

    function void final_check();
      if (expect_q.size() != 0)
        tb_error($sformatf("%0d completions never arrived, first job %0d cw %0d", expect_q.size(),
                           expect_q[0].job.id, expect_q[0].index));
      if (open_reads.size() != 0) tb_error($sformatf("%0d reads still open at the end", open_reads.size()));
    endfunction
  endclass

  // Testbench environment shared by the bus models and the tests
  class tb_env;
    tb_rand rng;
    tb_mem mem;
    tb_sb sb;
    tb_axi_cfg axi;
    tb_chan_cfg chan;
    tb_page pages[bit [31:0]];
    int unsigned seed;

    // Bus model state published every cycle
    int chan_busy;
    int chan_beat;
    int axi_busy;
    int axi_write_pending;
    int axi_read_pending;
    int axi_b_pending;
    bit chan_req_waiting;
    int chan_rsp_pending;
    int chan_prog_beats;
    int rd_beats_taken;

    // Response port measurements and the last beat of each page's latest read
    int rsp_taken;
    int rsp_run_max;
    int rsp_fail_pairs;
    int rsp_wait_max;
    longint unsigned last_close[bit [31:0]];
    // Response offered and not taken in the last cycle: its tag (-1 for none) and cycles waited
    int rsp_held_tag = -1;
    int rsp_held_cycles;

    // Host write stream: beats with TLAST in bit 64
    bit [64:0] host_beats[$];
    int host_gap_pm;
    bit host_hold;
    int host_taken;
    int wr_gap_between_max;
    int wr_gap_inside_max;

    // Pages programmed through the channel go to the cell model when listed here
    bit store_tlc[bit [31:0]];

    function new(int unsigned run_seed);
      seed = run_seed;
      rng = new(run_seed);
      mem = new;
      sb = new(mem);
      axi = new;
      chan = new;
    endfunction

    // Keep a programmed page for later reads
    function void store_page(int die, int row, int ptype, shortint unsigned words[8*CW_WORDS]);
      bit [31:0] key = page_key(die, row, ptype);
      if (!pages.exists(key)) begin
        pages[key] = new;
        pages[key].die = die;
        pages[key].row = row;
        pages[key].ptype = ptype;
      end
      if (store_tlc.exists(key)) begin
        tkn_model_tlc_program(die, row, ptype, words);
        pages[key].tlc = 1;
        return;
      end
      pages[key].tlc = 0;
      for (int k = 0; k < 8; k++) begin
        pages[key].image[k] = new;
        for (int w = 0; w < CW_WORDS; w++) pages[key].image[k].words[w] = words[k*CW_WORDS+w];
      end
    endfunction

    // Raw read of one codeword as the channel returns it
    function void read_words(int die, int row, int ptype, bit [55:0] offsets, int cw,
                             output shortint unsigned words[CW_WORDS], input int sense = 0);
      bit [31:0] key = page_key(die, row, ptype);
      tb_page page;
      if (pages.exists(key)) begin
        page = pages[key];
        if (page.tlc) begin
          byte levels[7];
          for (int l = 0; l < 7; l++) levels[l] = offsets[8*l+:8];
          void'(tkn_model_tlc_read(die, row, ptype, levels, cw, words));
          return;
        end
        if (page.at_offsets.exists({3'(cw), offsets})) begin
          words = page.at_offsets[{3'(cw), offsets}].words;
          return;
        end
        if (page.image[cw] != null) begin
          words = page.image[cw].words;
          if (page.soft_noise > 0.0 && (offsets != 0 || sense == 1)) void'(tkn_model_bsc(rng.next(), page.soft_noise, words));
          return;
        end
      end
      foreach (words[i]) words[i] = 16'hFFFF;
    endfunction
  endclass

  tb_env env;

`include "tkn_tb_host.svh"
`include "tkn_tb_tests.svh"
`include "tkn_tb_soft_tests.svh"
`include "tkn_tb_rec_tests.svh"
`include "tkn_tb_write_tests.svh"
`include "tkn_tb_engine_tests.svh"
`include "tkn_tb_commit_tests.svh"
`include "tkn_tb_hold_tests.svh"
`include "tkn_tb_soft_edge_tests.svh"
`include "tkn_tb_ring_edge_tests.svh"
`include "tkn_tb_rec_mix_tests.svh"
`include "tkn_tb_rsp_tests.svh"
`include "tkn_tb_boundary_tests.svh"
`include "tkn_tb_level_tests.svh"
`include "tkn_tb_admit_tests.svh"

endpackage
