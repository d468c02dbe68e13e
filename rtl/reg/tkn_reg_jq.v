// Job ring fetch and admission

module tkn_reg_jq (
    clk,
    rst_n,
    ctrl_enable,
    ctrl_drain,
    jq_resume,
    jq_clear,
    jq_base,
    jq_mask,
    jq_tail,
    jq_fetch,
    jq_head,
    jq_halted,
    jq_err_event,
    jq_busy,
    jq_ar_valid,
    jq_ar_ready,
    jq_ar_addr,
    jq_ar_len,
    jq_r_valid,
    jq_r_ready,
    jq_r_data,
    jq_r_err,
    jq_r_last,
    jt_alloc_id,
    jt_full,
    jt_release,
    cq_free,
    jt_admit,
    jt_admit_records,
    jt_admit_die,
    jt_admit_row,
    jt_admit_ptype,
    jt_admit_mask,
    jt_admit_policy,
    jt_admit_tag,
    reg_rrs_job_valid,
    rrs_reg_job_ready,
    reg_rrs_job_write,
    reg_rrs_job_lut,
    inv_valid,
    inv_ready,
    inv_job,
    inv_cw
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  localparam integer AW = TKN_ADDR_W;
  localparam integer DW = TKN_AXI_DATA_W;
  localparam integer IDX_W = TKN_RING_IDX_W;
  localparam integer LENW = TKN_AXI_LEN_W;
  localparam integer RECORDS_W = 4;
  localparam integer DESC_SHIFT = 5;
  localparam [LENW-1:0] DESC_LEN = 4'd3;
  localparam integer BEAT_W = 2;

  // Fetch states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ADDR = 3'd1;
  localparam [STATE_W-1:0] ST_DATA = 3'd2;
  localparam [STATE_W-1:0] ST_HOLD = 3'd3;
  localparam [STATE_W-1:0] ST_OFFER = 3'd4;

  input wire clk;
  input wire rst_n;

  input wire ctrl_enable;
  input wire ctrl_drain;
  input wire jq_resume;
  input wire jq_clear;
  input wire [AW-1:0] jq_base;
  input wire [IDX_W-1:0] jq_mask;
  input wire [IDX_W-1:0] jq_tail;
  output wire [IDX_W-1:0] jq_fetch;
  output wire [IDX_W-1:0] jq_head;
  output wire jq_halted;
  output wire jq_err_event;
  output wire jq_busy;

  output wire jq_ar_valid;
  input wire jq_ar_ready;
  output wire [AW-1:0] jq_ar_addr;
  output wire [LENW-1:0] jq_ar_len;
  input wire jq_r_valid;
  output wire jq_r_ready;
  input wire [DW-1:0] jq_r_data;
  input wire jq_r_err;
  input wire jq_r_last;

  input wire [TKN_JOB_W-1:0] jt_alloc_id;
  input wire jt_full;
  input wire jt_release;
  input wire [IDX_W-1:0] cq_free;
  output wire jt_admit;
  output wire [RECORDS_W-1:0] jt_admit_records;
  output wire [TKN_DIE_W-1:0] jt_admit_die;
  output wire [TKN_ROW_W-1:0] jt_admit_row;
  output wire [TKN_PTYPE_W-1:0] jt_admit_ptype;
  output wire [TKN_MASK_W-1:0] jt_admit_mask;
  output wire [TKN_POLICY_W-1:0] jt_admit_policy;
  output wire [TKN_JOBTAG_W-1:0] jt_admit_tag;

  output wire reg_rrs_job_valid;
  input wire rrs_reg_job_ready;
  output wire reg_rrs_job_write;
  output wire [TKN_LUT_W-1:0] reg_rrs_job_lut;

  output wire inv_valid;
  input wire inv_ready;
  output wire [TKN_JOB_W-1:0] inv_job;
  output wire [TKN_CW_W-1:0] inv_cw;

  // A buffer address is bad when misaligned or wider than the address bus
  function address_bad;
    input [DW-1:0] address;
    begin
      address_bad = (address[2:0] != 3'd0);
      if (AW < DW) begin
        address_bad = address_bad || ((address >> AW) != {DW{1'b0}});
      end
    end
  endfunction

  function [RECORDS_W-1:0] count_ones;
    input [TKN_MASK_W-1:0] value;
    integer position;
    begin
      count_ones = {RECORDS_W{1'b0}};
      for (position = 0; position < TKN_MASK_W; position = position + 1) begin
        count_ones = count_ones + {{(RECORDS_W - 1) {1'b0}}, value[position]};
      end
    end
  endfunction

  function [TKN_CW_W-1:0] lowest_one;
    input [TKN_MASK_W-1:0] value;
    integer position;
    begin
      lowest_one = {TKN_CW_W{1'b0}};
      for (position = TKN_MASK_W - 1; position >= 0; position = position - 1) begin
        if (value[position]) begin
          lowest_one = position[TKN_CW_W-1:0];
        end
      end
    end
  endfunction

  reg [STATE_W-1:0] state_q;
  reg [IDX_W-1:0] fetch_q;
  reg [IDX_W-1:0] head_q;
  reg halted_q;
  reg ar_valid_q;
  reg [AW-1:0] ar_addr_q;
  reg [BEAT_W-1:0] beat_q;
  reg fetch_err_q;

  // Held descriptor
  reg [7:0] desc_op_q;
  reg [TKN_DIE_W-1:0] desc_die_q;
  reg [TKN_ROW_W-1:0] desc_row_q;
  reg [TKN_PTYPE_W-1:0] desc_ptype_q;
  reg [TKN_MASK_W-1:0] desc_mask_q;
  reg [TKN_POLICY_W-1:0] desc_policy_q;
  reg [TKN_LUT_W-1:0] desc_lut_q;
  reg [TKN_JOBTAG_W-1:0] desc_tag_q;
  reg desc_addr_bad_q;

  // Invalid-descriptor record generator
  reg gen_busy_q;
  reg [TKN_MASK_W-1:0] gen_left_q;
  reg [TKN_JOB_W-1:0] gen_job_q;

  wire ring_ok;
  wire fetch_wanted;
  wire fetch_start;
  wire beat_addr_bad;
  wire beat_take;
  wire beat_err;
  wire fetch_end;
  wire desc_read;
  wire desc_write;
  wire desc_valid;
  wire [RECORDS_W-1:0] desc_records;
  wire room_ok;
  wire admit_invalid;
  wire admit_valid;
  wire gen_take;
  wire [TKN_MASK_W-1:0] gen_left_next;

  // Decide when to fetch
  assign ring_ok = (jq_mask != {IDX_W{1'b0}});
  assign fetch_wanted = ctrl_enable && !ctrl_drain && !halted_q && ring_ok &&
      (fetch_q != jq_tail) && !jt_full;
  assign fetch_start = (state_q == ST_IDLE) && fetch_wanted;

  // Take the descriptor beats
  assign beat_addr_bad = address_bad(jq_r_data);
  assign beat_take = (state_q == ST_DATA) && jq_r_valid;
  assign beat_err = fetch_err_q || jq_r_err;
  assign fetch_end = beat_take && jq_r_last;

  // Check the held descriptor
  assign desc_read = (desc_op_q == TKN_OP_READ);
  assign desc_write = (desc_op_q == TKN_OP_WRITE);
  assign desc_valid = (desc_mask_q != {TKN_MASK_W{1'b0}}) &&
      ((desc_read && (desc_policy_q <= TKN_POL_SOFT3) && !desc_addr_bad_q) ||
       (desc_write && (desc_mask_q == {TKN_MASK_W{1'b1}})));
  assign desc_records = (desc_mask_q == {TKN_MASK_W{1'b0}}) ? {{(RECORDS_W - 1) {1'b0}}, 1'b1} :
      count_ones(
      desc_mask_q
  );
  assign room_ok = (cq_free >= {{(IDX_W - RECORDS_W) {1'b0}}, desc_records});

  // Admit when the completion ring has room for every record
  assign admit_invalid = (state_q == ST_HOLD) && !desc_valid && room_ok && !gen_busy_q;
  assign admit_valid = (state_q == ST_OFFER) && rrs_reg_job_ready;
  assign jt_admit = admit_invalid || admit_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ar_valid_q <= 1'b0;
      ar_addr_q <= {AW{1'b0}};
      beat_q <= {BEAT_W{1'b0}};
      fetch_err_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (fetch_start) begin
            state_q <= ST_ADDR;
            ar_valid_q <= 1'b1;
            ar_addr_q <= jq_base + {{(AW - IDX_W - DESC_SHIFT) {1'b0}}, fetch_q, {DESC_SHIFT{1'b0}}};
            beat_q <= {BEAT_W{1'b0}};
            fetch_err_q <= 1'b0;
          end
        end
        ST_ADDR: begin
          if (jq_ar_ready) begin
            state_q <= ST_DATA;
            ar_valid_q <= 1'b0;
          end
        end
        ST_DATA: begin
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
            fetch_err_q <= beat_err;
            if (jq_r_last) begin
              state_q <= beat_err ? ST_IDLE : ST_HOLD;
            end
          end
        end
        ST_HOLD: begin
          if (desc_valid && room_ok) begin
            state_q <= ST_OFFER;
          end else if (admit_invalid) begin
            state_q <= ST_IDLE;
          end
        end
        ST_OFFER: begin
          if (rrs_reg_job_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Capture descriptor fields beat by beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_op_q <= 8'd0;
      desc_die_q <= {TKN_DIE_W{1'b0}};
      desc_row_q <= {TKN_ROW_W{1'b0}};
      desc_ptype_q <= {TKN_PTYPE_W{1'b0}};
      desc_mask_q <= {TKN_MASK_W{1'b0}};
      desc_policy_q <= {TKN_POLICY_W{1'b0}};
      desc_lut_q <= {TKN_LUT_W{1'b0}};
      desc_tag_q <= {TKN_JOBTAG_W{1'b0}};
      desc_addr_bad_q <= 1'b0;
    end else if (beat_take) begin
      case (beat_q)
        2'd0: begin
          desc_op_q <= jq_r_data[TKN_D0_OP_LSB+:8];
          desc_die_q <= jq_r_data[TKN_D0_DIE_LSB+:TKN_DIE_W];
          desc_row_q <= jq_r_data[TKN_D0_ROW_LSB+:TKN_ROW_W];
          desc_ptype_q <= jq_r_data[TKN_D0_PTYPE_LSB+:TKN_PTYPE_W];
          desc_mask_q <= jq_r_data[TKN_D0_MASK_LSB+:TKN_MASK_W];
          desc_policy_q <= jq_r_data[TKN_D0_POLICY_LSB+:TKN_POLICY_W];
          desc_lut_q <= jq_r_data[TKN_D0_LUT_LSB+:TKN_LUT_W];
          desc_addr_bad_q <= 1'b0;
        end
        2'd1: begin
          desc_tag_q <= jq_r_data[TKN_JOBTAG_W-1:0];
        end
        default: begin
          desc_addr_bad_q <= desc_addr_bad_q || beat_addr_bad;
        end
      endcase
    end
  end

  // Advance the ring indices and halt on a fetch error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q  <= {IDX_W{1'b0}};
      head_q   <= {IDX_W{1'b0}};
      halted_q <= 1'b0;
    end else begin
      if (jq_clear) begin
        fetch_q <= {IDX_W{1'b0}};
      end else if (fetch_end && !beat_err) begin
        fetch_q <= (fetch_q + 1'b1) & jq_mask;
      end
      if (jq_clear) begin
        head_q <= {IDX_W{1'b0}};
      end else if (jt_release) begin
        head_q <= (head_q + 1'b1) & jq_mask;
      end
      if (fetch_end && beat_err) begin
        halted_q <= 1'b1;
      end else if (jq_resume) begin
        halted_q <= 1'b0;
      end
    end
  end

  // Step through the codewords of an invalid descriptor
  assign gen_take = gen_busy_q && inv_ready;
  assign gen_left_next = gen_left_q & (gen_left_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_busy_q <= 1'b0;
      gen_left_q <= {TKN_MASK_W{1'b0}};
      gen_job_q  <= {TKN_JOB_W{1'b0}};
    end else if (admit_invalid) begin
      gen_busy_q <= 1'b1;
      gen_left_q <= (desc_mask_q == {TKN_MASK_W{1'b0}}) ? {{(TKN_MASK_W - 1) {1'b0}}, 1'b1} :
          desc_mask_q;
      gen_job_q <= jt_alloc_id;
    end else if (gen_take) begin
      gen_left_q <= gen_left_next;
      if (gen_left_next == {TKN_MASK_W{1'b0}}) begin
        gen_busy_q <= 1'b0;
      end
    end
  end

  assign inv_valid = gen_busy_q;
  assign inv_job = gen_job_q;
  assign inv_cw = lowest_one(gen_left_q);

  // Drive the outputs
  assign jq_fetch = fetch_q;
  assign jq_head = head_q;
  assign jq_halted = halted_q;
  assign jq_err_event = fetch_end && beat_err;
  assign jq_busy = (state_q != ST_IDLE) || gen_busy_q || fetch_wanted;

  assign jq_ar_valid = ar_valid_q;
  assign jq_ar_addr = ar_addr_q;
  assign jq_ar_len = DESC_LEN;
  assign jq_r_ready = (state_q == ST_DATA);

  assign jt_admit_records = desc_records;
  assign jt_admit_die = desc_die_q;
  assign jt_admit_row = desc_row_q;
  assign jt_admit_ptype = desc_ptype_q;
  assign jt_admit_mask = desc_mask_q;
  assign jt_admit_policy = desc_policy_q;
  assign jt_admit_tag = desc_tag_q;

  assign reg_rrs_job_valid = (state_q == ST_OFFER);
  assign reg_rrs_job_write = desc_write;
  assign reg_rrs_job_lut = desc_lut_q;

endmodule
