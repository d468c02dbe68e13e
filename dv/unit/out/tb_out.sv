// Output unit testbench

import "DPI-C" function int unsigned tb_out_crc32(
  input int unsigned crc,
  input bit [127:0] data,
  input int nbytes
);

module tb_out;

  `include "tkn_defs.vh"

  localparam int AW = 40;
  localparam int CLK_HALF = 5;
  localparam int SECTOR_BYTES = 2048;
  localparam int META_BYTES = 32;
  localparam int CRC_COVER = 2076;
  localparam int CRC_COLUMN = 129;
  localparam int DATA_BEATS = 256;
  localparam int WRITE_BEATS = 260;
  localparam int PAGE = 4096;
  localparam int CASE_CYCLES = 600000;
  localparam int MAX_ERRORS_SHOWN = 12;
  localparam logic [AW-1:0] JQ_BASE = 40'h3A_0040_1000;
  localparam longint COUNT_MAX = 64'h0000_0000_FFFF_FFFF;

  // Codeword in a slot with its job's buffer addresses
  class codeword;
    int serial;
    bit is_soft;
    logic [TKN_KIND_W-1:0] kind;
    bit dec_ok;
    bit crc_ok;
    int job;
    int cw;
    int tag;
    int code;
    int iters;
    int corr;
    int weight;
    int ones;
    logic [TKN_Z-1:0] column[TKN_COLS];
    logic [AW-1:0] data_addr;
    logic [AW-1:0] meta_addr;

    function automatic logic [7:0] byte_at(input int index);
      return column[index/16][8*(index%16)+:8];
    endfunction
  endclass

  typedef struct {
    logic [AW-1:0] addr;
    int beats;
    int beat;
    int err_beat;
    int wait_cycles;
  } read_burst_t;

  typedef struct {
    logic [AW-1:0] addr;
    int beats;
    int beat;
  } write_burst_t;

  typedef struct {
    int wait_cycles;
    bit err;
  } response_t;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #CLK_HALF clk = ~clk;

  // Output queue of the buffer manager
  logic cbm_out_valid;
  wire out_cbm_ready;
  logic cbm_out_soft;
  logic [TKN_KIND_W-1:0] cbm_out_kind;
  logic cbm_out_dec_ok;
  logic [TKN_JOB_W-1:0] cbm_out_job;
  logic [TKN_CW_W-1:0] cbm_out_cw;
  logic [TKN_TAG_W-1:0] cbm_out_tag;
  logic [TKN_CODE_W-1:0] cbm_out_code;
  logic [TKN_ITER_W-1:0] cbm_out_iters;
  logic [TKN_CORR_W-1:0] cbm_out_corr;
  logic [TKN_WEIGHT_W-1:0] cbm_out_weight;
  logic [TKN_ONES_W-1:0] cbm_out_ones;
  wire out_cbm_rd_en;
  wire [TKN_COL_W-1:0] out_cbm_rd_col;
  logic [TKN_Z-1:0] cbm_out_rd_data;
  wire out_cbm_free;
  wire out_cbm_free_rb;

  // Job table stand-in, which answers from a register
  wire [TKN_JOB_W-1:0] out_jt_id;
  logic [AW-1:0] jt_out_desc_addr = '0;

  always @(posedge clk) jt_out_desc_addr <= JQ_BASE + AW'(32) * AW'(out_jt_id) + AW'(16);

  // AXI client
  wire out_reg_ar_valid;
  logic reg_out_ar_ready;
  wire [AW-1:0] out_reg_ar_addr;
  wire [TKN_AXI_LEN_W-1:0] out_reg_ar_len;
  logic reg_out_r_valid;
  wire out_reg_r_ready;
  logic [TKN_AXI_DATA_W-1:0] reg_out_r_data;
  logic reg_out_r_err;
  logic reg_out_r_last;
  wire out_reg_aw_valid;
  logic reg_out_aw_ready;
  wire [AW-1:0] out_reg_aw_addr;
  wire [TKN_AXI_LEN_W-1:0] out_reg_aw_len;
  wire out_reg_w_valid;
  logic reg_out_w_ready;
  wire [TKN_AXI_DATA_W-1:0] out_reg_w_data;
  wire out_reg_w_last;
  logic reg_out_b_valid;
  wire out_reg_b_ready;
  logic reg_out_b_err;

  // Outcomes
  wire out_rrs_res_valid;
  logic rrs_out_res_ready;
  wire [TKN_RES_W-1:0] out_rrs_res_kind;
  wire [TKN_JOB_W-1:0] out_rrs_res_job;
  wire [TKN_CW_W-1:0] out_rrs_res_cw;
  wire [TKN_TAG_W-1:0] out_rrs_res_tag;
  wire [TKN_CODE_W-1:0] out_rrs_res_code;
  wire [TKN_ITER_W-1:0] out_rrs_res_iters;
  wire [TKN_CORR_W-1:0] out_rrs_res_corr;
  wire out_rrs_res_decoded;
  wire out_rrs_res_bus_err;
  wire [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  wire [TKN_ONES_W-1:0] out_rrs_res_ones;
  wire out_rrs_res_soft;

  // Statistics
  logic reg_out_stats_clear;
  logic [TKN_CNT_IDX_W-1:0] reg_out_cnt_idx;
  wire [31:0] out_reg_cnt_data;
  logic reg_out_cpl_event;
  logic [3:0] reg_out_cpl_status;
  logic [TKN_CORR_W-1:0] reg_out_cpl_corr;
  logic ing_stream_err;
  logic rrs_read_sent;
  logic rrs_read_fail;
  logic bfd_cbm_done;
  logic [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  logic lsd_cbm_done;
  logic [TKN_ITER_W-1:0] lsd_cbm_done_iters;

  tkn_out #(
      .TKN_ADDR_W(AW)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_out_valid      (cbm_out_valid),
      .out_cbm_ready      (out_cbm_ready),
      .cbm_out_soft       (cbm_out_soft),
      .cbm_out_kind       (cbm_out_kind),
      .cbm_out_dec_ok     (cbm_out_dec_ok),
      .cbm_out_job        (cbm_out_job),
      .cbm_out_cw         (cbm_out_cw),
      .cbm_out_tag        (cbm_out_tag),
      .cbm_out_code       (cbm_out_code),
      .cbm_out_iters      (cbm_out_iters),
      .cbm_out_corr       (cbm_out_corr),
      .cbm_out_weight     (cbm_out_weight),
      .cbm_out_ones       (cbm_out_ones),
      .out_cbm_rd_en      (out_cbm_rd_en),
      .out_cbm_rd_col     (out_cbm_rd_col),
      .cbm_out_rd_data    (cbm_out_rd_data),
      .out_cbm_free       (out_cbm_free),
      .out_cbm_free_rb    (out_cbm_free_rb),
      .out_jt_id          (out_jt_id),
      .jt_out_desc_addr   (jt_out_desc_addr),
      .out_reg_ar_valid   (out_reg_ar_valid),
      .reg_out_ar_ready   (reg_out_ar_ready),
      .out_reg_ar_addr    (out_reg_ar_addr),
      .out_reg_ar_len     (out_reg_ar_len),
      .reg_out_r_valid    (reg_out_r_valid),
      .out_reg_r_ready    (out_reg_r_ready),
      .reg_out_r_data     (reg_out_r_data),
      .reg_out_r_err      (reg_out_r_err),
      .reg_out_r_last     (reg_out_r_last),
      .out_reg_aw_valid   (out_reg_aw_valid),
      .reg_out_aw_ready   (reg_out_aw_ready),
      .out_reg_aw_addr    (out_reg_aw_addr),
      .out_reg_aw_len     (out_reg_aw_len),
      .out_reg_w_valid    (out_reg_w_valid),
      .reg_out_w_ready    (reg_out_w_ready),
      .out_reg_w_data     (out_reg_w_data),
      .out_reg_w_last     (out_reg_w_last),
      .reg_out_b_valid    (reg_out_b_valid),
      .out_reg_b_ready    (out_reg_b_ready),
      .reg_out_b_err      (reg_out_b_err),
      .out_rrs_res_valid  (out_rrs_res_valid),
      .rrs_out_res_ready  (rrs_out_res_ready),
      .out_rrs_res_kind   (out_rrs_res_kind),
      .out_rrs_res_job    (out_rrs_res_job),
      .out_rrs_res_cw     (out_rrs_res_cw),
      .out_rrs_res_tag    (out_rrs_res_tag),
      .out_rrs_res_code   (out_rrs_res_code),
      .out_rrs_res_iters  (out_rrs_res_iters),
      .out_rrs_res_corr   (out_rrs_res_corr),
      .out_rrs_res_decoded(out_rrs_res_decoded),
      .out_rrs_res_bus_err(out_rrs_res_bus_err),
      .out_rrs_res_weight (out_rrs_res_weight),
      .out_rrs_res_ones   (out_rrs_res_ones),
      .out_rrs_res_soft   (out_rrs_res_soft),
      .reg_out_stats_clear(reg_out_stats_clear),
      .reg_out_cnt_idx    (reg_out_cnt_idx),
      .out_reg_cnt_data   (out_reg_cnt_data),
      .reg_out_cpl_event  (reg_out_cpl_event),
      .reg_out_cpl_status (reg_out_cpl_status),
      .reg_out_cpl_corr   (reg_out_cpl_corr),
      .ing_stream_err     (ing_stream_err),
      .rrs_read_sent      (rrs_read_sent),
      .rrs_read_fail      (rrs_read_fail),
      .bfd_cbm_done       (bfd_cbm_done),
      .bfd_cbm_done_iters (bfd_cbm_done_iters),
      .lsd_cbm_done       (lsd_cbm_done),
      .lsd_cbm_done_iters (lsd_cbm_done_iters)
  );

  // Case knobs, in percent
  string case_name = "";
  int p_offer;
  int p_ar_ready;
  int p_r;
  int p_aw_ready;
  int p_w_ready;
  int p_b;
  int p_res_ready;
  int p_r_err;
  int p_b_err;
  int r_delay;
  bit stats_active;
  bit stats_saturate;
  bit stats_all;
  bit stats_clear_now;
  bit stats_scan;

  // Case results
  int errors = 0;
  int case_errors = 0;
  int passed = 0;
  int failed = 0;

  // Random numbers: xorshift, seeded per case
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned random_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return int'(random_word() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  function automatic void fail_check(input string message);
    errors++;
    case_errors++;
    if (case_errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR [%s] cycle %0d: %s", case_name, cycle, message);
    end
  endfunction

  // Descriptor words 2 and 3 of each job, as the job ring holds them
  logic [AW-1:0] desc_data[TKN_JOBS];
  logic [AW-1:0] desc_meta[TKN_JOBS];

  // Codewords queued in the buffer manager and the one tkn_out holds
  codeword offers[$];
  codeword current;
  bit slot_held;
  bit freed_rb;
  int codeword_count;
  localparam int READ_LATENCY = 4;
  bit read_valid_s[1:READ_LATENCY-1];
  bit read_owned_s[1:READ_LATENCY-1];
  int read_col_s[1:READ_LATENCY-1];

  // Bus traffic of the current codeword
  read_burst_t read_bursts[$];
  write_burst_t write_bursts[$];
  response_t write_responses[$];
  int ar_count;
  bit r_err_seen;
  int r_beats;
  bit b_err_seen;
  int bursts_open;
  int slot_reads;
  bit written[WRITE_BEATS];
  int beats_written;

  // Results
  int outcomes;
  int count_written;
  int count_bus_err;
  int count_crc_fail;
  int count_erased;
  int count_dec_fail;
  int count_soft;
  int count_soft_rb;
  int count_short_bursts;
  int count_bursts;
  int stats_reads;

  // Statistics model
  longint counter[TKN_CNT_N];
  longint read_expected;
  int read_index_s1;
  int clears_met;

  function automatic void model_reset();
    offers.delete();
    read_bursts.delete();
    write_bursts.delete();
    write_responses.delete();
    current = null;
    slot_held = 1'b0;
    for (int stage = 1; stage < READ_LATENCY; stage++) read_valid_s[stage] = 1'b0;
    outcomes = 0;
    count_written = 0;
    count_bus_err = 0;
    count_crc_fail = 0;
    count_erased = 0;
    count_dec_fail = 0;
    count_soft = 0;
    count_soft_rb = 0;
    count_short_bursts = 0;
    count_bursts = 0;
    stats_reads = 0;
    clears_met = 0;
    bursts_open = 0;
    for (int index = 0; index < TKN_CNT_N; index++) counter[index] = 0;
    read_expected = 0;
    read_index_s1 = 0;
  endfunction

  function automatic void start_codeword();
    ar_count = 0;
    r_err_seen = 1'b0;
    r_beats = 0;
    b_err_seen = 1'b0;
    freed_rb = 1'b0;
    slot_reads = 0;
    beats_written = 0;
    for (int beat = 0; beat < WRITE_BEATS; beat++) written[beat] = 1'b0;
  endfunction

  // Addresses: on a page, just below a 4 KB boundary, or anywhere 8-byte aligned
  function automatic logic [AW-1:0] pick_address(input int mode, input int below);
    logic [AW-1:0] page;
    page = {28'(random_word() % (1 << 26) + 1), 12'h000};
    case (mode)
      0: return page;
      1: return page - AW'(8 * pick(1, below));
      default: return page + AW'(8 * pick(0, 511));
    endcase
  endfunction

  // Build a codeword whose metadata bytes 28 to 31 hold zlib's CRC of bytes 0 to 2,075
  function automatic codeword make_codeword(input logic [TKN_KIND_W-1:0] kind, input bit dec_ok,
                                            input bit crc_ok, input int address_mode);
    codeword word;
    int unsigned crc;
    int position;
    word = new;
    codeword_count++;
    word.serial = codeword_count;
    word.kind = kind;
    word.dec_ok = dec_ok;
    word.crc_ok = crc_ok;
    word.job = codeword_count % TKN_JOBS;
    word.cw = pick(0, TKN_CWS - 1);
    word.tag = pick(0, TKN_TAGS - 1);
    word.code = chance(80) ? 17 : pick(0, 16);
    word.iters = (kind == TKN_KIND_DECODE) ? pick(1, 8) : 0;
    word.corr = (kind == TKN_KIND_DECODE) ? pick(0, 2000) : 0;
    word.weight = pick(0, 2047);
    word.ones = pick(0, 32767);
    for (int col = 0; col < TKN_COLS; col++) begin
      word.column[col] = {random_word(), random_word(), random_word(), random_word()};
    end
    crc = 0;
    for (int col = 0; col <= CRC_COLUMN; col++) begin
      crc =
          tb_out_crc32(crc, word.column[col], col == CRC_COLUMN ? CRC_COVER - 16 * CRC_COLUMN : 16);
    end
    word.column[CRC_COLUMN][127:96] = crc;
    if (!crc_ok) begin
      position = pick(0, 8 * (SECTOR_BYTES + META_BYTES) - 1);
      word.column[position/128][position%128] = !word.column[position/128][position%128];
    end
    word.data_addr = pick_address(address_mode, 40);
    word.meta_addr = pick_address(address_mode, 4);
    return word;
  endfunction

  function automatic void queue_codeword(input logic [TKN_KIND_W-1:0] kind, input bit dec_ok,
                                         input bit crc_ok, input int address_mode);
    offers.push_back(make_codeword(kind, dec_ok, crc_ok, address_mode));
  endfunction

  // The soft working set: decisions from the APP signs, no tag, and the
  // corrected-bit count left to the read-back
  function automatic void queue_soft(input bit dec_ok, input bit crc_ok, input int address_mode);
    codeword word;
    word = make_codeword(TKN_KIND_DECODE, dec_ok, crc_ok, address_mode);
    word.is_soft = 1'b1;
    word.tag = 0;
    word.iters = pick(1, 20);
    word.corr = 0;
    word.weight = 0;
    word.ones = 0;
    offers.push_back(word);
  endfunction

  function automatic void queue_mix(input int count, input int address_mode);
    for (int index = 0; index < count; index++) begin
      int choice = pick(0, 99);
      if (choice < 10) queue_codeword(TKN_KIND_ERASED, 1'b0, 1'b1, address_mode);
      else if (choice < 20) queue_codeword(TKN_KIND_DECODE, 1'b0, 1'b1, address_mode);
      else if (choice < 30) queue_codeword(TKN_KIND_CLEAN, 1'b0, 1'b0, address_mode);
      else if (choice < 38) queue_codeword(TKN_KIND_DECODE, 1'b1, 1'b0, address_mode);
      else if (choice < 70) queue_codeword(TKN_KIND_CLEAN, chance(50), 1'b1, address_mode);
      else if (choice < 90) queue_codeword(TKN_KIND_DECODE, 1'b1, 1'b1, address_mode);
      else queue_soft(chance(80), chance(85), address_mode);
    end
  endfunction

  // Descriptor ring contents seen by the re-read
  function automatic logic [63:0] ring_word(input logic [AW-1:0] addr);
    logic [AW-1:0] offset;
    int job;
    int word;
    if (addr < JQ_BASE || addr >= JQ_BASE + AW'(32 * TKN_JOBS))
      return {random_word(), random_word()};
    offset = addr - JQ_BASE;
    job = int'(offset / 32);
    word = int'((offset % 32) / 8);
    if (word == 2) return 64'(desc_data[job]);
    if (word == 3) return 64'(desc_meta[job]);
    return {random_word(), random_word()};
  endfunction

  // Check one written beat against the codeword's bytes and its place in the buffers
  function automatic void check_beat(input logic [AW-1:0] addr, input logic [63:0] data);
    logic [AW-1:0] data_base;
    logic [AW-1:0] meta_base;
    int beat;
    int first;
    logic [63:0] want;
    if (current == null) begin
      fail_check($sformatf("write of %h with no codeword held", addr));
      return;
    end
    data_base = current.data_addr + AW'(SECTOR_BYTES * current.cw);
    meta_base = current.meta_addr + AW'(META_BYTES * current.cw);
    if (addr >= data_base && addr < data_base + AW'(SECTOR_BYTES)) begin
      beat  = int'((addr - data_base) / 8);
      first = 8 * beat;
    end else if (addr >= meta_base && addr < meta_base + AW'(META_BYTES)) begin
      beat  = DATA_BEATS + int'((addr - meta_base) / 8);
      first = SECTOR_BYTES + 8 * (beat - DATA_BEATS);
    end else begin
      fail_check($sformatf(
                 "write at %h outside sector %h and metadata %h of codeword %0d",
                 addr,
                 data_base,
                 meta_base,
                 current.serial
                 ));
      return;
    end
    for (int index = 0; index < 8; index++) want[8*index+:8] = current.byte_at(first + index);
    if (data != want) begin
      fail_check($sformatf("beat at %h (byte %0d) is %h, expected %h", addr, first, data, want));
    end
    if (written[beat]) fail_check($sformatf("beat at %h written twice", addr));
    written[beat] = 1'b1;
    beats_written++;
  endfunction

  // Check an outcome against the codeword and its bus traffic
  function automatic void check_outcome();
    logic [TKN_RES_W-1:0] want_kind;
    bit want_bus_err;
    outcomes++;
    if (current == null) begin
      fail_check("outcome with no codeword taken");
      return;
    end
    if (slot_held) fail_check("outcome before the slot was freed");
    if (current.kind == TKN_KIND_ERASED) want_kind = TKN_RES_ERASED;
    else if (current.kind == TKN_KIND_DECODE && !current.dec_ok) want_kind = TKN_RES_DEC_FAIL;
    else if (!current.crc_ok) want_kind = TKN_RES_CRC_FAIL;
    else want_kind = TKN_RES_WRITTEN;
    want_bus_err = (want_kind == TKN_RES_WRITTEN) && (r_err_seen || b_err_seen);
    if (out_rrs_res_kind != want_kind || out_rrs_res_bus_err != want_bus_err ||
        int'(out_rrs_res_job) != current.job || int'(out_rrs_res_cw) != current.cw ||
        int'(out_rrs_res_tag) != current.tag || int'(out_rrs_res_code) != current.code ||
        int'(out_rrs_res_iters) != current.iters || int'(out_rrs_res_corr) != current.corr ||
        int'(out_rrs_res_weight) != current.weight || int'(out_rrs_res_ones) != current.ones ||
        out_rrs_res_decoded != (current.kind == TKN_KIND_DECODE) ||
        out_rrs_res_soft != current.is_soft) begin
      fail_check($sformatf(
                 "codeword %0d: outcome kind %0d bus_err %0d job %0d cw %0d decoded %0d, expected %0d %0d %0d %0d %0d (or a pass-through field differs)",
                 current.serial,
                 out_rrs_res_kind,
                 out_rrs_res_bus_err,
                 out_rrs_res_job,
                 out_rrs_res_cw,
                 out_rrs_res_decoded,
                 want_kind,
                 want_bus_err,
                 current.job,
                 current.cw,
                 current.kind == TKN_KIND_DECODE
                 ));
    end
    if (want_kind == TKN_RES_ERASED || want_kind == TKN_RES_DEC_FAIL) begin
      if (slot_reads != 0 || ar_count != 0) begin
        fail_check($sformatf(
                   "codeword %0d: %0d slot reads and %0d descriptor reads without a zero syndrome",
                   current.serial,
                   slot_reads,
                   ar_count
                   ));
      end
    end
    if (want_kind == TKN_RES_WRITTEN && ar_count != 1) begin
      fail_check($sformatf("codeword %0d: %0d descriptor re-reads", current.serial, ar_count));
    end
    if (want_kind != TKN_RES_WRITTEN || r_err_seen) begin
      if (beats_written != 0 || write_bursts.size() != 0) begin
        fail_check($sformatf(
                   "codeword %0d: %0d beats written for outcome %0d, re-read error %0d",
                   current.serial,
                   beats_written,
                   want_kind,
                   r_err_seen
                   ));
      end
    end else if (beats_written != WRITE_BEATS) begin
      fail_check(
          $sformatf(
          "codeword %0d: %0d of %0d beats written", current.serial, beats_written, WRITE_BEATS));
    end
    if (freed_rb != (current.is_soft && want_kind == TKN_RES_WRITTEN)) begin
      fail_check($sformatf(
                 "codeword %0d: soft %0d, outcome %0d, read-back asked %0d",
                 current.serial,
                 current.is_soft,
                 want_kind,
                 freed_rb
                 ));
    end
    if (current.is_soft) begin
      count_soft++;
      count_soft_rb += int'(freed_rb);
    end
    if (bursts_open != 0 || write_responses.size() != 0) begin
      fail_check(
          $sformatf(
          "codeword %0d: outcome with %0d write responses outstanding", current.serial, bursts_open
          ));
    end
    case (want_kind)
      TKN_RES_WRITTEN: begin
        count_written++;
        count_bus_err += int'(want_bus_err);
      end
      TKN_RES_CRC_FAIL: count_crc_fail++;
      TKN_RES_ERASED: count_erased++;
      default: count_dec_fail++;
    endcase
    current = null;
  endfunction

  // Statistics model: events of this cycle, clear first
  function automatic void stats_step();
    longint step[TKN_CNT_N];
    for (int index = 0; index < TKN_CNT_N; index++) step[index] = 0;
    if (reg_out_cpl_event) begin
      case (reg_out_cpl_status)
        TKN_ST_CLEAN: step[TKN_CNT_CLEAN] = 1;
        TKN_ST_CORRECTED: step[TKN_CNT_CORRECTED] = 1;
        TKN_ST_RECOVERED: step[TKN_CNT_RECOVERED] = 1;
        TKN_ST_ERASED: step[TKN_CNT_ERASED] = 1;
        TKN_ST_UNCORR: step[TKN_CNT_UNCORR] = 1;
        TKN_ST_CRC_MISMATCH: step[TKN_CNT_CRC_MISMATCH] = 1;
        default: ;
      endcase
      step[TKN_CNT_CORR_BITS] = longint'(reg_out_cpl_corr);
    end
    if (bfd_cbm_done) begin
      step[TKN_CNT_BF_DECODES] = 1;
      step[TKN_CNT_BF_ITERS]   = longint'(bfd_cbm_done_iters);
    end
    if (lsd_cbm_done) begin
      step[TKN_CNT_SOFT_DECODES] = 1;
      step[TKN_CNT_SOFT_ITERS]   = longint'(lsd_cbm_done_iters);
    end
    step[TKN_CNT_READS] = longint'(rrs_read_sent);
    step[TKN_CNT_STREAM_ERR] = longint'(ing_stream_err);
    step[TKN_CNT_READ_FAIL] = longint'(rrs_read_fail);
    if (reg_out_stats_clear) begin
      for (int index = 0; index < TKN_CNT_N; index++) begin
        if (step[index] != 0) begin
          clears_met++;
          break;
        end
      end
    end
    for (int index = 0; index < TKN_CNT_N; index++) begin
      if (reg_out_stats_clear) counter[index] = 0;
      else if (counter[index] + step[index] > COUNT_MAX) counter[index] = COUNT_MAX;
      else counter[index] = counter[index] + step[index];
    end
  endfunction

  // Testbench step: sample this cycle's handshakes, update the model, drive the next cycle
  always @(posedge clk) begin
    bit take;
    bit ar_fire;
    bit r_fire;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    bit res_fire;
    read_burst_t read_burst;
    write_burst_t write_burst;
    response_t response;
    codeword offer;
    logic [AW-1:0] beat_addr;
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_reg_ar_valid || out_reg_aw_valid || out_reg_w_valid || out_rrs_res_valid ||
          out_cbm_free || out_cbm_rd_en) begin
        fail_check("output active in reset");
      end
      read_expected = 0;
      cbm_out_valid <= 1'b0;
      reg_out_ar_ready <= 1'b0;
      reg_out_r_valid <= 1'b0;
      reg_out_aw_ready <= 1'b0;
      reg_out_w_ready <= 1'b0;
      reg_out_b_valid <= 1'b0;
      rrs_out_res_ready <= 1'b0;
      reg_out_stats_clear <= 1'b0;
      reg_out_cpl_event <= 1'b0;
      ing_stream_err <= 1'b0;
      rrs_read_sent <= 1'b0;
      rrs_read_fail <= 1'b0;
      bfd_cbm_done <= 1'b0;
      lsd_cbm_done <= 1'b0;
      cbm_out_rd_data <= {random_word(), random_word(), random_word(), random_word()};
    end else begin
      take = cbm_out_valid && out_cbm_ready;
      ar_fire = out_reg_ar_valid && reg_out_ar_ready;
      r_fire = reg_out_r_valid && out_reg_r_ready;
      aw_fire = out_reg_aw_valid && reg_out_aw_ready;
      w_fire = out_reg_w_valid && reg_out_w_ready;
      b_fire = reg_out_b_valid && out_reg_b_ready;
      res_fire = out_rrs_res_valid && rrs_out_res_ready;

      // Statistics read port holds the counter of the previous cycle's index,
      // as it stood before that cycle's events
      if (out_reg_cnt_data != 32'(read_expected)) begin
        fail_check($sformatf(
                   "counter %0d reads %0d one cycle after its index, expected %0d",
                   read_index_s1,
                   out_reg_cnt_data,
                   read_expected
                   ));
      end
      read_expected = counter[reg_out_cnt_idx];
      read_index_s1 = int'(reg_out_cnt_idx);
      stats_reads++;
      stats_step();

      // Slot reads return four cycles later, and reads of a slot not held return noise
      cbm_out_rd_data <= (read_valid_s[READ_LATENCY-1] && read_owned_s[READ_LATENCY-1]) ?
          offers_column(read_col_s[READ_LATENCY-1]) :
          {random_word(), random_word(), random_word(), random_word()};
      for (int stage = READ_LATENCY - 1; stage > 1; stage--) begin
        read_valid_s[stage] = read_valid_s[stage-1];
        read_owned_s[stage] = read_owned_s[stage-1];
        read_col_s[stage]   = read_col_s[stage-1];
      end
      read_valid_s[1] = out_cbm_rd_en;
      read_owned_s[1] = slot_held;
      read_col_s[1]   = int'(out_cbm_rd_col);
      if (out_cbm_rd_en) begin
        slot_reads++;
        if (!slot_held)
          fail_check($sformatf("slot read of column %0d without a slot", out_cbm_rd_col));
        if (int'(out_cbm_rd_col) >= TKN_COLS) fail_check("slot read past the last column");
      end
      if (out_cbm_free) begin
        if (!slot_held) fail_check("slot freed without a slot held");
        slot_held = 1'b0;
        freed_rb  = out_cbm_free_rb;
      end else if (out_cbm_free_rb) begin
        fail_check("read-back asked without a free");
      end

      // Descriptor re-read
      if (ar_fire) begin
        ar_count++;
        if (current == null || int'(out_jt_id) != current.job ||
            out_reg_ar_addr != JQ_BASE + AW'(32 * current.job + 16) || out_reg_ar_len != 4'd1) begin
          fail_check($sformatf(
                     "AR at %h, %0d beats, not words 2 and 3 of the codeword's descriptor",
                     out_reg_ar_addr,
                     int'(out_reg_ar_len) + 1
                     ));
        end
        read_burst.addr = out_reg_ar_addr;
        read_burst.beats = int'(out_reg_ar_len) + 1;
        read_burst.beat = 0;
        read_burst.err_beat = chance(p_r_err) ? pick(0, int'(out_reg_ar_len)) : -1;
        read_burst.wait_cycles = pick(0, r_delay);
        read_bursts.push_back(read_burst);
      end
      if (r_fire) begin
        r_beats++;
        r_err_seen |= reg_out_r_err;
        read_bursts[0].beat++;
        if (read_bursts[0].beat == read_bursts[0].beats) void'(read_bursts.pop_front());
      end

      // Writes
      if (aw_fire) begin
        count_bursts++;
        if (out_reg_aw_addr[2:0] != 3'd0 ||
            int'(out_reg_aw_addr[11:0]) + 8 * (int'(out_reg_aw_len) + 1) > PAGE) begin
          fail_check($sformatf(
                     "AW at %h with %0d beats crosses 4 KB or is unaligned",
                     out_reg_aw_addr,
                     int'(out_reg_aw_len) + 1
                     ));
        end
        if (int'(out_reg_aw_addr[11:0]) + 8 * (int'(out_reg_aw_len) + 1) == PAGE &&
            out_reg_aw_len != 4'd15) begin
          count_short_bursts++;
        end
        write_burst.addr  = out_reg_aw_addr;
        write_burst.beats = int'(out_reg_aw_len) + 1;
        write_burst.beat  = 0;
        write_bursts.push_back(write_burst);
        bursts_open++;
      end
      if (w_fire) begin
        if (write_bursts.size() == 0) begin
          fail_check("W beat with no burst");
        end else begin
          beat_addr = write_bursts[0].addr + AW'(8 * write_bursts[0].beat);
          check_beat(beat_addr, out_reg_w_data);
          write_bursts[0].beat++;
          if (out_reg_w_last != (write_bursts[0].beat == write_bursts[0].beats)) begin
            fail_check($sformatf(
                       "WLAST %0d on beat %0d of a %0d-beat burst",
                       out_reg_w_last,
                       write_bursts[0].beat,
                       write_bursts[0].beats
                       ));
          end
          if (write_bursts[0].beat == write_bursts[0].beats) begin
            void'(write_bursts.pop_front());
            response.wait_cycles = pick(0, 12);
            response.err = chance(p_b_err);
            write_responses.push_back(response);
          end
        end
      end
      if (b_fire) begin
        b_err_seen |= reg_out_b_err;
        bursts_open--;
      end

      // Codeword taken and its outcome
      if (res_fire) check_outcome();
      if (take) begin
        if (slot_held) fail_check("second slot taken");
        if (current != null) fail_check("codeword taken before the previous outcome");
        current   = offers.pop_front();
        slot_held = 1'b1;
        start_codeword();
      end

      // Buffer manager offer
      if (!cbm_out_valid || take) begin
        cbm_out_valid <= 1'b0;
        if (offers.size() != 0 && chance(p_offer)) begin
          offer = offers[0];
          desc_data[offer.job] <= offer.data_addr;
          desc_meta[offer.job] <= offer.meta_addr;
          cbm_out_valid <= 1'b1;
          cbm_out_soft <= offer.is_soft;
          cbm_out_kind <= offer.kind;
          cbm_out_dec_ok <= offer.dec_ok;
          cbm_out_job <= TKN_JOB_W'(offer.job);
          cbm_out_cw <= TKN_CW_W'(offer.cw);
          cbm_out_tag <= TKN_TAG_W'(offer.tag);
          cbm_out_code <= TKN_CODE_W'(offer.code);
          cbm_out_iters <= TKN_ITER_W'(offer.iters);
          cbm_out_corr <= TKN_CORR_W'(offer.corr);
          cbm_out_weight <= TKN_WEIGHT_W'(offer.weight);
          cbm_out_ones <= TKN_ONES_W'(offer.ones);
        end
      end

      // Read data, the first beat after the burst's delay
      if (read_bursts.size() != 0 && read_bursts[0].wait_cycles > 0) read_bursts[0].wait_cycles--;
      if (!reg_out_r_valid || r_fire) begin
        reg_out_r_valid <= 1'b0;
        if (read_bursts.size() != 0 && read_bursts[0].wait_cycles == 0 && chance(p_r)) begin
          reg_out_r_valid <= 1'b1;
          reg_out_r_data  <= ring_word(read_bursts[0].addr + AW'(8 * read_bursts[0].beat));
          reg_out_r_err   <= read_bursts[0].beat == read_bursts[0].err_beat;
          reg_out_r_last  <= read_bursts[0].beat == read_bursts[0].beats - 1;
        end
      end

      // Write responses in order
      foreach (write_responses[index]) begin
        if (write_responses[index].wait_cycles > 0) write_responses[index].wait_cycles--;
      end
      if (!reg_out_b_valid || b_fire) begin
        reg_out_b_valid <= 1'b0;
        if (write_responses.size() != 0 && write_responses[0].wait_cycles == 0 && chance(p_b)) begin
          response = write_responses.pop_front();
          reg_out_b_valid <= 1'b1;
          reg_out_b_err   <= response.err;
        end
      end

      // Ready signals, with W taken only behind an accepted AW
      reg_out_ar_ready  <= chance(p_ar_ready);
      reg_out_aw_ready  <= chance(p_aw_ready);
      reg_out_w_ready   <= chance(p_w_ready) && (write_bursts.size() != 0 || aw_fire);
      rrs_out_res_ready <= chance(p_res_ready);

      // Statistics events
      if (stats_scan) begin
        reg_out_cnt_idx <= (int'(reg_out_cnt_idx) == TKN_CNT_N - 1) ? '0 : reg_out_cnt_idx + 1'b1;
      end else begin
        reg_out_cnt_idx <= TKN_CNT_IDX_W'(pick(0, TKN_CNT_N - 1));
      end
      if (stats_all) begin
        reg_out_stats_clear <= stats_clear_now;
        reg_out_cpl_event <= 1'b1;
        reg_out_cpl_status <= 4'(cycle % 6);
        reg_out_cpl_corr <= 15'h7FFF;
        ing_stream_err <= 1'b1;
        rrs_read_sent <= 1'b1;
        rrs_read_fail <= 1'b1;
        bfd_cbm_done <= 1'b1;
        bfd_cbm_done_iters <= 5'd8;
        lsd_cbm_done <= 1'b1;
        lsd_cbm_done_iters <= 5'd20;
      end else if (stats_saturate) begin
        reg_out_stats_clear <= 1'b0;
        reg_out_cpl_event <= 1'b1;
        reg_out_cpl_status <= TKN_ST_CLEAN;
        reg_out_cpl_corr <= 15'h7FFF;
        ing_stream_err <= 1'b1;
        rrs_read_sent <= 1'b0;
        rrs_read_fail <= 1'b0;
        bfd_cbm_done <= 1'b0;
        lsd_cbm_done <= 1'b1;
        lsd_cbm_done_iters <= 5'd20;
      end else if (stats_active) begin
        reg_out_stats_clear <= chance(2);
        reg_out_cpl_event <= chance(40);
        reg_out_cpl_status <= 4'(pick(0, 5));
        reg_out_cpl_corr <= chance(50) ? TKN_CORR_W'(pick(0, 40)) : TKN_CORR_W'(random_word());
        ing_stream_err <= chance(20);
        rrs_read_sent <= chance(30);
        rrs_read_fail <= chance(10);
        bfd_cbm_done <= chance(25);
        bfd_cbm_done_iters <= TKN_ITER_W'(pick(1, 8));
        lsd_cbm_done <= chance(10);
        lsd_cbm_done_iters <= TKN_ITER_W'(pick(1, 20));
      end else begin
        reg_out_stats_clear <= 1'b0;
        reg_out_cpl_event <= 1'b0;
        ing_stream_err <= 1'b0;
        rrs_read_sent <= 1'b0;
        rrs_read_fail <= 1'b0;
        bfd_cbm_done <= 1'b0;
        lsd_cbm_done <= 1'b0;
      end
    end
  end

  function automatic logic [TKN_Z-1:0] offers_column(input int col);
    if (current == null || col >= TKN_COLS)
      return {random_word(), random_word(), random_word(), random_word()};
    return current.column[col];
  endfunction

  // Sequencing helpers, acting on falling edges so that they never race the step
  task automatic set_knobs(input int seed);
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    p_offer = 100;
    p_ar_ready = 100;
    p_r = 100;
    p_aw_ready = 100;
    p_w_ready = 100;
    p_b = 100;
    p_res_ready = 100;
    p_r_err = 0;
    p_b_err = 0;
    r_delay = 0;
    stats_active = 1'b0;
    stats_saturate = 1'b0;
    stats_all = 1'b0;
    stats_clear_now = 1'b0;
    stats_scan = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(input int budget);
    int waited = 0;
    while ((offers.size() != 0 || current != null || cbm_out_valid) && waited < budget) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= budget) begin
      fail_check($sformatf(
                 "timeout with %0d codewords queued, %0d outcomes", offers.size(), outcomes));
    end
    repeat (8) @(negedge clk);
    if (slot_held) fail_check("slot still held when idle");
    if (out_reg_ar_valid || out_reg_aw_valid || out_reg_w_valid || out_rrs_res_valid) begin
      fail_check("bus or outcome active when idle");
    end
  endtask

  task automatic begin_case(input string name, input int seed);
    case_name   = name;
    case_errors = 0;
    set_knobs(seed);
    $display("[unit_out] case %s: start", name);
  endtask

  task automatic end_case(input string detail);
    if (case_errors == 0) begin
      passed++;
      $display("[unit_out] PASS %s (%s)", case_name, detail);
    end else begin
      failed++;
      $display("[unit_out] FAIL %s: %0d errors (%s)", case_name, case_errors, detail);
    end
  endtask

  function automatic string stats();
    return $sformatf(
        "%0d outcomes: %0d written (%0d with bus error), %0d CRC fail, %0d erased, %0d decode fail, %0d soft (%0d read back); %0d bursts, %0d ending on 4 KB",
        outcomes,
        count_written,
        count_bus_err,
        count_crc_fail,
        count_erased,
        count_dec_fail,
        count_soft,
        count_soft_rb,
        count_bursts,
        count_short_bursts
    );
  endfunction

  // Reset: outputs quiet in reset, counters zero after it
  task automatic case_reset_closed();
    begin_case("reset_closed", 1);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (4 * TKN_CNT_N) @(negedge clk);
    end_case($sformatf("%0d counter reads", stats_reads));
  endtask

  // One codeword of every kind, no backpressure
  task automatic case_kinds();
    begin_case("kinds", 2);
    apply_reset(4);
    for (int round = 0; round < 3; round++) begin
      queue_codeword(TKN_KIND_ERASED, 1'b0, 1'b1, 0);
      queue_codeword(TKN_KIND_DECODE, 1'b0, 1'b1, 0);
      queue_codeword(TKN_KIND_CLEAN, 1'b0, 1'b1, 0);
      queue_codeword(TKN_KIND_DECODE, 1'b1, 1'b1, 0);
      queue_codeword(TKN_KIND_CLEAN, 1'b0, 1'b0, 0);
      queue_codeword(TKN_KIND_DECODE, 1'b1, 1'b0, 0);
    end
    wait_idle(CASE_CYCLES);
    if (count_written != 6 || count_crc_fail != 6 || count_erased != 3 || count_dec_fail != 3) begin
      fail_check("outcome counts differ from the codewords sent");
    end
    end_case(stats());
  endtask

  // Buffers just below 4 KB boundaries
  task automatic case_near_4k();
    begin_case("near_4k", 3);
    p_aw_ready = 70;
    p_w_ready  = 80;
    apply_reset(4);
    for (int index = 0; index < 40; index++) begin
      queue_codeword(chance(50) ? TKN_KIND_CLEAN : TKN_KIND_DECODE, 1'b1, 1'b1, 1);
    end
    wait_idle(CASE_CYCLES);
    if (count_short_bursts == 0) fail_check("no burst ended on a 4 KB boundary");
    end_case(stats());
  endtask

  // Heavy backpressure on every port
  task automatic case_backpressure();
    begin_case("backpressure", 4);
    p_offer = 30;
    p_ar_ready = 20;
    p_r = 25;
    p_aw_ready = 15;
    p_w_ready = 20;
    p_b = 20;
    p_res_ready = 15;
    apply_reset(4);
    queue_mix(50, 2);
    wait_idle(CASE_CYCLES);
    end_case(stats());
  endtask

  // Error responses on the descriptor re-read and on writes
  task automatic case_axi_errors();
    begin_case("axi_errors", 5);
    p_r_err   = 35;
    p_b_err   = 3;
    p_w_ready = 70;
    apply_reset(4);
    for (int index = 0; index < 50; index++) begin
      queue_codeword(chance(50) ? TKN_KIND_CLEAN : TKN_KIND_DECODE, 1'b1, chance(85), pick(0, 2));
    end
    wait_idle(CASE_CYCLES);
    if (count_bus_err == 0) fail_check("no bus error reported");
    end_case(stats());
  endtask

  // Descriptor re-read answered long after the CRC pass
  task automatic case_slow_reread();
    begin_case("slow_reread", 7);
    r_delay = 400;
    p_ar_ready = 5;
    p_r_err = 20;
    apply_reset(4);
    for (int index = 0; index < 30; index++) begin
      queue_codeword(chance(50) ? TKN_KIND_CLEAN : TKN_KIND_DECODE, 1'b1, chance(85), pick(0, 2));
    end
    wait_idle(CASE_CYCLES);
    end_case(stats());
  endtask

  // Counters: events, clears meeting increments, saturation
  task automatic case_stats();
    begin_case("stats", 6);
    apply_reset(4);
    stats_active = 1'b1;
    repeat (20000) @(negedge clk);
    stats_active = 1'b0;
    @(negedge clk);
    stats_saturate = 1'b1;
    repeat (131100) @(negedge clk);
    stats_saturate = 1'b0;
    repeat (2 * TKN_CNT_N) @(negedge clk);
    if (counter[TKN_CNT_CORR_BITS] != COUNT_MAX)
      fail_check("corrected-bit counter did not saturate");
    stats_active = 1'b1;
    repeat (2000) @(negedge clk);
    stats_active = 1'b0;
    if (clears_met == 0) fail_check("no STATS_CLEAR met an increment");
    end_case($sformatf("%0d counter reads, %0d clears met an increment", stats_reads, clears_met));
  endtask

  // Check every counter against one expected value, reading each in turn
  task automatic stats_expect_all(input longint expected, input string what);
    stats_scan = 1'b1;
    repeat (TKN_CNT_N + 1) @(negedge clk);
    stats_scan = 1'b0;
    for (int index = 0; index < TKN_CNT_N; index++) begin
      if (counter[index] != expected) begin
        fail_check($sformatf("counter %0d is %0d %s, expected %0d", index, counter[index], what,
                             expected));
      end
    end
  endtask

  // Every counter at its limit, then STATS_CLEAR meeting an increment of
  // every counter in one cycle. The counters start 2 below the limit, loaded
  // into the statistics block and the model alike, because most of them
  // take one count a cycle and would need 2^32 cycles from 0.
  task automatic case_stats_limits();
    longint start;
    begin_case("stats_limits", 7);
    apply_reset(4);
    start = COUNT_MAX - 2;
    @(negedge clk);
    for (int index = 0; index < TKN_CNT_N; index++) begin
      counter[index] = start;
      u_dut.u_stats.out_cnt_q[index] = 32'(start);
    end

    // Saturate every counter and hold it there
    stats_all = 1'b1;
    repeat (60) @(negedge clk);
    stats_all = 1'b0;
    stats_expect_all(COUNT_MAX, "after 60 cycles of every event");

    // Clear while every counter counts
    stats_all = 1'b1;
    stats_clear_now = 1'b1;
    @(negedge clk);
    stats_all = 1'b0;
    stats_clear_now = 1'b0;
    stats_expect_all(0, "after a clear that met every increment");

    // Count again from zero
    stats_all = 1'b1;
    repeat (3) @(negedge clk);
    stats_all = 1'b0;
    @(negedge clk);
    if (counter[TKN_CNT_READS] != 3 || counter[TKN_CNT_BF_ITERS] != 24 ||
        counter[TKN_CNT_CORR_BITS] != 3 * 32767) begin
      fail_check("counters did not restart from zero after the clear");
    end
    stats_scan = 1'b1;
    repeat (TKN_CNT_N + 1) @(negedge clk);
    stats_scan = 1'b0;
    end_case($sformatf("%0d counter reads", stats_reads));
  endtask

  // Soft working set entries among hard slots: failed decode, CRC mismatch,
  // written, and written after a failed descriptor re-read
  task automatic case_soft();
    begin_case("soft", 8);
    p_r_err = 10;
    p_w_ready = 60;
    p_res_ready = 50;
    apply_reset(4);
    queue_soft(1'b0, 1'b1, 0);
    queue_soft(1'b1, 1'b0, 0);
    queue_soft(1'b1, 1'b1, 0);
    queue_codeword(TKN_KIND_DECODE, 1'b1, 1'b1, 0);
    queue_soft(1'b1, 1'b1, 1);
    queue_codeword(TKN_KIND_CLEAN, 1'b0, 1'b1, 2);
    for (int index = 0; index < 30; index++) begin
      if (chance(50)) queue_soft(chance(80), chance(80), pick(0, 2));
      else
        queue_codeword(chance(50) ? TKN_KIND_CLEAN : TKN_KIND_DECODE, 1'b1, chance(85), pick(0, 2));
    end
    wait_idle(CASE_CYCLES);
    if (count_soft < 10 || count_soft_rb == 0 || count_soft_rb == count_soft) begin
      fail_check($sformatf("%0d soft outcomes with %0d read-backs", count_soft, count_soft_rb));
    end
    end_case(stats());
  endtask

  // Random traffic with backpressure and errors
  task automatic case_random(input int seed);
    begin_case($sformatf("random_%0d", seed), 100 + seed);
    p_offer = pick(20, 100);
    p_ar_ready = pick(20, 100);
    p_r = pick(20, 100);
    p_aw_ready = pick(10, 100);
    p_w_ready = pick(10, 100);
    p_b = pick(20, 100);
    p_res_ready = pick(10, 100);
    p_r_err = pick(0, 15);
    p_b_err = pick(0, 3);
    r_delay = pick(0, 1) * 250;
    stats_active = 1'b1;
    apply_reset(4);
    queue_mix(60, pick(0, 2));
    queue_mix(60, 1);
    wait_idle(CASE_CYCLES);
    end_case(stats());
  endtask

  // Reset in the middle of a write, with the bus model reset alongside
  task automatic case_reset_traffic();
    int waited;
    begin_case("reset_traffic", 10);
    p_w_ready = 40;
    apply_reset(4);
    for (int index = 0; index < 6; index++) queue_codeword(TKN_KIND_CLEAN, 1'b0, 1'b1, 1);
    waited = 0;
    while (count_written < 2 && waited < CASE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    while (!(out_reg_w_valid && current != null) && waited < CASE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    repeat (pick(1, 60)) @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    queue_mix(20, 1);
    wait_idle(CASE_CYCLES);
    end_case(stats());
  endtask

  // Reset falls before the first clock edge so that the asynchronous reset takes effect
  initial begin
    #1 rst_n = 1'b0;
  end

  initial begin
    cbm_out_valid = 1'b0;
    reg_out_ar_ready = 1'b0;
    reg_out_r_valid = 1'b0;
    reg_out_aw_ready = 1'b0;
    reg_out_w_ready = 1'b0;
    reg_out_b_valid = 1'b0;
    rrs_out_res_ready = 1'b0;
    reg_out_stats_clear = 1'b0;
    reg_out_cnt_idx = '0;
    reg_out_cpl_event = 1'b0;
    reg_out_cpl_status = '0;
    reg_out_cpl_corr = '0;
    ing_stream_err = 1'b0;
    rrs_read_sent = 1'b0;
    rrs_read_fail = 1'b0;
    bfd_cbm_done = 1'b0;
    bfd_cbm_done_iters = '0;
    lsd_cbm_done = 1'b0;
    lsd_cbm_done_iters = '0;
    cbm_out_soft = 1'b0;
    codeword_count = 0;
    for (int job = 0; job < TKN_JOBS; job++) begin
      desc_data[job] = '0;
      desc_meta[job] = '0;
    end
    set_knobs(0);
    model_reset();

    case_reset_closed();
    case_kinds();
    case_near_4k();
    case_backpressure();
    case_axi_errors();
    case_slow_reread();
    case_soft();
    case_stats();
    case_stats_limits();
    case_random(1);
    case_random(2);
    case_random(3);
    case_reset_traffic();

    $display("[unit_out] %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit_out: %0d cases failed", failed);
    $finish;
  end

endmodule

bind tkn_fifo tkn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
