// Output unit checker

module tkn_out_chk (
    clk,
    rst_n,
    colq_push,
    colq_room,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
    cbm_out_kind,
    cbm_out_dec_ok,
    cbm_out_job,
    cbm_out_cw,
    out_cbm_rd_en,
    out_cbm_rd_col,
    out_cbm_free,
    out_cbm_free_rb,
    out_jt_id,
    jt_out_desc_addr,
    out_reg_ar_valid,
    reg_out_ar_ready,
    out_reg_ar_addr,
    out_reg_ar_len,
    reg_out_r_valid,
    out_reg_r_ready,
    reg_out_r_err,
    reg_out_r_last,
    out_reg_aw_valid,
    reg_out_aw_ready,
    out_reg_aw_addr,
    out_reg_aw_len,
    out_reg_w_valid,
    reg_out_w_ready,
    out_reg_w_data,
    out_reg_w_last,
    reg_out_b_valid,
    out_reg_b_ready,
    reg_out_b_err,
    out_rrs_res_valid,
    rrs_out_res_ready,
    out_rrs_res_kind,
    out_rrs_res_job,
    out_rrs_res_cw,
    out_rrs_res_tag,
    out_rrs_res_code,
    out_rrs_res_iters,
    out_rrs_res_corr,
    out_rrs_res_decoded,
    out_rrs_res_bus_err,
    out_rrs_res_weight,
    out_rrs_res_ones,
    out_rrs_res_soft
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam int AW = TKN_ADDR_W;
  localparam int HELD = 4;
  localparam int BURSTS = 16;
  localparam int DESC_BEATS = 2;
  localparam int WRITE_BEATS = 260;
  localparam int MAX_BEATS = 16;
  localparam int PAGE_BYTES = 4096;

  input logic clk;
  input logic rst_n;
  input logic cbm_out_valid;
  input logic out_cbm_ready;
  input logic cbm_out_soft;
  input logic [TKN_KIND_W-1:0] cbm_out_kind;
  input logic cbm_out_dec_ok;
  input logic [TKN_JOB_W-1:0] cbm_out_job;
  input logic [TKN_CW_W-1:0] cbm_out_cw;
  input logic out_cbm_rd_en;
  input logic [TKN_COL_W-1:0] out_cbm_rd_col;
  input logic out_cbm_free;
  input logic out_cbm_free_rb;
  input logic [TKN_JOB_W-1:0] out_jt_id;
  input logic [AW-1:0] jt_out_desc_addr;
  input logic out_reg_ar_valid;
  input logic reg_out_ar_ready;
  input logic [AW-1:0] out_reg_ar_addr;
  input logic [TKN_AXI_LEN_W-1:0] out_reg_ar_len;
  input logic reg_out_r_valid;
  input logic out_reg_r_ready;
  input logic reg_out_r_err;
  input logic reg_out_r_last;
  input logic out_reg_aw_valid;
  input logic reg_out_aw_ready;
  input logic [AW-1:0] out_reg_aw_addr;
  input logic [TKN_AXI_LEN_W-1:0] out_reg_aw_len;
  input logic out_reg_w_valid;
  input logic reg_out_w_ready;
  input logic [TKN_AXI_DATA_W-1:0] out_reg_w_data;
  input logic out_reg_w_last;
  input logic reg_out_b_valid;
  input logic out_reg_b_ready;
  input logic reg_out_b_err;
  input logic out_rrs_res_valid;
  input logic rrs_out_res_ready;
  input logic [TKN_RES_W-1:0] out_rrs_res_kind;
  input logic [TKN_JOB_W-1:0] out_rrs_res_job;
  input logic [TKN_CW_W-1:0] out_rrs_res_cw;
  input logic [TKN_TAG_W-1:0] out_rrs_res_tag;
  input logic [TKN_CODE_W-1:0] out_rrs_res_code;
  input logic [TKN_ITER_W-1:0] out_rrs_res_iters;
  input logic [TKN_CORR_W-1:0] out_rrs_res_corr;
  input logic out_rrs_res_decoded;
  input logic out_rrs_res_bus_err;
  input logic [TKN_WEIGHT_W-1:0] out_rrs_res_weight;
  input logic [TKN_ONES_W-1:0] out_rrs_res_ones;
  input logic out_rrs_res_soft;
  input logic colq_push;
  input logic colq_room;

  // The write pass reads ahead only as far as the column queue has room
  a_colq_room :
  assert property (@(posedge clk) disable iff (!rst_n) colq_push |-> colq_room)
  else $error("tkn_out_chk: column queue overflow");

  // A slot read returns its column four cycles later, and the write pass
  // queues exactly the columns it read
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      colq_push |-> $past(out_cbm_rd_en, 4) && $past(rst_n, 4))
  else $error("tkn_out_chk: column queued other than four cycles after its read");

  // Codewords taken and not yet reported, oldest first. Bus traffic belongs to the oldest.
  typedef struct packed {
    logic [TKN_JOB_W-1:0] job;
    logic [TKN_CW_W-1:0] cw;
    logic [TKN_KIND_W-1:0] kind;
    logic dec_ok;
    logic is_soft;
    logic freed;
    logic freed_rb;
    logic [3:0] slot_reads;
    logic [3:0] ar_count;
    logic [3:0] r_beats;
    logic r_err;
    logic [9:0] aw_beats;
    logic [9:0] w_beats;
    logic b_err;
  } held_t;

  held_t held[HELD];
  int head;
  int count;
  int unfreed;
  held_t oldest;
  logic oldest_valid;
  logic oldest_zero;

  logic take;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic res_fire;

  // Bursts in AW order and the beats of W bursts, matched by burst number
  logic [TKN_AXI_LEN_W-1:0] aw_len_by_burst[BURSTS];
  logic [4:0] w_len_by_burst[BURSTS];
  int unsigned aw_bursts;
  int unsigned w_bursts;
  int unsigned b_count;
  logic [4:0] w_burst_beats;
  logic burst_mismatch;
  logic [12:0] aw_end;
  logic res_kind_ok;

  assign take = cbm_out_valid && out_cbm_ready;
  assign ar_fire = out_reg_ar_valid && reg_out_ar_ready;
  assign r_fire = reg_out_r_valid && out_reg_r_ready;
  assign aw_fire = out_reg_aw_valid && reg_out_aw_ready;
  assign w_fire = out_reg_w_valid && reg_out_w_ready;
  assign b_fire = reg_out_b_valid && out_reg_b_ready;
  assign res_fire = out_rrs_res_valid && rrs_out_res_ready;

  assign oldest_valid = count != 0;
  assign oldest = held[head];
  assign oldest_zero = oldest.kind == TKN_KIND_CLEAN || (oldest.kind == TKN_KIND_DECODE && oldest.dec_ok);
  assign aw_end = 13'(out_reg_aw_addr[11:0]) + 13'((int'(out_reg_aw_len) + 1) * 8);

  // Slots held, unfreed and their bus traffic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= 0;
      count <= 0;
      unfreed <= 0;
      for (int index = 0; index < HELD; index++) begin
        held[index] <= '0;
      end
    end else begin
      automatic int next_head = head;
      automatic int next_count = count;
      if (count != 0) begin
        if (out_cbm_rd_en) held[head].slot_reads <= oldest.slot_reads + (oldest.slot_reads != 4'hF);
        if (ar_fire) held[head].ar_count <= oldest.ar_count + 4'd1;
        if (r_fire) begin
          held[head].r_beats <= oldest.r_beats + 4'd1;
          if (reg_out_r_err) held[head].r_err <= 1'b1;
        end
        if (aw_fire) held[head].aw_beats <= oldest.aw_beats + 10'(out_reg_aw_len) + 10'd1;
        if (w_fire) held[head].w_beats <= oldest.w_beats + 10'd1;
        if (b_fire && reg_out_b_err) held[head].b_err <= 1'b1;
      end
      if (out_cbm_free && unfreed != 0) begin
        held[(head+count-unfreed)%HELD].freed <= 1'b1;
        held[(head+count-unfreed)%HELD].freed_rb <= out_cbm_free_rb;
      end
      if (res_fire && count != 0) begin
        next_head  = (head + 1) % HELD;
        next_count = next_count - 1;
      end
      if (take && count < HELD) begin
        held[(head+count)%HELD] <= '{
            job: cbm_out_job,
            cw: cbm_out_cw,
            kind: cbm_out_kind,
            dec_ok: cbm_out_dec_ok,
            is_soft: cbm_out_soft,
            default: '0
        };
        next_count = next_count + 1;
      end
      head <= next_head;
      count <= next_count;
      unfreed <= unfreed + int'(take) - int'(out_cbm_free && unfreed != 0);
    end
  end

  // Burst lengths of AW and W, compared when both are known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts <= 0;
      w_bursts <= 0;
      b_count <= 0;
      w_burst_beats <= '0;
      burst_mismatch <= 1'b0;
      for (int index = 0; index < BURSTS; index++) begin
        aw_len_by_burst[index] <= '0;
        w_len_by_burst[index]  <= '0;
      end
    end else begin
      if (aw_fire) begin
        aw_len_by_burst[aw_bursts%BURSTS] <= out_reg_aw_len;
        aw_bursts <= aw_bursts + 1;
        if (w_bursts > aw_bursts && w_len_by_burst[aw_bursts%BURSTS] != 5'(out_reg_aw_len) + 5'd1) begin
          burst_mismatch <= 1'b1;
        end
      end
      if (w_fire) begin
        if (out_reg_w_last) begin
          w_len_by_burst[w_bursts%BURSTS] <= w_burst_beats + 5'd1;
          w_bursts <= w_bursts + 1;
          w_burst_beats <= '0;
          if (aw_bursts > w_bursts &&
              5'(aw_len_by_burst[w_bursts%BURSTS]) + 5'd1 != w_burst_beats + 5'd1) begin
            burst_mismatch <= 1'b1;
          end
        end else begin
          w_burst_beats <= w_burst_beats + 5'd1;
        end
      end
      b_count <= b_count + int'(b_fire);
    end
  end

  // Outcome kind follows the codeword's kind
  always_comb begin
    case (oldest.kind)
      TKN_KIND_ERASED: res_kind_ok = out_rrs_res_kind == TKN_RES_ERASED;
      TKN_KIND_DECODE:
      res_kind_ok = oldest.dec_ok ?
          (out_rrs_res_kind == TKN_RES_WRITTEN || out_rrs_res_kind == TKN_RES_CRC_FAIL) :
          out_rrs_res_kind == TKN_RES_DEC_FAIL;
      default:
      res_kind_ok = out_rrs_res_kind == TKN_RES_WRITTEN || out_rrs_res_kind == TKN_RES_CRC_FAIL;
    endcase
  end

  // Random initial state is cleared at the first clock edge in reset, because
  // a reset that is already low at time 0 gives no edge; check from the next one
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Nothing is offered in reset
  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !out_reg_ar_valid && !out_reg_aw_valid && !out_reg_w_valid && !out_rrs_res_valid &&
      !out_cbm_free && !out_cbm_rd_en)
  else $error("tkn_out_chk: port active in reset");

  // Handshakes hold their payload
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reg_ar_valid && !reg_out_ar_ready |=> out_reg_ar_valid && $stable(
      {out_reg_ar_addr, out_reg_ar_len}
  ))
  else $error("tkn_out_chk: AR dropped or changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reg_aw_valid && !reg_out_aw_ready |=> out_reg_aw_valid && $stable(
      {out_reg_aw_addr, out_reg_aw_len}
  ))
  else $error("tkn_out_chk: AW dropped or changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reg_w_valid && !reg_out_w_ready |=> out_reg_w_valid && $stable(
      {out_reg_w_data, out_reg_w_last}
  ))
  else $error("tkn_out_chk: W dropped or changed before it was taken");

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && !rrs_out_res_ready |=> out_rrs_res_valid && $stable(
      {out_rrs_res_kind, out_rrs_res_job, out_rrs_res_cw, out_rrs_res_tag, out_rrs_res_code,
       out_rrs_res_iters, out_rrs_res_corr, out_rrs_res_decoded, out_rrs_res_bus_err,
       out_rrs_res_weight, out_rrs_res_ones, out_rrs_res_soft}
  ))
  else $error("tkn_out_chk: outcome dropped or changed before it was taken");

  // Slot ownership: one slot at a time, read only while held, freed exactly once
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (unfreed == 0 || (unfreed == 1 && out_cbm_free)) && count < HELD)
  else $error("tkn_out_chk: second slot taken");

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_cbm_rd_en |-> unfreed != 0 && int'(out_cbm_rd_col) < TKN_COLS)
  else $error("tkn_out_chk: slot read without a held slot or past the last column");

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_cbm_free |-> unfreed != 0)
  else $error("tkn_out_chk: slot freed twice or without a take");

  // The read-back is asked for only with a free of a decoded soft codeword
  a_free_rb :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_cbm_free_rb |-> out_cbm_free && unfreed != 0 &&
          held[(head+count-unfreed)%HELD].is_soft && held[(head+count-unfreed)%HELD].dec_ok)
  else $error("tkn_out_chk: read-back asked for other than a decoded soft codeword");

  // Descriptor re-read: words 2 and 3 of the oldest codeword's descriptor
  a_ar_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reg_ar_valid |-> oldest_valid && oldest_zero && oldest.ar_count == 0 &&
          out_jt_id == oldest.job && out_reg_ar_addr == jt_out_desc_addr &&
          out_reg_ar_addr[2:0] == 3'd0 && int'(out_reg_ar_len) == DESC_BEATS - 1)
  else $error("tkn_out_chk: AR other than one descriptor re-read of a zero-syndrome codeword");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_out_r_valid |-> oldest_valid && oldest.ar_count != 0 && int'(oldest.r_beats) < DESC_BEATS)
  else $error("tkn_out_chk: read data without a read");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_out_r_valid |-> reg_out_r_last == (int'(oldest.r_beats) == DESC_BEATS - 1))
  else $error("tkn_out_chk: read data with RLAST on the wrong beat");

  // Writes only after a clean descriptor re-read, legal bursts in AW order
  a_write_after_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_reg_aw_valid || out_reg_w_valid) |-> oldest_valid && oldest_zero &&
          int'(oldest.r_beats) == DESC_BEATS && !oldest.r_err)
  else $error("tkn_out_chk: write without a clean descriptor re-read");

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_reg_aw_valid |-> out_reg_aw_addr[2:0] == 3'd0 && int'(aw_end) <= PAGE_BYTES)
  else
    $error(
        "tkn_out_chk: AW at %h, %0d beats, crosses 4 KB or is unaligned",
        out_reg_aw_addr,
        int'(out_reg_aw_len) + 1
    );

  a_w_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      !burst_mismatch && int'(w_burst_beats) < MAX_BEATS)
  else $error("tkn_out_chk: W burst length differs from its AW");

  a_write_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      oldest_valid |-> int'(oldest.aw_beats) <= WRITE_BEATS && int'(oldest.w_beats) <= WRITE_BEATS)
  else $error("tkn_out_chk: more than %0d beats written for one codeword", WRITE_BEATS);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) reg_out_b_valid |-> b_count < aw_bursts)
  else $error("tkn_out_chk: write response without a burst");

  // One outcome per slot, in order, consistent with its kind and its bus traffic
  a_res_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid |-> oldest_valid && out_rrs_res_job == oldest.job &&
          out_rrs_res_cw == oldest.cw && out_rrs_res_decoded == (oldest.kind == TKN_KIND_DECODE) &&
          out_rrs_res_soft == oldest.is_soft && res_kind_ok)
  else $error("tkn_out_chk: outcome does not match the oldest codeword taken");

  a_res_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_fire |-> oldest.freed || (out_cbm_free && unfreed == count))
  else $error("tkn_out_chk: outcome before the slot was freed");

  a_no_write_on_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && out_rrs_res_kind != TKN_RES_WRITTEN |->
          oldest.aw_beats == '0 && oldest.w_beats == '0 && !out_reg_aw_valid && !out_reg_w_valid)
  else $error("tkn_out_chk: data written for a codeword whose outcome is not WRITTEN");

  a_no_read_unless_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && (out_rrs_res_kind == TKN_RES_ERASED || out_rrs_res_kind == TKN_RES_DEC_FAIL)
      |-> oldest.slot_reads == '0 && oldest.ar_count == '0)
  else $error("tkn_out_chk: erased or failed codeword read from its slot or the descriptor ring");

  a_written_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && out_rrs_res_kind == TKN_RES_WRITTEN |->
          int'(oldest.r_beats) == DESC_BEATS && b_count == aw_bursts && !out_reg_aw_valid &&
          !out_reg_w_valid &&
          out_rrs_res_bus_err == (oldest.r_err || oldest.b_err) &&
          (oldest.r_err ? oldest.aw_beats == '0 :
              (int'(oldest.aw_beats) == WRITE_BEATS && int'(oldest.w_beats) == WRITE_BEATS)))
  else $error("tkn_out_chk: WRITTEN before every write and response, or with a wrong bus error");

  // A soft codeword goes to the read-back exactly when its outcome is WRITTEN,
  // a failed descriptor re-read after a matching CRC included
  a_soft_rb_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && oldest.is_soft && oldest.freed |->
          oldest.freed_rb == (out_rrs_res_kind == TKN_RES_WRITTEN))
  else $error("tkn_out_chk: soft outcome and read-back request disagree");

  a_hard_no_rb :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rrs_res_valid && !oldest.is_soft && oldest.freed |-> !oldest.freed_rb)
  else $error("tkn_out_chk: read-back asked for a hard slot");

  c_soft_written :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && out_rrs_res_soft && out_rrs_res_kind == TKN_RES_WRITTEN);

  c_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && out_rrs_res_kind == TKN_RES_CRC_FAIL);

  c_desc_err :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_fire && out_rrs_res_kind == TKN_RES_WRITTEN && oldest.r_err);

  c_short_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && int'(aw_end) == PAGE_BYTES && out_reg_aw_len != 4'd15);

endmodule

bind tkn_out tkn_out_chk #(
    .TKN_ADDR_W(TKN_ADDR_W)
) u_out_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .colq_push          (out_colq_in_valid),
    .colq_room          (out_colq_in_ready),
    .cbm_out_valid      (cbm_out_valid),
    .out_cbm_ready      (out_cbm_ready),
    .cbm_out_soft       (cbm_out_soft),
    .cbm_out_kind       (cbm_out_kind),
    .cbm_out_dec_ok     (cbm_out_dec_ok),
    .cbm_out_job        (cbm_out_job),
    .cbm_out_cw         (cbm_out_cw),
    .out_cbm_rd_en      (out_cbm_rd_en),
    .out_cbm_rd_col     (out_cbm_rd_col),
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
    .out_rrs_res_soft   (out_rrs_res_soft)
);
