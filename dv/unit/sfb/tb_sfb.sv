// Soft information builder unit testbench

module tb_sfb;

  `include "tkn_defs.vh"
  `include "tkn_model_dpi.svh"

  localparam int AW = 40;
  localparam int CLK_HALF = 5;
  localparam int COUNTERS = 2 * TKN_BINS;
  localparam longint COUNT_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam int WAIT_LIMIT = 400000;
  localparam int BEATS_PER_COL = TKN_BEATS_PER_COL;
  localparam int AXI_WRITE_AHEAD = 4;
  localparam int SHOW_LIMIT = 4;
  localparam int LAST_BURST = 1000;
  localparam int NO_COMMIT = 1000;
  localparam int GRANT_LEAD = 3;

  // Soft read kinds: delivered intact, cut short, too long, or no data at all
  localparam int READ_GOOD = 0;
  localparam int READ_SHORT = 1;
  localparam int READ_LONG = 2;
  localparam int READ_FAIL = 3;

  typedef bit [TKN_Z-1:0] block_t;

  // One soft read of a sequence
  class soft_read;
    int pair;
    int kind;
    int cut;
    block_t cols[TKN_COLS];
  endclass

  // One soft codeword from the first read to the read-back
  class sequence_cfg;
    string name;
    soft_read reads[$];
    int lut;
    bit change_tables;
    int commit_offset;
    bit decode_ok;
    int decode_cycles;
    bit rb_early;
    int spill_err_burst;
    int rb_err_beat[2];
    bit clear_in_rb;
    int conv_gap;
  endclass

  // Bus behaviour
  typedef struct {
    int aw_pct;
    int w_pct;
    int ar_pct;
    int r_pct;
    int b_delay;
    int r_delay;
  } bus_cfg_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  bit aborted = 1'b0;

  always #CLK_HALF clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic [TKN_SWS_W-1:0] cbm_sws_owner;
  logic ing_sfb_start;
  logic [TKN_PAIR_W-1:0] ing_sfb_pair;
  logic ing_sfb_col_valid;
  logic [TKN_COL_W-1:0] ing_sfb_col;
  logic [TKN_Z-1:0] ing_sfb_col_data;
  logic ing_sfb_end;
  logic ing_sfb_end_good;
  wire sfb_lsd_app_rd_en;
  wire [TKN_COL_W-1:0] sfb_lsd_app_rd_col;
  logic [TKN_APP_ROW_W-1:0] lsd_sfb_app_rd_data;
  wire sfb_lsd_app_wr_en;
  wire [TKN_COL_W-1:0] sfb_lsd_app_wr_col;
  wire [TKN_APP_ROW_W-1:0] sfb_lsd_app_wr_data;
  logic rrs_sfb_conv_valid;
  wire sfb_rrs_conv_ready;
  logic [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  wire sfb_cbm_conv_done;
  logic cbm_sfb_rb_start;
  wire sfb_cbm_rb_done;
  wire sfb_rrs_rb_valid;
  wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  wire sfb_rrs_rb_missing;
  wire sfb_reg_aw_valid;
  logic reg_sfb_aw_ready;
  wire [AW-1:0] sfb_reg_aw_addr;
  wire [TKN_AXI_LEN_W-1:0] sfb_reg_aw_len;
  wire sfb_reg_w_valid;
  logic reg_sfb_w_ready;
  wire [TKN_AXI_DATA_W-1:0] sfb_reg_w_data;
  wire sfb_reg_w_last;
  logic reg_sfb_b_valid;
  wire sfb_reg_b_ready;
  logic reg_sfb_b_err;
  wire sfb_reg_ar_valid;
  logic reg_sfb_ar_ready;
  wire [AW-1:0] sfb_reg_ar_addr;
  wire [TKN_AXI_LEN_W-1:0] sfb_reg_ar_len;
  logic reg_sfb_r_valid;
  wire sfb_reg_r_ready;
  logic [TKN_AXI_DATA_W-1:0] reg_sfb_r_data;
  logic reg_sfb_r_err;
  logic reg_sfb_r_last;
  logic [AW-1:0] reg_scratch_addr;
  wire sfb_llr_rd_en;
  wire [TKN_LUT_W-1:0] sfb_llr_rd_idx;
  logic [TKN_LLR_TABLE_W-1:0] reg_llr_rd_data;
  logic reg_sfb_bin_clear;
  logic [TKN_BIN_IDX_W-1:0] reg_sfb_bin_idx;
  wire [31:0] sfb_reg_bin_data;

  tkn_sfb #(
      .TKN_ADDR_W(AW)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cbm_sws_owner      (cbm_sws_owner),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_pair       (ing_sfb_pair),
      .ing_sfb_col_valid  (ing_sfb_col_valid),
      .ing_sfb_col        (ing_sfb_col),
      .ing_sfb_col_data   (ing_sfb_col_data),
      .ing_sfb_end        (ing_sfb_end),
      .ing_sfb_end_good   (ing_sfb_end_good),
      .sfb_lsd_app_rd_en  (sfb_lsd_app_rd_en),
      .sfb_lsd_app_rd_col (sfb_lsd_app_rd_col),
      .lsd_sfb_app_rd_data(lsd_sfb_app_rd_data),
      .sfb_lsd_app_wr_en  (sfb_lsd_app_wr_en),
      .sfb_lsd_app_wr_col (sfb_lsd_app_wr_col),
      .sfb_lsd_app_wr_data(sfb_lsd_app_wr_data),
      .rrs_sfb_conv_valid (rrs_sfb_conv_valid),
      .sfb_rrs_conv_ready (sfb_rrs_conv_ready),
      .rrs_sfb_conv_lut   (rrs_sfb_conv_lut),
      .sfb_cbm_conv_done  (sfb_cbm_conv_done),
      .cbm_sfb_rb_start   (cbm_sfb_rb_start),
      .sfb_cbm_rb_done    (sfb_cbm_rb_done),
      .sfb_rrs_rb_valid   (sfb_rrs_rb_valid),
      .sfb_rrs_rb_corr    (sfb_rrs_rb_corr),
      .sfb_rrs_rb_missing (sfb_rrs_rb_missing),
      .sfb_reg_aw_valid   (sfb_reg_aw_valid),
      .reg_sfb_aw_ready   (reg_sfb_aw_ready),
      .sfb_reg_aw_addr    (sfb_reg_aw_addr),
      .sfb_reg_aw_len     (sfb_reg_aw_len),
      .sfb_reg_w_valid    (sfb_reg_w_valid),
      .reg_sfb_w_ready    (reg_sfb_w_ready),
      .sfb_reg_w_data     (sfb_reg_w_data),
      .sfb_reg_w_last     (sfb_reg_w_last),
      .reg_sfb_b_valid    (reg_sfb_b_valid),
      .sfb_reg_b_ready    (sfb_reg_b_ready),
      .reg_sfb_b_err      (reg_sfb_b_err),
      .sfb_reg_ar_valid   (sfb_reg_ar_valid),
      .reg_sfb_ar_ready   (reg_sfb_ar_ready),
      .sfb_reg_ar_addr    (sfb_reg_ar_addr),
      .sfb_reg_ar_len     (sfb_reg_ar_len),
      .reg_sfb_r_valid    (reg_sfb_r_valid),
      .sfb_reg_r_ready    (sfb_reg_r_ready),
      .reg_sfb_r_data     (reg_sfb_r_data),
      .reg_sfb_r_err      (reg_sfb_r_err),
      .reg_sfb_r_last     (reg_sfb_r_last),
      .reg_scratch_addr   (reg_scratch_addr),
      .sfb_llr_rd_en      (sfb_llr_rd_en),
      .sfb_llr_rd_idx     (sfb_llr_rd_idx),
      .reg_llr_rd_data    (reg_llr_rd_data),
      .reg_sfb_bin_clear  (reg_sfb_bin_clear),
      .reg_sfb_bin_idx    (reg_sfb_bin_idx),
      .sfb_reg_bin_data   (sfb_reg_bin_data)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(string what, bit ok, string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", what, detail);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // APP memory of the layered decoder: two-cycle reads, one write port.
  // Read data is noise in cycles that no read feeds.
  logic [TKN_APP_ROW_W-1:0] app_mem[TKN_COLS];
  logic [TKN_APP_ROW_W-1:0] app_read_s1;
  logic app_read_v_s1;
  int app_foreign = 0;

  function automatic logic [TKN_APP_ROW_W-1:0] noise_row();
    logic [TKN_APP_ROW_W-1:0] row;
    for (int w = 0; w < TKN_APP_ROW_W / 32; w++) row[32*w+:32] = $urandom;
    return row;
  endfunction

  always @(posedge clk) begin
    app_read_v_s1 <= sfb_lsd_app_rd_en;
    if (sfb_lsd_app_rd_en) app_read_s1 <= app_mem[sfb_lsd_app_rd_col];
    lsd_sfb_app_rd_data <= app_read_v_s1 ? app_read_s1 : noise_row();
    if (rst_n && sfb_lsd_app_wr_en) begin
      if (cbm_sws_owner == TKN_SWS_BUILD) app_mem[sfb_lsd_app_wr_col] <= sfb_lsd_app_wr_data;
      else app_foreign++;
    end
  end

  // LLR tables of the register block. A commit copies the written tables to
  // the active ones at the end of its cycle, and the read port answers from
  // a register in the cycle after the read, with noise in every other cycle.
  logic [TKN_LLR_ALL_W-1:0] llr_written;
  logic [TKN_LLR_ALL_W-1:0] llr_active;
  logic llr_commit = 1'b0;

  function automatic logic [TKN_LLR_TABLE_W-1:0] table_of(logic [TKN_LLR_ALL_W-1:0] tables,
                                                         int index);
    return tables[TKN_LLR_TABLE_W*index+:TKN_LLR_TABLE_W];
  endfunction

  always @(posedge clk) begin
    if (llr_commit) llr_active <= llr_written;
    if (sfb_llr_rd_en) reg_llr_rd_data <= table_of(llr_active, int'(sfb_llr_rd_idx));
    else reg_llr_rd_data <= $urandom;
  end

  // Memory behind the AXI client, with backpressure and error injection
  typedef struct {
    longint unsigned beat_addr;
    int beats;
    int beat;
  } write_burst_t;

  typedef struct {
    longint due;
    bit err;
  } response_t;

  typedef struct {
    longint unsigned beat_addr;
    int beats;
    int beat;
    longint due;
  } read_burst_t;

  longint unsigned mem[longint unsigned];
  bus_cfg_t bus;
  write_burst_t wq[$];
  response_t bq[$];
  read_burst_t rq[$];
  int spill_err_burst = -1;
  int rb_err_beat[2] = '{-1, -1};
  logic [AW-1:0] spill_base;
  int spill_bursts = 0;
  int spill_w_beats = 0;
  int spill_b_count = 0;
  int pass_count = 0;
  int pass_beat = 0;
  int rb_errors_sent = 0;
  int bus_faults = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_sfb_aw_ready <= 1'b0;
      reg_sfb_w_ready <= 1'b0;
      reg_sfb_b_valid <= 1'b0;
      reg_sfb_b_err <= 1'b0;
      reg_sfb_ar_ready <= 1'b0;
      reg_sfb_r_valid <= 1'b0;
      reg_sfb_r_data <= '0;
      reg_sfb_r_err <= 1'b0;
      reg_sfb_r_last <= 1'b0;
      wq.delete();
      bq.delete();
      rq.delete();
    end else begin
      // Write addresses, at most a few ahead of their data as in the arbiter
      if (sfb_reg_aw_valid && reg_sfb_aw_ready) begin
        wq.push_back('{beat_addr: longint'(sfb_reg_aw_addr) >> 3, beats: int'(sfb_reg_aw_len) + 1,
                     beat: 0});
      end
      reg_sfb_aw_ready <= (wq.size() < AXI_WRITE_AHEAD) && chance(bus.aw_pct);

      // Write data
      if (sfb_reg_w_valid && reg_sfb_w_ready) begin
        if (wq.size() == 0) begin
          bus_faults++;
        end else begin
          mem[wq[0].beat_addr+longint'(wq[0].beat)] = sfb_reg_w_data;
          if (sfb_reg_w_last != (wq[0].beat == wq[0].beats - 1)) bus_faults++;
          spill_w_beats++;
          wq[0].beat++;
          if (wq[0].beat == wq[0].beats) begin
            bq.push_back('{due: cycle + longint'($urandom_range(bus.b_delay, 1)),
                         err:
                         spill_bursts
                         ==
                         spill_err_burst
                         || (
                         spill_err_burst == LAST_BURST && spill_w_beats == TKN_SPILL_BEATS
                         )
                         });
            spill_bursts++;
            void'(wq.pop_front());
          end
        end
      end
      reg_sfb_w_ready <= (wq.size() != 0) && chance(bus.w_pct);

      // Write responses in order
      if (reg_sfb_b_valid && sfb_reg_b_ready) begin
        void'(bq.pop_front());
        spill_b_count++;
      end
      if (bq.size() != 0 && bq[0].due <= cycle) begin
        reg_sfb_b_valid <= 1'b1;
        reg_sfb_b_err   <= bq[0].err;
      end else begin
        reg_sfb_b_valid <= 1'b0;
        reg_sfb_b_err   <= 1'b0;
      end

      // Read addresses; a burst at the scratch base starts a read-back pass
      if (sfb_reg_ar_valid && reg_sfb_ar_ready) begin
        if (sfb_reg_ar_addr == spill_base) begin
          pass_count++;
          pass_beat = 0;
        end
        rq.push_back('{beat_addr: longint'(sfb_reg_ar_addr) >> 3, beats: int'(sfb_reg_ar_len) + 1,
                     beat: 0, due: cycle + longint'($urandom_range(bus.r_delay, 1))});
      end
      reg_sfb_ar_ready <= chance(bus.ar_pct);

      // Read data in order
      if (reg_sfb_r_valid && sfb_reg_r_ready) begin
        rq[0].beat++;
        pass_beat++;
        if (rq[0].beat == rq[0].beats) void'(rq.pop_front());
      end
      if (!(reg_sfb_r_valid && !sfb_reg_r_ready)) begin
        if (rq.size() != 0 && rq[0].due <= cycle && chance(bus.r_pct)) begin
          automatic longint unsigned addr = rq[0].beat_addr + longint'(rq[0].beat);
          automatic
          bit
          inject = pass_count >= 1 && pass_count <= 2 && pass_beat == rb_err_beat[pass_count-1];
          reg_sfb_r_valid <= 1'b1;
          reg_sfb_r_data  <= mem.exists(addr) ? mem[addr] : {$urandom, $urandom};
          reg_sfb_r_err   <= inject;
          reg_sfb_r_last  <= (rq[0].beat == rq[0].beats - 1);
          if (inject) rb_errors_sent++;
        end else begin
          reg_sfb_r_valid <= 1'b0;
          reg_sfb_r_err   <= 1'b0;
          reg_sfb_r_last  <= 1'b0;
        end
      end
    end
  end

  // Idle levels of everything the testbench drives
  task automatic drive_idle();
    cbm_sws_owner <= TKN_SWS_FREE;
    ing_sfb_start <= 1'b0;
    ing_sfb_pair <= '0;
    ing_sfb_col_valid <= 1'b0;
    ing_sfb_col <= '0;
    ing_sfb_col_data <= '0;
    ing_sfb_end <= 1'b0;
    ing_sfb_end_good <= 1'b0;
    rrs_sfb_conv_valid <= 1'b0;
    rrs_sfb_conv_lut <= '0;
    cbm_sfb_rb_start <= 1'b0;
    reg_sfb_bin_clear <= 1'b0;
  endtask

  // Advance one cycle; a reset in progress cuts every sequence short
  task automatic tick(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Expected counters and the statistics of the last read-back
  longint expect_count[COUNTERS];

  // Read the counters back to back, each one cycle after its index
  task automatic read_counters(output longint got[COUNTERS]);
    for (int index = 0; index <= COUNTERS; index++) begin
      @(negedge clk);
      if (index != 0) got[index-1] = longint'(sfb_reg_bin_data);
      reg_sfb_bin_idx = TKN_BIN_IDX_W'(index % COUNTERS);
    end
  endtask

  task automatic check_counters(string what);
    longint got[COUNTERS];
    int wrong;
    wrong = 0;
    read_counters(got);
    for (int index = 0; index < COUNTERS; index++) begin
      if (got[index] != expect_count[index]) begin
        if (wrong < SHOW_LIMIT) begin
          $display("  counter %0d: %0d, expected %0d", index, got[index], expect_count[index]);
        end
        wrong++;
      end
    end
    check($sformatf("%s counters", what), wrong == 0, $sformatf("%0d of 16 differ", wrong));
  endtask

  task automatic clear_counters();
    @(posedge clk);
    reg_sfb_bin_clear <= 1'b1;
    @(posedge clk);
    reg_sfb_bin_clear <= 1'b0;
    foreach (expect_count[index]) expect_count[index] = 0;
  endtask

  // Random column data
  function automatic block_t random_block();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic block_t sparse_block(int per_mille);
    block_t value;
    value = '0;
    for (int k = 0; k < TKN_Z; k++) value[k] = ($urandom_range(999, 0) < per_mille);
    return value;
  endfunction

  // Drive one soft read on the ingest side: a column every 8 beats or
  // later, the end with the last column, after it, or where the read was cut
  task automatic send_read(soft_read read);
    int columns;
    bit ended;
    if (read.kind == READ_FAIL) return;
    columns = (read.kind == READ_SHORT) ? read.cut : TKN_COLS;
    ended   = 1'b0;
    ing_sfb_start <= 1'b1;
    ing_sfb_pair  <= TKN_PAIR_W'(read.pair);
    tick();
    if (aborted) return;
    ing_sfb_start <= 1'b0;
    ing_sfb_pair  <= TKN_PAIR_W'($urandom);
    for (int j = 0; j < columns; j++) begin
      int stall;
      stall = chance(10) ? $urandom_range(12, 1) : 0;
      tick(BEATS_PER_COL - ((j == 0) ? 2 : 1) + stall);
      if (aborted) return;
      ing_sfb_col_valid <= 1'b1;
      ing_sfb_col <= TKN_COL_W'(j);
      ing_sfb_col_data <= read.cols[j];
      if (j == TKN_COLS - 1 && read.kind == READ_GOOD && chance(50)) begin
        ing_sfb_end <= 1'b1;
        ing_sfb_end_good <= 1'b1;
        ended = 1'b1;
      end
      tick();
      if (aborted) return;
      ing_sfb_col_valid <= 1'b0;
      ing_sfb_col <= TKN_COL_W'($urandom);
      ing_sfb_col_data <= random_block();
      ing_sfb_end <= 1'b0;
      ing_sfb_end_good <= 1'b0;
    end
    if (!ended) begin
      if (read.kind == READ_SHORT) begin
        tick($urandom_range(BEATS_PER_COL - 2, 0));
      end else if (read.kind == READ_LONG) begin
        tick($urandom_range(24, 0));
      end
      if (aborted) return;
      ing_sfb_end <= 1'b1;
      ing_sfb_end_good <= (read.kind == READ_GOOD);
      tick();
      if (aborted) return;
      ing_sfb_end <= 1'b0;
      ing_sfb_end_good <= 1'b0;
    end
  endtask

  // Reads of a sequence: the centre, then minus and plus of each pair
  // disagreeing with the centre more often as the delta grows
  function automatic void add_reads(sequence_cfg seq, int pairs);
    soft_read centre;
    centre = new();
    centre.pair = 0;
    centre.kind = READ_GOOD;
    for (int j = 0; j < TKN_COLS; j++) centre.cols[j] = random_block();
    seq.reads.push_back(centre);
    for (int k = 1; k <= pairs; k++) begin
      for (int side = 0; side < 2; side++) begin
        soft_read offset;
        offset = new();
        offset.pair = k;
        offset.kind = READ_GOOD;
        for (int j = 0; j < TKN_COLS; j++) begin
          offset.cols[j] = centre.cols[j] ^ sparse_block(60 * k);
        end
        seq.reads.push_back(offset);
      end
    end
  endfunction

  // A malformed read of a pair, placed at a position of the sequence
  function automatic void insert_bad(sequence_cfg seq, int position, int pair, int kind, int cut);
    soft_read bad;
    bad = new();
    bad.pair = pair;
    bad.kind = kind;
    bad.cut = cut;
    for (int j = 0; j < TKN_COLS; j++) bad.cols[j] = random_block();
    seq.reads.insert(position, bad);
  endfunction

  function automatic sequence_cfg new_sequence(string name, int pairs);
    sequence_cfg seq;
    seq = new();
    seq.name = name;
    seq.lut = $urandom_range(TKN_LLR_TABLES - 1, 0);
    seq.change_tables = 1'b0;
    seq.commit_offset = NO_COMMIT;
    seq.decode_ok = 1'b1;
    seq.decode_cycles = $urandom_range(200, 1);
    seq.rb_early = 1'b0;
    seq.spill_err_burst = -1;
    seq.rb_err_beat = '{-1, -1};
    seq.clear_in_rb = 1'b0;
    seq.conv_gap = $urandom_range(8, 0);
    add_reads(seq, pairs);
    return seq;
  endfunction

  function automatic logic [TKN_LLR_ALL_W-1:0] random_tables();
    logic [TKN_LLR_ALL_W-1:0] tables;
    for (int t = 0; t < TKN_LLR_TABLES; t++) tables[32*t+:32] = $urandom;
    return tables;
  endfunction

  function automatic logic [AW-1:0] random_scratch();
    logic [AW-1:0] page;
    page = AW'({$urandom, $urandom}) & {{(AW - 12) {1'b1}}, 12'h000};
    case ($urandom_range(
        3, 0
    ))
      0: return page;
      1: return page + AW'(4096 - 8);
      2: return page + AW'(8 * $urandom_range(511, 0));
      default: return page + AW'(4096 - 8 * $urandom_range(16, 1));
    endcase
  endfunction

  // Decisions as the decoder leaves them: mostly h, flipped more often in
  // the less reliable bins, written as APP values of random magnitude
  task automatic decode_into_app(output bit [127:0] dec[TKN_COLS]);
    byte bin_values[TKN_CW_BITS];
    tkn_model_sfb_bins(bin_values);
    for (int n = 0; n < TKN_CW_BITS; n++) begin
      int j;
      int k;
      int bin;
      bit h;
      bit bit_dec;
      int magnitude;
      logic [TKN_APP_W-1:0] value;
      j = n / TKN_Z;
      k = n % TKN_Z;
      bin = int'(bin_values[n]);
      h = bin[2];
      bit_dec = h ^ (($urandom_range(99, 0)) < (40 >> bin[1:0]));
      dec[j][k] = bit_dec;
      magnitude = bit_dec ? $urandom_range(63, 1) : $urandom_range(63, 0);
      value = bit_dec ? TKN_APP_W'(-magnitude) : TKN_APP_W'(magnitude);
      app_mem[j][TKN_APP_W*k+:TKN_APP_W] = value;
    end
  endtask

  // Compare the APP memory with the model's LLRs
  function automatic void check_llrs(string what, int unsigned table_word);
    byte llr[TKN_CW_BITS];
    int wrong;
    int first;
    tkn_model_sfb_llr(table_word, llr);
    wrong = 0;
    first = -1;
    for (int n = 0; n < TKN_CW_BITS; n++) begin
      if (app_mem[n/TKN_Z][TKN_APP_W*(n%TKN_Z)+:TKN_APP_W] != TKN_APP_W'(llr[n])) begin
        if (first < 0) first = n;
        wrong++;
      end
    end
    check($sformatf("%s LLRs", what), wrong == 0, $sformatf(
          "%0d bits differ from the model, first bit %0d: %0d, model %0d",
          wrong,
          first,
          (first < 0) ? 0 : int'($signed(
              app_mem[first/TKN_Z][TKN_APP_W*(first%TKN_Z)+:TKN_APP_W]
          )),
          (first < 0) ? 0 : int'(llr[first])
          ));
  endfunction

  // Check the spill image once every beat is written and answered
  int spill_epoch = 0;

  task automatic check_spill_later(string what, logic [AW-1:0] base,
                                   longint unsigned beats[TKN_SPILL_BEATS]);
    int epoch;
    int waited;
    epoch  = spill_epoch;
    waited = 0;
    while ((spill_w_beats < TKN_SPILL_BEATS || spill_b_count < spill_bursts) &&
           epoch == spill_epoch && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (epoch != spill_epoch) return;
    if (waited >= WAIT_LIMIT) begin
      check($sformatf("%s spill", what), 1'b0, "spill never completed");
    end else begin
      int wrong;
      int first;
      wrong = 0;
      first = -1;
      for (int b = 0; b < TKN_SPILL_BEATS; b++) begin
        longint unsigned addr;
        addr = (longint'(base) >> 3) + longint'(b);
        if (!mem.exists(addr) || mem[addr] != beats[b]) begin
          if (first < 0) first = b;
          wrong++;
        end
      end
      check($sformatf("%s spill", what), wrong == 0 && spill_w_beats == TKN_SPILL_BEATS, $sformatf(
            "%0d of %0d beats differ from the model, first %0d; %0d beats written",
            wrong,
            TKN_SPILL_BEATS,
            first,
            spill_w_beats
            ));
    end
  endtask

  // Cycles from each grant to the conversion's first APP read
  longint grant_cycle = 0;
  bit grant_waiting = 1'b0;
  int grant_gap_min = 1 << 30;
  logic [TKN_LLR_TABLE_W-1:0] grant_table;
  int grants = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_waiting <= 1'b0;
    end else if (rrs_sfb_conv_valid && sfb_rrs_conv_ready) begin
      grant_cycle   <= cycle;
      grant_waiting <= 1'b1;
      grants++;
      // A commit in the cycle of the grant or earlier is in the table
      grant_table   <= table_of(llr_commit ? llr_written : llr_active, int'(rrs_sfb_conv_lut));
    end else if (grant_waiting && sfb_lsd_app_rd_en) begin
      grant_waiting <= 1'b0;
      if (int'(cycle - grant_cycle) < grant_gap_min) grant_gap_min = int'(cycle - grant_cycle);
    end
  end

  // Conversion and read-back figures
  int conversions = 0;
  longint conv_cycles_total = 0;
  int conv_cycles_min = 1 << 30;
  int readbacks = 0;
  longint rb_cycles_total = 0;

  // Spill bookkeeping of a new conversion, once the previous spill is done
  longint conv_start;

  task automatic start_conversion();
    conv_start = cycle;
    spill_epoch++;
    spill_bursts = 0;
    spill_w_beats = 0;
    spill_b_count = 0;
    pass_count = 0;
    rb_errors_sent = 0;
  endtask

  // Run one soft codeword from its first read to the end of the read-back
  task automatic run_sequence(sequence_cfg seq, bit start_now = 1'b0);
    logic [TKN_LLR_TABLE_W-1:0] table_word;
    longint unsigned beats[TKN_SPILL_BEATS];
    bit [127:0] dec[TKN_COLS];
    int bits_expect[TKN_BINS];
    int flips_expect[TKN_BINS];
    int corr_expect;
    bit missing_expect;
    int passes_expect;
    longint rb_start_cycle;
    bit cleared;
    int clear_at;

    $display("[unit_sfb] %s: %0d reads, LUT %0d, scratch %h", seq.name, seq.reads.size(), seq.lut,
             reg_scratch_addr);

    // Soft reads into the working set
    if (!start_now) tick();
    cbm_sws_owner <= TKN_SWS_BUILD;
    for (int j = 0; j < TKN_COLS; j++) app_mem[j] = noise_row();
    tkn_model_sfb_start();
    foreach (seq.reads[r]) begin
      if (r != 0) tick($urandom_range(chance(30) ? 0 : 40, 0));
      if (aborted) return;
      send_read(seq.reads[r]);
      if (aborted) return;
      if (seq.reads[r].kind != READ_FAIL) begin
        tkn_model_sfb_read(seq.reads[r].pair, seq.reads[r].cols,
                           int'(seq.reads[r].kind == READ_GOOD));
      end
    end

    // Conversion, with the table that is active in the cycle after the grant
    tick(seq.conv_gap);
    if (aborted) return;
    spill_err_burst = seq.spill_err_burst;
    rb_err_beat = seq.rb_err_beat;
    spill_base = reg_scratch_addr & ~AW'(7);
    if (seq.commit_offset == NO_COMMIT) begin
      rrs_sfb_conv_valid <= 1'b1;
      rrs_sfb_conv_lut   <= TKN_LUT_W'(seq.lut);
      conv_start = cycle;
      tick();
      while (!sfb_rrs_conv_ready) begin
        tick();
        if (aborted) return;
        if (cycle - conv_start >= WAIT_LIMIT) begin
          check($sformatf("%s conversion ready", seq.name), 1'b0, "timeout");
          return;
        end
      end
      if (cycle - conv_start > 16) begin
        $display("[unit_sfb] %s: conversion waited %0d cycles for the previous spill", seq.name,
                 cycle - conv_start);
      end
      start_conversion();
      rrs_sfb_conv_valid <= 1'b0;
      rrs_sfb_conv_lut   <= TKN_LUT_W'($urandom);
      if (seq.change_tables) begin
        // Commit in the cycle after the grant, too late for this conversion
        llr_written <= random_tables();
        llr_commit  <= 1'b1;
        tick();
        if (aborted) return;
        llr_commit <= 1'b0;
      end
    end else begin
      logic [TKN_LLR_TABLE_W-1:0] old_word;
      logic [TKN_LLR_TABLE_W-1:0] new_word;
      logic [TKN_LLR_ALL_W-1:0] tables;
      int grants_before;

      // Wait for the ready with no request, then grant GRANT_LEAD cycles
      // later with a commit at the given offset from the grant's cycle
      for (int waited = 0; !sfb_rrs_conv_ready; waited++) begin
        tick();
        if (aborted) return;
        if (waited >= WAIT_LIMIT) begin
          check($sformatf("%s conversion ready", seq.name), 1'b0, "timeout");
          return;
        end
      end
      tables = random_tables();
      old_word = table_of(llr_active, seq.lut);
      if (table_of(tables, seq.lut) == old_word) tables[TKN_LLR_TABLE_W*seq.lut] ^= 1'b1;
      new_word = table_of(tables, seq.lut);
      grants_before = grants;
      llr_written <= tables;
      start_conversion();
      for (int step = -GRANT_LEAD; step <= GRANT_LEAD; step++) begin
        llr_commit <= (step == seq.commit_offset);
        rrs_sfb_conv_valid <= (step == 0);
        rrs_sfb_conv_lut <= (step == 0) ? TKN_LUT_W'(seq.lut) : TKN_LUT_W'($urandom);
        tick();
        if (aborted) return;
      end
      llr_commit <= 1'b0;
      rrs_sfb_conv_valid <= 1'b0;
      table_word = (seq.commit_offset <= 0) ? new_word : old_word;
      check($sformatf("%s grant", seq.name), grants == grants_before + 1 &&
            grant_table == table_word, $sformatf(
            "%0d grants, table %h, expected %h", grants - grants_before, grant_table, table_word));
    end
    if (chance(30)) reg_scratch_addr <= random_scratch();
    tkn_model_sfb_spill(beats);
    fork
      check_spill_later(seq.name, spill_base, beats);
    join_none
    for (int waited = 0; !sfb_cbm_conv_done; waited++) begin
      tick();
      if (aborted) return;
      if (waited >= WAIT_LIMIT) begin
        check($sformatf("%s conversion", seq.name), 1'b0, "timeout");
        return;
      end
    end
    conversions++;
    conv_cycles_total += cycle - conv_start;
    if (int'(cycle - conv_start) < conv_cycles_min) conv_cycles_min = int'(cycle - conv_start);
    tick();
    if (aborted) return;
    cbm_sws_owner <= TKN_SWS_DECODE;
    if (seq.commit_offset == NO_COMMIT) table_word = grant_table;
    check_llrs(seq.name, table_word);

    // A failed decode frees the set with no read-back
    if (!seq.decode_ok) begin
      tick(seq.decode_cycles);
      if (aborted) return;
      cbm_sws_owner <= TKN_SWS_FREE;
      return;
    end

    // Decisions, then the read-back once output has drained them
    decode_into_app(dec);
    corr_expect = tkn_model_sfb_stats(dec, bits_expect, flips_expect);
    missing_expect = (seq.spill_err_burst >= 0) || (seq.rb_err_beat[0] >= 0 && seq.rb_err_beat[1] >= 0);
    passes_expect = (seq.spill_err_burst >= 0) ? 0 : (seq.rb_err_beat[0] >= 0) ? 2 : 1;
    if (!seq.rb_early) begin
      for (int waited = 0; spill_w_beats < TKN_SPILL_BEATS || spill_b_count < spill_bursts;
           waited++) begin
        tick();
        if (aborted) return;
        if (waited >= WAIT_LIMIT) begin
          check($sformatf("%s spill", seq.name), 1'b0, "timeout");
          return;
        end
      end
    end
    tick(seq.decode_cycles);
    if (aborted) return;
    cbm_sws_owner <= TKN_SWS_OUTPUT;
    tick($urandom_range(20, 1));
    if (aborted) return;
    cbm_sws_owner <= TKN_SWS_READBACK;
    cbm_sfb_rb_start <= 1'b1;
    rb_start_cycle = cycle;
    tick();
    if (aborted) return;
    cbm_sfb_rb_start <= 1'b0;
    cleared  = 1'b0;
    clear_at = seq.clear_in_rb ? $urandom_range(2500, 0) : -1;
    for (int waited = 0; !sfb_rrs_rb_valid; waited++) begin
      if (waited == clear_at) begin
        reg_sfb_bin_clear <= 1'b1;
        cleared = 1'b1;
      end else begin
        reg_sfb_bin_clear <= 1'b0;
      end
      tick();
      if (aborted) return;
      if (waited >= WAIT_LIMIT) begin
        check($sformatf("%s read-back", seq.name), 1'b0, "timeout");
        return;
      end
    end
    reg_sfb_bin_clear <= 1'b0;
    readbacks++;
    rb_cycles_total += cycle - rb_start_cycle;
    check($sformatf("%s read-back result", seq.name),
          sfb_rrs_rb_missing == missing_expect &&
              int'(sfb_rrs_rb_corr) == (missing_expect ? 0 : corr_expect) &&
              pass_count == passes_expect,
          $sformatf(
          "missing %0d corr %0d passes %0d, expected missing %0d corr %0d passes %0d",
          sfb_rrs_rb_missing,
          sfb_rrs_rb_corr,
          pass_count,
          missing_expect,
          missing_expect ? 0 : corr_expect,
          passes_expect
          ));
    tick();
    if (aborted) return;
    cbm_sws_owner <= TKN_SWS_FREE;

    // Counters move by the whole read-back or, after a clear, not at all
    if (cleared) begin
      longint got[COUNTERS];
      bit all_zero;
      bit all_event;
      read_counters(got);
      all_zero  = 1'b1;
      all_event = 1'b1;
      for (int b = 0; b < TKN_BINS; b++) begin
        all_zero = all_zero && got[b] == 0 && got[TKN_BINS+b] == 0;
        all_event = all_event && got[b] == (missing_expect ? 64'd0 : longint'(bits_expect[b])) &&
            got[TKN_BINS+b] == (missing_expect ? 64'd0 : longint'(flips_expect[b]));
      end
      check($sformatf("%s clear during the read-back", seq.name), all_zero || all_event,
            "counters hold part of the read-back");
      for (int b = 0; b < COUNTERS; b++) expect_count[b] = got[b];
    end else begin
      if (!missing_expect) begin
        for (int b = 0; b < TKN_BINS; b++) begin
          expect_count[b] += longint'(bits_expect[b]);
          expect_count[TKN_BINS+b] += longint'(flips_expect[b]);
          if (expect_count[b] > COUNT_MAX) expect_count[b] = COUNT_MAX;
          if (expect_count[TKN_BINS+b] > COUNT_MAX) expect_count[TKN_BINS+b] = COUNT_MAX;
        end
      end
      check_counters(seq.name);
    end
  endtask

  // Conversion ready, sampled in the middle of each cycle: it follows the
  // owner and the soft reads one cycle late, and drops after a grant
  task automatic check_ready(string what, bit expected);
    check($sformatf("ready %s", what), sfb_rrs_conv_ready == expected,
          $sformatf("ready %0d, expected %0d", sfb_rrs_conv_ready, expected));
  endtask

  task automatic ready_timing();
    $display("[unit_sfb] conversion ready timing");
    @(negedge clk);
    cbm_sws_owner = TKN_SWS_BUILD;
    check_ready("in the first cycle of BUILD", 1'b0);
    @(negedge clk);
    check_ready("one cycle into BUILD", 1'b1);
    cbm_sws_owner = TKN_SWS_FREE;
    @(negedge clk);
    check_ready("one cycle after the release", 1'b0);
    cbm_sws_owner = TKN_SWS_BUILD;
    @(negedge clk);
    check_ready("again one cycle into BUILD", 1'b1);
    ing_sfb_start = 1'b1;
    ing_sfb_pair  = '0;
    @(negedge clk);
    ing_sfb_start = 1'b0;
    check_ready("one cycle after a soft read starts", 1'b0);
    repeat (3) @(negedge clk);
    check_ready("during a soft read", 1'b0);
    ing_sfb_end = 1'b1;
    ing_sfb_end_good = 1'b0;
    @(negedge clk);
    ing_sfb_end = 1'b0;
    check_ready("one cycle after the read ends", 1'b0);
    @(negedge clk);
    check_ready("two cycles after the read ends", 1'b1);
    cbm_sws_owner = TKN_SWS_FREE;
    @(negedge clk);
    @(negedge clk);
    check_ready("with the set free", 1'b0);
  endtask

  // Reset the block and every peer in the middle of a sequence: during the
  // reads, some cycles into the conversion, or some cycles into the read-back.
  // The next sequence starts in the first cycle after reset.
  localparam int PHASE_READS = 0;
  localparam int PHASE_CONVERSION = 1;
  localparam int PHASE_READBACK = 2;

  task automatic reset_during(sequence_cfg seq, int phase, int delay);
    fork
      begin
        if (phase == PHASE_CONVERSION) begin
          while (!(rrs_sfb_conv_valid && sfb_rrs_conv_ready)) @(posedge clk);
        end else if (phase == PHASE_READBACK) begin
          while (!cbm_sfb_rb_start) @(posedge clk);
        end
        tick(delay);
        aborted = 1'b1;
        rst_n <= 1'b0;
        drive_idle();
        spill_epoch++;
        foreach (expect_count[index]) expect_count[index] = 0;
      end
    join_none
    run_sequence(seq);
    while (!aborted) tick();
    tick($urandom_range(4, 1));
    check_counters("in reset");
  endtask

  initial begin
    sequence_cfg seq;
    int rng_seed;
    int random_count;
    bus_cfg_t buses[5];
    bit ok;

    rng_seed = 1;
    random_count = 24;
    void'($value$plusargs("seed=%d", rng_seed));
    void'($value$plusargs("count=%d", random_count));
    process::self().srandom(rng_seed);
    $display("[unit_sfb] seed %0d, %0d random sequences", rng_seed, random_count);

    buses[0] = '{aw_pct: 100, w_pct: 100, ar_pct: 100, r_pct: 100, b_delay: 2, r_delay: 2};
    buses[1] = '{aw_pct: 60, w_pct: 70, ar_pct: 60, r_pct: 70, b_delay: 20, r_delay: 20};
    buses[2] = '{aw_pct: 20, w_pct: 30, ar_pct: 20, r_pct: 30, b_delay: 80, r_delay: 60};
    buses[3] = '{aw_pct: 90, w_pct: 15, ar_pct: 90, r_pct: 15, b_delay: 300, r_delay: 200};
    buses[4] = '{aw_pct: 100, w_pct: 100, ar_pct: 100, r_pct: 100, b_delay: 4000, r_delay: 2};
    bus = buses[0];
    reg_scratch_addr = random_scratch();
    llr_written = {TKN_LLR_TABLES{TKN_LLR_RESET}};
    llr_active = {TKN_LLR_TABLES{TKN_LLR_RESET}};
    reg_sfb_bin_idx = '0;
    drive_idle();
    foreach (expect_count[index]) expect_count[index] = 0;
    rst_n = 1'b0;
    tick(4);
    rst_n <= 1'b1;
    tick(2);
    check_counters("after reset");
    ready_timing();

    // Each pair count with every table, reset tables first
    $display("[unit_sfb] soft1 to soft3 with every LLR table");
    for (int lut = 0; lut < TKN_LLR_TABLES; lut++) begin
      if (lut == 1) begin
        llr_written = random_tables();
        llr_active  = llr_written;
      end
      seq = new_sequence($sformatf("soft%0d lut %0d", 1 + lut % 3, lut), 1 + lut % 3);
      seq.lut = lut;
      run_sequence(seq);
    end

    // An LLR commit in each cycle around the grant: a commit in the cycle
    // of the grant or earlier is in the table, a later one is not. The
    // tables switch between codewords that follow each other closely.
    $display("[unit_sfb] LLR commit around the grant");
    for (int offset = -GRANT_LEAD; offset <= GRANT_LEAD; offset++) begin
      seq = new_sequence($sformatf("commit at grant %0d", offset), 1);
      for (int r = 1; r < seq.reads.size(); r++) seq.reads[r].kind = READ_FAIL;
      seq.lut = (offset + GRANT_LEAD) % 2 == 0 ? 2 : 5;
      seq.commit_offset = offset;
      seq.decode_ok = 1'b0;
      seq.decode_cycles = 1;
      seq.conv_gap = 0;
      run_sequence(seq);
    end

    $display("[unit_sfb] back-to-back conversions switching tables");
    for (int n = 0; n < 4; n++) begin
      seq = new_sequence($sformatf("back to back %0d", n), 1);
      for (int r = 1; r < seq.reads.size(); r++) seq.reads[r].kind = READ_FAIL;
      seq.lut = (n % 2 == 0) ? 5 : 2;
      seq.change_tables = 1'b1;
      seq.decode_ok = 1'b0;
      seq.decode_cycles = 1;
      seq.conv_gap = 0;
      run_sequence(seq);
    end

    // Malformed reads: cut after a good one at the end, too long, cut
    // at column 0, two cuts in a row, and a good read after a cut
    $display("[unit_sfb] malformed soft reads");
    seq = new_sequence("short read last", 2);
    insert_bad(seq, seq.reads.size(), 2, READ_SHORT, $urandom_range(140, 5));
    run_sequence(seq);
    seq = new_sequence("long read last", 3);
    insert_bad(seq, seq.reads.size(), 3, READ_LONG, 0);
    run_sequence(seq);
    seq = new_sequence("cut at column 0", 1);
    insert_bad(seq, 2, 1, READ_SHORT, 0);
    run_sequence(seq);
    seq = new_sequence("short then longer short", 3);
    insert_bad(seq, 3, 1, READ_SHORT, 30);
    insert_bad(seq, 4, 2, READ_SHORT, 90);
    run_sequence(seq);
    seq = new_sequence("longer short then short", 3);
    insert_bad(seq, 3, 2, READ_SHORT, 100);
    insert_bad(seq, 4, 2, READ_SHORT, 20);
    run_sequence(seq);
    seq = new_sequence("short then good", 3);
    insert_bad(seq, 2, 1, READ_SHORT, 77);
    run_sequence(seq);
    seq = new_sequence("long then good", 2);
    insert_bad(seq, 3, 2, READ_LONG, 0);
    run_sequence(seq);
    seq = new_sequence("short after centre", 2);
    insert_bad(seq, 1, 1, READ_SHORT, 60);
    run_sequence(seq);
    seq = new_sequence("fail then short last", 3);
    seq.reads[4].kind = READ_FAIL;
    insert_bad(seq, 5, 2, READ_SHORT, 144);
    while (seq.reads.size() > 6) void'(seq.reads.pop_back());
    run_sequence(seq);

    // Bus backpressure and table changes at the handshake
    $display("[unit_sfb] backpressure");
    for (int b = 1; b < 4; b++) begin
      bus = buses[b];
      seq = new_sequence($sformatf("backpressure %0d", b), 3);
      seq.change_tables = 1'b1;
      seq.rb_early = 1'b1;
      seq.decode_cycles = 1;
      run_sequence(seq);
    end

    // Bus errors: spill, read-back once, read-back twice
    $display("[unit_sfb] bus errors");
    bus = buses[1];
    seq = new_sequence("spill error", 3);
    seq.spill_err_burst = $urandom_range(50, 0);
    run_sequence(seq);
    seq = new_sequence("last spill burst error", 2);
    seq.spill_err_burst = LAST_BURST;
    seq.rb_early = 1'b1;
    run_sequence(seq);
    seq = new_sequence("read-back error once", 3);
    seq.rb_err_beat = '{$urandom_range(869, 0), -1};
    run_sequence(seq);
    seq = new_sequence("read-back error on the last beat", 1);
    seq.rb_err_beat = '{869, -1};
    run_sequence(seq);
    seq = new_sequence("read-back error twice", 2);
    seq.rb_err_beat = '{$urandom_range(869, 0), $urandom_range(869, 0)};
    run_sequence(seq);
    seq = new_sequence("read-back error on the first beat twice", 3);
    seq.rb_err_beat = '{0, 0};
    run_sequence(seq);

    // No read-back after a failed decode, then the next codeword at once
    // while the spill may still be draining
    $display("[unit_sfb] failed decodes");
    bus = buses[3];
    seq = new_sequence("failed decode", 2);
    seq.decode_ok = 1'b0;
    seq.decode_cycles = 1;
    run_sequence(seq);
    seq = new_sequence("after a failed decode", 3);
    run_sequence(seq);
    bus = buses[4];
    seq = new_sequence("failed decode, slow responses", 1);
    seq.decode_ok = 1'b0;
    seq.decode_cycles = 1;
    run_sequence(seq);
    seq = new_sequence("centre only, behind the last spill", 3);
    for (int r = 1; r < seq.reads.size(); r++) seq.reads[r].kind = READ_FAIL;
    seq.conv_gap = 0;
    run_sequence(seq);
    bus = buses[0];

    // Clears between and during read-backs
    $display("[unit_sfb] counter clears");
    clear_counters();
    check_counters("cleared");
    for (int n = 0; n < 4; n++) begin
      seq = new_sequence($sformatf("clear during read-back %0d", n), 3);
      seq.clear_in_rb = 1'b1;
      run_sequence(seq);
    end

    // Saturation: counters preset near the top
    $display("[unit_sfb] saturation");
    for (int index = 0; index < COUNTERS; index++) begin
      u_dut.u_stats.sfb_counter[index] = 32'hFFFF_FF00 + 32'(index);
      expect_count[index] = 64'h0000_0000_FFFF_FF00 + longint'(index);
    end
    seq = new_sequence("saturation", 3);
    run_sequence(seq);
    clear_counters();

    // Reset during the reads, the conversion and the read-back, with a
    // soft read starting in the first cycle after reset
    $display("[unit_sfb] reset in mid-traffic");
    for (int phase = PHASE_READS; phase <= PHASE_READBACK; phase++) begin
      bus = buses[phase];
      seq = new_sequence($sformatf("interrupted in phase %0d", phase), 2);
      reset_during(seq, phase, $urandom_range((phase == PHASE_READS) ? 5000 : 600, 1));
      @(posedge clk);
      rst_n <= 1'b1;
      aborted = 1'b0;
      seq = new_sequence($sformatf("first cycle after reset %0d", phase), 2);
      run_sequence(seq, 1'b1);
    end

    // Random mix on a fixed seed
    $display("[unit_sfb] random sequences");
    for (int n = 0; n < random_count; n++) begin
      bus = buses[$urandom_range(3, 0)];
      seq = new_sequence($sformatf("random %0d", n), $urandom_range(3, 1));
      if (chance(30)) begin
        insert_bad(seq, $urandom_range(seq.reads.size(), 1), $urandom_range(3, 1), chance(70
                   ) ? READ_SHORT : READ_LONG, $urandom_range(144, 0));
      end
      if (chance(20)) seq.reads[$urandom_range(seq.reads.size()-1, 1)].kind = READ_FAIL;
      seq.change_tables = chance(50);
      seq.decode_ok = chance(80);
      seq.rb_early = chance(50);
      if (chance(15)) seq.spill_err_burst = $urandom_range(54, 0);
      if (chance(20)) seq.rb_err_beat[0] = $urandom_range(869, 0);
      if (chance(10)) seq.rb_err_beat[1] = $urandom_range(869, 0);
      seq.clear_in_rb = chance(10);
      if (chance(30)) reg_scratch_addr = random_scratch();
      run_sequence(seq);
    end

    tick(400);
    check("APP writes outside BUILD", app_foreign == 0, $sformatf("%0d writes", app_foreign));
    check("bus protocol", bus_faults == 0, $sformatf("%0d faults", bus_faults));
    $display("[unit_sfb] %0d conversions, %0.1f cycles each, shortest %0d (spill %0d beats)",
             conversions, real'(conv_cycles_total) / real'(conversions), conv_cycles_min,
             TKN_SPILL_BEATS);
    $display("[unit_sfb] first APP read of a conversion %0d cycles after its grant at the earliest",
             grant_gap_min);
    $display("[unit_sfb] %0d read-backs, %0.1f cycles each", readbacks,
             real'(rb_cycles_total) / real'(readbacks));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd2_000_000_000);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
