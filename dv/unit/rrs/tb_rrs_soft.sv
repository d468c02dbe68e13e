// Soft sequence stand-in for the sequencer unit test

// Behavioural model of the soft sequence at its agreed ports, written from the
// specification's soft decoding and cap rules. The unit test compiles it in
// place of the RTL so that the ladder is tested on its own.
module tkn_rrs_soft (
    clk,
    rst_n,
    lad_soft_valid,
    soft_lad_ready,
    lad_soft_ctx,
    lad_soft_job,
    lad_soft_cw,
    lad_soft_die,
    lad_soft_row,
    lad_soft_ptype,
    lad_soft_code,
    lad_soft_offsets,
    lad_soft_pairs,
    lad_soft_lut,
    lad_soft_reads,
    soft_req_valid,
    soft_req_ready,
    soft_req_die,
    soft_req_row,
    soft_req_ptype,
    soft_req_mask,
    soft_req_offsets,
    soft_req_pair,
    soft_req_job,
    soft_rsp_valid,
    soft_rsp_fail,
    soft_rsp_dlv,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    rrs_sfb_conv_valid,
    sfb_rrs_conv_ready,
    rrs_sfb_conv_lut,
    soft_res_valid,
    soft_res_kind,
    soft_res_iters,
    soft_res_bus_err,
    sfb_rrs_rb_valid,
    sfb_rrs_rb_corr,
    sfb_rrs_rb_missing,
    reg_soft_delta,
    reg_page_levels,
    soft_lad_done_valid,
    soft_lad_done_ctx,
    soft_lad_done_cw,
    soft_lad_done_kind,
    soft_lad_done_iters,
    soft_lad_done_corr,
    soft_lad_done_missing,
    soft_lad_done_bus_err,
    soft_lad_done_reads,
    soft_lad_done_fail
);

