// Job ring fetch and admission

module tkn_reg_jq (
    clk,
    rst_n,
    reg_ctrl_enable,
    reg_ctrl_drain,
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
    cq_mask,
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
    reg_inv_valid,
    reg_inv_ready,
    reg_inv_job,
    reg_inv_cw
);

  parameter integer TKN_ADDR_W = 40;

  `include "tkn_defs.vh"

  parameter integer JOBS = TKN_JOBS;

  localparam integer JOB_W = $clog2(JOBS);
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

  input wire reg_ctrl_enable;
  input wire reg_ctrl_drain;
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

  input wire [JOB_W-1:0] jt_alloc_id;
  input wire jt_full;
  input wire jt_release;
  input wire [IDX_W-1:0] cq_mask;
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

  output wire reg_inv_valid;
  input wire reg_inv_ready;
  output wire [JOB_W-1:0] reg_inv_job;
  output wire [TKN_CW_W-1:0] reg_inv_cw;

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

  reg [STATE_W-1:0] reg_state_q;
  reg [IDX_W-1:0] reg_fetch_q;
  reg [IDX_W-1:0] reg_head_q;
  reg reg_halted_q;
  reg reg_ar_valid_q;
  reg [AW-1:0] reg_ar_addr_q;
  reg [BEAT_W-1:0] reg_beat_q;
  reg reg_fetch_err_q;

  // Held descriptor
  reg [7:0] reg_desc_op_q;
  reg [TKN_DIE_W-1:0] reg_desc_die_q;
  reg [TKN_ROW_W-1:0] reg_desc_row_q;
  reg [TKN_PTYPE_W-1:0] reg_desc_ptype_q;
  reg [TKN_MASK_W-1:0] reg_desc_mask_q;
  reg [TKN_POLICY_W-1:0] reg_desc_policy_q;
  reg [TKN_LUT_W-1:0] reg_desc_lut_q;
  reg [TKN_JOBTAG_W-1:0] reg_desc_tag_q;
  reg reg_desc_addr_bad_q;

  // Invalid-descriptor record generator
  reg reg_gen_busy_q;
  reg [TKN_MASK_W-1:0] reg_gen_left_q;
  reg [JOB_W-1:0] reg_gen_job_q;

  wire reg_ring_ok;
  wire reg_fetch_wanted;
  wire reg_fetch_start;
  wire reg_beat_addr_bad;
  wire reg_beat_take;
  wire reg_beat_err;
  wire reg_fetch_end;
  wire reg_fetch_halt;
  wire reg_desc_read;
  wire reg_desc_write;
  wire reg_desc_valid;
  wire [RECORDS_W-1:0] reg_desc_records;
  wire reg_desc_oversize;
  wire reg_room_ok;
  wire reg_admit_invalid;
  wire reg_admit_valid;
  wire reg_gen_take;
  wire [TKN_MASK_W-1:0] reg_gen_left_next;

  // Decide when to fetch
  assign reg_ring_ok = (jq_mask != {IDX_W{1'b0}});
  assign reg_fetch_wanted = reg_ctrl_enable && !reg_ctrl_drain && !reg_halted_q && reg_ring_ok &&
      (reg_fetch_q != jq_tail) && !jt_full;
  assign reg_fetch_start = (reg_state_q == ST_IDLE) && reg_fetch_wanted;

  // Take the descriptor beats
  assign reg_beat_addr_bad = address_bad(jq_r_data);
  assign reg_beat_take = (reg_state_q == ST_DATA) && jq_r_valid;
  assign reg_beat_err = reg_fetch_err_q || jq_r_err;
  assign reg_fetch_end = reg_beat_take && jq_r_last;

  // Check the held descriptor
  assign reg_desc_read = (reg_desc_op_q == TKN_OP_READ);
  assign reg_desc_write = (reg_desc_op_q == TKN_OP_WRITE);
  assign reg_desc_valid = (reg_desc_mask_q != {TKN_MASK_W{1'b0}}) &&
      ((reg_desc_read && (reg_desc_policy_q <= TKN_POL_SOFT3) && !reg_desc_addr_bad_q) ||
       (reg_desc_write && (reg_desc_mask_q == {TKN_MASK_W{1'b1}})));
  assign reg_desc_records = (reg_desc_mask_q == {TKN_MASK_W{1'b0}}) ?
      {{(RECORDS_W - 1) {1'b0}}, 1'b1} :
      count_ones(
      reg_desc_mask_q
  );
  assign reg_room_ok = (cq_free >= {{(IDX_W - RECORDS_W) {1'b0}}, reg_desc_records});

  // Halt at a descriptor that needs more records than the completion ring
  // can ever hold, as on a fetch error, since room for it would never come.
  // Its mask arrives in the first beat, so the count is ready at the last.
  assign reg_desc_oversize = ({{(IDX_W - RECORDS_W) {1'b0}}, reg_desc_records} > cq_mask);
  assign reg_fetch_halt = reg_fetch_end && (reg_beat_err || reg_desc_oversize);

  // Admit when the completion ring has room for every record
  assign reg_admit_invalid = (reg_state_q == ST_HOLD) && !reg_desc_valid && reg_room_ok &&
      !reg_gen_busy_q;
  assign reg_admit_valid = (reg_state_q == ST_OFFER) && rrs_reg_job_ready;
  assign jt_admit = reg_admit_invalid || reg_admit_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_state_q <= ST_IDLE;
      reg_ar_valid_q <= 1'b0;
      reg_ar_addr_q <= {AW{1'b0}};
      reg_beat_q <= {BEAT_W{1'b0}};
      reg_fetch_err_q <= 1'b0;
    end else begin
      case (reg_state_q)
        ST_IDLE: begin
          if (reg_fetch_start) begin
            reg_state_q <= ST_ADDR;
            reg_ar_valid_q <= 1'b1;
            reg_ar_addr_q <= jq_base +
                {{(AW - IDX_W - DESC_SHIFT) {1'b0}}, reg_fetch_q, {DESC_SHIFT{1'b0}}};
            reg_beat_q <= {BEAT_W{1'b0}};
            reg_fetch_err_q <= 1'b0;
          end
        end
        ST_ADDR: begin
          if (jq_ar_ready) begin
            reg_state_q <= ST_DATA;
            reg_ar_valid_q <= 1'b0;
          end
        end
        ST_DATA: begin
          if (reg_beat_take) begin
            reg_beat_q <= reg_beat_q + 1'b1;
            reg_fetch_err_q <= reg_beat_err;
            if (jq_r_last) begin
              reg_state_q <= (reg_beat_err || reg_desc_oversize) ? ST_IDLE : ST_HOLD;
            end
          end
        end
        ST_HOLD: begin
          if (reg_desc_valid && reg_room_ok) begin
            reg_state_q <= ST_OFFER;
          end else if (reg_admit_invalid) begin
            reg_state_q <= ST_IDLE;
          end
        end
        ST_OFFER: begin
          if (rrs_reg_job_ready) begin
            reg_state_q <= ST_IDLE;
          end
        end
        default: begin
          reg_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Capture descriptor fields beat by beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_desc_op_q <= 8'd0;
      reg_desc_die_q <= {TKN_DIE_W{1'b0}};
      reg_desc_row_q <= {TKN_ROW_W{1'b0}};
      reg_desc_ptype_q <= {TKN_PTYPE_W{1'b0}};
      reg_desc_mask_q <= {TKN_MASK_W{1'b0}};
      reg_desc_policy_q <= {TKN_POLICY_W{1'b0}};
      reg_desc_lut_q <= {TKN_LUT_W{1'b0}};
      reg_desc_tag_q <= {TKN_JOBTAG_W{1'b0}};
      reg_desc_addr_bad_q <= 1'b0;
    end else if (reg_beat_take) begin
      case (reg_beat_q)
        2'd0: begin
          reg_desc_op_q <= jq_r_data[TKN_D0_OP_LSB+:8];
          reg_desc_die_q <= jq_r_data[TKN_D0_DIE_LSB+:TKN_DIE_W];
          reg_desc_row_q <= jq_r_data[TKN_D0_ROW_LSB+:TKN_ROW_W];
          reg_desc_ptype_q <= jq_r_data[TKN_D0_PTYPE_LSB+:TKN_PTYPE_W];
          reg_desc_mask_q <= jq_r_data[TKN_D0_MASK_LSB+:TKN_MASK_W];
          reg_desc_policy_q <= jq_r_data[TKN_D0_POLICY_LSB+:TKN_POLICY_W];
          reg_desc_lut_q <= jq_r_data[TKN_D0_LUT_LSB+:TKN_LUT_W];
          reg_desc_addr_bad_q <= 1'b0;
        end
        2'd1: begin
          reg_desc_tag_q <= jq_r_data[TKN_JOBTAG_W-1:0];
        end
        default: begin
          reg_desc_addr_bad_q <= reg_desc_addr_bad_q || reg_beat_addr_bad;
        end
      endcase
    end
  end

  // Advance the ring indices and halt on a fetch error or an oversized descriptor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_fetch_q  <= {IDX_W{1'b0}};
      reg_head_q   <= {IDX_W{1'b0}};
      reg_halted_q <= 1'b0;
    end else begin
      if (jq_clear) begin
        reg_fetch_q <= {IDX_W{1'b0}};
      end else if (reg_fetch_end && !reg_fetch_halt) begin
        reg_fetch_q <= (reg_fetch_q + 1'b1) & jq_mask;
      end
      if (jq_clear) begin
        reg_head_q <= {IDX_W{1'b0}};
      end else if (jt_release) begin
        reg_head_q <= (reg_head_q + 1'b1) & jq_mask;
      end
      if (reg_fetch_halt) begin
        reg_halted_q <= 1'b1;
      end else if (jq_resume) begin
        reg_halted_q <= 1'b0;
      end
    end
  end

  // Step through the codewords of an invalid descriptor
  assign reg_gen_take = reg_gen_busy_q && reg_inv_ready;
  assign reg_gen_left_next = reg_gen_left_q & (reg_gen_left_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_gen_busy_q <= 1'b0;
      reg_gen_left_q <= {TKN_MASK_W{1'b0}};
      reg_gen_job_q  <= {JOB_W{1'b0}};
    end else if (reg_admit_invalid) begin
      reg_gen_busy_q <= 1'b1;
      reg_gen_left_q <= (reg_desc_mask_q == {TKN_MASK_W{1'b0}}) ?
          {{(TKN_MASK_W - 1) {1'b0}}, 1'b1} :
          reg_desc_mask_q;
      reg_gen_job_q <= jt_alloc_id;
    end else if (reg_gen_take) begin
      reg_gen_left_q <= reg_gen_left_next;
      if (reg_gen_left_next == {TKN_MASK_W{1'b0}}) begin
        reg_gen_busy_q <= 1'b0;
      end
    end
  end

  assign reg_inv_valid = reg_gen_busy_q;
  assign reg_inv_job = reg_gen_job_q;
  assign reg_inv_cw = lowest_one(reg_gen_left_q);

  // Drive the outputs
  assign jq_fetch = reg_fetch_q;
  assign jq_head = reg_head_q;
  assign jq_halted = reg_halted_q;
  assign jq_err_event = reg_fetch_halt;
  assign jq_busy = (reg_state_q != ST_IDLE) || reg_gen_busy_q || reg_fetch_wanted;

  assign jq_ar_valid = reg_ar_valid_q;
  assign jq_ar_addr = reg_ar_addr_q;
  assign jq_ar_len = DESC_LEN;
  assign jq_r_ready = (reg_state_q == ST_DATA);

  assign jt_admit_records = reg_desc_records;
  assign jt_admit_die = reg_desc_die_q;
  assign jt_admit_row = reg_desc_row_q;
  assign jt_admit_ptype = reg_desc_ptype_q;
  assign jt_admit_mask = reg_desc_mask_q;
  assign jt_admit_policy = reg_desc_policy_q;
  assign jt_admit_tag = reg_desc_tag_q;

  assign reg_rrs_job_valid = (reg_state_q == ST_OFFER);
  assign reg_rrs_job_write = reg_desc_write;
  assign reg_rrs_job_lut = reg_desc_lut_q;

endmodule
