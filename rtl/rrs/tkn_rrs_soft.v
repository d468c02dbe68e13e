// Soft read sequence of one codeword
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
    ing_sfb_start,
    ing_sfb_end,
    ing_rrs_soft_busy,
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
    soft_lad_done_fail,
    soft_lad_done_levels
);

  `include "tkn_defs.vh"

  // Recovery contexts, set by tkn_rrs
  parameter integer CONTEXTS = TKN_RCTX;

  localparam integer CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_GRANT = 4'd1;
  localparam [STATE_W-1:0] ST_ISSUE = 4'd2;
  localparam [STATE_W-1:0] ST_REQ = 4'd3;
  localparam [STATE_W-1:0] ST_RSP = 4'd4;
  localparam [STATE_W-1:0] ST_CONV = 4'd5;
  localparam [STATE_W-1:0] ST_RESULT = 4'd6;
  localparam [STATE_W-1:0] ST_DONE = 4'd7;
  localparam [STATE_W-1:0] ST_SETTLE = 4'd8;

  // Quiet cycles once ingest holds no soft beat. Ingest's busy flag covers
  // every beat from the skid buffer to the end of its read, but the builder
  // writes the last merged column up to 4 cycles after that end, so the set
  // waits 4 more cycles before it is freed or converted.
  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_LAST = 2'd3;

  localparam integer INDEX_W = 3;
  localparam integer SUM_W = TKN_OFS_W + 2;
  localparam integer TOTAL_W = TKN_READS_W + 1;
  localparam integer DELTAS_W = 3 * TKN_OFS_W;
  localparam integer SOFT_MAX_VALUE = TKN_SOFT_READS_MAX;
  localparam integer READS_MAX_VALUE = TKN_READS_MAX;
  localparam [INDEX_W-1:0] SOFT_MAX = SOFT_MAX_VALUE[INDEX_W-1:0];
  localparam [TOTAL_W-1:0] READS_MAX = READS_MAX_VALUE[TOTAL_W-1:0];
  localparam signed [SUM_W-1:0] OFS_MIN = -(1 << (TKN_OFS_W - 1));
  localparam signed [SUM_W-1:0] OFS_MAX = (1 << (TKN_OFS_W - 1)) - 1;

  input wire clk;
  input wire rst_n;

  input wire lad_soft_valid;
  output wire soft_lad_ready;
  input wire [CTX_W-1:0] lad_soft_ctx;
  input wire [TKN_JOB_W-1:0] lad_soft_job;
  input wire [TKN_CW_W-1:0] lad_soft_cw;
  input wire [TKN_DIE_W-1:0] lad_soft_die;
  input wire [TKN_ROW_W-1:0] lad_soft_row;
  input wire [TKN_PTYPE_W-1:0] lad_soft_ptype;
  input wire [TKN_CODE_W-1:0] lad_soft_code;
  input wire [TKN_OFFSETS_W-1:0] lad_soft_offsets;
  input wire [1:0] lad_soft_pairs;
  input wire [TKN_LUT_W-1:0] lad_soft_lut;
  input wire [TKN_READS_W-1:0] lad_soft_reads;

  output reg soft_req_valid;
  input wire soft_req_ready;
  output wire [TKN_DIE_W-1:0] soft_req_die;
  output wire [TKN_ROW_W-1:0] soft_req_row;
  output wire [TKN_PTYPE_W-1:0] soft_req_ptype;
  output wire [TKN_MASK_W-1:0] soft_req_mask;
  output reg [TKN_OFFSETS_W-1:0] soft_req_offsets;
  output reg [TKN_PAIR_W-1:0] soft_req_pair;
  output wire [TKN_JOB_W-1:0] soft_req_job;
  input wire soft_rsp_valid;
  input wire soft_rsp_fail;
  input wire soft_rsp_dlv;

  output wire rrs_cbm_sws_valid;
  input wire cbm_rrs_sws_ready;
  output wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  output wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  output wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  output reg rrs_cbm_sws_release;

  output wire rrs_sfb_conv_valid;
  input wire sfb_rrs_conv_ready;
  output wire [TKN_LUT_W-1:0] rrs_sfb_conv_lut;

  input wire soft_res_valid;
  input wire [TKN_RES_W-1:0] soft_res_kind;
  input wire [TKN_ITER_W-1:0] soft_res_iters;
  input wire soft_res_bus_err;

  input wire sfb_rrs_rb_valid;
  input wire [TKN_CORR_W-1:0] sfb_rrs_rb_corr;
  input wire sfb_rrs_rb_missing;

  input wire ing_sfb_start;
  input wire ing_sfb_end;
  input wire ing_rrs_soft_busy;

  input wire [31:0] reg_soft_delta;
  input wire [31:0] reg_page_levels;

  output reg soft_lad_done_valid;
  output wire [CTX_W-1:0] soft_lad_done_ctx;
  output wire [TKN_CW_W-1:0] soft_lad_done_cw;
  output reg [TKN_SOFT_RES_W-1:0] soft_lad_done_kind;
  output reg [TKN_ITER_W-1:0] soft_lad_done_iters;
  output reg [TKN_CORR_W-1:0] soft_lad_done_corr;
  output reg soft_lad_done_missing;
  output reg soft_lad_done_bus_err;
  output wire [TKN_READS_W-1:0] soft_lad_done_reads;
  output reg soft_lad_done_fail;
  output wire [TKN_LEVELS-1:0] soft_lad_done_levels;

  reg [STATE_W-1:0] rrs_soft_state;

  // Sequence parameters, held for the whole sequence
  reg [CTX_W-1:0] rrs_soft_ctx;
  reg [TKN_JOB_W-1:0] rrs_soft_job;
  reg [TKN_CW_W-1:0] rrs_soft_cw;
  reg [TKN_DIE_W-1:0] rrs_soft_die;
  reg [TKN_ROW_W-1:0] rrs_soft_row;
  reg [TKN_PTYPE_W-1:0] rrs_soft_ptype;
  reg [TKN_CODE_W-1:0] rrs_soft_code;
  reg [TKN_OFFSETS_W-1:0] rrs_soft_centre;
  reg [DELTAS_W-1:0] rrs_soft_deltas;
  reg [TKN_LEVELS-1:0] rrs_soft_levels;
  reg [INDEX_W-1:0] rrs_soft_planned;
  reg [TKN_LUT_W-1:0] rrs_soft_lut;
  reg [TKN_READS_W-1:0] rrs_soft_prior_reads;

  // Progress
  reg [INDEX_W-1:0] rrs_soft_index;
  reg [INDEX_W-1:0] rrs_soft_reads;
  reg rrs_soft_rb_seen;
  reg rrs_soft_res_written;

  // Ingest side of the soft reads
  reg rrs_soft_ing_open;
  reg [SETTLE_W-1:0] rrs_soft_settle;
  reg rrs_soft_settle_release;
  wire rrs_soft_ing_busy;

  // Next read
  wire [TOTAL_W-1:0] rrs_soft_total;
  wire rrs_soft_cap_ok;
  wire rrs_soft_more;
  wire rrs_soft_centre_next;
  wire [TKN_PAIR_W-1:0] rrs_soft_pair_next;
  wire rrs_soft_minus_next;
  wire [TKN_OFS_W-1:0] rrs_soft_delta_next;
  reg [TKN_OFFSETS_W-1:0] rrs_soft_offsets_next;
  reg signed [SUM_W-1:0] rrs_soft_sum;

  wire rrs_start;
  wire rrs_rsp_good;
  wire rrs_res_written;

  integer level;

  assign rrs_start = lad_soft_valid && soft_lad_ready;
  assign soft_lad_ready = (rrs_soft_state == ST_IDLE);

  // Check the caps before every read
  assign rrs_soft_total = {1'b0, rrs_soft_prior_reads} +
      {{(TOTAL_W - INDEX_W) {1'b0}}, rrs_soft_reads};
  assign rrs_soft_cap_ok = (rrs_soft_reads < SOFT_MAX) && (rrs_soft_total < READS_MAX);
  assign rrs_soft_more = (rrs_soft_index < rrs_soft_planned);

  // Select the pair and direction of read index 1, 2, ...: C - D1, C + D1, C - D2 and so on
  assign rrs_soft_centre_next = (rrs_soft_index == {INDEX_W{1'b0}});
  assign rrs_soft_pair_next = rrs_soft_index[2:1] + {1'b0, rrs_soft_index[0]};
  assign rrs_soft_minus_next = rrs_soft_index[0];
  assign rrs_soft_delta_next = (rrs_soft_pair_next == 2'd3) ?
      rrs_soft_deltas[3*TKN_OFS_W-1:2*TKN_OFS_W] :
      (rrs_soft_pair_next == 2'd2) ? rrs_soft_deltas[2*TKN_OFS_W-1:TKN_OFS_W] :
      rrs_soft_deltas[TKN_OFS_W-1:0];

  // Expand the offsets of the used levels, saturated to the signed offset range
  always @(*) begin
    rrs_soft_offsets_next = {TKN_OFFSETS_W{1'b0}};
    rrs_soft_sum = {SUM_W{1'b0}};
    for (level = 0; level < TKN_LEVELS; level = level + 1) begin
      if (rrs_soft_centre_next) begin
        rrs_soft_sum = {
          {(SUM_W - TKN_OFS_W) {rrs_soft_centre[level*TKN_OFS_W+TKN_OFS_W-1]}},
          rrs_soft_centre[level*TKN_OFS_W+:TKN_OFS_W]
        };
      end else if (rrs_soft_minus_next) begin
        rrs_soft_sum = {{(SUM_W - TKN_OFS_W) {rrs_soft_centre[level*TKN_OFS_W+TKN_OFS_W-1]}},
                    rrs_soft_centre[level*TKN_OFS_W+:TKN_OFS_W]} -
            {{(SUM_W - TKN_OFS_W) {1'b0}}, rrs_soft_delta_next};
      end else begin
        rrs_soft_sum = {{(SUM_W - TKN_OFS_W) {rrs_soft_centre[level*TKN_OFS_W+TKN_OFS_W-1]}},
                    rrs_soft_centre[level*TKN_OFS_W+:TKN_OFS_W]} +
            {{(SUM_W - TKN_OFS_W) {1'b0}}, rrs_soft_delta_next};
      end
      if (rrs_soft_sum < OFS_MIN) begin
        rrs_soft_sum = OFS_MIN;
      end else if (rrs_soft_sum > OFS_MAX) begin
        rrs_soft_sum = OFS_MAX;
      end
      if (rrs_soft_levels[level]) begin
        rrs_soft_offsets_next[level*TKN_OFS_W+:TKN_OFS_W] = rrs_soft_sum[TKN_OFS_W-1:0];
      end
    end
  end

  assign rrs_rsp_good = !soft_rsp_fail && soft_rsp_dlv;
  assign rrs_soft_ing_busy = rrs_soft_ing_open || ing_sfb_start || ing_sfb_end ||
      ing_rrs_soft_busy;

  // Follow the soft read that ingest is forwarding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_soft_ing_open <= 1'b0;
    end else if (ing_sfb_start) begin
      rrs_soft_ing_open <= 1'b1;
    end else if (ing_sfb_end) begin
      rrs_soft_ing_open <= 1'b0;
    end
  end

  assign rrs_res_written = (soft_res_kind == TKN_RES_WRITTEN);

  // Sequence control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_soft_state        <= ST_IDLE;
      rrs_soft_ctx          <= {CTX_W{1'b0}};
      rrs_soft_job          <= {TKN_JOB_W{1'b0}};
      rrs_soft_cw           <= {TKN_CW_W{1'b0}};
      rrs_soft_die          <= {TKN_DIE_W{1'b0}};
      rrs_soft_row          <= {TKN_ROW_W{1'b0}};
      rrs_soft_ptype        <= {TKN_PTYPE_W{1'b0}};
      rrs_soft_code         <= {TKN_CODE_W{1'b0}};
      rrs_soft_centre       <= {TKN_OFFSETS_W{1'b0}};
      rrs_soft_deltas       <= {DELTAS_W{1'b0}};
      rrs_soft_levels       <= {TKN_LEVELS{1'b0}};
      rrs_soft_planned      <= {INDEX_W{1'b0}};
      rrs_soft_lut          <= {TKN_LUT_W{1'b0}};
      rrs_soft_prior_reads  <= {TKN_READS_W{1'b0}};
      rrs_soft_index        <= {INDEX_W{1'b0}};
      rrs_soft_reads        <= {INDEX_W{1'b0}};
      rrs_soft_rb_seen      <= 1'b0;
      rrs_soft_res_written  <= 1'b0;
      rrs_soft_settle       <= {SETTLE_W{1'b0}};
      rrs_soft_settle_release <= 1'b0;
      soft_req_valid        <= 1'b0;
      soft_req_offsets      <= {TKN_OFFSETS_W{1'b0}};
      soft_req_pair         <= {TKN_PAIR_W{1'b0}};
      rrs_cbm_sws_release   <= 1'b0;
      soft_lad_done_valid   <= 1'b0;
      soft_lad_done_kind    <= TKN_SOFT_NO_DECODE;
      soft_lad_done_iters   <= {TKN_ITER_W{1'b0}};
      soft_lad_done_corr    <= {TKN_CORR_W{1'b0}};
      soft_lad_done_missing <= 1'b0;
      soft_lad_done_bus_err <= 1'b0;
      soft_lad_done_fail    <= 1'b0;
    end else begin
      rrs_cbm_sws_release <= 1'b0;
      soft_lad_done_valid <= 1'b0;

      // Collect the read-back result whenever it comes after the conversion
      if (sfb_rrs_rb_valid && (rrs_soft_state == ST_RESULT)) begin
        rrs_soft_rb_seen      <= 1'b1;
        soft_lad_done_corr    <= sfb_rrs_rb_missing ? {TKN_CORR_W{1'b0}} : sfb_rrs_rb_corr;
        soft_lad_done_missing <= sfb_rrs_rb_missing;
      end

      case (rrs_soft_state)
        ST_IDLE: begin
          if (rrs_start) begin
            rrs_soft_ctx <= lad_soft_ctx;
            rrs_soft_job <= lad_soft_job;
            rrs_soft_cw <= lad_soft_cw;
            rrs_soft_die <= lad_soft_die;
            rrs_soft_row <= lad_soft_row;
            rrs_soft_ptype <= lad_soft_ptype;
            rrs_soft_code <= lad_soft_code;
            rrs_soft_centre <= lad_soft_offsets;
            rrs_soft_deltas <= reg_soft_delta[DELTAS_W-1:0];
            rrs_soft_levels <= reg_page_levels[lad_soft_ptype*8+:TKN_LEVELS];
            rrs_soft_planned <= {lad_soft_pairs, 1'b1};
            rrs_soft_lut <= lad_soft_lut;
            rrs_soft_prior_reads <= lad_soft_reads;
            rrs_soft_index <= {INDEX_W{1'b0}};
            rrs_soft_reads <= {INDEX_W{1'b0}};
            rrs_soft_rb_seen <= 1'b0;
            rrs_soft_res_written <= 1'b0;
            soft_lad_done_kind <= TKN_SOFT_NO_DECODE;
            soft_lad_done_iters <= {TKN_ITER_W{1'b0}};
            soft_lad_done_corr <= {TKN_CORR_W{1'b0}};
            soft_lad_done_missing <= 1'b0;
            soft_lad_done_bus_err <= 1'b0;
            soft_lad_done_fail <= 1'b0;
            // Without cap for the centre read no decode can run, so the set is not taken
            rrs_soft_state <= (lad_soft_reads < READS_MAX[TKN_READS_W-1:0]) ? ST_GRANT : ST_DONE;
          end
        end

        ST_GRANT: begin
          if (cbm_rrs_sws_ready) begin
            rrs_soft_state <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (rrs_soft_more && rrs_soft_cap_ok) begin
            soft_req_valid   <= 1'b1;
            soft_req_offsets <= rrs_soft_offsets_next;
            soft_req_pair    <= rrs_soft_pair_next;
            rrs_soft_state   <= ST_REQ;
          end else if (rrs_soft_centre_next) begin
            rrs_cbm_sws_release <= 1'b1;
            rrs_soft_state      <= ST_DONE;
          end else begin
            rrs_soft_settle         <= {SETTLE_W{1'b0}};
            rrs_soft_settle_release <= 1'b0;
            rrs_soft_state          <= ST_SETTLE;
          end
        end

        ST_REQ: begin
          if (soft_req_ready) begin
            soft_req_valid <= 1'b0;
            rrs_soft_reads <= rrs_soft_reads + 1'b1;
            rrs_soft_state <= ST_RSP;
          end
        end

        ST_RSP: begin
          if (soft_rsp_valid) begin
            rrs_soft_index <= rrs_soft_index + 1'b1;
            if (!rrs_rsp_good) begin
              soft_lad_done_fail <= 1'b1;
            end
            rrs_soft_settle         <= {SETTLE_W{1'b0}};
            rrs_soft_settle_release <= rrs_soft_centre_next;
            if (!rrs_rsp_good) begin
              rrs_soft_state <= ST_SETTLE;
            end else begin
              rrs_soft_state <= ST_ISSUE;
            end
          end
        end

        // Wait until ingest holds no beat of a soft read and the builder has
        // merged its last column. A lost centre read releases the set
        // without a decode.
        ST_SETTLE: begin
          if (rrs_soft_ing_busy) begin
            rrs_soft_settle <= {SETTLE_W{1'b0}};
          end else if (rrs_soft_settle != SETTLE_LAST) begin
            rrs_soft_settle <= rrs_soft_settle + 1'b1;
          end else if (rrs_soft_settle_release) begin
            rrs_cbm_sws_release <= 1'b1;
            rrs_soft_state      <= ST_DONE;
          end else begin
            rrs_soft_state <= ST_CONV;
          end
        end

        ST_CONV: begin
          if (sfb_rrs_conv_ready) begin
            rrs_soft_state <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          if (soft_res_valid) begin
            rrs_soft_res_written <= rrs_res_written;
            soft_lad_done_iters <= soft_res_iters;
            soft_lad_done_bus_err <= soft_res_bus_err;
            soft_lad_done_kind    <= rrs_res_written ? TKN_SOFT_WRITTEN :
                (soft_res_kind == TKN_RES_CRC_FAIL) ? TKN_SOFT_CRC_FAIL : TKN_SOFT_DEC_FAIL;
            if (!rrs_res_written) begin
              rrs_soft_state <= ST_DONE;
            end
          end else if (rrs_soft_res_written && (rrs_soft_rb_seen || sfb_rrs_rb_valid)) begin
            rrs_soft_state <= ST_DONE;
          end
        end

        default: begin
          soft_lad_done_valid <= 1'b1;
          rrs_soft_state      <= ST_IDLE;
        end
      endcase
    end
  end

  // Request fields held from the start
  assign soft_req_die = rrs_soft_die;
  assign soft_req_row = rrs_soft_row;
  assign soft_req_ptype = rrs_soft_ptype;
  assign soft_req_mask = {{(TKN_MASK_W - 1) {1'b0}}, 1'b1} << rrs_soft_cw;
  assign soft_req_job = rrs_soft_job;

  // Working set grant and conversion
  assign rrs_cbm_sws_valid = (rrs_soft_state == ST_GRANT);
  assign rrs_cbm_sws_job = rrs_soft_job;
  assign rrs_cbm_sws_cw = rrs_soft_cw;
  assign rrs_cbm_sws_code = rrs_soft_code;
  assign rrs_sfb_conv_valid = (rrs_soft_state == ST_CONV);
  assign rrs_sfb_conv_lut = rrs_soft_lut;

  // End of the sequence
  assign soft_lad_done_ctx = rrs_soft_ctx;
  assign soft_lad_done_cw = rrs_soft_cw;
  assign soft_lad_done_levels = rrs_soft_levels;
  assign soft_lad_done_reads = {{(TKN_READS_W - INDEX_W) {1'b0}}, rrs_soft_reads};

  // Unused part of the delta register
  wire rrs_soft_unused;
  assign rrs_soft_unused = ^reg_soft_delta[31:DELTAS_W];

endmodule
