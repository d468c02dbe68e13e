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
    alloc_levels,
    reg_rr_split,
    ctx_busy,
    ctx_job,
    ctx_die,
    ctx_row,
    ctx_ptype,
    ctx_lut,
    ctx_pairs,
    ctx_levels,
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
    ctx_last_dec,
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
    ctx_soft_cw_valid,
    ctx_soft_cw,
    ctx_soft_start,
    ctx_soft_done,
    ctx_soft_done_cw,
    ctx_fin_valid,
    ctx_fin_cw,
    ctx_fin_take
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
  localparam [2:0] PUR_TRACK = 3'd0;
  localparam [2:0] PUR_SCAN = 3'd1;
  localparam [2:0] PUR_BASE = 3'd2;
  localparam [2:0] PUR_CENTRE = 3'd3;
  localparam [2:0] PUR_LEARN = 3'd4;

  // Tried sets: retry entries 0 to 15, the tracking read and the first read
  localparam integer SET_W = 5;
  localparam [SET_W-1:0] SET_TRACK = 5'd16;
  localparam [SET_W-1:0] SET_FIRST = 5'd17;
  localparam [TKN_READS_W-1:0] HARD_READS_MAX = 5'd17;
  localparam integer LVL_W = 3;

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
  input wire [TKN_LEVELS-1:0] alloc_levels;
  input wire [31:0] reg_rr_split;

  output reg ctx_busy;
  output reg [TKN_JOB_W-1:0] ctx_job;
  output reg [TKN_DIE_W-1:0] ctx_die;
  output reg [TKN_ROW_W-1:0] ctx_row;
  output reg [TKN_PTYPE_W-1:0] ctx_ptype;
  output reg [TKN_LUT_W-1:0] ctx_lut;
  output reg [1:0] ctx_pairs;
  output reg [TKN_LEVELS-1:0] ctx_levels;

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
  output reg [TKN_CWS*2-1:0] ctx_last_dec;
  output reg [TKN_CWS*TKN_ITER_W-1:0] ctx_last_iters;
  output reg [TKN_CODE_W-1:0] ctx_centre_code;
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
  output wire ctx_soft_cw_valid;
  output wire [TKN_CW_W-1:0] ctx_soft_cw;
  input wire ctx_soft_start;
  input wire ctx_soft_done;
  input wire [TKN_CW_W-1:0] ctx_soft_done_cw;

  output wire ctx_fin_valid;
  output wire [TKN_CW_W-1:0] ctx_fin_cw;
  input wire ctx_fin_take;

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

  // Control state
  reg [2:0] st;
  reg [3:0] step;
  reg [2:0] rd_kind;
  reg rd_att;
  reg rd_wait;
  reg [TKN_MASK_W-1:0] rd_mask;
  reg rsp_done;
  reg rsp_fail_q;
  reg [TKN_MASK_W-1:0] dlv_q;
  reg [TKN_MASK_W-1:0] got;
  reg lu_sent;
  reg tbl_sent;
  reg [2:0] tbl_pur;
  reg joined;
  reg trk_made;
  reg [TKN_CODE_W-1:0] trk_code;
  reg [SET_W-1:0] retry_e;
  reg val_started;
  reg val_done;
  reg val_p4;
  reg [TKN_OFS_W-1:0] val_step;
  reg [TKN_CW_W-1:0] pilot;
  reg [TKN_CODE_W-1:0] base_code;
  reg base_known;
  reg probe_known;
  reg [LVL_W-1:0] level;
  reg level_valid;
  reg [TKN_MASK_W-1:0] best_known;
  reg [TKN_CWS*SET_W-1:0] best_set;

  // Working sets and per-codeword data, written before they are read
  reg [TKN_OFFSETS_W-1:0] work;
  reg [TKN_OFFSETS_W-1:0] alt;
  reg [TKN_CWS*TKN_WEIGHT_W-1:0] best_w;
  reg [TKN_CWS*TKN_ONES_W-1:0] best_ones;
  reg [TKN_ONES_W-1:0] base_ones;
  reg [TKN_ONES_W-1:0] probe_ones;

  // Room for a hard read, and the masks of each read kind
  reg [TKN_MASK_W-1:0] room;
  wire room_any;
  wire [TKN_CW_W-1:0] fail_low;
  wire [TKN_MASK_W-1:0] mask_plain;
  wire [SET_W-1:0] fail_low_set;
  wire [SET_W-1:0] read_set;

  // Read attempt end
  wire rd_complete;
  wire [TKN_MASK_W-1:0] rd_missing;
  wire [TKN_MASK_W-1:0] rd_relevant;
  wire [TKN_MASK_W-1:0] rd_repeat;
  wire rd_again;
  wire rd_over;

  // Outcome effects
  wire res_success;
  wire res_failing;
  wire best_take;

  // Levels and valley search
  wire [TKN_LEVELS-1:0] levels_above;
  wire [LVL_W-1:0] level_first;
  wire [LVL_W-1:0] level_next;
  wire val_begin;
  wire val_apply;
  wire [TKN_ONES_W-1:0] val_cur_ones;
  wire val_cur_known;
  wire val_point_base;
  wire val_point_last;
  wire [TKN_OFS_W-1:0] val_probe_offset;
  wire [TKN_OFS_W-1:0] val_result;
  wire [TKN_OFS_W-1:0] val_base;
  reg [TKN_OFFSETS_W-1:0] probe_set;
  wire probe_end;
  wire base_apply;

  integer cw_index;

  // Room per codeword: first read plus 16 hard re-reads
  always @(*) begin
    for (cw_index = 0; cw_index < TKN_CWS; cw_index = cw_index + 1) begin
      room[cw_index] = ctx_reads[cw_index*TKN_READS_W+:TKN_READS_W] < HARD_READS_MAX;
    end
  end

  assign room_any = |(ctx_fail & room);
  assign fail_low = lowest_cw(ctx_fail);
  // A completed codeword is never read again, so a pilot that succeeded in a
  // probe leaves the probe masks and its points count as not delivered
  assign mask_plain = ctx_fail & room;
  assign fail_low_set = best_set[fail_low*SET_W+:SET_W];

  // Tried set of the read in flight
  assign read_set = (rd_kind == KIND_FIRST) ? SET_FIRST :
      (rd_kind == KIND_TRACK) ? SET_TRACK : retry_e;

  // Levels of the page in increasing order
  assign levels_above = ctx_levels & ~((7'd2 << level) - 7'd1);
  assign level_first = lowest_level(ctx_levels);
  assign level_next = lowest_level(levels_above);

  // Offsets and code of the read in flight; the completion records use them too
  assign val_base = work[level*TKN_OFS_W+:TKN_OFS_W];

  always @(*) begin
    probe_set = work;
    probe_set[level*TKN_OFS_W+:TKN_OFS_W] = val_probe_offset;
  end

  always @(*) begin
    case (rd_kind)
      KIND_TRACK: begin
        ctx_cur_offsets = work;
        ctx_cur_code = trk_code;
      end
      KIND_RETRY: begin
        ctx_cur_offsets = alt;
        ctx_cur_code = {{(TKN_CODE_W - SET_W) {1'b0}}, retry_e};
      end
      KIND_PROBE: begin
        ctx_cur_offsets = probe_set;
        ctx_cur_code = TKN_CODE_LEARNED;
      end
      KIND_FINAL: begin
        ctx_cur_offsets = alt;
        ctx_cur_code = TKN_CODE_LEARNED;
      end
      default: begin
        ctx_cur_offsets = {TKN_OFFSETS_W{1'b0}};
        ctx_cur_code = TKN_CODE_DEFAULT;
      end
    endcase
  end

  assign ctx_first = (rd_kind == KIND_FIRST);
  assign ctx_req_valid = (st == ST_READ) && !rd_wait;
  assign ctx_req_mask = rd_mask;
  assign ctx_centre_offsets = work;

  // End of a read attempt: response in and every delivered codeword's outcome in
  assign rd_complete = (st == ST_READ) && rd_wait && rsp_done && ((dlv_q & ~got) == 8'd0);
  assign rd_missing = rd_mask & ~dlv_q;
  assign rd_relevant = rd_missing & ctx_fail;
  assign rd_repeat = rd_relevant & room;
  assign rd_again = rd_complete && !rd_att && (rd_repeat != 8'd0);
  assign rd_over = rd_complete && !rd_again;

  // Outcome of a codeword of the read in flight
  assign res_success = (ctx_res_kind == TKN_RES_WRITTEN) || (ctx_res_kind == TKN_RES_ERASED);
  assign res_failing = ctx_res_valid && ctx_fail[ctx_res_cw] && !res_success;
  assign best_take = res_failing && (rd_kind != KIND_PROBE) && (rd_kind != KIND_FINAL) &&
      (!best_known[ctx_res_cw] ||
       (ctx_res_weight < best_w[ctx_res_cw*TKN_WEIGHT_W+:TKN_WEIGHT_W]));

  // Valley points: the base point needs no read, each probe point ends with its read
  assign base_apply = (st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_PROBE) &&
      room_any && level_valid && val_point_base;
  assign probe_end = rd_over && (rd_kind == KIND_PROBE) && !rsp_fail_q;
  assign val_apply = base_apply || probe_end;
  assign val_cur_ones = base_apply ? base_ones : probe_ones;
  assign val_cur_known = base_apply ? base_known : probe_known;
  assign val_begin = ((st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_VALLEY_INIT)) ||
      (probe_end && val_point_last);

  tkn_rrs_valley u_valley (
      .clk             (clk),
      .rst_n           (rst_n),
      .val_begin       (val_begin),
      .val_apply       (val_apply),
      .val_p4          (val_p4),
      .val_step        (val_step),
      .val_base        (val_base),
      .val_cur_ones    (val_cur_ones),
      .val_cur_known   (val_cur_known),
      .val_point_base  (val_point_base),
      .val_point_last  (val_point_last),
      .val_probe_offset(val_probe_offset),
      .val_result      (val_result)
  );

  // Lookups, table operations, soft sequences and failure completions
  assign ctx_lu_valid = (st == ST_LOOKUP) && !lu_sent;
  assign ctx_tbl_valid = (st == ST_TABLE) && !tbl_sent;
  assign ctx_tbl_trk = trk_made;
  assign ctx_tbl_set = (ctx_tbl_op == TBL_WRITE) ? alt : work;
  assign ctx_soft_join = (st == ST_SOFT) && !joined;
  assign ctx_soft_cw_valid = (st == ST_SOFT) && joined && ((ctx_fail & ~got) != 8'd0);
  assign ctx_soft_cw = lowest_cw(ctx_fail & ~got);
  assign ctx_fin_valid = (st == ST_FINAL) && (ctx_fail != 8'd0);
  assign ctx_fin_cw = fail_low;

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st              <= ST_IDLE;
      step            <= STEP_FIRST;
      ctx_busy        <= 1'b0;
      ctx_job         <= {TKN_JOB_W{1'b0}};
      ctx_die         <= {TKN_DIE_W{1'b0}};
      ctx_row         <= {TKN_ROW_W{1'b0}};
      ctx_ptype       <= {TKN_PTYPE_W{1'b0}};
      ctx_lut         <= {TKN_LUT_W{1'b0}};
      ctx_pairs       <= 2'd0;
      ctx_levels      <= {TKN_LEVELS{1'b0}};
      ctx_fail        <= {TKN_MASK_W{1'b0}};
      ctx_reads       <= {(TKN_CWS * TKN_READS_W) {1'b0}};
      ctx_rfail       <= {TKN_MASK_W{1'b0}};
      ctx_crcmis      <= {TKN_MASK_W{1'b0}};
      ctx_last_dec    <= {(TKN_CWS * 2) {1'b0}};
      ctx_last_iters  <= {(TKN_CWS * TKN_ITER_W) {1'b0}};
      ctx_centre_code <= TKN_CODE_DEFAULT;
      ctx_tbl_op      <= TBL_EXPAND;
      ctx_tbl_code    <= {SET_W{1'b0}};
      rd_kind         <= KIND_FIRST;
      rd_att          <= 1'b0;
      rd_wait         <= 1'b0;
      rd_mask         <= {TKN_MASK_W{1'b0}};
      rsp_done        <= 1'b0;
      rsp_fail_q      <= 1'b0;
      dlv_q           <= {TKN_MASK_W{1'b0}};
      got             <= {TKN_MASK_W{1'b0}};
      lu_sent         <= 1'b0;
      tbl_sent        <= 1'b0;
      tbl_pur         <= PUR_TRACK;
      joined          <= 1'b0;
      trk_made        <= 1'b0;
      trk_code        <= TKN_CODE_DEFAULT;
      retry_e         <= {SET_W{1'b0}};
      val_started     <= 1'b0;
      val_done        <= 1'b0;
      val_p4          <= 1'b0;
      val_step        <= {TKN_OFS_W{1'b0}};
      pilot           <= {TKN_CW_W{1'b0}};
      base_code       <= TKN_CODE_DEFAULT;
      base_known      <= 1'b0;
      probe_known     <= 1'b0;
      level           <= {LVL_W{1'b0}};
      level_valid     <= 1'b0;
      best_known      <= {TKN_MASK_W{1'b0}};
      best_set        <= {(TKN_CWS * SET_W) {1'b0}};
    end else begin
      // Outcomes of the read in flight
      if (ctx_res_valid) begin
        got[ctx_res_cw] <= 1'b1;
        if (ctx_fail[ctx_res_cw] && res_success) begin
          ctx_fail[ctx_res_cw] <= 1'b0;
        end
        if (res_failing) begin
          ctx_last_iters[ctx_res_cw*TKN_ITER_W+:TKN_ITER_W] <= ctx_res_iters;
          ctx_last_dec[ctx_res_cw*2+:2] <= ctx_res_decoded ? TKN_DEC_BF : TKN_DEC_NONE;
          if (ctx_res_kind == TKN_RES_CRC_FAIL) begin
            ctx_crcmis[ctx_res_cw] <= 1'b1;
          end
        end
        if (best_take) begin
          best_known[ctx_res_cw] <= 1'b1;
          best_set[ctx_res_cw*SET_W+:SET_W] <= read_set;
        end
        if ((rd_kind == KIND_PROBE) && (ctx_res_cw == pilot)) begin
          probe_known <= 1'b1;
        end
      end

      // Response of the read in flight
      if (ctx_rsp_valid) begin
        rsp_done   <= 1'b1;
        rsp_fail_q <= ctx_rsp_fail;
        dlv_q      <= ctx_rsp_fail ? 8'd0 : (ctx_rsp_dlv & rd_mask);
      end

      // Soft sequences started and ended, failure completions taken
      if (ctx_soft_start) begin
        got[ctx_soft_cw] <= 1'b1;
      end
      if (ctx_soft_joined) begin
        joined <= 1'b1;
      end
      if (ctx_soft_done) begin
        ctx_fail[ctx_soft_done_cw] <= 1'b0;
      end
      if (ctx_fin_take) begin
        ctx_fail[fail_low] <= 1'b0;
      end

      case (st)
        ST_READ: begin
          // Request taken: count the read for every codeword of its mask
          if (!rd_wait && ctx_req_grant) begin
            rd_wait  <= 1'b1;
            rsp_done <= 1'b0;
            got      <= 8'd0;
            if (!rd_att) begin
              probe_known <= 1'b0;
            end
            for (cw_index = 0; cw_index < TKN_CWS; cw_index = cw_index + 1) begin
              if (rd_mask[cw_index]) begin
                ctx_reads[cw_index*TKN_READS_W+:TKN_READS_W] <=
                    ctx_reads[cw_index*TKN_READS_W+:TKN_READS_W] + 1'b1;
              end
            end
          end

          // Attempt over: note the missing codewords, repeat once or move on
          if (rd_complete) begin
            ctx_rfail <= ctx_rfail | rd_missing;
          end
          if (rd_again) begin
            rd_att  <= 1'b1;
            rd_wait <= 1'b0;
            rd_mask <= rd_repeat;
          end
          if (rd_over) begin
            st <= ST_DECIDE;
            case (rd_kind)
              KIND_FIRST: step <= STEP_TRACK;
              KIND_TRACK: begin
                step    <= STEP_RETRY;
                retry_e <= {SET_W{1'b0}};
              end
              KIND_RETRY: begin
                if (rsp_fail_q) begin
                  step <= STEP_VALLEY;
                end else begin
                  step    <= STEP_RETRY;
                  retry_e <= retry_e + 1'b1;
                end
              end
              KIND_PROBE: begin
                if (rsp_fail_q) begin
                  step <= STEP_OVER;
                end else begin
                  step <= STEP_PROBE;
                  if (val_point_last) begin
                    level       <= level_next;
                    level_valid <= (levels_above != {TKN_LEVELS{1'b0}});
                  end
                end
              end
              default: step <= STEP_OVER;
            endcase
          end
        end

        ST_DECIDE: begin
          if (ctx_fail == 8'd0) begin
            st       <= ST_IDLE;
            ctx_busy <= 1'b0;
          end else begin
            case (step)
              STEP_TRACK: begin
                if ((TKN_RLT != 0) && reg_rr_split[TKN_RRS_TRACK_EN]) begin
                  st      <= ST_LOOKUP;
                  lu_sent <= 1'b0;
                end else begin
                  step    <= STEP_RETRY;
                  retry_e <= {SET_W{1'b0}};
                end
              end
              STEP_RETRY: begin
                if (!room_any) begin
                  step <= STEP_OVER;
                end else if (retry_e[SET_W-1]) begin
                  step <= STEP_VALLEY;
                end else begin
                  st           <= ST_TABLE;
                  tbl_sent     <= 1'b0;
                  tbl_pur      <= PUR_SCAN;
                  ctx_tbl_op   <= TBL_SCAN;
                  ctx_tbl_code <= retry_e;
                end
              end
              STEP_VALLEY: begin
                if (!room_any) begin
                  step <= STEP_OVER;
                end else begin
                  pilot       <= fail_low;
                  base_known  <= best_known[fail_low];
                  val_p4      <= (reg_rr_split[TKN_RRS_PROBES_LSB+:3] == 3'd4);
                  val_step    <= reg_rr_split[TKN_RRS_STEP_LSB+:TKN_OFS_W];
                  val_started <= 1'b1;
                  if (fail_low_set == SET_TRACK) begin
                    base_code <= trk_code;
                    step      <= STEP_VALLEY_INIT;
                  end else if (fail_low_set == SET_FIRST) begin
                    base_code <= TKN_CODE_DEFAULT;
                    step      <= STEP_VALLEY_INIT;
                  end else begin
                    base_code    <= {{(TKN_CODE_W - SET_W) {1'b0}}, fail_low_set};
                    st           <= ST_TABLE;
                    tbl_sent     <= 1'b0;
                    tbl_pur      <= PUR_BASE;
                    ctx_tbl_op   <= TBL_EXPAND;
                    ctx_tbl_code <= fail_low_set;
                  end
                end
              end
              STEP_VALLEY_INIT: begin
                level       <= level_first;
                level_valid <= (ctx_levels != {TKN_LEVELS{1'b0}});
                step        <= STEP_PROBE;
              end
              STEP_PROBE: begin
                if (!room_any) begin
                  step <= STEP_OVER;
                end else if (!level_valid) begin
                  st         <= ST_TABLE;
                  tbl_sent   <= 1'b0;
                  tbl_pur    <= PUR_LEARN;
                  ctx_tbl_op <= TBL_WRITE;
                end else if (!val_point_base) begin
                  st      <= ST_READ;
                  rd_kind <= KIND_PROBE;
                  rd_att  <= 1'b0;
                  rd_wait <= 1'b0;
                  rd_mask <= mask_plain;
                end
              end
              STEP_TRACK_READ, STEP_RETRY_READ, STEP_FINAL_READ: begin
                if (!room_any) begin
                  step <= STEP_OVER;
                end else begin
                  st      <= ST_READ;
                  rd_kind <= (step == STEP_TRACK_READ) ? KIND_TRACK :
                      (step == STEP_RETRY_READ) ? KIND_RETRY : KIND_FINAL;
                  rd_att  <= 1'b0;
                  rd_wait <= 1'b0;
                  rd_mask <= mask_plain;
                end
              end
              STEP_OVER: begin
                if (TKN_SOFT == 0) begin
                  st <= ST_FINAL;
                end else if (val_done) begin
                  ctx_centre_code <= TKN_CODE_LEARNED;
                  st              <= ST_SOFT;
                  joined          <= 1'b0;
                  got             <= 8'd0;
                end else if (val_started) begin
                  ctx_centre_code <= base_code;
                  st              <= ST_SOFT;
                  joined          <= 1'b0;
                  got             <= 8'd0;
                end else if (fail_low_set == SET_TRACK) begin
                  ctx_centre_code <= trk_code;
                  st              <= ST_SOFT;
                  joined          <= 1'b0;
                  got             <= 8'd0;
                end else if (fail_low_set == SET_FIRST) begin
                  ctx_centre_code <= TKN_CODE_DEFAULT;
                  st              <= ST_SOFT;
                  joined          <= 1'b0;
                  got             <= 8'd0;
                end else begin
                  ctx_centre_code <= {{(TKN_CODE_W - SET_W) {1'b0}}, fail_low_set};
                  st              <= ST_TABLE;
                  tbl_sent        <= 1'b0;
                  tbl_pur         <= PUR_CENTRE;
                  ctx_tbl_op      <= TBL_EXPAND;
                  ctx_tbl_code    <= fail_low_set;
                end
              end
              STEP_SOFT_LOOKUP: begin
                if (TKN_RLT != 0) begin
                  st      <= ST_LOOKUP;
                  lu_sent <= 1'b0;
                end else begin
                  ctx_centre_code <= TKN_CODE_DEFAULT;
                  st              <= ST_SOFT;
                  joined          <= 1'b0;
                  got             <= 8'd0;
                end
              end
              default: begin
                st <= ST_FINAL;
              end
            endcase
          end
        end

        ST_LOOKUP: begin
          if (ctx_lu_grant) begin
            lu_sent <= 1'b1;
          end
          if (ctx_lu_done) begin
            if (ctx_lu_hit && (ctx_lu_code <= TKN_CODE_DEFAULT[TKN_RLT_CODE_W-1:0])) begin
              st           <= ST_TABLE;
              tbl_sent     <= 1'b0;
              ctx_tbl_op   <= TBL_EXPAND;
              ctx_tbl_code <= ctx_lu_code[SET_W-1:0];
              if (step == STEP_SOFT_LOOKUP) begin
                tbl_pur         <= PUR_CENTRE;
                ctx_centre_code <= {{(TKN_CODE_W - TKN_RLT_CODE_W) {1'b0}}, ctx_lu_code};
              end else begin
                tbl_pur  <= PUR_TRACK;
                trk_code <= {{(TKN_CODE_W - TKN_RLT_CODE_W) {1'b0}}, ctx_lu_code};
              end
            end else if (step == STEP_SOFT_LOOKUP) begin
              ctx_centre_code <= TKN_CODE_DEFAULT;
              st              <= ST_SOFT;
              joined          <= 1'b0;
              got             <= 8'd0;
            end else begin
              st      <= ST_DECIDE;
              step    <= STEP_RETRY;
              retry_e <= {SET_W{1'b0}};
            end
          end
        end

        ST_TABLE: begin
          if (ctx_tbl_grant) begin
            tbl_sent <= 1'b1;
          end
          if (ctx_tbl_done) begin
            case (tbl_pur)
              PUR_TRACK: begin
                trk_made <= 1'b1;
                st       <= ST_DECIDE;
                step     <= STEP_TRACK_READ;
              end
              PUR_SCAN: begin
                st <= ST_DECIDE;
                if (tbl_found) begin
                  retry_e <= {1'b0, tbl_index};
                  step    <= STEP_RETRY_READ;
                end else begin
                  step <= STEP_VALLEY;
                end
              end
              PUR_BASE: begin
                st   <= ST_DECIDE;
                step <= STEP_VALLEY_INIT;
              end
              PUR_CENTRE: begin
                st     <= ST_SOFT;
                joined <= 1'b0;
                got    <= 8'd0;
              end
              default: begin
                val_done <= 1'b1;
                st       <= ST_DECIDE;
                step     <= STEP_FINAL_READ;
              end
            endcase
          end
        end

        ST_SOFT, ST_FINAL: begin
          if (ctx_fail == 8'd0) begin
            st       <= ST_IDLE;
            ctx_busy <= 1'b0;
          end
        end

        default: begin
        end
      endcase

      // Allocation: the page's first read is already on its way, or a soft job starts
      if (alloc_valid) begin
        ctx_busy        <= 1'b1;
        ctx_job         <= alloc_job;
        ctx_die         <= alloc_die;
        ctx_row         <= alloc_row;
        ctx_ptype       <= alloc_ptype;
        ctx_lut         <= alloc_lut;
        ctx_pairs       <= alloc_pairs;
        ctx_levels      <= alloc_levels;
        ctx_fail        <= alloc_mask;
        ctx_rfail       <= {TKN_MASK_W{1'b0}};
        ctx_crcmis      <= {TKN_MASK_W{1'b0}};
        ctx_last_dec    <= {(TKN_CWS * 2) {1'b0}};
        ctx_last_iters  <= {(TKN_CWS * TKN_ITER_W) {1'b0}};
        ctx_centre_code <= TKN_CODE_DEFAULT;
        best_known      <= {TKN_MASK_W{1'b0}};
        trk_made        <= 1'b0;
        trk_code        <= TKN_CODE_DEFAULT;
        val_started     <= 1'b0;
        val_done        <= 1'b0;
        joined          <= 1'b0;
        got             <= {TKN_MASK_W{1'b0}};
        rsp_done        <= 1'b0;
        rd_att          <= 1'b0;
        rd_kind         <= KIND_FIRST;
        rd_mask         <= alloc_mask;
        for (cw_index = 0; cw_index < TKN_CWS; cw_index = cw_index + 1) begin
          ctx_reads[cw_index*TKN_READS_W+:TKN_READS_W] <=
              (alloc_first && alloc_mask[cw_index]) ? 5'd1 : 5'd0;
        end
        if (alloc_first) begin
          st      <= ST_READ;
          step    <= STEP_FIRST;
          rd_wait <= 1'b1;
        end else begin
          st      <= ST_DECIDE;
          step    <= STEP_SOFT_LOOKUP;
          rd_wait <= 1'b0;
        end
      end
    end
  end

  // Data: best read per codeword, the pilot's points and the working sets
  always @(posedge clk) begin
    if (best_take) begin
      best_w[ctx_res_cw*TKN_WEIGHT_W+:TKN_WEIGHT_W] <= ctx_res_weight;
      best_ones[ctx_res_cw*TKN_ONES_W+:TKN_ONES_W] <= ctx_res_ones;
    end
    if (ctx_res_valid && (rd_kind == KIND_PROBE) && (ctx_res_cw == pilot)) begin
      probe_ones <= ctx_res_ones;
    end
    if ((st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_VALLEY) && room_any) begin
      base_ones <= best_ones[fail_low*TKN_ONES_W+:TKN_ONES_W];
      if (fail_low_set == SET_FIRST) begin
        work <= {TKN_OFFSETS_W{1'b0}};
      end
    end
    if ((st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_VALLEY_INIT)) begin
      alt <= work;
    end
    if (probe_end && val_point_last) begin
      alt[level*TKN_OFS_W+:TKN_OFS_W] <= val_result;
    end
    if ((st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_OVER) && (TKN_SOFT != 0)) begin
      if (val_done) begin
        work <= alt;
      end else if (!val_started && (fail_low_set == SET_FIRST)) begin
        work <= {TKN_OFFSETS_W{1'b0}};
      end
    end
    if ((st == ST_DECIDE) && (ctx_fail != 8'd0) && (step == STEP_SOFT_LOOKUP) && (TKN_RLT == 0)) begin
      work <= {TKN_OFFSETS_W{1'b0}};
    end
    if ((st == ST_LOOKUP) && ctx_lu_done && (step == STEP_SOFT_LOOKUP) &&
        !(ctx_lu_hit && (ctx_lu_code <= TKN_CODE_DEFAULT[TKN_RLT_CODE_W-1:0]))) begin
      work <= {TKN_OFFSETS_W{1'b0}};
    end
    if ((st == ST_TABLE) && ctx_tbl_done) begin
      if ((tbl_pur == PUR_TRACK) || (tbl_pur == PUR_BASE) || (tbl_pur == PUR_CENTRE)) begin
        work <= tbl_offsets;
      end
      if ((tbl_pur == PUR_SCAN) && tbl_found) begin
        alt <= tbl_offsets;
      end
    end
  end

endmodule
