// Recovery ladder rule of one event
module tkn_rrs_rule (
    ev_s2,
    ctrl_s2,
    data_s2,
    alloc_first,
    alloc_job,
    alloc_die,
    alloc_row,
    alloc_ptype,
    alloc_mask,
    alloc_lut,
    alloc_pairs,
    alloc_results,
    rsp_fail,
    rsp_dlv,
    res_kind,
    res_cw,
    res_decoded,
    res_iters,
    res_corr,
    res_bus_err,
    res_weight,
    res_ones,
    lu_hit,
    lu_code,
    tbl_found,
    tbl_index,
    tbl_offsets,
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
    ctrl_n,
    data_n,
    req_push,
    lu_push,
    tbl_push,
    soft_push,
    cpl_push,
    cpl_record,
    upd_push,
    upd_code,
    upd_soft,
    upd_best,
    upd_cw,
    best_push,
    learn_push,
    learn_set
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"
  `include "tkn_rrs_ctx.vh"

  input wire [3:0] ev_s2;
  input wire [RC_W-1:0] ctrl_s2;
  input wire [RD_W-1:0] data_s2;
  input wire alloc_first;
  input wire [TKN_JOB_W-1:0] alloc_job;
  input wire [TKN_DIE_W-1:0] alloc_die;
  input wire [TKN_ROW_W-1:0] alloc_row;
  input wire [TKN_PTYPE_W-1:0] alloc_ptype;
  input wire [TKN_MASK_W-1:0] alloc_mask;
  input wire [TKN_LUT_W-1:0] alloc_lut;
  input wire [1:0] alloc_pairs;
  input wire [RF_W-1:0] alloc_results;
  input wire rsp_fail;
  input wire [TKN_MASK_W-1:0] rsp_dlv;
  input wire [TKN_RES_W-1:0] res_kind;
  input wire [TKN_CW_W-1:0] res_cw;
  input wire res_decoded;
  input wire [TKN_ITER_W-1:0] res_iters;
  input wire [TKN_CORR_W-1:0] res_corr;
  input wire res_bus_err;
  input wire [TKN_WEIGHT_W-1:0] res_weight;
  input wire [TKN_ONES_W-1:0] res_ones;
  input wire lu_hit;
  input wire [TKN_RLT_CODE_W-1:0] lu_code;
  input wire tbl_found;
  input wire [3:0] tbl_index;
  input wire [TKN_OFFSETS_W-1:0] tbl_offsets;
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
  output reg [RC_W-1:0] ctrl_n;
  output reg [RD_W-1:0] data_n;
  output reg req_push;
  output reg lu_push;
  output reg tbl_push;
  output reg soft_push;
  output reg cpl_push;
  output reg [RRS_CPL_W-1:0] cpl_record;
  output reg upd_push;
  output reg [TKN_RLT_CODE_W-1:0] upd_code;
  output reg upd_soft;
  output reg upd_best;
  output wire [TKN_CW_W-1:0] upd_cw;
  output reg best_push;
  output reg learn_push;
  output wire [TKN_OFFSETS_W-1:0] learn_set;

  // Fields of the entry
  wire [2:0] rrs_state;
  wire [3:0] rrs_step;
  wire [2:0] rrs_kind;
  wire rrs_rsp_fail;
  wire rrs_prep;
  wire rrs_val_done;
  wire rrs_level_valid;
  wire rrs_centre_fixed;
  wire rrs_trk_kept;
  wire [TKN_MASK_W-1:0] rrs_fail;
  wire [TKN_MASK_W-1:0] rrs_got;
  wire [TKN_MASK_W-1:0] rrs_rfail;
  wire [TKN_MASK_W-1:0] rrs_crcmis;
  wire [TKN_MASK_W-1:0] rrs_last_bf;
  wire [TKN_MASK_W-1:0] rrs_best_known;
  wire [TKN_CWS*TKN_READS_W-1:0] rrs_reads;
  wire [TKN_MASK_W-1:0] rrs_rd_mask;
  wire [RRS_SET_W-1:0] rrs_trk_code;
  wire [RRS_SET_W-1:0] rrs_retry_e;
  wire [RRS_SET_W-1:0] rrs_centre_code;
  wire [TKN_CW_W-1:0] rrs_pilot;
  wire [RRS_LVL_W-1:0] rrs_level;
  wire [RRS_PUR_W-1:0] rrs_tbl_pur;
  wire [TKN_OFFSETS_W-1:0] rrs_work;
  wire [TKN_OFFSETS_W-1:0] rrs_alt;
  wire [3:0] rrs_tried_cnt;
  wire [TKN_CWS*4-1:0] rrs_best_slot;

  assign rrs_state = ctrl_s2[RC_STATE+:RRS_STATE_W];
  assign rrs_step = ctrl_s2[RC_STEP+:RRS_STEP_W];
  assign rrs_kind = ctrl_s2[RC_KIND+:RRS_KIND_W];
  assign rrs_rsp_fail = ctrl_s2[RC_RSP_FAIL];
  assign rrs_prep = ctrl_s2[RC_PREP];
  assign rrs_val_done = ctrl_s2[RC_VAL_DONE];
  assign rrs_level_valid = ctrl_s2[RC_LEVEL_VALID];
  assign rrs_centre_fixed = ctrl_s2[RC_CENTRE_FIXED];
  assign rrs_trk_kept = ctrl_s2[RC_TRK_KEPT];
  assign rrs_fail = ctrl_s2[RC_FAIL+:TKN_MASK_W];
  assign rrs_got = ctrl_s2[RC_GOT+:TKN_MASK_W];
  assign rrs_rfail = ctrl_s2[RC_RFAIL+:TKN_MASK_W];
  assign rrs_crcmis = ctrl_s2[RC_CRCMIS+:TKN_MASK_W];
  assign rrs_last_bf = ctrl_s2[RC_LAST_BF+:TKN_MASK_W];
  assign rrs_best_known = ctrl_s2[RC_BEST_KNOWN+:TKN_MASK_W];
  assign rrs_reads = ctrl_s2[RC_READS+:TKN_CWS*TKN_READS_W];
  assign rrs_rd_mask = data_s2[RD_RD_MASK+:TKN_MASK_W];
  assign rrs_trk_code = data_s2[RD_TRK_CODE+:RRS_SET_W];
  assign rrs_retry_e = data_s2[RD_RETRY_E+:RRS_SET_W];
  assign rrs_centre_code = data_s2[RD_CENTRE_CODE+:RRS_SET_W];
  assign rrs_pilot = data_s2[RD_PILOT+:TKN_CW_W];
  assign rrs_level = data_s2[RD_LEVEL+:RRS_LVL_W];
  assign rrs_tbl_pur = data_s2[RD_TBL_PUR+:RRS_PUR_W];
  assign rrs_work = data_s2[RD_WORK+:TKN_OFFSETS_W];
  assign rrs_alt = data_s2[RD_ALT+:TKN_OFFSETS_W];
  assign rrs_tried_cnt = data_s2[RD_TRIED_CNT+:4];
  assign rrs_best_slot = data_s2[RD_BEST_SLOT+:TKN_CWS*4];

  // Event kinds
  wire rrs_ev_alloc;
  wire rrs_ev_rsp;
  wire rrs_ev_res;
  wire rrs_ev_lu;
  wire rrs_ev_tbl;
  wire rrs_ev_end;
  wire rrs_ev_run;

  assign rrs_ev_alloc = (ev_s2 == RRS_EV_ALLOC);
  assign rrs_ev_rsp = (ev_s2 == RRS_REQ_RSP[3:0]);
  assign rrs_ev_res = (ev_s2 == RRS_REQ_RES[3:0]);
  assign rrs_ev_lu = (ev_s2 == RRS_REQ_LU[3:0]);
  assign rrs_ev_tbl = (ev_s2 == RRS_REQ_TBL[3:0]);
  assign rrs_ev_end = (ev_s2 == RRS_REQ_END[3:0]);
  assign rrs_ev_run = (ev_s2 == RRS_REQ_RUN[3:0]);

  // Conditions of the entry
  wire rrs_step_start;
  wire rrs_track_on;
  wire [TKN_LEVELS-1:0] rrs_levels_reg;
  wire rrs_p4_now;
  wire [3:0] rrs_retry_max_now;
  wire [TKN_OFS_W-1:0] rrs_vstep_now;
  wire rrs_room_any;
  wire [TKN_CW_W-1:0] rrs_fail_low;
  wire [TKN_MASK_W-1:0] rrs_mask_plain;
  wire rrs_walk_room;
  wire rrs_valley_go;
  wire [RRS_SET_W-1:0] rrs_low_code;
  wire [TKN_ONES_W-1:0] rrs_low_ones;
  wire [TKN_MASK_W-1:0] rrs_pending;
  wire [TKN_CW_W-1:0] rrs_pending_low;
  wire [RRS_SET_W-1:0] rrs_prep_code;
  wire [TKN_LEVELS-1:0] rrs_levels_above;
  wire [RRS_LVL_W-1:0] rrs_level_first;
  wire [RRS_LVL_W-1:0] rrs_level_next;
  wire [TKN_CODE_W-1:0] rrs_cur_code;
  wire [TKN_OFFSETS_W-1:0] rrs_cur_full;
  wire [TKN_OFFSETS_W-1:0] rrs_probe_set;
  wire [RRS_SET_W-1:0] rrs_read_set;
  wire rrs_rd_complete;
  wire [TKN_MASK_W-1:0] rrs_rd_missing;
  wire [TKN_MASK_W-1:0] rrs_rd_repeat;
  wire rrs_rd_again;
  wire rrs_res_success;
  wire rrs_res_failing;
  wire rrs_best_take;
  wire [TKN_MASK_W-1:0] rrs_res_bit;
  wire [TKN_MASK_W-1:0] rrs_end_bit;
  wire [TKN_MASK_W-1:0] rrs_low_bit;
  wire rrs_val_point_base;
  wire rrs_val_point_last;
  wire [TKN_ONES_W-1:0] rrs_val_cur_ones;
  wire rrs_val_cur_known;
  wire [RRS_POINT_W-1:0] rrs_val_next_point;
  wire [RRS_DIFF_W-1:0] rrs_val_next_best_diff;
  wire [RRS_POINT_W-1:0] rrs_val_next_best_point;
  wire rrs_val_next_measured;
  wire [TKN_OFS_W-1:0] rrs_val_next_offset;
  wire [TKN_OFS_W-1:0] rrs_val_result;
  wire rrs_end_ok;
  wire [RRS_CPL_W-1:0] rrs_res_record;
  wire [RRS_CPL_W-1:0] rrs_end_record;
  wire [RRS_CPL_W-1:0] rrs_fin_record;

  tkn_rrs_cond #(
      .TKN_RLT(TKN_RLT)
  ) u_cond (
      .ev_run                 (rrs_ev_run),
      .ctrl_s2                (ctrl_s2),
      .data_s2                (data_s2),
      .res_kind               (res_kind),
      .res_cw                 (res_cw),
      .res_decoded            (res_decoded),
      .res_iters              (res_iters),
      .res_corr               (res_corr),
      .res_bus_err            (res_bus_err),
      .res_weight             (res_weight),
      .end_cw                 (end_cw),
      .end_kind               (end_kind),
      .end_iters              (end_iters),
      .end_corr               (end_corr),
      .end_missing            (end_missing),
      .end_bus_err            (end_bus_err),
      .end_reads              (end_reads),
      .end_fail               (end_fail),
      .end_levels             (end_levels),
      .reg_rr_split           (reg_rr_split),
      .reg_page_levels        (reg_page_levels),
      .step_set               (step_set),
      .rrs_step_start         (rrs_step_start),
      .rrs_track_on           (rrs_track_on),
      .rrs_levels_reg         (rrs_levels_reg),
      .rrs_p4_now             (rrs_p4_now),
      .rrs_retry_max_now      (rrs_retry_max_now),
      .rrs_vstep_now          (rrs_vstep_now),
      .rrs_room_any           (rrs_room_any),
      .rrs_fail_low           (rrs_fail_low),
      .rrs_mask_plain         (rrs_mask_plain),
      .rrs_walk_room          (rrs_walk_room),
      .rrs_valley_go          (rrs_valley_go),
      .rrs_low_code           (rrs_low_code),
      .rrs_low_ones           (rrs_low_ones),
      .rrs_pending            (rrs_pending),
      .rrs_pending_low        (rrs_pending_low),
      .rrs_prep_code          (rrs_prep_code),
      .rrs_levels_above       (rrs_levels_above),
      .rrs_level_first        (rrs_level_first),
      .rrs_level_next         (rrs_level_next),
      .rrs_cur_code           (rrs_cur_code),
      .rrs_cur_full           (rrs_cur_full),
      .rrs_probe_set          (rrs_probe_set),
      .rrs_read_set           (rrs_read_set),
      .rrs_rd_complete        (rrs_rd_complete),
      .rrs_rd_missing         (rrs_rd_missing),
      .rrs_rd_repeat          (rrs_rd_repeat),
      .rrs_rd_again           (rrs_rd_again),
      .rrs_res_success        (rrs_res_success),
      .rrs_res_failing        (rrs_res_failing),
      .rrs_best_take          (rrs_best_take),
      .rrs_res_bit            (rrs_res_bit),
      .rrs_end_bit            (rrs_end_bit),
      .rrs_low_bit            (rrs_low_bit),
      .rrs_val_point_base     (rrs_val_point_base),
      .rrs_val_point_last     (rrs_val_point_last),
      .rrs_val_cur_ones       (rrs_val_cur_ones),
      .rrs_val_cur_known      (rrs_val_cur_known),
      .rrs_val_next_point     (rrs_val_next_point),
      .rrs_val_next_best_diff (rrs_val_next_best_diff),
      .rrs_val_next_best_point(rrs_val_next_best_point),
      .rrs_val_next_measured  (rrs_val_next_measured),
      .rrs_val_next_offset    (rrs_val_next_offset),
      .rrs_val_result         (rrs_val_result),
      .rrs_end_ok             (rrs_end_ok),
      .rrs_res_record         (rrs_res_record),
      .rrs_end_record         (rrs_end_record),
      .rrs_fin_record         (rrs_fin_record)
  );

  // Transitions of this pass, applied after the event
  reg rrs_start_read;
  reg [2:0] rrs_start_kind;
  reg [TKN_MASK_W-1:0] rrs_start_mask;
  reg rrs_start_att;
  reg rrs_enter_soft;
  reg rrs_go_table;
  reg [1:0] rrs_go_op;
  reg [RRS_SET_W-1:0] rrs_go_code;
  reg [RRS_PUR_W-1:0] rrs_go_pur;
  wire [TKN_CW_W-1:0] rrs_centre_cw;
  wire [TKN_CW_W-1:0] rrs_end_centre_cw;
  reg rrs_go_idle;
  reg rrs_val_apply;
  integer cw_slot;

  always @(*) begin
    ctrl_n = ctrl_s2;
    data_n = data_s2;
    req_push = 1'b0;
    lu_push = 1'b0;
    tbl_push = 1'b0;
    soft_push = 1'b0;
    cpl_push = 1'b0;
    cpl_record = {RRS_CPL_W{1'b0}};
    upd_push = 1'b0;
    upd_code = rrs_cur_code[TKN_RLT_CODE_W-1:0];
    upd_soft = 1'b0;
    upd_best = 1'b0;
    best_push = 1'b0;
    learn_push = 1'b0;
    rrs_start_read = 1'b0;
    rrs_start_kind = rrs_kind;
    rrs_start_mask = rrs_mask_plain;
    rrs_start_att = 1'b0;
    rrs_enter_soft = 1'b0;
    rrs_go_table = 1'b0;
    rrs_go_op = RRS_TBL_EXPAND;
    rrs_go_code = rrs_retry_e;
    rrs_go_pur = RRS_PUR_SCAN;
    rrs_go_idle = 1'b0;
    rrs_val_apply = 1'b0;
    cw_slot = 0;

    // Settings of a step that starts
    if (rrs_step_start) begin
      data_n[RD_LEVELS+:TKN_LEVELS] = rrs_levels_reg;
      data_n[RD_RETRY_MAX+:4] = rrs_retry_max_now;
      data_n[RD_P4] = rrs_p4_now;
      data_n[RD_VSTEP+:TKN_OFS_W] = rrs_vstep_now;
    end

    if (rrs_ev_alloc) begin
      // Allocation: an auto page whose first step has ended, or a soft job that starts
      ctrl_n = {RC_W{1'b0}};
      ctrl_n[RC_BUSY] = 1'b1;
      ctrl_n[RC_FAIL+:TKN_MASK_W] = alloc_mask;
      ctrl_n[RC_CENTRE_FIXED] = 1'b1;
      ctrl_n[RC_KIND+:RRS_KIND_W] = RRS_KIND_FIRST;
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_DECIDE;
      ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_SOFT_LOOKUP;
      ctrl_n[RC_RUN] = 1'b1;
      data_n[RD_LAST_ITERS+:TKN_CWS*TKN_ITER_W] = {(TKN_CWS * TKN_ITER_W) {1'b0}};
      if (alloc_first) begin
        // Take over the first step's results; its reads were the best reads so far
        ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_TRACK;
        ctrl_n[RC_RSP_DONE] = 1'b1;
        ctrl_n[RC_FAIL+:TKN_MASK_W] = alloc_results[RF_FAIL+:TKN_MASK_W];
        ctrl_n[RC_RFAIL+:TKN_MASK_W] = alloc_results[RF_RFAIL+:TKN_MASK_W];
        ctrl_n[RC_CRCMIS+:TKN_MASK_W] = alloc_results[RF_CRCMIS+:TKN_MASK_W];
        ctrl_n[RC_LAST_BF+:TKN_MASK_W] = alloc_results[RF_LAST_BF+:TKN_MASK_W];
        ctrl_n[RC_BEST_KNOWN+:TKN_MASK_W] = alloc_results[RF_BEST_KNOWN+:TKN_MASK_W];
        data_n[RD_LAST_ITERS+:TKN_CWS*TKN_ITER_W] = alloc_results[RF_ITERS+:TKN_CWS*TKN_ITER_W];
        for (cw_slot = 0; cw_slot < TKN_CWS; cw_slot = cw_slot + 1) begin
          ctrl_n[RC_READS+cw_slot*TKN_READS_W+:TKN_READS_W] = !alloc_results[RF_FAIL+cw_slot] ? 5'd0 :
              alloc_results[RF_REPEAT+cw_slot] ? 5'd2 : 5'd1;
          data_n[RD_BEST+cw_slot*RRS_BEST_W+:RRS_BEST_W] = {
            alloc_results[RF_ONES+cw_slot*TKN_ONES_W+:TKN_ONES_W],
            alloc_results[RF_WEIGHT+cw_slot*TKN_WEIGHT_W+:TKN_WEIGHT_W],
            RRS_SET_DEFAULT
          };
          data_n[RD_BEST_OFS+cw_slot*TKN_OFFSETS_W+:TKN_OFFSETS_W] = {TKN_OFFSETS_W{1'b0}};
        end
      end
      data_n[RD_JOB+:TKN_JOB_W] = alloc_job;
      data_n[RD_DIE+:TKN_DIE_W] = alloc_die;
      data_n[RD_ROW+:TKN_ROW_W] = alloc_row;
      data_n[RD_PTYPE+:TKN_PTYPE_W] = alloc_ptype;
      data_n[RD_LUT+:TKN_LUT_W] = alloc_lut;
      data_n[RD_PAIRS+:2] = alloc_pairs;
      data_n[RD_LEVELS+:TKN_LEVELS] = reg_page_levels[alloc_ptype*8+:TKN_LEVELS];
      data_n[RD_RD_MASK+:TKN_MASK_W] = ctrl_n[RC_FAIL+:TKN_MASK_W];
      data_n[RD_CENTRE_CODE+:RRS_SET_W] = RRS_SET_DEFAULT;
      data_n[RD_TRK_CODE+:RRS_SET_W] = RRS_SET_DEFAULT;
    end

    if (rrs_ev_rsp) begin
      // Response of the read in flight
      ctrl_n[RC_RSP_DONE] = 1'b1;
      ctrl_n[RC_RSP_FAIL] = rsp_fail;
      ctrl_n[RC_RUN] = 1'b1;
      data_n[RD_DLV+:TKN_MASK_W] = rsp_fail ? 8'd0 : (rsp_dlv & rrs_rd_mask);
    end

    if (rrs_ev_res) begin
      // Outcome of a codeword of the read in flight
      ctrl_n[RC_GOT+:TKN_MASK_W] = rrs_got | rrs_res_bit;
      ctrl_n[RC_RUN] = 1'b1;
      if (rrs_fail[res_cw] && rrs_res_success) begin
        ctrl_n[RC_FAIL+:TKN_MASK_W] = rrs_fail & ~rrs_res_bit;
        cpl_push = 1'b1;
        upd_push = (TKN_RLT != 0) && (res_kind == TKN_RES_WRITTEN) && (rrs_kind != RRS_KIND_FIRST);
        // A probe that succeeds is learned, so that code 16 names the offsets it read
        learn_push = (res_kind == TKN_RES_WRITTEN) && (rrs_kind == RRS_KIND_PROBE);
      end
      if (rrs_res_failing) begin
        data_n[RD_LAST_ITERS+res_cw*TKN_ITER_W+:TKN_ITER_W] = res_iters;
        ctrl_n[RC_LAST_BF+:TKN_MASK_W] = res_decoded ? (rrs_last_bf | rrs_res_bit) :
            (rrs_last_bf & ~rrs_res_bit);
        if (res_kind == TKN_RES_CRC_FAIL) begin
          ctrl_n[RC_CRCMIS+:TKN_MASK_W] = rrs_crcmis | rrs_res_bit;
        end
      end
      if (rrs_best_take) begin
        ctrl_n[RC_BEST_KNOWN+:TKN_MASK_W] = rrs_best_known | rrs_res_bit;
        data_n[RD_BEST+res_cw*RRS_BEST_W+:RRS_BEST_W] = {res_ones, res_weight, rrs_read_set};
        data_n[RD_BEST_OFS+res_cw*TKN_OFFSETS_W+:TKN_OFFSETS_W] = rrs_cur_full;
        // A retry read's set stays in the tried-set slot its scan wrote
        if (rrs_kind == RRS_KIND_RETRY) begin
          data_n[RD_BEST_SLOT+res_cw*4+:4] = rrs_tried_cnt - 1'b1;
        end
        best_push = 1'b1;
      end
      if ((rrs_kind == RRS_KIND_PROBE) && (res_cw == rrs_pilot)) begin
        ctrl_n[RC_PROBE_KNOWN] = 1'b1;
        data_n[RD_PROBE_ONES+:TKN_ONES_W] = res_ones;
      end
      cpl_record = rrs_res_record;
    end

    if (rrs_ev_lu && (rrs_state == RRS_ST_LOOKUP)) begin
      // Tracking entry: expand a valid code, else move on
      if (lu_hit && (lu_code <= TKN_CODE_DEFAULT[TKN_RLT_CODE_W-1:0])) begin
        rrs_go_table = 1'b1;
        rrs_go_op = RRS_TBL_EXPAND;
        rrs_go_code = lu_code[RRS_SET_W-1:0];
        if (rrs_step == RRS_STEP_SOFT_LOOKUP) begin
          rrs_go_pur = RRS_PUR_CENTRE;
          data_n[RD_CENTRE_CODE+:RRS_SET_W] = lu_code[RRS_SET_W-1:0];
        end else begin
          rrs_go_pur = RRS_PUR_TRACK;
          data_n[RD_TRK_CODE+:RRS_SET_W] = lu_code[RRS_SET_W-1:0];
        end
      end else if (rrs_step == RRS_STEP_SOFT_LOOKUP) begin
        data_n[RD_CENTRE_CODE+:RRS_SET_W] = RRS_SET_DEFAULT;
        data_n[RD_WORK+:TKN_OFFSETS_W] = {TKN_OFFSETS_W{1'b0}};
        rrs_enter_soft = 1'b1;
      end else begin
        ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_DECIDE;
        ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_RETRY;
        ctrl_n[RC_RUN] = 1'b1;
        data_n[RD_RETRY_E+:RRS_SET_W] = {RRS_SET_W{1'b0}};
        data_n[RD_TRIED_CNT+:4] = 4'd0;
      end
    end

    if (rrs_ev_tbl && (rrs_state == RRS_ST_TABLE)) begin
      // Table result, by what it was asked for
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_DECIDE;
      ctrl_n[RC_RUN] = 1'b1;
      case (rrs_tbl_pur)
        RRS_PUR_TRACK: begin
          ctrl_n[RC_TRK_MADE] = 1'b1;
          ctrl_n[RC_TRK_KEPT] = 1'b1;
          ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_TRACK_READ;
          data_n[RD_WORK+:TKN_OFFSETS_W] = tbl_offsets;
        end
        RRS_PUR_SCAN: begin
          if (tbl_found) begin
            data_n[RD_RETRY_E+:RRS_SET_W] = {1'b0, tbl_index};
            data_n[RD_ALT+:TKN_OFFSETS_W] = tbl_offsets;
            data_n[RD_TRIED_CNT+:4] = rrs_tried_cnt + 1'b1;
            ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_RETRY_READ;
          end else begin
            ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_VALLEY;
          end
        end
        RRS_PUR_CENTRE: begin
          data_n[RD_WORK+:TKN_OFFSETS_W] = tbl_offsets;
          rrs_enter_soft = 1'b1;
        end
        RRS_PUR_BASE: begin
          data_n[RD_WORK+:TKN_OFFSETS_W] = tbl_offsets;
          ctrl_n[RC_TRK_KEPT] = 1'b0;
          ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_VALLEY_INIT;
        end
        default: begin
          ctrl_n[RC_VAL_DONE] = 1'b1;
          ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_FINAL_READ;
        end
      endcase
    end

    if (rrs_ev_end) begin
      // End of a soft sequence: its record, and the next codeword
      ctrl_n[RC_FAIL+:TKN_MASK_W] = rrs_fail & ~rrs_end_bit;
      ctrl_n[RC_PREP] = 1'b0;
      ctrl_n[RC_RUN] = 1'b1;
      cpl_push = 1'b1;
      upd_push = (TKN_RLT != 0) && rrs_end_ok;
      upd_code = {{(TKN_RLT_CODE_W - RRS_SET_W) {1'b0}}, rrs_centre_code};
      upd_soft = 1'b1;
      upd_best = !rrs_centre_fixed && rrs_best_known[rrs_end_centre_cw];
      cpl_record = rrs_end_record;
    end

    if (rrs_ev_run) begin
      ctrl_n[RC_RUN] = 1'b0;
      case (rrs_state)
        RRS_ST_READ: begin
          // Attempt over: note the missing codewords, repeat once or move on
          if (rrs_rd_complete) begin
            ctrl_n[RC_RFAIL+:TKN_MASK_W] = rrs_rfail | rrs_rd_missing;
            if (rrs_rd_again) begin
              rrs_start_read = 1'b1;
              rrs_start_kind = rrs_kind;
              rrs_start_mask = rrs_rd_repeat;
              rrs_start_att  = 1'b1;
            end else begin
              ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_DECIDE;
              ctrl_n[RC_RUN] = 1'b1;
              case (rrs_kind)
                RRS_KIND_FIRST: ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_TRACK;
                RRS_KIND_TRACK: begin
                  ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_RETRY;
                  data_n[RD_RETRY_E+:RRS_SET_W] = {RRS_SET_W{1'b0}};
                  data_n[RD_TRIED_CNT+:4] = 4'd0;
                end
                RRS_KIND_RETRY: begin
                  if (rrs_rsp_fail) begin
                    ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_VALLEY;
                  end else begin
                    ctrl_n[RC_STEP+:RRS_STEP_W]   = RRS_STEP_RETRY;
                    data_n[RD_RETRY_E+:RRS_SET_W] = rrs_retry_e + 1'b1;
                  end
                end
                RRS_KIND_PROBE: begin
                  // A pilot that succeeded ends the search with no result
                  ctrl_n[RC_STEP+:RRS_STEP_W] = rrs_fail[rrs_pilot] ? RRS_STEP_APPLY : RRS_STEP_OVER;
                end
                default: ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_OVER;
              endcase
            end
          end
        end

        RRS_ST_DECIDE: begin
          if (rrs_fail == 8'd0) begin
            rrs_go_idle = 1'b1;
          end else begin
            ctrl_n[RC_RUN] = 1'b1;
            case (rrs_step)
              RRS_STEP_TRACK: begin
                if (rrs_track_on) begin
                  ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_LOOKUP;
                  ctrl_n[RC_RUN] = 1'b0;
                  lu_push = 1'b1;
                end else begin
                  ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_RETRY;
                  data_n[RD_RETRY_E+:RRS_SET_W] = {RRS_SET_W{1'b0}};
                  data_n[RD_TRIED_CNT+:4] = 4'd0;
                end
              end
              RRS_STEP_RETRY: begin
                if (rrs_retry_e[RRS_SET_W-1] || !rrs_room_any || !rrs_walk_room) begin
                  ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_VALLEY;
                end else begin
                  rrs_go_table = 1'b1;
                  rrs_go_op = RRS_TBL_SCAN;
                  rrs_go_code = rrs_retry_e;
                  rrs_go_pur = RRS_PUR_SCAN;
                end
              end
              RRS_STEP_VALLEY: begin
                // The pilot is fixed here, whether or not the search runs
                data_n[RD_PILOT+:TKN_CW_W] = rrs_fail_low;
                if (rrs_valley_go) begin
                  data_n[RD_BASE_ONES+:TKN_ONES_W] = rrs_low_ones;
                  // The base is the kept set of the best read: the tracking set, which
                  // the walk leaves in place, or a retry read's tried-set slot
                  if ((rrs_low_code == RRS_SET_TRACK) && rrs_trk_kept) begin
                    ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_VALLEY_INIT;
                  end else begin
                    rrs_go_table = 1'b1;
                    rrs_go_op = RRS_TBL_KEPT;
                    rrs_go_code = rrs_low_code[RRS_SET_W-1] ? RRS_SET_DEFAULT :
                        {1'b0, rrs_best_slot[rrs_fail_low*4+:4]};
                    rrs_go_pur = RRS_PUR_BASE;
                  end
                end else begin
                  ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_OVER;
                end
              end
              RRS_STEP_VALLEY_INIT: begin
                data_n[RD_LEVEL+:RRS_LVL_W] = rrs_level_first;
                data_n[RD_ALT+:TKN_OFFSETS_W] = rrs_work;
                ctrl_n[RC_LEVEL_VALID] = 1'b1;
                ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_LEVEL;
              end
              RRS_STEP_LEVEL: begin
                rrs_val_apply = 1'b1;
                ctrl_n[RC_STEP+:RRS_STEP_W] = RRS_STEP_PROBE;
              end
              RRS_STEP_APPLY: begin
                rrs_val_apply = 1'b1;
                ctrl_n[RC_STEP+:RRS_STEP_W] = rrs_val_point_last ? RRS_STEP_RESULT : RRS_STEP_PROBE;
              end
              RRS_STEP_RESULT: begin
                data_n[RD_ALT+rrs_level*TKN_OFS_W+:TKN_OFS_W] = rrs_val_result;
                data_n[RD_LEVEL+:RRS_LVL_W] = rrs_level_next;
                ctrl_n[RC_LEVEL_VALID] = (rrs_levels_above != {TKN_LEVELS{1'b0}});
                ctrl_n[RC_STEP+:RRS_STEP_W] = (rrs_levels_above != {TKN_LEVELS{1'b0}}) ?
                    RRS_STEP_LEVEL : RRS_STEP_PROBE;
              end
              RRS_STEP_PROBE: begin
                if (!rrs_level_valid) begin
                  rrs_go_table = 1'b1;
                  rrs_go_op = RRS_TBL_WRITE;
                  rrs_go_pur = RRS_PUR_LEARN;
                end else if (!rrs_val_point_base) begin
                  rrs_start_read = 1'b1;
                  rrs_start_kind = RRS_KIND_PROBE;
                end else begin
                  rrs_val_apply = 1'b1;
                end
              end
              RRS_STEP_TRACK_READ, RRS_STEP_RETRY_READ, RRS_STEP_FINAL_READ: begin
                if (!rrs_room_any) begin
                  ctrl_n[RC_STEP+:RRS_STEP_W] = (rrs_step == RRS_STEP_FINAL_READ) ? RRS_STEP_OVER :
                      RRS_STEP_VALLEY;
                end else begin
                  rrs_start_read = 1'b1;
                  rrs_start_kind = (rrs_step == RRS_STEP_TRACK_READ) ? RRS_KIND_TRACK :
                      (rrs_step == RRS_STEP_RETRY_READ) ? RRS_KIND_RETRY : RRS_KIND_FINAL;
                end
              end
              RRS_STEP_OVER: begin
                if (TKN_SOFT == 0) begin
                  ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_FINAL;
                end else begin
                  rrs_enter_soft = 1'b1;
                  ctrl_n[RC_CENTRE_FIXED] = rrs_val_done;
                  if (rrs_val_done) begin
                    data_n[RD_CENTRE_CODE+:RRS_SET_W] = RRS_SET_LEARNED;
                    data_n[RD_WORK+:TKN_OFFSETS_W] = rrs_alt;
                  end
                end
              end
              RRS_STEP_SOFT_LOOKUP: begin
                if (rrs_track_on) begin
                  ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_LOOKUP;
                  ctrl_n[RC_RUN] = 1'b0;
                  lu_push = 1'b1;
                end else begin
                  data_n[RD_CENTRE_CODE+:RRS_SET_W] = RRS_SET_DEFAULT;
                  data_n[RD_WORK+:TKN_OFFSETS_W] = {TKN_OFFSETS_W{1'b0}};
                  rrs_enter_soft = 1'b1;
                end
              end
              default: begin
                ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_FINAL;
              end
            endcase
          end
        end

        RRS_ST_SOFT: begin
          // Copy the centre of the next codeword once the previous sequence has ended
          if (rrs_fail == 8'd0) begin
            rrs_go_idle = 1'b1;
          end else if (!rrs_prep && (rrs_pending != 8'd0)) begin
            data_n[RD_SOFT_CW+:TKN_CW_W] = rrs_pending_low;
            ctrl_n[RC_PREP] = 1'b1;
            if (!rrs_centre_fixed) begin
              // Centre on the best read's offsets as its request carried them
              data_n[RD_CENTRE_CODE+:RRS_SET_W] = (rrs_prep_code == RRS_SET_TRACK) ? rrs_trk_code : rrs_prep_code;
              data_n[RD_WORK+:TKN_OFFSETS_W] = rrs_best_known[rrs_centre_cw] ?
                  data_s2[RD_BEST_OFS+rrs_centre_cw*TKN_OFFSETS_W+:TKN_OFFSETS_W] : {TKN_OFFSETS_W{1'b0}};
            end
          end
        end

        RRS_ST_FINAL: begin
          // Failures at the end of the ladder, one codeword a pass
          if (rrs_fail == 8'd0) begin
            rrs_go_idle = 1'b1;
          end else begin
            ctrl_n[RC_FAIL+:TKN_MASK_W] = rrs_fail & ~rrs_low_bit;
            ctrl_n[RC_RUN] = 1'b1;
            cpl_push = 1'b1;
            cpl_record = rrs_fin_record;
          end
        end

        default: begin
        end
      endcase
    end

    // Valley point: advance the search of the current level
    if (rrs_val_apply) begin
      data_n[RD_VPOINT+:RRS_POINT_W] = rrs_val_next_point;
      data_n[RD_VPREV_ONES+:TKN_ONES_W] = rrs_val_cur_ones;
      data_n[RD_VPREV_KNOWN] = rrs_val_cur_known;
      data_n[RD_VBEST_DIFF+:RRS_DIFF_W] = rrs_val_next_best_diff;
      data_n[RD_VBEST_POINT+:RRS_POINT_W] = rrs_val_next_best_point;
      data_n[RD_VMEASURED] = rrs_val_next_measured;
      data_n[RD_VOFFSET+:TKN_OFS_W] = rrs_val_next_offset;
    end

    // Read start: count the read for every codeword of its mask and queue the request
    if (rrs_start_read) begin
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_READ;
      ctrl_n[RC_KIND+:RRS_KIND_W] = rrs_start_kind;
      ctrl_n[RC_ATT] = rrs_start_att;
      ctrl_n[RC_RSP_DONE] = 1'b0;
      ctrl_n[RC_GOT+:TKN_MASK_W] = 8'd0;
      ctrl_n[RC_RUN] = 1'b0;
      if (!rrs_start_att) begin
        ctrl_n[RC_PROBE_KNOWN] = 1'b0;
      end
      for (cw_slot = 0; cw_slot < TKN_CWS; cw_slot = cw_slot + 1) begin
        if (rrs_start_mask[cw_slot]) begin
          ctrl_n[RC_READS+cw_slot*TKN_READS_W+:TKN_READS_W] =
              rrs_reads[cw_slot*TKN_READS_W+:TKN_READS_W] + 1'b1;
        end
      end
      data_n[RD_RD_MASK+:TKN_MASK_W] = rrs_start_mask;
      req_push = 1'b1;
    end

    // Soft step: join the soft queue and prepare the first centre
    if (rrs_enter_soft) begin
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_SOFT;
      ctrl_n[RC_GOT+:TKN_MASK_W] = 8'd0;
      ctrl_n[RC_PREP] = 1'b0;
      ctrl_n[RC_RUN] = 1'b1;
      soft_push = 1'b1;
    end

    // Table operation
    if (rrs_go_table) begin
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_TABLE;
      ctrl_n[RC_RUN] = 1'b0;
      data_n[RD_TBL_OP+:RRS_TBL_OP_W] = rrs_go_op;
      data_n[RD_TBL_CODE+:RRS_SET_W] = rrs_go_code;
      data_n[RD_TBL_PUR+:RRS_PUR_W] = rrs_go_pur;
      tbl_push = 1'b1;
    end

    // Context free again
    if (rrs_go_idle) begin
      ctrl_n[RC_STATE+:RRS_STATE_W] = RRS_ST_IDLE;
      ctrl_n[RC_BUSY] = 1'b0;
      ctrl_n[RC_RUN] = 1'b0;
    end
  end

  assign learn_set = rrs_probe_set;

  // Codeword whose best read gives the next soft centre, and that of the ended sequence
  assign rrs_centre_cw = rrs_best_known[rrs_pending_low] ? rrs_pending_low : rrs_pilot;
  assign rrs_end_centre_cw = rrs_best_known[end_cw] ? end_cw : rrs_pilot;
  assign upd_cw = rrs_end_centre_cw;

  wire rrs_unused_rule;
  assign rrs_unused_rule = ^rrs_cur_code[TKN_CODE_W-1:TKN_RLT_CODE_W];

endmodule
