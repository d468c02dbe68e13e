// Ingest unit testbench
`timescale 1ns / 1ps

// Codewords and their expected results. The builders are class methods so
// that Verilator compiles them once instead of at every call.
package tkn_ing_tb_pkg;

  import "DPI-C" function int ing_code_load(input string path);
  import "DPI-C" function int ing_code_last_shift(input int row);
  import "DPI-C" function void ing_code_codeword(
    input int unsigned seed,
    output bit [127:0] blocks[145]
  );
  import "DPI-C" function void ing_code_syndrome(
    input  bit [127:0] blocks[145],
    output bit [127:0] rows  [ 15]
  );

  localparam int N = 18560;
  localparam int BEATS = 1160;
  localparam int COLS = 145;
  localparam int ROWS = 15;
  localparam int SYN_BITS = 1920;
  localparam bit [1:0] KIND_ERASED = 2'd0;
  localparam bit [1:0] KIND_CLEAN = 2'd1;
  localparam bit [1:0] KIND_DECODE = 2'd2;

  // One codeword on the stream and what ingest must make of it
  class cw_item;
    string name;
    bit good;
    bit [4:0] tag;
    bit [2:0] cw;
    bit [15:0] words[$];
    int thr_early;
    int thr_last;
    bit [127:0] data[145];
    bit [SYN_BITS-1:0] syn;
    int weight;
    int ones;
    bit [1:0] kind;
    bit [4:0] job;
    bit [7:0] code;
    bit is_soft;
    bit fwd;
    bit [1:0] pair;

    function new(string name, int tag, int cw, int job, int code, int thr_early, int thr_last);
      this.name = name;
      this.good = 1'b1;
      this.tag = 5'(tag);
      this.cw = 3'(cw);
      this.job = 5'(job);
      this.code = 8'(code);
      this.thr_early = thr_early;
      this.thr_last = thr_last;
    endfunction

    // Scrambler keystream, one bit per step as the specification states it
    static function bit [N-1:0] keystream(bit [23:0] row, bit [2:0] cw);
      bit [ 30:0] state;
      bit [N-1:0] key;
      state = {cw, row, 4'b1011};
      for (int n = 0; n < N; n++) begin
        key[n] = state[30];
        state  = {state[29:0], state[30] ^ state[27]};
      end
      return key;
    endfunction

    // Expected slot content, syndrome in each row's last-column frame,
    // weight, raw ones and kind
    function void finish(bit [N-1:0] raw, bit [N-1:0] clear);
      bit [127:0] rows[15];
      bit [127:0] stored;
      int shift;
      for (int j = 0; j < COLS; j++) begin
        data[j] = clear[128*j+:128];
      end
      ing_code_syndrome(data, rows);
      weight = 0;
      for (int i = 0; i < ROWS; i++) begin
        shift = ing_code_last_shift(i);
        for (int k = 0; k < 128; k++) begin
          stored[k] = rows[i][(k-shift+128)%128];
        end
        syn[128*i+:128] = stored;
        weight += $countones(rows[i]);
      end
      ones = $countones(raw);
      words.delete();
      for (int w = 0; w < BEATS; w++) begin
        words.push_back(raw[16*w+:16]);
      end
      if (ones >= N - thr_last) begin
        kind = KIND_ERASED;
      end else if (weight == 0) begin
        kind = KIND_CLEAN;
      end else begin
        kind = KIND_DECODE;
      end
    endfunction

    // A codeword of the code with some bits flipped
    function void codeword(bit [23:0] row, int errors, int seed);
      bit [127:0] blocks[145];
      bit [N-1:0] clear;
      int position;
      ing_code_codeword(seed, blocks);
      for (int j = 0; j < COLS; j++) begin
        clear[128*j+:128] = blocks[j];
      end
      for (int e = 0; e < errors; e++) begin
        position = $urandom_range(N - 1);
        clear[position] = ~clear[position];
      end
      finish(clear ^ keystream(row, cw), clear);
    endfunction

    // A raw read of all ones with some zero bits
    function void erased(bit [23:0] row, int zeros);
      bit [N-1:0] raw;
      int position;
      int cleared = 0;
      raw = '1;
      while (cleared < zeros) begin
        position = $urandom_range(N - 1);
        if (raw[position]) begin
          raw[position] = 1'b0;
          cleared++;
        end
      end
      finish(raw, raw ^ keystream(row, cw));
    endfunction

    // A codeword that must be discarded: cut short, run long or badly tagged
    function void bad(int length);
      good = 1'b0;
      for (int w = 0; w < length; w++) begin
        words.push_back(16'($urandom));
      end
    endfunction
  endclass

endpackage

module tkn_ing_tb;

  import tkn_ing_tb_pkg::*;

  `include "tkn_defs.vh"

  localparam int SYN_HOLD = 4;

  // A hard codeword takes its slot at this beat, after the registered lookup
  localparam int SLOT_BEAT = 7;
  localparam int SKID = 2;
  // Cycles a grant may lag its request without a stall: the request is up
  // at the fourth beat and the slot must be held at the eighth
  localparam int GRANT_SLACK = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Assert reset with an edge, so that the flops start from it and not from
  // their random initial values
  initial #1 rst_n = 1'b0;

  // Stream
  logic s_rd_tvalid = 1'b0;
  logic s_rd_tready;
  logic [15:0] s_rd_tdata = '0;
  logic s_rd_tlast = 1'b0;
  logic [TKN_TAG_W-1:0] s_rd_tid = '0;
  logic [TKN_CW_W-1:0] s_rd_tuser = '0;

  // Recovery sequencer and job table
  logic [TKN_TAG_W-1:0] ing_rrs_tag;
  logic rrs_ing_tag_valid;
  logic [TKN_JOB_W-1:0] rrs_ing_tag_job;
  logic [TKN_MASK_W-1:0] rrs_ing_tag_mask;
  logic [TKN_MASK_W-1:0] rrs_ing_tag_dlv;
  logic [TKN_CODE_W-1:0] rrs_ing_tag_code;
  logic [1:0] rrs_ing_tag_sense;
  logic [TKN_PAIR_W-1:0] rrs_ing_tag_pair;
  logic ing_rrs_dlv_valid;
  logic [TKN_TAG_W-1:0] ing_rrs_dlv_tag;
  logic [TKN_CW_W-1:0] ing_rrs_dlv_cw;
  logic [TKN_JOB_W-1:0] ing_jt_id;
  logic [TKN_ROW_W-1:0] jt_ing_row;
  logic [TKN_ONES_W-1:0] reg_erase_thr = 15'd128;

  // Buffer manager
  logic ing_cbm_req;
  logic cbm_ing_grant = 1'b0;
  logic ing_cbm_wr_en;
  logic [TKN_COL_W-1:0] ing_cbm_wr_col;
  logic [TKN_Z-1:0] ing_cbm_wr_data;
  logic ing_cbm_done_valid;
  logic [TKN_KIND_W-1:0] ing_cbm_done_kind;
  logic [TKN_JOB_W-1:0] ing_cbm_done_job;
  logic [TKN_CW_W-1:0] ing_cbm_done_cw;
  logic [TKN_TAG_W-1:0] ing_cbm_done_tag;
  logic [TKN_CODE_W-1:0] ing_cbm_done_code;
  logic [TKN_WEIGHT_W-1:0] ing_cbm_done_weight;
  logic [TKN_ONES_W-1:0] ing_cbm_done_ones;
  logic [TKN_SYN_BITS-1:0] ing_bfd_syn;
  logic ing_sfb_start;
  logic [TKN_PAIR_W-1:0] ing_sfb_pair;
  logic ing_sfb_col_valid;
  logic [TKN_COL_W-1:0] ing_sfb_col;
  logic [TKN_Z-1:0] ing_sfb_col_data;
  logic ing_sfb_end;
  logic ing_sfb_end_good;
  logic ing_rrs_soft_busy;
  logic ing_reg_busy;
  logic ing_stream_err;

  tkn_ing u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rd_tvalid        (s_rd_tvalid),
      .s_rd_tready        (s_rd_tready),
      .s_rd_tdata         (s_rd_tdata),
      .s_rd_tlast         (s_rd_tlast),
      .s_rd_tid           (s_rd_tid),
      .s_rd_tuser         (s_rd_tuser),
      .ing_rrs_tag        (ing_rrs_tag),
      .rrs_ing_tag_valid  (rrs_ing_tag_valid),
      .rrs_ing_tag_job    (rrs_ing_tag_job),
      .rrs_ing_tag_mask   (rrs_ing_tag_mask),
      .rrs_ing_tag_dlv    (rrs_ing_tag_dlv),
      .rrs_ing_tag_code   (rrs_ing_tag_code),
      .rrs_ing_tag_sense  (rrs_ing_tag_sense),
      .rrs_ing_tag_pair   (rrs_ing_tag_pair),
      .ing_rrs_dlv_valid  (ing_rrs_dlv_valid),
      .ing_rrs_dlv_tag    (ing_rrs_dlv_tag),
      .ing_rrs_dlv_cw     (ing_rrs_dlv_cw),
      .ing_jt_id          (ing_jt_id),
      .jt_ing_row         (jt_ing_row),
      .reg_erase_thr      (reg_erase_thr),
      .ing_cbm_req        (ing_cbm_req),
      .cbm_ing_grant      (cbm_ing_grant),
      .ing_cbm_wr_en      (ing_cbm_wr_en),
      .ing_cbm_wr_col     (ing_cbm_wr_col),
      .ing_cbm_wr_data    (ing_cbm_wr_data),
      .ing_cbm_done_valid (ing_cbm_done_valid),
      .ing_cbm_done_kind  (ing_cbm_done_kind),
      .ing_cbm_done_job   (ing_cbm_done_job),
      .ing_cbm_done_cw    (ing_cbm_done_cw),
      .ing_cbm_done_tag   (ing_cbm_done_tag),
      .ing_cbm_done_code  (ing_cbm_done_code),
      .ing_cbm_done_weight(ing_cbm_done_weight),
      .ing_cbm_done_ones  (ing_cbm_done_ones),
      .ing_bfd_syn        (ing_bfd_syn),
      .ing_sfb_start      (ing_sfb_start),
      .ing_sfb_pair       (ing_sfb_pair),
      .ing_sfb_col_valid  (ing_sfb_col_valid),
      .ing_sfb_col        (ing_sfb_col),
      .ing_sfb_col_data   (ing_sfb_col_data),
      .ing_sfb_end        (ing_sfb_end),
      .ing_sfb_end_good   (ing_sfb_end_good),
      .ing_rrs_soft_busy  (ing_rrs_soft_busy),
      .ing_reg_busy       (ing_reg_busy),
      .ing_stream_err     (ing_stream_err)
  );

  // Tag table of the recovery sequencer: the delivered bit is set from the
  // cycle after the delivery, and the lookup result is registered
  bit tag_valid[32];
  bit [TKN_JOB_W-1:0] tag_job[32];
  bit [TKN_MASK_W-1:0] tag_mask[32];
  bit [TKN_MASK_W-1:0] tag_dlv[32];
  bit [TKN_CODE_W-1:0] tag_code[32];
  bit [1:0] tag_sense[32];
  bit [TKN_PAIR_W-1:0] tag_pair[32];
  bit [TKN_ROW_W-1:0] job_row[32];

  always @(posedge clk) begin
    rrs_ing_tag_valid <= tag_valid[ing_rrs_tag];
    rrs_ing_tag_job   <= tag_job[ing_rrs_tag];
    rrs_ing_tag_mask  <= tag_mask[ing_rrs_tag];
    rrs_ing_tag_dlv   <= tag_dlv[ing_rrs_tag];
    rrs_ing_tag_code  <= tag_code[ing_rrs_tag];
    rrs_ing_tag_sense <= tag_sense[ing_rrs_tag];
    rrs_ing_tag_pair  <= tag_pair[ing_rrs_tag];
  end
  // The job table answers from a register, one cycle after the id
  always @(posedge clk) begin
    jt_ing_row <= job_row[ing_jt_id];
  end

  // Buffer manager: a registered grant on a pending request, once the slot
  // is offered and the request has waited grant_delay cycles
  bit slot_offer = 1'b1;
  int grant_delay = 0;
  int req_age = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cbm_ing_grant <= 1'b0;
      req_age = 0;
    end else begin
      cbm_ing_grant <= ing_cbm_req && !cbm_ing_grant && slot_offer && req_age >= grant_delay;
      req_age = (ing_cbm_req && !cbm_ing_grant) ? req_age + 1 : 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ing_rrs_dlv_valid) begin
      tag_dlv[ing_rrs_dlv_tag][ing_rrs_dlv_cw] <= 1'b1;
    end
  end

  // Builders over the tag and job tables
  function automatic cw_item make_codeword(string name, int tag, int cw, int errors, int seed);
    cw_item item = new(name, tag, cw, tag_job[tag], tag_code[tag], 128, 128);
    item.codeword(job_row[tag_job[tag]], errors, seed);
    return item;
  endfunction

  function automatic cw_item make_erased(string name, int tag, int cw, int zeros, int thr_early,
                                         int thr_last);
    cw_item item = new(name, tag, cw, tag_job[tag], tag_code[tag], thr_early, thr_last);
    item.erased(job_row[tag_job[tag]], zeros);
    return item;
  endfunction

  function automatic cw_item make_bad(string name, int tag, int cw, int length);
    cw_item item = new(name, tag, cw, tag_job[tag], tag_code[tag], 128, 128);
    item.bad(length);
    return item;
  endfunction

  // Scoreboard
  cw_item dlv_q[$];
  cw_item done_q[$];
  cw_item sfb_q[$];
  cw_item sfb_item;
  int sfb_cols = 0;
  int soft_good = 0;
  int soft_cut = 0;
  int errors = 0;
  int stream_errs = 0;
  int expected_stream_errs = 0;
  int takes = 0;
  int requests = 0;
  bit req_seen = 1'b0;
  int stalls = 0;
  int inner_stalls = 0;
  int gaps = 0;
  int gap_run = 0;
  bit beat_seen = 1'b0;
  int beat_index = 0;
  bit slot_held = 1'b0;
  bit drive_first = 1'b0;
  bit drive_slot = 1'b0;
  bit drive_soft = 1'b0;
  bit [127:0] image[145];
  bit [TKN_SYN_BITS-1:0] syn_expect;
  int syn_hold = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("  ERROR at %0t: %s", $time, message);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Stalls, and stalls inside a codeword
      if (s_rd_tvalid && !s_rd_tready) begin
        stalls++;
        if (beat_index > SLOT_BEAT + SKID) begin
          inner_stalls++;
        end
      end

      // Idle cycles between accepted beats
      if (s_rd_tvalid && s_rd_tready) begin
        if (beat_seen) begin
          gaps += gap_run;
        end
        beat_seen = 1'b1;
        gap_run   = 0;
      end else begin
        gap_run++;
      end

      // Slot writes
      if (ing_cbm_wr_en) begin
        image[ing_cbm_wr_col] = ing_cbm_wr_data;
      end

      // Deliveries and discards
      if (ing_stream_err) begin
        stream_errs++;
      end
      if (ing_rrs_dlv_valid) begin
        if (dlv_q.size() == 0) begin
          fail("delivery without a good codeword");
        end else begin
          if (ing_rrs_dlv_tag != dlv_q[0].tag || ing_rrs_dlv_cw != dlv_q[0].cw) begin
            fail($sformatf(
                 "%s: delivery of tag %0d cw %0d, expected tag %0d cw %0d",
                 dlv_q[0].name,
                 ing_rrs_dlv_tag,
                 ing_rrs_dlv_cw,
                 dlv_q[0].tag,
                 dlv_q[0].cw
                 ));
          end
          if (dlv_q[0].is_soft) begin
            void'(dlv_q.pop_front());
          end else begin
            done_q.push_back(dlv_q.pop_front());
            slot_held = 1'b0;
          end
        end
      end

      // Soft stream: start, every column of a good codeword, end
      if (ing_sfb_start) begin
        if (sfb_q.size() == 0) begin
          fail("soft start without a forwarded codeword");
          sfb_item = null;
        end else begin
          sfb_item = sfb_q.pop_front();
          if (ing_sfb_pair != sfb_item.pair) begin
            fail($sformatf("%s: pair %0d, expected %0d", sfb_item.name, ing_sfb_pair, sfb_item.pair
                 ));
          end
        end
        sfb_cols = 0;
      end
      if (ing_sfb_col_valid) begin
        if (sfb_item == null) begin
          fail("soft column outside a codeword");
        end else begin
          if (int'(ing_sfb_col) != sfb_cols) begin
            fail($sformatf("%s: soft column %0d, expected %0d", sfb_item.name, ing_sfb_col, sfb_cols
                 ));
          end else if (sfb_item.good && ing_sfb_col_data != sfb_item.data[ing_sfb_col]) begin
            fail($sformatf("%s: soft column %0d data differs", sfb_item.name, ing_sfb_col));
          end
          sfb_cols++;
        end
      end
      if (ing_sfb_end) begin
        if (sfb_item == null) begin
          fail("soft end outside a codeword");
        end else begin
          if (ing_sfb_end_good != sfb_item.good) begin
            fail($sformatf(
                 "%s: soft end good %0d, expected %0d",
                 sfb_item.name,
                 ing_sfb_end_good,
                 sfb_item.good
                 ));
          end
          if (sfb_item.good && sfb_cols != COLS) begin
            fail($sformatf("%s: %0d soft columns", sfb_item.name, sfb_cols));
          end
          if (sfb_item.good) begin
            soft_good++;
          end else begin
            soft_cut++;
          end
        end
        sfb_item = null;
      end

      // Soft reads never wait
      if (s_rd_tvalid && !s_rd_tready && drive_soft) begin
        fail("s_rd_tready low for a soft read");
      end

      // Slot requests: never while a slot is held, and only for a hard read
      if (ing_cbm_req && !cbm_ing_grant && slot_held) begin
        fail("slot asked for while one is held");
      end
      if (ing_cbm_req && !req_seen) begin
        requests++;
      end
      req_seen = ing_cbm_req && !cbm_ing_grant;
      if (cbm_ing_grant) begin
        takes++;
        slot_held = 1'b1;
      end

      // Syndrome hold after a done
      if (syn_hold != 0) begin
        if (ing_bfd_syn != syn_expect) begin
          fail("syndrome changed while the decoder may copy it");
        end
        syn_hold--;
      end

      // Done: every field, the slot and the syndrome
      if (ing_cbm_done_valid) begin
        if (done_q.size() == 0) begin
          fail("done without a delivered codeword");
        end else begin
          cw_item item;
          item = done_q.pop_front();
          if (ing_cbm_done_kind != item.kind) begin
            fail($sformatf("%s: kind %0d, expected %0d", item.name, ing_cbm_done_kind, item.kind));
          end
          if (ing_cbm_done_weight != item.weight[TKN_WEIGHT_W-1:0]) begin
            fail($sformatf(
                 "%s: weight %0d, expected %0d", item.name, ing_cbm_done_weight, item.weight));
          end
          if (ing_cbm_done_ones != item.ones[TKN_ONES_W-1:0]) begin
            fail($sformatf("%s: ones %0d, expected %0d", item.name, ing_cbm_done_ones, item.ones));
          end
          if (ing_cbm_done_job != item.job || ing_cbm_done_cw != item.cw ||
              ing_cbm_done_tag != item.tag || ing_cbm_done_code != item.code) begin
            fail($sformatf(
                 "%s: job %0d cw %0d tag %0d code %0d, expected %0d %0d %0d %0d",
                 item.name,
                 ing_cbm_done_job,
                 ing_cbm_done_cw,
                 ing_cbm_done_tag,
                 ing_cbm_done_code,
                 item.job,
                 item.cw,
                 item.tag,
                 item.code
                 ));
          end
          for (int j = 0; j < COLS; j++) begin
            if (image[j] != item.data[j]) begin
              fail($sformatf("%s: slot column %0d differs", item.name, j));
              break;
            end
          end
          if (ing_bfd_syn != item.syn) begin
            for (int i = 0; i < ROWS; i++) begin
              if (ing_bfd_syn[128*i+:128] != item.syn[128*i+:128]) begin
                fail($sformatf("%s: syndrome row %0d differs", item.name, i));
                break;
              end
            end
          end
          syn_expect = item.syn;
          syn_hold   = SYN_HOLD;
        end
      end
    end
  end

  // Stream driver: inputs change at the falling edge, and a beat is taken
  // at the next rising edge when ready is high half a cycle later
  int gap_percent = 0;
  bit drive_abort = 1'b0;

  function automatic bit gap_now();
    return gap_percent != 0 && $urandom_range(99) < gap_percent;
  endfunction

  task automatic send_item(cw_item item);
    int length = item.words.size();
    bit delivered = tag_dlv[item.tag][item.cw];
    foreach (dlv_q[i]) begin
      if (dlv_q[i].tag == item.tag && dlv_q[i].cw == item.cw) begin
        delivered = 1'b1;
      end
    end
    item.is_soft = tag_valid[item.tag] && tag_sense[item.tag] == TKN_SENSE_SOFT;
    item.pair = tag_pair[item.tag];
    item.fwd = item.is_soft && length > 1 && tag_mask[item.tag][item.cw] && !delivered;
    if (item.fwd) begin
      sfb_q.push_back(item);
    end
    if (item.good) begin
      dlv_q.push_back(item);
    end else begin
      expected_stream_errs++;
    end
    for (int b = 0; b < length && !drive_abort; b++) begin
      while (gap_now()) begin
        @(negedge clk);
        s_rd_tvalid = 1'b0;
        s_rd_tdata = 16'($urandom);
        s_rd_tid = 5'($urandom);
        s_rd_tuser = 3'($urandom);
        s_rd_tlast = 1'($urandom);
      end
      @(negedge clk);
      s_rd_tvalid = 1'b1;
      s_rd_tdata = item.words[b];
      s_rd_tlast = (b == length - 1);
      s_rd_tid = (b == 0) ? item.tag : 5'($urandom);
      s_rd_tuser = (b == 0) ? item.cw : 3'($urandom);
      reg_erase_thr = (b == length - 1) ? item.thr_last[TKN_ONES_W-1:0] :
          item.thr_early[TKN_ONES_W-1:0];
      drive_first = (b == 0);
      drive_slot = (b == SLOT_BEAT);
      drive_soft = item.is_soft;
      beat_index = b;
      #1;
      while (!s_rd_tready && !drive_abort) begin
        @(negedge clk);
        #1;
      end
      if (!drive_abort) begin
        @(posedge clk);
      end
    end
    // Let the next codeword follow at once. Ready was sampled at the edge,
    // so valid can drop just after it.
    #1;
    s_rd_tvalid  = 1'b0;
    drive_first  = 1'b0;
    drive_slot   = 1'b0;
    drive_soft   = 1'b0;
    beat_index   = 0;
  endtask

  // Prepare the tags of a test
  task automatic setup_tags();
    for (int t = 0; t < 32; t++) begin
      tag_valid[t] = 1'b1;
      tag_job[t]   = 5'(t);
      tag_mask[t]  = 8'hFF;
      tag_dlv[t]   = 8'h00;
      tag_code[t]  = 8'(t + 3);
      tag_sense[t] = TKN_SENSE_HARD;
      tag_pair[t]  = 2'(t % 4);
    end
  endtask

  task automatic wait_idle();
    int timeout = 0;
    while ((dlv_q.size() != 0 || done_q.size() != 0 || sfb_q.size() != 0 || sfb_item != null ||
            ing_reg_busy || ing_rrs_soft_busy) && timeout < 200) begin
      @(posedge clk);
      timeout++;
    end
    repeat (SYN_HOLD + 2) @(posedge clk);
    if (dlv_q.size() != 0 || done_q.size() != 0) begin
      fail($sformatf("%0d codewords not delivered, %0d without done", dlv_q.size(), done_q.size()));
      dlv_q.delete();
      done_q.delete();
    end
    if (sfb_q.size() != 0 || sfb_item != null) begin
      fail($sformatf("%0d soft codewords not forwarded", sfb_q.size()));
      sfb_q.delete();
      sfb_item = null;
    end
    if (stream_errs != expected_stream_errs) begin
      fail($sformatf("%0d stream errors, expected %0d", stream_errs, expected_stream_errs));
    end
  endtask

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors_before;
  string test_name;

  task automatic begin_test(string name);
    test_name = name;
    errors_before = errors;
    stream_errs = 0;
    expected_stream_errs = 0;
    stalls = 0;
    inner_stalls = 0;
    takes = 0;
    gaps = 0;
    beat_seen = 1'b0;
    setup_tags();
    $display("[unit_ing] RUN  %s", name);
  endtask

  task automatic end_test();
    wait_idle();
    if (errors == errors_before) begin
      passed++;
      $display("[unit_ing] PASS %s", test_name);
    end else begin
      failed++;
      $display("[unit_ing] FAIL %s (%0d errors)", test_name, errors - errors_before);
    end
  endtask

  // Release reset just after a rising edge, so that a beat driven at the
  // next falling edge meets the first rising edge after reset
  task automatic apply_reset();
    rst_n = 1'b0;
    s_rd_tvalid = 1'b0;
    slot_offer = 1'b0;
    repeat (3) @(negedge clk);
    slot_held = 1'b0;
    dlv_q.delete();
    done_q.delete();
    sfb_q.delete();
    sfb_item = null;
    syn_hold = 0;
    req_seen = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    slot_offer = 1'b1;
  endtask

  // Tests
  task automatic test_clean_back_to_back();
    begin_test("clean_back_to_back");
    gap_percent   = 0;
    slot_offer = 1'b1;
    for (int k = 0; k < 6; k++) begin
      send_item(make_codeword($sformatf("clean%0d", k), 1, k, 0, 100 + k));
    end
    if (stalls != 0) begin
      fail($sformatf("ready dropped for %0d cycles with slots available", stalls));
    end
    if (gaps != 0) begin
      fail($sformatf("%0d idle cycles between the codewords", gaps));
    end
    end_test();
  endtask

  task automatic test_errors_with_gaps();
    int counts[8] = '{1, 3, 7, 20, 45, 90, 200, 2};
    begin_test("errors_with_gaps");
    gap_percent = 20;
    for (int k = 0; k < 8; k++) begin
      send_item(make_codeword($sformatf("noisy%0d", k), 2 + k / 4, k % 4 * 2, counts[k], 200 + k));
    end
    end_test();
  endtask

  task automatic test_erased();
    begin_test("erased_threshold");
    gap_percent = 5;
    send_item(make_erased("all_ones", 3, 0, 0, 128, 128));
    send_item(make_erased("at_threshold", 3, 1, 128, 128, 128));
    send_item(make_erased("below_threshold", 3, 2, 129, 128, 128));
    send_item(make_erased("threshold_late_raise", 3, 3, 150, 0, 200));
    send_item(make_erased("threshold_late_drop", 3, 4, 1, 300, 0));
    send_item(make_erased("threshold_zero", 3, 5, 0, 0, 0));
    end_test();
  endtask

  task automatic test_stream_errors();
    cw_item item;
    begin_test("stream_errors");
    gap_percent   = 3;
    tag_valid[30] = 1'b0;
    tag_mask[6]   = 8'h0F;
    send_item(make_codeword("good_a", 5, 0, 4, 300));
    send_item(make_bad("unknown_tag", 30, 0, BEATS));
    send_item(make_codeword("good_b", 5, 1, 4, 301));
    send_item(make_bad("index_not_in_mask", 6, 6, BEATS));
    send_item(make_codeword("good_c", 6, 1, 0, 302));
    send_item(make_bad("index_repeated", 5, 0, BEATS));
    send_item(make_codeword("good_d", 5, 2, 4, 303));
    send_item(make_bad("short_one_beat", 5, 3, 1));
    send_item(make_codeword("good_e", 5, 3, 4, 304));
    send_item(make_bad("short_mid", 5, 4, 700));
    send_item(make_codeword("good_f", 5, 4, 4, 305));
    send_item(make_bad("long_many", 5, 5, BEATS + 37));
    send_item(make_codeword("good_g", 5, 5, 4, 306));
    send_item(make_bad("long_one", 5, 6, BEATS + 1));
    send_item(make_codeword("good_h", 5, 6, 4, 307));
    send_item(make_bad("short_by_one", 5, 7, BEATS - 1));
    send_item(make_codeword("good_i", 5, 7, 0, 308));
    item = make_bad("unknown_and_short", 30, 1, 9);
    send_item(item);
    send_item(make_codeword("good_j", 7, 0, 4, 309));
    end_test();
  endtask

  task automatic test_slot_backpressure();
    begin_test("slot_backpressure");
    gap_percent   = 0;
    slot_offer = 1'b0;
    fork
      send_item(make_codeword("held_first", 8, 0, 5, 400));
      begin
        repeat (40) @(negedge clk);
        slot_offer = 1'b1;
        wait (beat_index == 300);
        @(negedge clk);
        slot_offer = 1'b0;
        repeat (500) @(negedge clk);
        slot_offer = 1'b1;
      end
    join
    // Ready drops at the slot beat, SLOT_BEAT cycles into the 40 without a slot
    if (stalls < 37 - SLOT_BEAT || stalls > 43 - SLOT_BEAT) begin
      fail($sformatf("%0d stalls while no slot was offered, expected about %0d", stalls,
                     40 - SLOT_BEAT));
    end

    // Next codeword waits for a slot after a good one
    slot_offer = 1'b0;
    stalls = 0;
    fork
      send_item(make_codeword("held_second", 8, 1, 0, 401));
      begin
        repeat (25) @(negedge clk);
        slot_offer = 1'b1;
      end
    join
    if (stalls < 25 - SLOT_BEAT - SKID - 2) begin
      fail($sformatf("only %0d stalls without a slot", stalls));
    end

    // A discarded codeword keeps its slot, so no slot is needed after it
    slot_offer = 1'b1;
    send_item(make_codeword("held_third", 8, 2, 0, 402));
    slot_offer = 1'b0;
    stalls = 0;
    fork
      send_item(make_bad("short_then_kept", 8, 3, 100));
      begin
        repeat (60) @(negedge clk);
        slot_offer = 1'b1;
      end
    join
    slot_offer = 1'b0;
    stalls = 0;
    send_item(make_codeword("kept_slot", 8, 3, 2, 403));
    if (stalls != 0) begin
      fail($sformatf("%0d stalls although the kept slot was held", stalls));
    end
    slot_offer = 1'b1;
    if (inner_stalls != 0) begin
      fail($sformatf("%0d stalls inside a codeword", inner_stalls));
    end
    end_test();
  endtask

  bit mix_running = 1'b0;

  task automatic test_random_mix();
    int next_cw[32];
    int tag;
    int choice;
    int length;
    string name;
    begin_test("random_mix");
    soft_good = 0;
    soft_cut  = 0;
    for (int t = 0; t < 32; t++) begin
      next_cw[t]   = 0;
      tag_sense[t] = (t % 3 == 0) ? TKN_SENSE_SOFT : TKN_SENSE_HARD;
    end
    tag_valid[31] = 1'b0;
    mix_running   = 1'b1;
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          gap_percent = $urandom_range(30);
          tag = 9 + $urandom_range(20);
          choice = $urandom_range(99);
          name = $sformatf("mix%0d", k);
          if (next_cw[tag] >= 8) begin
            send_item(make_bad({name, "_repeat"}, tag, 0, BEATS));
          end else if (choice < 60) begin
            send_item(make_codeword(name, tag, next_cw[tag], $urandom_range(80), 500 + k));
            next_cw[tag]++;
          end else if (choice < 65) begin
            send_item(make_erased(
                      {name, "_erased"}, tag, next_cw[tag], $urandom_range(140), 128, 128));
            next_cw[tag]++;
          end else if (choice < 75) begin
            length = 1 + $urandom_range(BEATS - 2);
            send_item(make_bad({name, "_short"}, tag, next_cw[tag], length));
          end else if (choice < 85) begin
            length = BEATS + 1 + $urandom_range(50);
            send_item(make_bad({name, "_long"}, tag, next_cw[tag], length));
          end else if (choice < 92) begin
            send_item(make_bad({name, "_unknown"}, 31, 0, BEATS));
          end else begin
            send_item(make_codeword({name, "_clean"}, tag, next_cw[tag], 0, 500 + k));
            next_cw[tag]++;
          end
        end
        mix_running = 1'b0;
      end
      begin
        repeat (20) @(negedge clk);
        while (mix_running) begin
          @(negedge clk);
          slot_offer = ($urandom_range(99) < 70);
        end
        slot_offer = 1'b1;
      end
    join
    slot_offer = 1'b1;
    if (inner_stalls != 0) begin
      fail($sformatf("%0d stalls inside a codeword", inner_stalls));
    end
    wait_idle();
    $display("[unit_ing]      %0d soft codewords forwarded whole, %0d cut", soft_good, soft_cut);
    end_test();
  endtask

  // Soft reads: no slot, no stall, every column to the builder, stream
  // checks as for hard reads, and hard reads in between
  task automatic test_soft_reads();
    begin_test("soft_reads");
    soft_good = 0;
    soft_cut = 0;
    gap_percent = 0;
    for (int t = 12; t < 16; t++) begin
      tag_sense[t] = TKN_SENSE_SOFT;
    end
    tag_mask[15]  = 8'h24;

    // No slot is offered while the soft codewords stream
    slot_offer = 1'b0;
    send_item(make_codeword("soft_centre", 12, 2, 30, 700));
    send_item(make_codeword("soft_pair1", 13, 2, 45, 701));
    send_item(make_codeword("soft_pair3", 15, 5, 60, 702));
    if (stalls != 0 || takes != 0) begin
      fail($sformatf("%0d stalls and %0d takes for soft reads", stalls, takes));
    end

    // Hard and soft alternate back to back
    slot_offer = 1'b1;
    send_item(make_codeword("hard_a", 3, 0, 5, 703));
    send_item(make_codeword("soft_b", 14, 1, 7, 704));
    send_item(make_codeword("hard_c", 3, 1, 0, 705));
    send_item(make_codeword("soft_d", 14, 2, 0, 706));
    if (gaps != 0) begin
      fail($sformatf("%0d idle cycles between hard and soft codewords", gaps));
    end

    // Stream errors on soft reads reach the builder as cut codewords
    gap_percent = 10;
    send_item(make_bad("soft_short", 13, 3, 500));
    send_item(make_bad("soft_long", 13, 4, BEATS + 9));
    send_item(make_bad("soft_one_beat", 13, 5, 1));
    send_item(make_bad("soft_repeated", 12, 2, BEATS));
    send_item(make_bad("soft_not_in_mask", 15, 0, BEATS));
    send_item(make_codeword("soft_after_errors", 13, 3, 9, 707));

    // A slot kept from a discarded hard codeword stays for the next hard one
    slot_offer = 1'b1;
    send_item(make_bad("hard_short", 4, 0, 100));
    slot_offer = 1'b0;
    send_item(make_codeword("soft_between", 14, 3, 3, 708));
    stalls = 0;
    send_item(make_codeword("hard_kept_slot", 4, 0, 2, 709));
    if (stalls != 0) begin
      fail($sformatf("%0d stalls although the kept slot was held", stalls));
    end
    slot_offer = 1'b1;
    wait_idle();
    $display("[unit_ing]      %0d soft codewords forwarded whole, %0d cut", soft_good, soft_cut);
    if (soft_good != 7 || soft_cut != 2) begin
      fail($sformatf("%0d whole and %0d cut soft codewords, expected 7 and 2", soft_good, soft_cut
           ));
    end
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    gap_percent = 0;
    fork
      send_item(make_codeword("cut_by_reset", 10, 0, 3, 600));
      begin
        wait (beat_index == 600);
        @(negedge clk);
        drive_abort = 1'b1;
        apply_reset();
      end
    join
    drive_abort = 1'b0;
    setup_tags();
    beat_index = 0;
    stream_errs = 0;
    expected_stream_errs = 0;
    for (int i = 0; i < COLS; i++) begin
      image[i] = '0;
    end

    // Offer the next codeword in the first cycle after reset
    send_item(make_codeword("after_reset", 10, 0, 3, 601));
    send_item(make_codeword("after_reset_next", 10, 1, 0, 602));
    end_test();
  endtask

  // Full rate from the first cycle after reset: the skid buffer keeps one
  // beat per cycle and ready never drops while slots are granted at once
  task automatic test_full_rate_from_reset();
    begin_test("full_rate_from_reset");
    gap_percent = 0;
    grant_delay = 0;
    apply_reset();
    setup_tags();
    stalls = 0;
    gaps = 0;
    beat_seen = 1'b0;
    takes = 0;
    requests = 0;
    for (int k = 0; k < 5; k++) begin
      send_item(make_codeword($sformatf("reset_rate%0d", k), 11, k, 3 * k, 800 + k));
    end
    // Ready rises at the first edge after reset, so the first beat waits for
    // exactly that edge
    if (stalls != 1 || gaps != 0) begin
      fail($sformatf("%0d stalls and %0d idle cycles from reset at full rate, expected 1 and 0",
                     stalls, gaps));
    end
    if (requests != 5 || takes != 5) begin
      fail($sformatf("%0d requests and %0d grants for 5 hard codewords", requests, takes));
    end
    end_test();
  endtask

  // Grant latency: ingest asks once the tag lookup has returned, and a
  // grant that comes within the first column block costs no stall
  task automatic test_grant_latency();
    int delays[6] = '{0, 1, 2, 3, 6, 20};
    int expected;
    begin_test("grant_latency");
    gap_percent = 0;
    slot_offer = 1'b1;
    for (int k = 0; k < 6; k++) begin
      grant_delay = delays[k];
      stalls = 0;
      send_item(make_codeword($sformatf("grant_after_%0d", delays[k]), 12, k, 2, 820 + k));
      expected = (delays[k] > GRANT_SLACK) ? delays[k] - GRANT_SLACK : 0;
      if (stalls != expected) begin
        fail($sformatf("grant %0d cycles after the request: %0d stalls, expected %0d",
                       delays[k], stalls, expected));
      end
    end
    grant_delay = 0;
    end_test();
  endtask

  string code_path;

  initial begin
    if (!$value$plusargs("code=%s", code_path)) begin
      code_path = "rtl/include/tkn_code.vh";
    end
    if (ing_code_load(code_path) != 0) begin
      $display("[unit_ing] FAIL cannot load the code from %s", code_path);
      $display("0 passed, 1 failed");
      $finish(0);
    end
    for (int j = 0; j < 32; j++) begin
      job_row[j] = 24'($urandom);
    end
    setup_tags();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_clean_back_to_back();
    test_errors_with_gaps();
    test_erased();
    test_stream_errors();
    test_slot_backpressure();
    test_random_mix();
    test_soft_reads();
    test_reset_mid_traffic();
    test_full_rate_from_reset();
    test_grant_latency();

    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

  // Watchdog
  initial begin
    #50ms;
    $display("[unit_ing] FAIL watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish(0);
  end

endmodule
