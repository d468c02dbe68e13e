// Ladder conditions of one context entry
module tkn_rrs_cond (
    ev_run,
    ctrl_s2,
    data_s2,
    res_kind,
    res_cw,
    res_decoded,
    res_iters,
    res_corr,
    res_bus_err,
    res_weight,
    end_cw,
    end_kind,
    end_iters,
    end_corr,
    end_missing,
    end_bus_err,
    end_reads,
    end_fail,
    end_levels,
    reg_rr_split,
    reg_page_levels,
    step_set,
    rrs_step_start,
    rrs_track_on,
    rrs_levels_reg,
    rrs_p4_now,
    rrs_retry_max_now,
    rrs_vstep_now,
    rrs_room_any,
    rrs_fail_low,
    rrs_mask_plain,
    rrs_walk_room,
    rrs_valley_go,
    rrs_low_code,
    rrs_low_ones,
    rrs_pending,
    rrs_pending_low,
    rrs_prep_code,
    rrs_levels_above,
    rrs_level_first,
    rrs_level_next,
    rrs_cur_code,
    rrs_cur_full,
    rrs_probe_set,
    rrs_read_set,
    rrs_rd_complete,
    rrs_rd_missing,
    rrs_rd_repeat,
    rrs_rd_again,
    rrs_res_success,
    rrs_res_failing,
    rrs_best_take,
    rrs_res_bit,
    rrs_end_bit,
    rrs_low_bit,
    rrs_val_point_base,
    rrs_val_point_last,
    rrs_val_cur_ones,
    rrs_val_cur_known,
    rrs_val_next_point,
    rrs_val_next_best_diff,
    rrs_val_next_best_point,
    rrs_val_next_measured,
    rrs_val_next_offset,
    rrs_val_result,
    rrs_end_ok,
    rrs_res_record,
    rrs_end_record,
    rrs_fin_record
);

  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  localparam integer NEED_W = 6;
  localparam [NEED_W-1:0] HARD_LIMIT = 6'd16;

  input wire ev_run;
  input wire [RC_W-1:0] ctrl_s2;
  input wire [RD_W-1:0] data_s2;
  input wire [TKN_RES_W-1:0] res_kind;
  input wire [TKN_CW_W-1:0] res_cw;
  input wire res_decoded;
  input wire [TKN_ITER_W-1:0] res_iters;
  input wire [TKN_CORR_W-1:0] res_corr;
  input wire res_bus_err;
  input wire [TKN_WEIGHT_W-1:0] res_weight;
  input wire [TKN_CW_W-1:0] end_cw;
  input wire [TKN_SOFT_RES_W-1:0] end_kind;
  input wire [TKN_ITER_W-1:0] end_iters;
  input wire [TKN_CORR_W-1:0] end_corr;
  input wire end_missing;
  input wire end_bus_err;
  input wire [TKN_READS_W-1:0] end_reads;
  input wire end_fail;
  input wire [TKN_LEVELS-1:0] end_levels;
  input wire [31:0] reg_rr_split;
  input wire [31:0] reg_page_levels;
  input wire [RS_W-1:0] step_set;
  output wire rrs_step_start;
  output wire rrs_track_on;
  output wire [TKN_LEVELS-1:0] rrs_levels_reg;
  output wire rrs_p4_now;
  output wire [3:0] rrs_retry_max_now;
  output wire [TKN_OFS_W-1:0] rrs_vstep_now;
  output wire rrs_room_any;
  output wire [TKN_CW_W-1:0] rrs_fail_low;
  output wire [TKN_MASK_W-1:0] rrs_mask_plain;
  output wire rrs_walk_room;
  output wire rrs_valley_go;
  output wire [RRS_SET_W-1:0] rrs_low_code;
  output wire [TKN_ONES_W-1:0] rrs_low_ones;
  output wire [TKN_MASK_W-1:0] rrs_pending;
  output wire [TKN_CW_W-1:0] rrs_pending_low;
  output wire [RRS_SET_W-1:0] rrs_prep_code;
  output wire [TKN_LEVELS-1:0] rrs_levels_above;
  output wire [RRS_LVL_W-1:0] rrs_level_first;
  output wire [RRS_LVL_W-1:0] rrs_level_next;
  output reg [TKN_CODE_W-1:0] rrs_cur_code;
  output reg [TKN_OFFSETS_W-1:0] rrs_cur_full;
  output reg [TKN_OFFSETS_W-1:0] rrs_probe_set;
  output wire [RRS_SET_W-1:0] rrs_read_set;
  output wire rrs_rd_complete;
  output wire [TKN_MASK_W-1:0] rrs_rd_missing;
  output wire [TKN_MASK_W-1:0] rrs_rd_repeat;
  output wire rrs_rd_again;
  output wire rrs_res_success;
  output wire rrs_res_failing;
  output wire rrs_best_take;
  output wire [TKN_MASK_W-1:0] rrs_res_bit;
  output wire [TKN_MASK_W-1:0] rrs_end_bit;
  output wire [TKN_MASK_W-1:0] rrs_low_bit;
  output wire rrs_val_point_base;
  output wire rrs_val_point_last;
  output wire [TKN_ONES_W-1:0] rrs_val_cur_ones;
  output wire rrs_val_cur_known;
  output wire [RRS_POINT_W-1:0] rrs_val_next_point;
  output wire [RRS_DIFF_W-1:0] rrs_val_next_best_diff;
  output wire [RRS_POINT_W-1:0] rrs_val_next_best_point;
  output wire rrs_val_next_measured;
  output wire [TKN_OFS_W-1:0] rrs_val_next_offset;
  output wire [TKN_OFS_W-1:0] rrs_val_result;
  output wire rrs_end_ok;
  output wire [RRS_CPL_W-1:0] rrs_res_record;
  output wire [RRS_CPL_W-1:0] rrs_end_record;
  output wire [RRS_CPL_W-1:0] rrs_fin_record;

  // Lowest set bit of a codeword mask
  function [TKN_CW_W-1:0] lowest_cw;
    input [TKN_MASK_W-1:0] mask;
    integer bit_index;
    begin
      lowest_cw = {TKN_CW_W{1'b0}};
      for (bit_index = TKN_CWS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) lowest_cw = bit_index[TKN_CW_W-1:0];
      end
    end
  endfunction

  // Lowest set bit of a level mask
  function [RRS_LVL_W-1:0] lowest_level;
    input [TKN_LEVELS-1:0] mask;
    integer bit_index;
    begin
      lowest_level = {RRS_LVL_W{1'b0}};
      for (bit_index = TKN_LEVELS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) lowest_level = bit_index[RRS_LVL_W-1:0];
      end
    end
  endfunction

  // Number of levels in a level mask
  function [RRS_LVL_W-1:0] level_count;
    input [TKN_LEVELS-1:0] mask;
    integer bit_index;
    begin
      level_count = {RRS_LVL_W{1'b0}};
      for (bit_index = 0; bit_index < TKN_LEVELS; bit_index = bit_index + 1) begin
        level_count = level_count + {{(RRS_LVL_W - 1) {1'b0}}, mask[bit_index]};
      end
    end
  endfunction

  // Fields of the entry
  wire [2:0] rrs_state;
  wire [3:0] rrs_step;
  wire [2:0] rrs_kind;
  wire rrs_att;
  wire rrs_rsp_done;
  wire rrs_rsp_fail;
  wire rrs_probe_known;
  wire [TKN_MASK_W-1:0] rrs_fail;
  wire [TKN_MASK_W-1:0] rrs_got;
  wire [TKN_MASK_W-1:0] rrs_rfail;
  wire [TKN_MASK_W-1:0] rrs_crcmis;
  wire [TKN_MASK_W-1:0] rrs_last_bf;
  wire [TKN_MASK_W-1:0] rrs_best_known;
  wire [TKN_CWS*TKN_READS_W-1:0] rrs_reads;
  wire [TKN_JOB_W-1:0] rrs_job;
  wire [TKN_PTYPE_W-1:0] rrs_ptype;
  wire [TKN_LEVELS-1:0] rrs_levels;
  wire rrs_p4;
  wire [TKN_OFS_W-1:0] rrs_vstep;
  wire [TKN_MASK_W-1:0] rrs_rd_mask;
  wire [TKN_MASK_W-1:0] rrs_dlv;
  wire [RRS_SET_W-1:0] rrs_trk_code;
  wire [RRS_SET_W-1:0] rrs_retry_e;
  wire [RRS_SET_W-1:0] rrs_centre_code;
  wire [TKN_CW_W-1:0] rrs_pilot;
  wire [RRS_LVL_W-1:0] rrs_level;
  wire [TKN_CWS*TKN_ITER_W-1:0] rrs_last_iters;
  wire [RRS_POINT_W-1:0] rrs_vpoint;
  wire [TKN_ONES_W-1:0] rrs_vprev_ones;
  wire rrs_vprev_known;
  wire [RRS_DIFF_W-1:0] rrs_vbest_diff;
  wire [RRS_POINT_W-1:0] rrs_vbest_point;
  wire rrs_vmeasured;
  wire [TKN_OFS_W-1:0] rrs_voffset;
  wire [TKN_ONES_W-1:0] rrs_base_ones;
  wire [TKN_ONES_W-1:0] rrs_probe_ones;
  wire [TKN_OFFSETS_W-1:0] rrs_work;
  wire [TKN_OFFSETS_W-1:0] rrs_alt;

  assign rrs_state = ctrl_s2[RC_STATE+:RRS_STATE_W];
  assign rrs_step = ctrl_s2[RC_STEP+:RRS_STEP_W];
  assign rrs_kind = ctrl_s2[RC_KIND+:RRS_KIND_W];
  assign rrs_att = ctrl_s2[RC_ATT];
  assign rrs_rsp_done = ctrl_s2[RC_RSP_DONE];
  assign rrs_rsp_fail = ctrl_s2[RC_RSP_FAIL];
  assign rrs_probe_known = ctrl_s2[RC_PROBE_KNOWN];
  assign rrs_fail = ctrl_s2[RC_FAIL+:TKN_MASK_W];
  assign rrs_got = ctrl_s2[RC_GOT+:TKN_MASK_W];
  assign rrs_rfail = ctrl_s2[RC_RFAIL+:TKN_MASK_W];
  assign rrs_crcmis = ctrl_s2[RC_CRCMIS+:TKN_MASK_W];
  assign rrs_last_bf = ctrl_s2[RC_LAST_BF+:TKN_MASK_W];
  assign rrs_best_known = ctrl_s2[RC_BEST_KNOWN+:TKN_MASK_W];
  assign rrs_reads = ctrl_s2[RC_READS+:TKN_CWS*TKN_READS_W];
  assign rrs_job = data_s2[RD_JOB+:TKN_JOB_W];
  assign rrs_ptype = data_s2[RD_PTYPE+:TKN_PTYPE_W];
  assign rrs_levels = data_s2[RD_LEVELS+:TKN_LEVELS];
  assign rrs_p4 = data_s2[RD_P4];
  assign rrs_vstep = data_s2[RD_VSTEP+:TKN_OFS_W];
  assign rrs_rd_mask = data_s2[RD_RD_MASK+:TKN_MASK_W];
  assign rrs_dlv = data_s2[RD_DLV+:TKN_MASK_W];
  assign rrs_trk_code = data_s2[RD_TRK_CODE+:RRS_SET_W];
  assign rrs_retry_e = data_s2[RD_RETRY_E+:RRS_SET_W];
  assign rrs_centre_code = data_s2[RD_CENTRE_CODE+:RRS_SET_W];
  assign rrs_pilot = data_s2[RD_PILOT+:TKN_CW_W];
  assign rrs_level = data_s2[RD_LEVEL+:RRS_LVL_W];
  assign rrs_last_iters = data_s2[RD_LAST_ITERS+:TKN_CWS*TKN_ITER_W];
  assign rrs_vpoint = data_s2[RD_VPOINT+:RRS_POINT_W];
  assign rrs_vprev_ones = data_s2[RD_VPREV_ONES+:TKN_ONES_W];
  assign rrs_vprev_known = data_s2[RD_VPREV_KNOWN];
  assign rrs_vbest_diff = data_s2[RD_VBEST_DIFF+:RRS_DIFF_W];
  assign rrs_vbest_point = data_s2[RD_VBEST_POINT+:RRS_POINT_W];
  assign rrs_vmeasured = data_s2[RD_VMEASURED];
  assign rrs_voffset = data_s2[RD_VOFFSET+:TKN_OFS_W];
  assign rrs_base_ones = data_s2[RD_BASE_ONES+:TKN_ONES_W];
  assign rrs_probe_ones = data_s2[RD_PROBE_ONES+:TKN_ONES_W];
  assign rrs_work = data_s2[RD_WORK+:TKN_OFFSETS_W];
  assign rrs_alt = data_s2[RD_ALT+:TKN_OFFSETS_W];

  // Settings of a step that starts in this pass. The tracking, retry and
  // valley steps take the values sampled at the page's latest response, the
  // soft steps the register values of this pass.
  wire rrs_decide;
  wire rrs_hard_step;
  wire [TKN_LEVELS-1:0] rrs_levels_now;
  wire [RRS_LVL_W-1:0] rrs_level_n;
  wire [NEED_W-1:0] rrs_need;

  assign rrs_decide = ev_run && (rrs_state == RRS_ST_DECIDE) && (rrs_fail != 8'd0);
  assign rrs_step_start = rrs_decide &&
      ((rrs_step == RRS_STEP_TRACK) || (rrs_step == RRS_STEP_VALLEY) || (rrs_step == RRS_STEP_OVER) ||
       (rrs_step == RRS_STEP_SOFT_LOOKUP) ||
       ((rrs_step == RRS_STEP_RETRY) && (rrs_retry_e == {RRS_SET_W{1'b0}})));
  assign rrs_hard_step = (rrs_step == RRS_STEP_TRACK) || (rrs_step == RRS_STEP_RETRY) ||
      (rrs_step == RRS_STEP_VALLEY);
  assign rrs_track_on = (TKN_RLT != 0) &&
      (rrs_hard_step ? step_set[RS_TRACK] : reg_rr_split[TKN_RRS_TRACK_EN]);
  assign rrs_levels_reg = rrs_hard_step ? step_set[RS_LEVELS+:TKN_LEVELS] :
      reg_page_levels[rrs_ptype*8+:TKN_LEVELS];
  assign rrs_levels_now = rrs_step_start ? rrs_levels_reg : rrs_levels;
  assign rrs_p4_now = !rrs_step_start ? rrs_p4 : rrs_hard_step ? step_set[RS_P4] :
      (reg_rr_split[TKN_RRS_PROBES_LSB+:3] == 3'd4);
  assign rrs_retry_max_now = rrs_hard_step ? step_set[RS_RETRY_MAX+:4] :
      reg_rr_split[TKN_RRS_RETRY_MAX_LSB+:4];
  assign rrs_vstep_now = rrs_hard_step ? step_set[RS_VSTEP+:TKN_OFS_W] :
      reg_rr_split[TKN_RRS_STEP_LSB+:TKN_OFS_W];

  // Hard re-reads valley search needs: P per level of the page type, and the final read
  assign rrs_level_n = level_count(rrs_levels_now);
  assign rrs_need = (rrs_p4_now ? {1'b0, rrs_level_n, 2'b00} : {2'b00, rrs_level_n, 1'b0}) + 1'b1;

  // Room per codeword: first read plus 16 hard re-reads
  reg [TKN_MASK_W-1:0] rrs_room;
  integer cw_index;

  always @(*) begin
    for (cw_index = 0; cw_index < TKN_CWS; cw_index = cw_index + 1) begin
      rrs_room[cw_index] = rrs_reads[cw_index*TKN_READS_W+:TKN_READS_W] <= HARD_LIMIT[TKN_READS_W-1:0];
    end
  end

  wire [TKN_READS_W-1:0] rrs_fail_low_reads;

  assign rrs_room_any = |(rrs_fail & rrs_room);
  assign rrs_fail_low = lowest_cw(rrs_fail);
  assign rrs_fail_low_reads = rrs_reads[rrs_fail_low*TKN_READS_W+:TKN_READS_W];
  assign rrs_mask_plain = rrs_fail & rrs_room;
  assign rrs_low_code = data_s2[RD_BEST+rrs_fail_low*RRS_BEST_W+RB_CODE+:RRS_SET_W];
  assign rrs_low_ones = data_s2[RD_BEST+rrs_fail_low*RRS_BEST_W+RB_ONES+:TKN_ONES_W];

  // Another retry read must leave the lowest failing codeword room for valley search
  assign rrs_walk_room = ({1'b0, rrs_fail_low_reads} + rrs_need) <= HARD_LIMIT;

  // Valley search needs the pilot's best read, page levels and room for all its reads
  assign rrs_valley_go = rrs_best_known[rrs_fail_low] && (rrs_levels_now != {TKN_LEVELS{1'b0}}) &&
      (({1'b0, rrs_fail_low_reads} + rrs_need) <= (HARD_LIMIT + 1'b1));

  // Soft centre of the next codeword: its best read, else the pilot's
  wire [ TKN_CW_W-1:0] rrs_centre_cw;
  wire [RRS_SET_W-1:0] rrs_centre_code_best;

  assign rrs_pending = rrs_fail & ~rrs_got;
  assign rrs_pending_low = lowest_cw(rrs_pending);
  assign rrs_centre_cw = rrs_best_known[rrs_pending_low] ? rrs_pending_low : rrs_pilot;
  assign rrs_centre_code_best = data_s2[RD_BEST+rrs_centre_cw*RRS_BEST_W+RB_CODE+:RRS_SET_W];
  assign rrs_prep_code = rrs_best_known[rrs_centre_cw] ? rrs_centre_code_best : RRS_SET_DEFAULT;

  // Levels of the page in increasing order

  assign rrs_levels_above = rrs_levels & ~((7'd2 << rrs_level) - 7'd1);
  assign rrs_level_first = lowest_level(rrs_levels);
  assign rrs_level_next = lowest_level(rrs_levels_above);

  // Offsets and code of the read in flight: its whole set as kept, and the set its
  // request sent on the step's levels
  reg [TKN_OFFSETS_W-1:0] rrs_step_mask;
  wire [TKN_OFFSETS_W-1:0] rrs_cur_offsets;
  reg [TKN_OFFSETS_W-1:0] rrs_end_mask;
  integer level_index;

  always @(*) begin
    for (level_index = 0; level_index < TKN_LEVELS; level_index = level_index + 1) begin
      rrs_step_mask[level_index*TKN_OFS_W+:TKN_OFS_W] = {TKN_OFS_W{rrs_levels[level_index]}};
      rrs_end_mask[level_index*TKN_OFS_W+:TKN_OFS_W]  = {TKN_OFS_W{end_levels[level_index]}};
    end
  end

  always @(*) begin
    rrs_probe_set = rrs_work;
    rrs_probe_set[rrs_level*TKN_OFS_W+:TKN_OFS_W] = rrs_voffset;
    case (rrs_kind)
      RRS_KIND_TRACK: begin
        rrs_cur_full = rrs_work;
        rrs_cur_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, rrs_trk_code};
      end
      RRS_KIND_RETRY: begin
        rrs_cur_full = rrs_alt;
        rrs_cur_code = {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, rrs_retry_e};
      end
      RRS_KIND_PROBE: begin
        rrs_cur_full = rrs_probe_set;
        rrs_cur_code = TKN_CODE_LEARNED;
      end
      RRS_KIND_FINAL: begin
        rrs_cur_full = rrs_alt;
        rrs_cur_code = TKN_CODE_LEARNED;
      end
      default: begin
        rrs_cur_full = {TKN_OFFSETS_W{1'b0}};
        rrs_cur_code = TKN_CODE_DEFAULT;
      end
    endcase
  end

  assign rrs_cur_offsets = rrs_cur_full & rrs_step_mask;

  // Tried set of the read in flight. A tracking read sent at the default offsets joins
  // the first read's set; any other tracking read is named by the tracking set itself,
  // which the context keeps, because the code it came with may change meaning.
  assign rrs_read_set = (rrs_kind == RRS_KIND_FIRST) ? RRS_SET_DEFAULT :
      (rrs_kind == RRS_KIND_TRACK) ? ((rrs_cur_offsets == {TKN_OFFSETS_W{1'b0}}) ? RRS_SET_DEFAULT :
      RRS_SET_TRACK) : rrs_retry_e;

  // End of a read attempt: response in and every delivered codeword's outcome in

  assign rrs_rd_complete = rrs_rsp_done && ((rrs_dlv & ~rrs_got) == 8'd0);
  assign rrs_rd_missing = rrs_rd_mask & ~rrs_dlv;
  assign rrs_rd_repeat = rrs_rd_missing & rrs_fail & rrs_room;
  assign rrs_rd_again = !rrs_att && (rrs_kind != RRS_KIND_PROBE) && (rrs_rd_repeat != 8'd0);

  // Outcome of a codeword; probes and the final read are no tried sets
  wire [TKN_WEIGHT_W-1:0] rrs_res_best_weight;
  reg [3:0] rrs_res_status;

  assign rrs_res_success = (res_kind == TKN_RES_WRITTEN) || (res_kind == TKN_RES_ERASED);
  assign rrs_res_failing = rrs_fail[res_cw] && !rrs_res_success;
  assign rrs_res_best_weight = data_s2[RD_BEST+res_cw*RRS_BEST_W+RB_WEIGHT+:TKN_WEIGHT_W];
  assign rrs_res_bit = 8'd1 << res_cw;
  assign rrs_end_bit = 8'd1 << end_cw;
  assign rrs_low_bit = 8'd1 << rrs_fail_low;
  assign rrs_best_take = rrs_res_failing && (rrs_kind != RRS_KIND_PROBE) && (rrs_kind != RRS_KIND_FINAL) &&
      (!rrs_best_known[res_cw] || (res_weight < rrs_res_best_weight));

  always @(*) begin
    if (res_kind == TKN_RES_ERASED) begin
      rrs_res_status = TKN_ST_ERASED;
    end else if (rrs_kind != RRS_KIND_FIRST) begin
      rrs_res_status = TKN_ST_RECOVERED;
    end else if (res_decoded) begin
      rrs_res_status = TKN_ST_CORRECTED;
    end else begin
      rrs_res_status = TKN_ST_CLEAN;
    end
  end

  // Valley arithmetic: a level begins at point 0, the base point needs no read and
  // each probe point is applied after its read

  assign rrs_val_point_base = (rrs_vpoint == (rrs_p4 ? 3'd2 : 3'd1));
  assign rrs_val_point_last = (rrs_vpoint == (rrs_p4 ? 3'd4 : 3'd2));
  assign rrs_val_cur_ones   = (rrs_step == RRS_STEP_APPLY) ? rrs_probe_ones : rrs_base_ones;
  assign rrs_val_cur_known  = (rrs_step != RRS_STEP_APPLY) || (rrs_probe_known && !rrs_rsp_fail);

  tkn_rrs_valley u_valley (
      .val_begin          (rrs_step == RRS_STEP_LEVEL),
      .val_p4             (rrs_p4),
      .val_step           (rrs_vstep),
      .val_base           (rrs_work[rrs_level*TKN_OFS_W+:TKN_OFS_W]),
      .val_point          (rrs_vpoint),
      .val_prev_ones      (rrs_vprev_ones),
      .val_prev_known     (rrs_vprev_known),
      .val_best_diff      (rrs_vbest_diff),
      .val_best_point     (rrs_vbest_point),
      .val_measured       (rrs_vmeasured),
      .val_cur_ones       (rrs_val_cur_ones),
      .val_cur_known      (rrs_val_cur_known),
      .val_next_point     (rrs_val_next_point),
      .val_next_best_diff (rrs_val_next_best_diff),
      .val_next_best_point(rrs_val_next_best_point),
      .val_next_measured  (rrs_val_next_measured),
      .val_next_offset    (rrs_val_next_offset),
      .val_result         (rrs_val_result)
  );

  // Soft record fields; the centre as the centre read sent it
  reg [3:0] rrs_end_status;
  reg [TKN_FL_W-1:0] rrs_end_flags;
  reg [1:0] rrs_end_decoder;
  reg [TKN_ITER_W-1:0] rrs_end_iters;

  assign rrs_end_ok = (end_kind == TKN_SOFT_WRITTEN);

  always @(*) begin
    rrs_end_flags = {TKN_FL_W{1'b0}};
    rrs_end_flags[TKN_FL_BUS_ERR] = end_bus_err;
    if (rrs_end_ok) begin
      rrs_end_status = TKN_ST_RECOVERED;
      rrs_end_flags[TKN_FL_STATS_MISSING] = end_missing;
    end else begin
      rrs_end_status = (rrs_crcmis[end_cw] || (end_kind == TKN_SOFT_CRC_FAIL)) ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR;
      rrs_end_flags[TKN_FL_READ_FAIL] = rrs_rfail[end_cw] || end_fail;
    end
    if (end_kind == TKN_SOFT_NO_DECODE) begin
      rrs_end_decoder = rrs_last_bf[end_cw] ? TKN_DEC_BF : TKN_DEC_NONE;
      rrs_end_iters   = rrs_last_iters[end_cw*TKN_ITER_W+:TKN_ITER_W];
    end else begin
      rrs_end_decoder = TKN_DEC_LSD;
      rrs_end_iters   = end_iters;
    end
  end


  // Completion records of a success, a soft end and the end of the ladder
  assign rrs_res_record = {
    rrs_job,
    res_cw,
    rrs_res_status,
    {{(TKN_FL_W - 2) {1'b0}}, res_bus_err, 1'b0},
    res_decoded ? TKN_DEC_BF : TKN_DEC_NONE,
    (res_kind == TKN_RES_WRITTEN) ? res_corr : {TKN_CORR_W{1'b0}},
    res_iters,
    rrs_reads[res_cw*TKN_READS_W+:TKN_READS_W],
    rrs_cur_code,
    rrs_cur_offsets
  };
  assign rrs_end_record = {
    rrs_job,
    end_cw,
    rrs_end_status,
    rrs_end_flags,
    rrs_end_decoder,
    rrs_end_ok ? end_corr : {TKN_CORR_W{1'b0}},
    rrs_end_iters,
    rrs_reads[end_cw*TKN_READS_W+:TKN_READS_W] + end_reads,
    rrs_end_ok ? {{(TKN_CODE_W - RRS_SET_W) {1'b0}}, rrs_centre_code} : TKN_CODE_NONE,
    rrs_end_ok ? (rrs_work & rrs_end_mask) : {TKN_OFFSETS_W{1'b0}}
  };
  assign rrs_fin_record = {
    rrs_job,
    rrs_fail_low,
    rrs_crcmis[rrs_fail_low] ? TKN_ST_CRC_MISMATCH : TKN_ST_UNCORR,
    {{(TKN_FL_W - 1) {1'b0}}, rrs_rfail[rrs_fail_low]},
    rrs_last_bf[rrs_fail_low] ? TKN_DEC_BF : TKN_DEC_NONE,
    {TKN_CORR_W{1'b0}},
    rrs_last_iters[rrs_fail_low*TKN_ITER_W+:TKN_ITER_W],
    rrs_fail_low_reads,
    TKN_CODE_NONE,
    {TKN_OFFSETS_W{1'b0}}
  };

endmodule
