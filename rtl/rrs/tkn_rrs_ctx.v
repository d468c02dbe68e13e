// Recovery context of one page
module tkn_rrs_ctx (
    clk,
    rst_n,
    alloc_valid,
    alloc_first,
    alloc_job,
    alloc_die,
    alloc_row,
    alloc_ptype,
    alloc_mask,
    alloc_lut,
    alloc_pairs,
    reg_rr_split,
    reg_page_levels,
    ctx_busy,
    ctx_job,
    ctx_die,
    ctx_row,
    ctx_ptype,
    ctx_lut,
    ctx_pairs,
    ctx_levels,
    ctx_retry_max,
    ctx_req_valid,
    ctx_req_grant,
    ctx_req_mask,
    ctx_cur_offsets,
    ctx_cur_code,
    ctx_first,
    ctx_rsp_valid,
    ctx_rsp_fail,
    ctx_rsp_dlv,
    ctx_res_valid,
    ctx_res_kind,
    ctx_res_cw,
    ctx_res_decoded,
    ctx_res_iters,
    ctx_res_weight,
    ctx_res_ones,
    ctx_fail,
    ctx_reads,
    ctx_rfail,
    ctx_crcmis,
    ctx_last_bf,
    ctx_last_iters,
    ctx_centre_code,
    ctx_centre_offsets,
    ctx_lu_valid,
    ctx_lu_grant,
    ctx_lu_done,
    ctx_lu_hit,
    ctx_lu_code,
    ctx_tbl_valid,
    ctx_tbl_grant,
    ctx_tbl_op,
    ctx_tbl_code,
    ctx_tbl_trk,
    ctx_tbl_set,
    ctx_tbl_done,
    tbl_found,
    tbl_index,
    tbl_offsets,
    ctx_soft_join,
    ctx_soft_joined,
    ctx_soft_more,
    ctx_soft_cw_valid,
    ctx_soft_cw,
    ctx_soft_start,
    ctx_soft_done,
    ctx_soft_done_cw,
    ctx_fin_valid,
    ctx_fin_cw,
    ctx_fin_take,
    ctx_val_req,
    ctx_val_grant,
    ctx_val_begin,
    ctx_val_p4,
    ctx_val_step,
    ctx_val_base,
    ctx_val_point,
    ctx_val_prev_ones,
    ctx_val_prev_known,
    ctx_val_best_diff,
    ctx_val_best_point,
    ctx_val_measured,
    ctx_val_cur_ones,
    ctx_val_cur_known,
    val_next_point,
    val_next_best_diff,
    val_next_best_point,
    val_next_measured,
    val_next_offset,
    val_result
);

  parameter integer TKN_SOFT = 1;
  parameter integer TKN_RLT = 1;

  `include "tkn_defs.vh"

  // Context states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DECIDE = 3'd2;
  localparam [2:0] ST_LOOKUP = 3'd3;
  localparam [2:0] ST_TABLE = 3'd4;
  localparam [2:0] ST_SOFT = 3'd5;
  localparam [2:0] ST_FINAL = 3'd6;

  // Ladder positions, taken in ST_DECIDE
  localparam [3:0] STEP_FIRST = 4'd0;
  localparam [3:0] STEP_TRACK = 4'd1;
  localparam [3:0] STEP_TRACK_READ = 4'd2;
  localparam [3:0] STEP_RETRY = 4'd3;
  localparam [3:0] STEP_RETRY_READ = 4'd4;
  localparam [3:0] STEP_VALLEY = 4'd5;
  localparam [3:0] STEP_VALLEY_INIT = 4'd6;
  localparam [3:0] STEP_PROBE = 4'd7;
  localparam [3:0] STEP_FINAL_READ = 4'd8;
  localparam [3:0] STEP_OVER = 4'd9;
  localparam [3:0] STEP_SOFT_LOOKUP = 4'd10;
  localparam [3:0] STEP_LEVEL = 4'd11;
  localparam [3:0] STEP_APPLY = 4'd12;

  // Kinds of hard read
  localparam [2:0] KIND_FIRST = 3'd0;
  localparam [2:0] KIND_TRACK = 3'd1;
  localparam [2:0] KIND_RETRY = 3'd2;
  localparam [2:0] KIND_PROBE = 3'd3;
  localparam [2:0] KIND_FINAL = 3'd4;

  // Table unit operations and what their results are for
  localparam integer TBL_OP_W = 2;
  localparam [1:0] TBL_EXPAND = 2'd0;
  localparam [1:0] TBL_SCAN = 2'd1;
  localparam [1:0] TBL_WRITE = 2'd2;
  localparam [1:0] PUR_TRACK = 2'd0;
  localparam [1:0] PUR_SCAN = 2'd1;
  localparam [1:0] PUR_CENTRE = 2'd2;
  localparam [1:0] PUR_LEARN = 2'd3;

  // Offset codes 0 to 17 fit in five bits inside the context
  localparam integer SET_W = 5;
  localparam [SET_W-1:0] SET_LEARNED = 5'd16;
  localparam [SET_W-1:0] SET_DEFAULT = 5'd17;
  localparam integer LVL_W = 3;
  localparam integer NEED_W = 6;
  localparam integer POINT_W = 3;
  localparam integer DIFF_W = TKN_ONES_W + 1;
  localparam [NEED_W-1:0] HARD_LIMIT = 6'd16;

  input wire clk;
  input wire rst_n;

  input wire alloc_valid;
  input wire alloc_first;
  input wire [TKN_JOB_W-1:0] alloc_job;
  input wire [TKN_DIE_W-1:0] alloc_die;
  input wire [TKN_ROW_W-1:0] alloc_row;
  input wire [TKN_PTYPE_W-1:0] alloc_ptype;
  input wire [TKN_MASK_W-1:0] alloc_mask;
  input wire [TKN_LUT_W-1:0] alloc_lut;
  input wire [1:0] alloc_pairs;
  input wire [31:0] reg_rr_split;
  input wire [31:0] reg_page_levels;

  output reg ctx_busy;
  output reg [TKN_JOB_W-1:0] ctx_job;
  output reg [TKN_DIE_W-1:0] ctx_die;
  output reg [TKN_ROW_W-1:0] ctx_row;
  output reg [TKN_PTYPE_W-1:0] ctx_ptype;
  output reg [TKN_LUT_W-1:0] ctx_lut;
  output reg [1:0] ctx_pairs;
  output reg [TKN_LEVELS-1:0] ctx_levels;
  output reg [3:0] ctx_retry_max;

  output wire ctx_req_valid;
  input wire ctx_req_grant;
  output wire [TKN_MASK_W-1:0] ctx_req_mask;
  output reg [TKN_OFFSETS_W-1:0] ctx_cur_offsets;
  output reg [TKN_CODE_W-1:0] ctx_cur_code;
  output wire ctx_first;

  input wire ctx_rsp_valid;
  input wire ctx_rsp_fail;
  input wire [TKN_MASK_W-1:0] ctx_rsp_dlv;

  input wire ctx_res_valid;
  input wire [TKN_RES_W-1:0] ctx_res_kind;
  input wire [TKN_CW_W-1:0] ctx_res_cw;
  input wire ctx_res_decoded;
  input wire [TKN_ITER_W-1:0] ctx_res_iters;
  input wire [TKN_WEIGHT_W-1:0] ctx_res_weight;
  input wire [TKN_ONES_W-1:0] ctx_res_ones;

  output reg [TKN_MASK_W-1:0] ctx_fail;
  output reg [TKN_CWS*TKN_READS_W-1:0] ctx_reads;
  output reg [TKN_MASK_W-1:0] ctx_rfail;
  output reg [TKN_MASK_W-1:0] ctx_crcmis;
  output reg [TKN_MASK_W-1:0] ctx_last_bf;
  output reg [TKN_CWS*TKN_ITER_W-1:0] ctx_last_iters;
  output wire [TKN_CODE_W-1:0] ctx_centre_code;
  output wire [TKN_OFFSETS_W-1:0] ctx_centre_offsets;

  output wire ctx_lu_valid;
  input wire ctx_lu_grant;
  input wire ctx_lu_done;
  input wire ctx_lu_hit;
  input wire [TKN_RLT_CODE_W-1:0] ctx_lu_code;

  output wire ctx_tbl_valid;
  input wire ctx_tbl_grant;
  output reg [TBL_OP_W-1:0] ctx_tbl_op;
  output reg [SET_W-1:0] ctx_tbl_code;
  output wire ctx_tbl_trk;
  output wire [TKN_OFFSETS_W-1:0] ctx_tbl_set;
  input wire ctx_tbl_done;
  input wire tbl_found;
  input wire [3:0] tbl_index;
  input wire [TKN_OFFSETS_W-1:0] tbl_offsets;

  output wire ctx_soft_join;
  input wire ctx_soft_joined;
  output wire ctx_soft_more;
  output wire ctx_soft_cw_valid;
  output wire [TKN_CW_W-1:0] ctx_soft_cw;
  input wire ctx_soft_start;
  input wire ctx_soft_done;
  input wire [TKN_CW_W-1:0] ctx_soft_done_cw;

  output wire ctx_fin_valid;
  output wire [TKN_CW_W-1:0] ctx_fin_cw;
  input wire ctx_fin_take;

  output wire ctx_val_req;
  input wire ctx_val_grant;
  output wire ctx_val_begin;
  output wire ctx_val_p4;
  output wire [TKN_OFS_W-1:0] ctx_val_step;
  output wire [TKN_OFS_W-1:0] ctx_val_base;
  output wire [POINT_W-1:0] ctx_val_point;
  output wire [TKN_ONES_W-1:0] ctx_val_prev_ones;
  output wire ctx_val_prev_known;
  output wire [DIFF_W-1:0] ctx_val_best_diff;
  output wire [POINT_W-1:0] ctx_val_best_point;
  output wire ctx_val_measured;
  output wire [TKN_ONES_W-1:0] ctx_val_cur_ones;
  output wire ctx_val_cur_known;
  input wire [POINT_W-1:0] val_next_point;
  input wire [DIFF_W-1:0] val_next_best_diff;
  input wire [POINT_W-1:0] val_next_best_point;
  input wire val_next_measured;
  input wire [TKN_OFS_W-1:0] val_next_offset;
  input wire [TKN_OFS_W-1:0] val_result;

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
  function [LVL_W-1:0] lowest_level;
    input [TKN_LEVELS-1:0] mask;
    integer bit_index;
    begin
      lowest_level = {LVL_W{1'b0}};
      for (bit_index = TKN_LEVELS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) lowest_level = bit_index[LVL_W-1:0];
      end
    end
  endfunction

  // Number of levels in a level mask
  function [LVL_W-1:0] level_count;
    input [TKN_LEVELS-1:0] mask;
    integer bit_index;
    begin
      level_count = {LVL_W{1'b0}};
      for (bit_index = 0; bit_index < TKN_LEVELS; bit_index = bit_index + 1) begin
        level_count = level_count + {{(LVL_W - 1) {1'b0}}, mask[bit_index]};
      end
    end
  endfunction

  // Control state
  reg [2:0] rrs_state;
  reg [3:0] rrs_step;
  reg [2:0] rrs_rd_kind;
  reg rrs_rd_att;
  reg rrs_rd_wait;
  reg [TKN_MASK_W-1:0] rrs_rd_mask;
  reg rrs_rsp_done;
  reg rrs_rsp_fail_q;
  reg [TKN_MASK_W-1:0] rrs_dlv_q;
  reg [TKN_MASK_W-1:0] rrs_got;
  reg rrs_lu_sent;
  reg rrs_tbl_sent;
  reg [1:0] rrs_tbl_pur;
  reg rrs_joined;
  reg rrs_trk_made;
  reg [SET_W-1:0] rrs_trk_code;
  reg [SET_W-1:0] rrs_retry_e;
  reg rrs_val_done;
  reg rrs_val_p4;
  reg [TKN_OFS_W-1:0] rrs_val_step;
  reg [TKN_CW_W-1:0] rrs_pilot;
  reg rrs_probe_known;
  reg [LVL_W-1:0] rrs_level;
  reg rrs_level_valid;
  reg [SET_W-1:0] rrs_centre_code;
  reg rrs_centre_fixed;
  reg rrs_prep;
  reg rrs_soft_busy;
  reg [TKN_CW_W-1:0] rrs_soft_cw_q;

  // Lowest syndrome weight of each failing codeword, with its set and ones count
  reg [TKN_MASK_W-1:0] rrs_best_known;
  reg [TKN_CWS*TKN_WEIGHT_W-1:0] rrs_best_w;
  reg [TKN_CWS*TKN_ONES_W-1:0] rrs_best_ones;
  reg [TKN_CWS*SET_W-1:0] rrs_best_code;
  reg [TKN_CWS*TKN_OFFSETS_W-1:0] rrs_best_ofs;

  // Working sets, written before they are read
  reg [TKN_OFFSETS_W-1:0] rrs_work;
  reg [TKN_OFFSETS_W-1:0] rrs_alt;
  reg [TKN_ONES_W-1:0] rrs_base_ones;
  reg [TKN_ONES_W-1:0] rrs_probe_ones;

  // Valley search of the current level, advanced by the shared arithmetic
  reg [POINT_W-1:0] rrs_val_point;
  reg [TKN_ONES_W-1:0] rrs_val_prev_ones;
  reg rrs_val_prev_known;
  reg [DIFF_W-1:0] rrs_val_best_diff;
  reg [POINT_W-1:0] rrs_val_best_point;
  reg rrs_val_measured;
  reg [TKN_OFS_W-1:0] rrs_val_offset;

  // Settings of the step, fresh in the cycle a step starts
  wire rrs_step_start;
  wire [TKN_LEVELS-1:0] rrs_levels_reg;
  wire [TKN_LEVELS-1:0] rrs_levels_now;
  wire rrs_p4_now;
  wire [LVL_W-1:0] rrs_level_n;
  wire [NEED_W-1:0] rrs_need;

  // Room for a hard read, and the masks of each read kind
  reg [TKN_MASK_W-1:0] rrs_room;
  wire rrs_room_any;
  wire [TKN_CW_W-1:0] rrs_fail_low;
  wire [TKN_READS_W-1:0] rrs_fail_low_reads;
  wire [TKN_MASK_W-1:0] rrs_mask_plain;
  wire rrs_walk_room;
  wire rrs_valley_go;
  wire [SET_W-1:0] rrs_read_set;

  // One codeword's best read, for the valley base or a soft centre
  wire [TKN_CW_W-1:0] rrs_pending_low;
  wire [TKN_CW_W-1:0] rrs_centre_cw;
  wire [TKN_CW_W-1:0] rrs_pick_cw;
  wire rrs_pick_known;
  wire [SET_W-1:0] rrs_pick_code;
  wire [TKN_OFFSETS_W-1:0] rrs_pick_ofs;
  wire [TKN_ONES_W-1:0] rrs_pick_ones;

  // Read attempt end
  wire rrs_rd_complete;
  wire [TKN_MASK_W-1:0] rrs_rd_missing;
  wire [TKN_MASK_W-1:0] rrs_rd_relevant;
  wire [TKN_MASK_W-1:0] rrs_rd_repeat;
  wire rrs_rd_again;
  wire rrs_rd_over;

  // Outcome effects
  wire rrs_res_success;
  wire rrs_res_failing;
  wire rrs_best_take;

  // Levels and valley search
  wire [TKN_LEVELS-1:0] rrs_levels_above;
  wire [LVL_W-1:0] rrs_level_first;
  wire [LVL_W-1:0] rrs_level_next;
  wire rrs_val_point_base;
  wire rrs_val_point_last;
  wire rrs_val_done_now;
  reg [TKN_OFFSETS_W-1:0] rrs_probe_set;
  wire rrs_decide;

  integer cw_index;
  integer cw_slot;

  assign rrs_decide = (rrs_state == ST_DECIDE) && (ctx_fail != 8'd0);

  // Latch RR_SPLIT and PAGE_LEVELS as each step starts; the walk starts at entry 0
  assign rrs_step_start = rrs_decide &&
      ((rrs_step == STEP_TRACK) || (rrs_step == STEP_VALLEY) || (rrs_step == STEP_OVER) ||
       (rrs_step == STEP_SOFT_LOOKUP) || ((rrs_step == STEP_RETRY) && (rrs_retry_e == {SET_W{1'b0}})));
  assign rrs_levels_reg = reg_page_levels[ctx_ptype*8+:TKN_LEVELS];
  assign rrs_levels_now = rrs_step_start ? rrs_levels_reg : ctx_levels;
  assign rrs_p4_now = rrs_step_start ? (reg_rr_split[TKN_RRS_PROBES_LSB+:3] == 3'd4) : rrs_val_p4;

  // Hard re-reads valley search needs: P per level of the page type, and the final read
  assign rrs_level_n = level_count(rrs_levels_now);
  assign rrs_need = (rrs_p4_now ? {1'b0, rrs_level_n, 2'b00} : {2'b00, rrs_level_n, 1'b0}) + 1'b1;

  // Room per codeword: first read plus 16 hard re-reads
  always @(*) begin
    for (cw_index = 0; cw_index < TKN_CWS; cw_index = cw_index + 1) begin
      rrs_room[cw_index] = ctx_reads[cw_index*TKN_READS_W+:TKN_READS_W] <= HARD_LIMIT[TKN_READS_W-1:0];
    end
  end

  assign rrs_room_any = |(ctx_fail & rrs_room);
  assign rrs_fail_low = lowest_cw(ctx_fail);
  assign rrs_fail_low_reads = ctx_reads[rrs_fail_low*TKN_READS_W+:TKN_READS_W];
  assign rrs_mask_plain = ctx_fail & rrs_room;

  // Another retry read must leave the lowest failing codeword room for valley search
  assign rrs_walk_room = ({1'b0, rrs_fail_low_reads} + rrs_need) <= HARD_LIMIT;

  // Valley search needs the pilot's best read, page levels and room for all its reads
  assign rrs_valley_go = rrs_pick_known && (rrs_levels_now != {TKN_LEVELS{1'b0}}) &&
      (({1'b0, rrs_fail_low_reads} + rrs_need) <= (HARD_LIMIT + 1'b1));

  // Tried set of the read in flight; a tracking read at the default offsets joins the first read's set
  assign rrs_read_set = (rrs_rd_kind == KIND_FIRST) ? SET_DEFAULT :
      (rrs_rd_kind == KIND_TRACK) ? ((rrs_work == {TKN_OFFSETS_W{1'b0}}) ? SET_DEFAULT : rrs_trk_code) :
      rrs_retry_e;

  // Best read of the pilot at valley start, else of the codeword a soft sequence is prepared for;
  // a codeword without one takes the pilot's
  assign rrs_pending_low = lowest_cw(ctx_fail & ~rrs_got);
  assign rrs_centre_cw = rrs_best_known[rrs_pending_low] ? rrs_pending_low : rrs_pilot;
  assign rrs_pick_cw = (rrs_state == ST_DECIDE) ? rrs_fail_low : rrs_centre_cw;
  assign rrs_pick_known = rrs_best_known[rrs_pick_cw];
  assign rrs_pick_code = rrs_best_code[rrs_pick_cw*SET_W+:SET_W];
  assign rrs_pick_ofs = rrs_best_ofs[rrs_pick_cw*TKN_OFFSETS_W+:TKN_OFFSETS_W];
  assign rrs_pick_ones = rrs_best_ones[rrs_pick_cw*TKN_ONES_W+:TKN_ONES_W];

  // Levels of the page in increasing order
  assign rrs_levels_above = ctx_levels & ~((7'd2 << rrs_level) - 7'd1);
  assign rrs_level_first = lowest_level(ctx_levels);
  assign rrs_level_next = lowest_level(rrs_levels_above);

  // Offsets and code of the read in flight; the completion records use them too
  always @(*) begin
    rrs_probe_set = rrs_work;
    rrs_probe_set[rrs_level*TKN_OFS_W+:TKN_OFS_W] = rrs_val_offset;
  end

  always @(*) begin
    case (rrs_rd_kind)
      KIND_TRACK: begin
        ctx_cur_offsets = rrs_work;
        ctx_cur_code = {{(TKN_CODE_W - SET_W) {1'b0}}, rrs_trk_code};
      end
      KIND_RETRY: begin
        ctx_cur_offsets = rrs_alt;
        ctx_cur_code = {{(TKN_CODE_W - SET_W) {1'b0}}, rrs_retry_e};
      end
      KIND_PROBE: begin
        ctx_cur_offsets = rrs_probe_set;
        ctx_cur_code = TKN_CODE_LEARNED;
      end
      KIND_FINAL: begin
        ctx_cur_offsets = rrs_alt;
        ctx_cur_code = TKN_CODE_LEARNED;
      end
      default: begin
        ctx_cur_offsets = {TKN_OFFSETS_W{1'b0}};
        ctx_cur_code = TKN_CODE_DEFAULT;
      end
    endcase
  end

  assign ctx_first = (rrs_rd_kind == KIND_FIRST);
  assign ctx_req_valid = (rrs_state == ST_READ) && !rrs_rd_wait;
  assign ctx_req_mask = rrs_rd_mask;
  assign ctx_centre_code = {{(TKN_CODE_W - SET_W) {1'b0}}, rrs_centre_code};
  assign ctx_centre_offsets = rrs_work;

  // End of a read attempt: response in and every delivered codeword's outcome in.
  // A probe is never repeated.
  assign rrs_rd_complete = (rrs_state == ST_READ) && rrs_rd_wait && rrs_rsp_done && ((rrs_dlv_q & ~rrs_got) == 8'd0);
  assign rrs_rd_missing = rrs_rd_mask & ~rrs_dlv_q;
  assign rrs_rd_relevant = rrs_rd_missing & ctx_fail;
  assign rrs_rd_repeat = rrs_rd_relevant & rrs_room;
  assign rrs_rd_again = rrs_rd_complete && !rrs_rd_att && (rrs_rd_kind != KIND_PROBE) && (rrs_rd_repeat != 8'd0);
  assign rrs_rd_over = rrs_rd_complete && !rrs_rd_again;

  // Outcome of a codeword of the read in flight; probes and the final read are no tried sets
  assign rrs_res_success = (ctx_res_kind == TKN_RES_WRITTEN) || (ctx_res_kind == TKN_RES_ERASED);
  assign rrs_res_failing = ctx_res_valid && ctx_fail[ctx_res_cw] && !rrs_res_success;
  assign rrs_best_take = rrs_res_failing && (rrs_rd_kind != KIND_PROBE) && (rrs_rd_kind != KIND_FINAL) &&
      (!rrs_best_known[ctx_res_cw] ||
       (ctx_res_weight < rrs_best_w[ctx_res_cw*TKN_WEIGHT_W+:TKN_WEIGHT_W]));

  // Valley points: a level begins at point 0, the base point needs no read and
  // each probe point is applied after its read. One shared unit does the arithmetic.
  assign rrs_val_point_base = (rrs_val_point == (rrs_val_p4 ? 3'd2 : 3'd1));
  assign rrs_val_point_last = (rrs_val_point == (rrs_val_p4 ? 3'd4 : 3'd2));
  assign ctx_val_req = rrs_decide && ((rrs_step == STEP_LEVEL) || (rrs_step == STEP_APPLY) ||
      ((rrs_step == STEP_PROBE) && rrs_level_valid && rrs_val_point_base));
  assign ctx_val_begin = (rrs_step == STEP_LEVEL);
  assign ctx_val_p4 = rrs_val_p4;
  assign ctx_val_step = rrs_val_step;
  assign ctx_val_base = rrs_work[rrs_level*TKN_OFS_W+:TKN_OFS_W];
  assign ctx_val_point = rrs_val_point;
  assign ctx_val_prev_ones = rrs_val_prev_ones;
  assign ctx_val_prev_known = rrs_val_prev_known;
  assign ctx_val_best_diff = rrs_val_best_diff;
  assign ctx_val_best_point = rrs_val_best_point;
  assign ctx_val_measured = rrs_val_measured;
  assign ctx_val_cur_ones = (rrs_step == STEP_APPLY) ? rrs_probe_ones : rrs_base_ones;
  assign ctx_val_cur_known = (rrs_step != STEP_APPLY) || (rrs_probe_known && !rrs_rsp_fail_q);
  assign rrs_val_done_now = ctx_val_grant && (rrs_step == STEP_APPLY) && rrs_val_point_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_val_point      <= {POINT_W{1'b0}};
      rrs_val_prev_ones  <= {TKN_ONES_W{1'b0}};
      rrs_val_prev_known <= 1'b0;
      rrs_val_best_diff  <= {DIFF_W{1'b0}};
      rrs_val_best_point <= {POINT_W{1'b0}};
      rrs_val_measured   <= 1'b0;
      rrs_val_offset     <= {TKN_OFS_W{1'b0}};
    end else if (ctx_val_grant) begin
      rrs_val_point      <= val_next_point;
      rrs_val_prev_ones  <= ctx_val_cur_ones;
      rrs_val_prev_known <= ctx_val_cur_known;
      rrs_val_best_diff  <= val_next_best_diff;
      rrs_val_best_point <= val_next_best_point;
      rrs_val_measured   <= val_next_measured;
      rrs_val_offset     <= val_next_offset;
    end
  end

  // Lookups, table operations, soft sequences and failure completions
  assign ctx_lu_valid = (rrs_state == ST_LOOKUP) && !rrs_lu_sent;
  assign ctx_tbl_valid = (rrs_state == ST_TABLE) && !rrs_tbl_sent;
  assign ctx_tbl_trk = rrs_trk_made;
  assign ctx_tbl_set = (ctx_tbl_op == TBL_WRITE) ? rrs_alt : rrs_work;
  assign ctx_soft_join = (rrs_state == ST_SOFT) && !rrs_joined;
  assign ctx_soft_more = (rrs_state == ST_SOFT) && rrs_joined && ((ctx_fail & ~rrs_got) != 8'd0);
  assign ctx_soft_cw_valid = ctx_soft_more && rrs_prep;
  assign ctx_soft_cw = rrs_soft_cw_q;
  assign ctx_fin_valid = (rrs_state == ST_FINAL) && (ctx_fail != 8'd0);
  assign ctx_fin_cw = rrs_fail_low;

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_state        <= ST_IDLE;
      rrs_step         <= STEP_FIRST;
      ctx_busy         <= 1'b0;
      ctx_job          <= {TKN_JOB_W{1'b0}};
      ctx_die          <= {TKN_DIE_W{1'b0}};
      ctx_row          <= {TKN_ROW_W{1'b0}};
      ctx_ptype        <= {TKN_PTYPE_W{1'b0}};
      ctx_lut          <= {TKN_LUT_W{1'b0}};
      ctx_pairs        <= 2'd0;
      ctx_levels       <= {TKN_LEVELS{1'b0}};
      ctx_retry_max    <= 4'd0;
      ctx_fail         <= {TKN_MASK_W{1'b0}};
      ctx_reads        <= {(TKN_CWS * TKN_READS_W) {1'b0}};
      ctx_rfail        <= {TKN_MASK_W{1'b0}};
      ctx_crcmis       <= {TKN_MASK_W{1'b0}};
      ctx_last_bf      <= {TKN_MASK_W{1'b0}};
      ctx_last_iters   <= {(TKN_CWS * TKN_ITER_W) {1'b0}};
      ctx_tbl_op       <= TBL_EXPAND;
      ctx_tbl_code     <= {SET_W{1'b0}};
      rrs_rd_kind      <= KIND_FIRST;
      rrs_rd_att       <= 1'b0;
      rrs_rd_wait      <= 1'b0;
      rrs_rd_mask      <= {TKN_MASK_W{1'b0}};
      rrs_rsp_done     <= 1'b0;
      rrs_rsp_fail_q   <= 1'b0;
      rrs_dlv_q        <= {TKN_MASK_W{1'b0}};
      rrs_got          <= {TKN_MASK_W{1'b0}};
      rrs_lu_sent      <= 1'b0;
      rrs_tbl_sent     <= 1'b0;
      rrs_tbl_pur      <= PUR_TRACK;
      rrs_joined       <= 1'b0;
      rrs_trk_made     <= 1'b0;
      rrs_trk_code     <= SET_DEFAULT;
      rrs_retry_e      <= {SET_W{1'b0}};
      rrs_val_done     <= 1'b0;
      rrs_val_p4       <= 1'b0;
      rrs_val_step     <= {TKN_OFS_W{1'b0}};
      rrs_pilot        <= {TKN_CW_W{1'b0}};
      rrs_probe_known  <= 1'b0;
      rrs_level        <= {LVL_W{1'b0}};
      rrs_level_valid  <= 1'b0;
      rrs_centre_code  <= SET_DEFAULT;
      rrs_centre_fixed <= 1'b0;
      rrs_prep         <= 1'b0;
      rrs_soft_busy    <= 1'b0;
      rrs_soft_cw_q    <= {TKN_CW_W{1'b0}};
      rrs_best_known   <= {TKN_MASK_W{1'b0}};
      rrs_best_code    <= {(TKN_CWS * SET_W) {1'b0}};
    end else begin
      // Settings of a step that starts
      if (rrs_step_start) begin
        ctx_levels    <= rrs_levels_reg;
        ctx_retry_max <= reg_rr_split[TKN_RRS_RETRY_MAX_LSB+:4];
        rrs_val_p4    <= rrs_p4_now;
        rrs_val_step  <= reg_rr_split[TKN_RRS_STEP_LSB+:TKN_OFS_W];
      end

      // Outcomes of the read in flight
      if (ctx_res_valid) begin
        rrs_got[ctx_res_cw] <= 1'b1;
        if (ctx_fail[ctx_res_cw] && rrs_res_success) begin
          ctx_fail[ctx_res_cw] <= 1'b0;
        end
        if (rrs_res_failing) begin
          ctx_last_iters[ctx_res_cw*TKN_ITER_W+:TKN_ITER_W] <= ctx_res_iters;
          ctx_last_bf[ctx_res_cw] <= ctx_res_decoded;
          if (ctx_res_kind == TKN_RES_CRC_FAIL) begin
            ctx_crcmis[ctx_res_cw] <= 1'b1;
          end
        end
        if (rrs_best_take) begin
          rrs_best_known[ctx_res_cw] <= 1'b1;
          rrs_best_code[ctx_res_cw*SET_W+:SET_W] <= rrs_read_set;
        end
        if ((rrs_rd_kind == KIND_PROBE) && (ctx_res_cw == rrs_pilot)) begin
          rrs_probe_known <= 1'b1;
        end
      end

      // Response of the read in flight
      if (ctx_rsp_valid) begin
        rrs_rsp_done   <= 1'b1;
        rrs_rsp_fail_q <= ctx_rsp_fail;
        rrs_dlv_q      <= ctx_rsp_fail ? 8'd0 : (ctx_rsp_dlv & rrs_rd_mask);
      end

      // Soft sequences started and ended, failure completions taken
      if (ctx_soft_start) begin
        rrs_got[rrs_soft_cw_q] <= 1'b1;
        rrs_prep               <= 1'b0;
        rrs_soft_busy          <= 1'b1;
      end
      if (ctx_soft_joined) begin
        rrs_joined <= 1'b1;
      end
      if (ctx_soft_done) begin
        ctx_fail[ctx_soft_done_cw] <= 1'b0;
        rrs_soft_busy <= 1'b0;
      end
      if (ctx_fin_take) begin
        ctx_fail[rrs_fail_low] <= 1'b0;
      end

      case (rrs_state)
        ST_READ: begin
          // Request taken: count the read for every codeword of its mask
          if (!rrs_rd_wait && ctx_req_grant) begin
            rrs_rd_wait  <= 1'b1;
            rrs_rsp_done <= 1'b0;
            rrs_got      <= 8'd0;
            if (!rrs_rd_att) begin
              rrs_probe_known <= 1'b0;
            end
            for (cw_slot = 0; cw_slot < TKN_CWS; cw_slot = cw_slot + 1) begin
              if (rrs_rd_mask[cw_slot]) begin
                ctx_reads[cw_slot*TKN_READS_W+:TKN_READS_W] <=
                    ctx_reads[cw_slot*TKN_READS_W+:TKN_READS_W] + 1'b1;
              end
            end
          end

          // Attempt over: note the missing codewords, repeat once or move on
          if (rrs_rd_complete) begin
            ctx_rfail <= ctx_rfail | rrs_rd_missing;
          end
          if (rrs_rd_again) begin
            rrs_rd_att  <= 1'b1;
            rrs_rd_wait <= 1'b0;
            rrs_rd_mask <= rrs_rd_repeat;
          end
          if (rrs_rd_over) begin
            rrs_state <= ST_DECIDE;
            case (rrs_rd_kind)
              KIND_FIRST: rrs_step <= STEP_TRACK;
              KIND_TRACK: begin
                rrs_step    <= STEP_RETRY;
                rrs_retry_e <= {SET_W{1'b0}};
              end
              KIND_RETRY: begin
                if (rrs_rsp_fail_q) begin
                  rrs_step <= STEP_VALLEY;
                end else begin
                  rrs_step    <= STEP_RETRY;
                  rrs_retry_e <= rrs_retry_e + 1'b1;
                end
              end
              KIND_PROBE: begin
                // A pilot that succeeded ends the search with no result
                rrs_step <= ctx_fail[rrs_pilot] ? STEP_APPLY : STEP_OVER;
              end
              default: rrs_step <= STEP_OVER;
            endcase
          end
        end

        ST_DECIDE: begin
          if (ctx_fail == 8'd0) begin
            rrs_state <= ST_IDLE;
            ctx_busy  <= 1'b0;
          end else begin
            case (rrs_step)
              STEP_TRACK: begin
                if ((TKN_RLT != 0) && reg_rr_split[TKN_RRS_TRACK_EN]) begin
                  rrs_state   <= ST_LOOKUP;
                  rrs_lu_sent <= 1'b0;
                end else begin
                  rrs_step    <= STEP_RETRY;
                  rrs_retry_e <= {SET_W{1'b0}};
                end
              end
              STEP_RETRY: begin
                if (rrs_retry_e[SET_W-1] || !rrs_room_any || !rrs_walk_room) begin
                  rrs_step <= STEP_VALLEY;
                end else begin
                  rrs_state    <= ST_TABLE;
                  rrs_tbl_sent <= 1'b0;
                  rrs_tbl_pur  <= PUR_SCAN;
                  ctx_tbl_op   <= TBL_SCAN;
                  ctx_tbl_code <= rrs_retry_e;
                end
              end
              STEP_VALLEY: begin
                // The pilot is fixed here, whether or not the search runs
                rrs_pilot <= rrs_fail_low;
                if (rrs_valley_go) begin
                  rrs_step <= STEP_VALLEY_INIT;
                end else begin
                  rrs_step <= STEP_OVER;
                end
              end
              STEP_VALLEY_INIT: begin
                rrs_level       <= rrs_level_first;
                rrs_level_valid <= 1'b1;
                rrs_step        <= STEP_LEVEL;
              end
              STEP_LEVEL: begin
                if (ctx_val_grant) begin
                  rrs_step <= STEP_PROBE;
                end
              end
              STEP_APPLY: begin
                if (ctx_val_grant) begin
                  if (rrs_val_point_last) begin
                    rrs_level       <= rrs_level_next;
                    rrs_level_valid <= (rrs_levels_above != {TKN_LEVELS{1'b0}});
                    rrs_step        <= (rrs_levels_above != {TKN_LEVELS{1'b0}}) ? STEP_LEVEL : STEP_PROBE;
                  end else begin
                    rrs_step <= STEP_PROBE;
                  end
                end
              end
              STEP_PROBE: begin
                if (!rrs_level_valid) begin
                  rrs_state    <= ST_TABLE;
                  rrs_tbl_sent <= 1'b0;
                  rrs_tbl_pur  <= PUR_LEARN;
                  ctx_tbl_op   <= TBL_WRITE;
                end else if (!rrs_val_point_base) begin
                  rrs_state   <= ST_READ;
                  rrs_rd_kind <= KIND_PROBE;
                  rrs_rd_att  <= 1'b0;
                  rrs_rd_wait <= 1'b0;
                  rrs_rd_mask <= rrs_mask_plain;
                end
              end
              STEP_TRACK_READ, STEP_RETRY_READ, STEP_FINAL_READ: begin
                if (!rrs_room_any) begin
                  rrs_step <= (rrs_step == STEP_FINAL_READ) ? STEP_OVER : STEP_VALLEY;
                end else begin
                  rrs_state <= ST_READ;
                  rrs_rd_kind <= (rrs_step == STEP_TRACK_READ) ? KIND_TRACK :
                      (rrs_step == STEP_RETRY_READ) ? KIND_RETRY : KIND_FINAL;
                  rrs_rd_att <= 1'b0;
                  rrs_rd_wait <= 1'b0;
                  rrs_rd_mask <= rrs_mask_plain;
                end
              end
              STEP_OVER: begin
                if (TKN_SOFT == 0) begin
                  rrs_state <= ST_FINAL;
                end else begin
                  rrs_state        <= ST_SOFT;
                  rrs_joined       <= 1'b0;
                  rrs_got          <= 8'd0;
                  rrs_prep         <= 1'b0;
                  rrs_centre_fixed <= rrs_val_done;
                  if (rrs_val_done) begin
                    rrs_centre_code <= SET_LEARNED;
                  end
                end
              end
              STEP_SOFT_LOOKUP: begin
                if ((TKN_RLT != 0) && reg_rr_split[TKN_RRS_TRACK_EN]) begin
                  rrs_state   <= ST_LOOKUP;
                  rrs_lu_sent <= 1'b0;
                end else begin
                  rrs_centre_code <= SET_DEFAULT;
                  rrs_state       <= ST_SOFT;
                  rrs_joined      <= 1'b0;
                  rrs_got         <= 8'd0;
                  rrs_prep        <= 1'b0;
                end
              end
              default: begin
                rrs_state <= ST_FINAL;
              end
            endcase
          end
        end

        ST_LOOKUP: begin
          if (ctx_lu_grant) begin
            rrs_lu_sent <= 1'b1;
          end
          if (ctx_lu_done) begin
            if (ctx_lu_hit && (ctx_lu_code <= TKN_CODE_DEFAULT[TKN_RLT_CODE_W-1:0])) begin
              rrs_state    <= ST_TABLE;
              rrs_tbl_sent <= 1'b0;
              ctx_tbl_op   <= TBL_EXPAND;
              ctx_tbl_code <= ctx_lu_code[SET_W-1:0];
              if (rrs_step == STEP_SOFT_LOOKUP) begin
                rrs_tbl_pur     <= PUR_CENTRE;
                rrs_centre_code <= ctx_lu_code[SET_W-1:0];
              end else begin
                rrs_tbl_pur  <= PUR_TRACK;
                rrs_trk_code <= ctx_lu_code[SET_W-1:0];
              end
            end else if (rrs_step == STEP_SOFT_LOOKUP) begin
              rrs_centre_code <= SET_DEFAULT;
              rrs_state       <= ST_SOFT;
              rrs_joined      <= 1'b0;
              rrs_got         <= 8'd0;
              rrs_prep        <= 1'b0;
            end else begin
              rrs_state   <= ST_DECIDE;
              rrs_step    <= STEP_RETRY;
              rrs_retry_e <= {SET_W{1'b0}};
            end
          end
        end

        ST_TABLE: begin
          if (ctx_tbl_grant) begin
            rrs_tbl_sent <= 1'b1;
          end
          if (ctx_tbl_done) begin
            case (rrs_tbl_pur)
              PUR_TRACK: begin
                rrs_trk_made <= 1'b1;
                rrs_state    <= ST_DECIDE;
                rrs_step     <= STEP_TRACK_READ;
              end
              PUR_SCAN: begin
                rrs_state <= ST_DECIDE;
                if (tbl_found) begin
                  rrs_retry_e <= {1'b0, tbl_index};
                  rrs_step    <= STEP_RETRY_READ;
                end else begin
                  rrs_step <= STEP_VALLEY;
                end
              end
              PUR_CENTRE: begin
                rrs_state  <= ST_SOFT;
                rrs_joined <= 1'b0;
                rrs_got    <= 8'd0;
                rrs_prep   <= 1'b0;
              end
              default: begin
                rrs_val_done <= 1'b1;
                rrs_state    <= ST_DECIDE;
                rrs_step     <= STEP_FINAL_READ;
              end
            endcase
          end
        end

        ST_SOFT: begin
          // Copy the centre of the next codeword once the previous sequence has ended
          if (!rrs_prep && !rrs_soft_busy && ((ctx_fail & ~rrs_got) != 8'd0)) begin
            rrs_prep      <= 1'b1;
            rrs_soft_cw_q <= rrs_pending_low;
            if (!rrs_centre_fixed) begin
              rrs_centre_code <= rrs_pick_known ? rrs_pick_code : SET_DEFAULT;
            end
          end
          if (ctx_fail == 8'd0) begin
            rrs_state <= ST_IDLE;
            ctx_busy  <= 1'b0;
          end
        end

        ST_FINAL: begin
          if (ctx_fail == 8'd0) begin
            rrs_state <= ST_IDLE;
            ctx_busy  <= 1'b0;
          end
        end

        default: begin
        end
      endcase

      // Allocation: the page's first read is already on its way, or a soft job starts
      if (alloc_valid) begin
        ctx_busy         <= 1'b1;
        ctx_job          <= alloc_job;
        ctx_die          <= alloc_die;
        ctx_row          <= alloc_row;
        ctx_ptype        <= alloc_ptype;
        ctx_lut          <= alloc_lut;
        ctx_pairs        <= alloc_pairs;
        ctx_levels       <= reg_page_levels[alloc_ptype*8+:TKN_LEVELS];
        ctx_fail         <= alloc_mask;
        ctx_rfail        <= {TKN_MASK_W{1'b0}};
        ctx_crcmis       <= {TKN_MASK_W{1'b0}};
        ctx_last_bf      <= {TKN_MASK_W{1'b0}};
        ctx_last_iters   <= {(TKN_CWS * TKN_ITER_W) {1'b0}};
        rrs_centre_code  <= SET_DEFAULT;
        rrs_centre_fixed <= 1'b1;
        rrs_best_known   <= {TKN_MASK_W{1'b0}};
        rrs_trk_made     <= 1'b0;
        rrs_trk_code     <= SET_DEFAULT;
        rrs_val_done     <= 1'b0;
        rrs_joined       <= 1'b0;
        rrs_prep         <= 1'b0;
        rrs_soft_busy    <= 1'b0;
        rrs_got          <= {TKN_MASK_W{1'b0}};
        rrs_rsp_done     <= 1'b0;
        rrs_rd_att       <= 1'b0;
        rrs_rd_kind      <= KIND_FIRST;
        rrs_rd_mask      <= alloc_mask;
        for (cw_slot = 0; cw_slot < TKN_CWS; cw_slot = cw_slot + 1) begin
          ctx_reads[cw_slot*TKN_READS_W+:TKN_READS_W] <=
              (alloc_first && alloc_mask[cw_slot]) ? 5'd1 : 5'd0;
        end
        if (alloc_first) begin
          rrs_state   <= ST_READ;
          rrs_step    <= STEP_FIRST;
          rrs_rd_wait <= 1'b1;
        end else begin
          rrs_state   <= ST_DECIDE;
          rrs_step    <= STEP_SOFT_LOOKUP;
          rrs_rd_wait <= 1'b0;
        end
      end
    end
  end

  // Data: best read per codeword, the pilot's points and the working sets
  always @(posedge clk) begin
    if (rrs_best_take) begin
      rrs_best_w[ctx_res_cw*TKN_WEIGHT_W+:TKN_WEIGHT_W]     <= ctx_res_weight;
      rrs_best_ones[ctx_res_cw*TKN_ONES_W+:TKN_ONES_W]      <= ctx_res_ones;
      rrs_best_ofs[ctx_res_cw*TKN_OFFSETS_W+:TKN_OFFSETS_W] <= ctx_cur_offsets;
    end
    if (ctx_res_valid && (rrs_rd_kind == KIND_PROBE) && (ctx_res_cw == rrs_pilot)) begin
      rrs_probe_ones <= ctx_res_ones;
    end

    // Valley base: the pilot's best set and its ones count
    if (rrs_decide && (rrs_step == STEP_VALLEY) && rrs_valley_go) begin
      rrs_work      <= rrs_pick_ofs;
      rrs_base_ones <= rrs_pick_ones;
    end
    if (rrs_decide && (rrs_step == STEP_VALLEY_INIT)) begin
      rrs_alt <= rrs_work;
    end
    if (rrs_val_done_now) begin
      rrs_alt[rrs_level*TKN_OFS_W+:TKN_OFS_W] <= val_result;
    end

    // Soft centre: the valley set, or each codeword's own best set
    if (rrs_decide && (rrs_step == STEP_OVER) && (TKN_SOFT != 0) && rrs_val_done) begin
      rrs_work <= rrs_alt;
    end
    if ((rrs_state == ST_SOFT) && !rrs_prep && !rrs_soft_busy && !rrs_centre_fixed &&
        ((ctx_fail & ~rrs_got) != 8'd0)) begin
      rrs_work <= rrs_pick_known ? rrs_pick_ofs : {TKN_OFFSETS_W{1'b0}};
    end
    if (rrs_decide && (rrs_step == STEP_SOFT_LOOKUP) && !((TKN_RLT != 0) && reg_rr_split[TKN_RRS_TRACK_EN])) begin
      rrs_work <= {TKN_OFFSETS_W{1'b0}};
    end
    if ((rrs_state == ST_LOOKUP) && ctx_lu_done && (rrs_step == STEP_SOFT_LOOKUP) &&
        !(ctx_lu_hit && (ctx_lu_code <= TKN_CODE_DEFAULT[TKN_RLT_CODE_W-1:0]))) begin
      rrs_work <= {TKN_OFFSETS_W{1'b0}};
    end
    if ((rrs_state == ST_TABLE) && ctx_tbl_done) begin
      if ((rrs_tbl_pur == PUR_TRACK) || (rrs_tbl_pur == PUR_CENTRE)) begin
        rrs_work <= tbl_offsets;
      end
      if ((rrs_tbl_pur == PUR_SCAN) && tbl_found) begin
        rrs_alt <= tbl_offsets;
      end
    end
  end

endmodule