`include "tkn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic lad_soft_valid;
  output logic soft_lad_ready;
  input logic [2:0] lad_soft_ctx;
  input logic [TKN_JOB_W-1:0] lad_soft_job;
  input logic [TKN_CW_W-1:0] lad_soft_cw;
  input logic [TKN_DIE_W-1:0] lad_soft_die;
  input logic [TKN_ROW_W-1:0] lad_soft_row;
  input logic [TKN_PTYPE_W-1:0] lad_soft_ptype;
  input logic [TKN_CODE_W-1:0] lad_soft_code;
  input logic [TKN_OFFSETS_W-1:0] lad_soft_offsets;
  input logic [1:0] lad_soft_pairs;
  input logic [TKN_LUT_W-1:0] lad_soft_lut;
  input logic [TKN_READS_W-1:0] lad_soft_reads;
  output logic soft_req_valid;
  input logic soft_req_ready;
  output logic [TKN_DIE_W-1:0] soft_req_die;
  output logic [TKN_ROW_W-1:0] soft_req_row;
  output logic [TKN_PTYPE_W-1:0] soft_req_ptype;
  output logic [TKN_MASK_W-1:0] soft_req_mask;
  output logic [TKN_OFFSETS_W-1:0] soft_req_offsets;
  output logic [TKN_PAIR_W-1:0] soft_req_pair;
  output logic [TKN_JOB_W-1:0] soft_req_job;
  input logic soft_rsp_valid;
  input logic soft_rsp_fail;
  input logic soft_rsp_dlv;
  output logic rrs_cbm_sws_valid;
  input logic cbm_rrs_sws_ready;
  output logic [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  output logic [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  output logic [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  output logic rrs_cbm_sws_release;
  output logic rrs_sfb_conv_valid;
  input logic sfb_rrs_conv_ready;
  output logic [TKN_LUT_W-1:0] rrs_sfb_conv_lut;
  input logic soft_res_valid;
  input logic [TKN_RES_W-1:0] soft_res_kind;
  input logic [TKN_ITER_W-1:0] soft_res_iters;
  input logic soft_res_bus_err;
  input logic sfb_rrs_rb_valid;
  input logic [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input logic sfb_rrs_rb_missing;
  input logic [31:0] reg_soft_delta;
  input logic [31:0] reg_page_levels;
  output logic soft_lad_done_valid;
  output logic [2:0] soft_lad_done_ctx;
  output logic [TKN_CW_W-1:0] soft_lad_done_cw;
  output logic [TKN_SOFT_RES_W-1:0] soft_lad_done_kind;
  output logic [TKN_ITER_W-1:0] soft_lad_done_iters;
  output logic [TKN_CORR_W-1:0] soft_lad_done_corr;
  output logic soft_lad_done_missing;
  output logic soft_lad_done_bus_err;
  output logic [TKN_READS_W-1:0] soft_lad_done_reads;
  output logic soft_lad_done_fail;

  typedef enum logic [2:0] {
    S_IDLE,
    S_GRANT,
    S_READ,
    S_WAIT,
    S_CONV,
    S_RESULT,
    S_READBACK
  } state_t;

  state_t state;
  logic [2:0] ctx_q;
  logic [TKN_CW_W-1:0] cw_q;
  logic [TKN_OFFSETS_W-1:0] centre_q;
  logic [1:0] pairs_q;
  logic [TKN_READS_W-1:0] before_q;
  logic [TKN_PTYPE_W-1:0] ptype_q;
  int position;
  int soft_reads;
  bit any_fail;
  logic [TKN_RES_W-1:0] kind_q;
  logic [TKN_ITER_W-1:0] iters_q;
  logic bus_err_q;

  // Offsets of read position p: 0 the centre, then C - D1, C + D1, C - D2 ...
  function automatic logic [TKN_OFFSETS_W-1:0] position_offsets(input int p);
    logic [TKN_OFFSETS_W-1:0] result;
    logic [TKN_LEVELS-1:0] levels;
    int delta;
    int value;
    levels = reg_page_levels[8*ptype_q+:TKN_LEVELS];
    result = '0;
    delta = (p == 0) ? 0 : int'(reg_soft_delta[8*((p-1)/2)+:8]);
    if (p != 0 && (p % 2) == 1) delta = -delta;
    for (int level = 0; level < TKN_LEVELS; level++) begin
      if (levels[level]) begin
        value = int'($signed(centre_q[8*level+:8])) + delta;
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        result[8*level+:8] = 8'(value);
      end
    end
    return result;
  endfunction

  // Issue read position p if it exists and both caps have room after done_reads reads
  function automatic bit read_allowed(input int p, input int done_reads);
    return p <= 2 * int'(pairs_q) && done_reads < TKN_SOFT_READS_MAX &&
        int'(before_q) + done_reads < TKN_READS_MAX;
  endfunction

  task automatic issue(input int p);
    position <= p;
    soft_req_valid <= 1'b1;
    soft_req_offsets <= position_offsets(p);
    soft_req_pair <= TKN_PAIR_W'((p + 1) / 2);
    state <= S_READ;
  endtask

  // End the sequence
  task automatic finish(input logic [TKN_SOFT_RES_W-1:0] kind, input int done_reads,
                        input bit failed, input logic [TKN_ITER_W-1:0] iters,
                        input logic [TKN_CORR_W-1:0] corr, input logic missing, input logic bus_err);
    soft_lad_done_valid <= 1'b1;
    soft_lad_done_ctx <= ctx_q;
    soft_lad_done_cw <= cw_q;
    soft_lad_done_kind <= kind;
    soft_lad_done_iters <= iters;
    soft_lad_done_corr <= corr;
    soft_lad_done_missing <= missing;
    soft_lad_done_bus_err <= bus_err;
    soft_lad_done_reads <= TKN_READS_W'(done_reads);
    soft_lad_done_fail <= failed;
    state <= S_IDLE;
  endtask

  assign soft_lad_ready = rst_n && (state == S_IDLE) && !soft_lad_done_valid;
  assign rrs_cbm_sws_job = soft_req_job;
  assign rrs_cbm_sws_cw = cw_q;
  assign soft_req_mask = 8'd1 << cw_q;

  always @(posedge clk or negedge rst_n) begin
    int done_reads;
    if (!rst_n) begin
      state <= S_IDLE;
      soft_req_valid <= 1'b0;
      rrs_cbm_sws_valid <= 1'b0;
      rrs_cbm_sws_release <= 1'b0;
      rrs_sfb_conv_valid <= 1'b0;
      soft_lad_done_valid <= 1'b0;
      soft_req_die <= '0;
      soft_req_row <= '0;
      soft_req_ptype <= '0;
      soft_req_offsets <= '0;
      soft_req_pair <= '0;
      soft_req_job <= '0;
      rrs_cbm_sws_code <= '0;
      rrs_sfb_conv_lut <= '0;
      soft_lad_done_ctx <= '0;
      soft_lad_done_cw <= '0;
      soft_lad_done_kind <= '0;
      soft_lad_done_iters <= '0;
      soft_lad_done_corr <= '0;
      soft_lad_done_missing <= 1'b0;
      soft_lad_done_bus_err <= 1'b0;
      soft_lad_done_reads <= '0;
      soft_lad_done_fail <= 1'b0;
      ctx_q <= '0;
      cw_q <= '0;
      centre_q <= '0;
      pairs_q <= '0;
      before_q <= '0;
      ptype_q <= '0;
      position <= 0;
      soft_reads <= 0;
      any_fail <= 1'b0;
      kind_q <= '0;
      iters_q <= '0;
      bus_err_q <= 1'b0;
    end else begin
      soft_lad_done_valid <= 1'b0;
      rrs_cbm_sws_release <= 1'b0;
      case (state)
        S_IDLE: begin
          if (lad_soft_valid && soft_lad_ready) begin
            ctx_q <= lad_soft_ctx;
            cw_q <= lad_soft_cw;
            centre_q <= lad_soft_offsets;
            pairs_q <= lad_soft_pairs;
            before_q <= lad_soft_reads;
            ptype_q <= lad_soft_ptype;
            soft_req_die <= lad_soft_die;
            soft_req_row <= lad_soft_row;
            soft_req_ptype <= lad_soft_ptype;
            soft_req_job <= lad_soft_job;
            rrs_cbm_sws_code <= lad_soft_code;
            rrs_sfb_conv_lut <= lad_soft_lut;
            soft_reads <= 0;
            any_fail <= 1'b0;
            rrs_cbm_sws_valid <= 1'b1;
            state <= S_GRANT;
          end
        end
        S_GRANT: begin
          if (cbm_rrs_sws_ready) begin
            rrs_cbm_sws_valid <= 1'b0;
            if (read_allowed(0, 0)) begin
              issue(0);
            end else begin
              rrs_cbm_sws_release <= 1'b1;
              finish(TKN_SOFT_NO_DECODE, 0, 1'b0, '0, '0, 1'b0, 1'b0);
            end
          end
        end
        S_READ: begin
          if (soft_req_ready) begin
            soft_req_valid <= 1'b0;
            state <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (soft_rsp_valid) begin
            done_reads = soft_reads + 1;
            soft_reads <= done_reads;
            if ((soft_rsp_fail || !soft_rsp_dlv) && position == 0) begin
              rrs_cbm_sws_release <= 1'b1;
              finish(TKN_SOFT_NO_DECODE, done_reads, 1'b1, '0, '0, 1'b0, 1'b0);
            end else if (soft_rsp_fail || !soft_rsp_dlv) begin
              any_fail <= 1'b1;
              rrs_sfb_conv_valid <= 1'b1;
              state <= S_CONV;
            end else if (read_allowed(position + 1, done_reads)) begin
              issue(position + 1);
            end else begin
              rrs_sfb_conv_valid <= 1'b1;
              state <= S_CONV;
            end
          end
        end
        S_CONV: begin
          if (sfb_rrs_conv_ready) begin
            rrs_sfb_conv_valid <= 1'b0;
            state <= S_RESULT;
          end
        end
        S_RESULT: begin
          if (soft_res_valid) begin
            kind_q <= soft_res_kind;
            iters_q <= soft_res_iters;
            bus_err_q <= soft_res_bus_err;
            if (soft_res_kind == TKN_RES_WRITTEN) begin
              state <= S_READBACK;
            end else begin
              finish((soft_res_kind == TKN_RES_CRC_FAIL) ? TKN_SOFT_CRC_FAIL : TKN_SOFT_DEC_FAIL,
                     soft_reads, any_fail, soft_res_iters, '0, 1'b0, soft_res_bus_err);
            end
          end
        end
        default: begin
          if (sfb_rrs_rb_valid) begin
            finish(TKN_SOFT_WRITTEN, soft_reads, any_fail, iters_q,
                   sfb_rrs_rb_missing ? '0 : sfb_rrs_rb_corr, sfb_rrs_rb_missing, bus_err_q);
          end
        end
      endcase
    end
  end

  wire unused_inputs = ^{lad_soft_row, lad_soft_die, kind_q};

endmodule
