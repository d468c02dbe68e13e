// Codeword buffer manager
module tkn_cbm (
    clk,
    rst_n,
    ing_cbm_req,
    cbm_ing_grant,
    ing_cbm_wr_en,
    ing_cbm_wr_col,
    ing_cbm_wr_data,
    ing_cbm_done_valid,
    ing_cbm_done_kind,
    ing_cbm_done_job,
    ing_cbm_done_cw,
    ing_cbm_done_tag,
    ing_cbm_done_code,
    ing_cbm_done_weight,
    ing_cbm_done_ones,
    cbm_bfd_start,
    cbm_bfd_copy,
    cbm_bfd_weight,
    bfd_cbm_rx_rd_en,
    bfd_cbm_rx_rd_col,
    cbm_bfd_rx_rd_data,
    bfd_cbm_dec_rd_en,
    bfd_cbm_dec_rd_col,
    cbm_bfd_dec_rd_data,
    bfd_cbm_dec_wr_en,
    bfd_cbm_dec_wr_col,
    bfd_cbm_dec_wr_data,
    bfd_cbm_done,
    bfd_cbm_done_ok,
    bfd_cbm_done_iters,
    bfd_cbm_done_corr,
    rrs_cbm_sws_valid,
    cbm_rrs_sws_ready,
    rrs_cbm_sws_job,
    rrs_cbm_sws_cw,
    rrs_cbm_sws_code,
    rrs_cbm_sws_release,
    sfb_cbm_conv_done,
    cbm_lsd_start,
    lsd_cbm_done,
    lsd_cbm_done_ok,
    lsd_cbm_done_iters,
    cbm_lsd_rd_en,
    cbm_lsd_rd_col,
    lsd_cbm_rd_sign,
    cbm_sfb_rb_start,
    sfb_cbm_rb_done,
    cbm_sws_owner,
    cbm_out_valid,
    out_cbm_ready,
    cbm_out_soft,
    cbm_out_kind,
    cbm_out_dec_ok,
    cbm_out_job,
    cbm_out_cw,
    cbm_out_tag,
    cbm_out_code,
    cbm_out_iters,
    cbm_out_corr,
    cbm_out_weight,
    cbm_out_ones,
    out_cbm_rd_en,
    out_cbm_rd_col,
    cbm_out_rd_data,
    out_cbm_free,
    out_cbm_free_rb
);

  parameter integer TKN_SOFT = 1;

  `include "tkn_defs.vh"

  // Slot owners
  localparam integer OWN_W = 3;
  localparam [OWN_W-1:0] OWN_FREE = 3'd0;
  localparam [OWN_W-1:0] OWN_ING = 3'd1;
  localparam [OWN_W-1:0] OWN_WAIT = 3'd2;
  localparam [OWN_W-1:0] OWN_BFD_RX = 3'd3;
  localparam [OWN_W-1:0] OWN_BFD_DEC = 3'd4;
  localparam [OWN_W-1:0] OWN_OUTQ = 3'd5;
  localparam [OWN_W-1:0] OWN_OUT = 3'd6;

  localparam integer COUNT_W = TKN_SLOT_W + 1;
  localparam integer ING_COUNT_W = 2;
  localparam [COUNT_W-1:0] ONE_FREE = 1;
  localparam [ING_COUNT_W-1:0] ING_NONE = 0;
  localparam [TKN_COL_W-1:0] FIRST_COL = 0;

  // Metadata fields
  localparam integer M_KIND = 0;
  localparam integer M_OK = M_KIND + TKN_KIND_W;
  localparam integer M_JOB = M_OK + 1;
  localparam integer M_CW = M_JOB + TKN_JOB_W;
  localparam integer M_TAG = M_CW + TKN_CW_W;
  localparam integer M_CODE = M_TAG + TKN_TAG_W;
  localparam integer M_ITERS = M_CODE + TKN_CODE_W;
  localparam integer M_CORR = M_ITERS + TKN_ITER_W;
  localparam integer M_WEIGHT = M_CORR + TKN_CORR_W;
  localparam integer M_ONES = M_WEIGHT + TKN_WEIGHT_W;
  localparam integer META_W = M_ONES + TKN_ONES_W;
  localparam [META_W-1:0] RESULT_MASK = {
    {(META_W - M_CORR - TKN_CORR_W) {1'b0}},
    {TKN_CORR_W{1'b1}},
    {TKN_ITER_W{1'b1}},
    {(M_ITERS - M_OK - 1) {1'b0}},
    1'b1,
    {M_OK{1'b0}}
  };

  input wire clk;
  input wire rst_n;

  // Ingest
  input wire ing_cbm_req;
  output reg cbm_ing_grant;
  input wire ing_cbm_wr_en;
  input wire [TKN_COL_W-1:0] ing_cbm_wr_col;
  input wire [TKN_Z-1:0] ing_cbm_wr_data;
  input wire ing_cbm_done_valid;
  input wire [TKN_KIND_W-1:0] ing_cbm_done_kind;
  input wire [TKN_JOB_W-1:0] ing_cbm_done_job;
  input wire [TKN_CW_W-1:0] ing_cbm_done_cw;
  input wire [TKN_TAG_W-1:0] ing_cbm_done_tag;
  input wire [TKN_CODE_W-1:0] ing_cbm_done_code;
  input wire [TKN_WEIGHT_W-1:0] ing_cbm_done_weight;
  input wire [TKN_ONES_W-1:0] ing_cbm_done_ones;

  // Bit-flipping decoder
  output wire cbm_bfd_start;
  output wire cbm_bfd_copy;
  output wire [TKN_WEIGHT_W-1:0] cbm_bfd_weight;
  input wire bfd_cbm_rx_rd_en;
  input wire [TKN_COL_W-1:0] bfd_cbm_rx_rd_col;
  output wire [TKN_Z-1:0] cbm_bfd_rx_rd_data;
  input wire bfd_cbm_dec_rd_en;
  input wire [TKN_COL_W-1:0] bfd_cbm_dec_rd_col;
  output wire [TKN_Z-1:0] cbm_bfd_dec_rd_data;
  input wire bfd_cbm_dec_wr_en;
  input wire [TKN_COL_W-1:0] bfd_cbm_dec_wr_col;
  input wire [TKN_Z-1:0] bfd_cbm_dec_wr_data;
  input wire bfd_cbm_done;
  input wire bfd_cbm_done_ok;
  input wire [TKN_ITER_W-1:0] bfd_cbm_done_iters;
  input wire [TKN_CORR_W-1:0] bfd_cbm_done_corr;

  // Soft working set
  input wire rrs_cbm_sws_valid;
  output wire cbm_rrs_sws_ready;
  input wire [TKN_JOB_W-1:0] rrs_cbm_sws_job;
  input wire [TKN_CW_W-1:0] rrs_cbm_sws_cw;
  input wire [TKN_CODE_W-1:0] rrs_cbm_sws_code;
  input wire rrs_cbm_sws_release;
  input wire sfb_cbm_conv_done;
  output wire cbm_lsd_start;
  input wire lsd_cbm_done;
  input wire lsd_cbm_done_ok;
  input wire [TKN_ITER_W-1:0] lsd_cbm_done_iters;
  output wire cbm_lsd_rd_en;
  output wire [TKN_COL_W-1:0] cbm_lsd_rd_col;
  input wire [TKN_Z-1:0] lsd_cbm_rd_sign;
  output wire cbm_sfb_rb_start;
  input wire sfb_cbm_rb_done;
  output wire [TKN_SWS_W-1:0] cbm_sws_owner;

  // Output
  output wire cbm_out_valid;
  input wire out_cbm_ready;
  output wire cbm_out_soft;
  output wire [TKN_KIND_W-1:0] cbm_out_kind;
  output wire cbm_out_dec_ok;
  output wire [TKN_JOB_W-1:0] cbm_out_job;
  output wire [TKN_CW_W-1:0] cbm_out_cw;
  output wire [TKN_TAG_W-1:0] cbm_out_tag;
  output wire [TKN_CODE_W-1:0] cbm_out_code;
  output wire [TKN_ITER_W-1:0] cbm_out_iters;
  output wire [TKN_CORR_W-1:0] cbm_out_corr;
  output wire [TKN_WEIGHT_W-1:0] cbm_out_weight;
  output wire [TKN_ONES_W-1:0] cbm_out_ones;
  input wire out_cbm_rd_en;
  input wire [TKN_COL_W-1:0] out_cbm_rd_col;
  output reg [TKN_Z-1:0] cbm_out_rd_data;
  input wire out_cbm_free;
  input wire out_cbm_free_rb;

  reg                             cbm_open_q;
  reg  [     TKN_SLOTS*OWN_W-1:0] cbm_owner_q;

  // Ingest slots in take order: the one whose codeword awaits its done, then
  // the one being filled
  reg  [         ING_COUNT_W-1:0] cbm_ing_count_q;
  reg  [          TKN_SLOT_W-1:0] cbm_ing_head_q;
  reg  [          TKN_SLOT_W-1:0] cbm_ing_tail_q;
  reg  [          TKN_SLOT_W-1:0] cbm_ing_wr_q;

  // Ingest writes and done, one cycle behind the ports
  reg                             cbm_fill_en_s1;
  reg  [          TKN_SLOT_W-1:0] cbm_fill_slot_s1;
  reg  [           TKN_COL_W-1:0] cbm_fill_col_s1;
  reg  [               TKN_Z-1:0] cbm_fill_data_s1;
  reg                             cbm_done_s1;
  reg  [          TKN_SLOT_W-1:0] cbm_done_slot_s1;
  reg  [              META_W-1:0] cbm_done_meta_s1;

  // Decoder pair
  reg                             cbm_dec_busy_q;
  reg  [          TKN_SLOT_W-1:0] cbm_rx_slot_q;
  reg  [          TKN_SLOT_W-1:0] cbm_dec_slot_q;
  reg                             cbm_fresh_q;
  reg  [          TKN_SLOT_W-1:0] cbm_fresh_slot_q;

  // Output queue in arrival order and the slot output holds
  reg  [TKN_SLOTS*TKN_SLOT_W-1:0] cbm_outq_q;
  reg  [             COUNT_W-1:0] cbm_outq_count_q;
  reg  [TKN_SLOTS*TKN_SLOT_W-1:0] cbm_outq_next;
  reg  [             COUNT_W-1:0] cbm_outq_count_next;
  reg                             cbm_out_busy_q;
  reg  [          TKN_SLOT_W-1:0] cbm_out_slot_q;

  // Offer held while output is not ready, and which entry it is
  reg                             cbm_offer_q;
  reg                             cbm_offer_soft_q;

  // Slot metadata, one word per slot
  reg  [    TKN_SLOTS*META_W-1:0] cbm_meta_q;
  wire [              META_W-1:0] cbm_ing_meta;
  wire [              META_W-1:0] cbm_rx_meta;
  wire [              META_W-1:0] cbm_dec_result;
  wire [              META_W-1:0] cbm_dec_meta;
  wire [              META_W-1:0] cbm_head_meta;

  reg  [           TKN_SLOTS-1:0] cbm_free_mask;
  reg  [             COUNT_W-1:0] cbm_free_count;
  reg  [          TKN_SLOT_W-1:0] cbm_free_low;
  reg  [          TKN_SLOT_W-1:0] cbm_free_high;

  wire                            cbm_free_any;
  wire                            cbm_priority_hold;
  wire                            cbm_ing_avail;
  wire                            cbm_ing_take;
  wire                            cbm_wait_in_valid;
  wire                            cbm_wait_valid;
  wire [          TKN_SLOT_W-1:0] cbm_wait_head;
  wire [             COUNT_W-1:0] cbm_wait_count;
  wire                            cbm_done_wait;
  wire                            cbm_done_out;
  wire                            cbm_start;
  wire                            cbm_dec_done;
  wire                            cbm_out_take;
  wire                            cbm_hard_take;
  wire                            cbm_soft_take;
  wire                            cbm_out_release;
  wire                            cbm_out_holds;
  wire                            cbm_hard_pending;
  wire [          TKN_SLOT_W-1:0] cbm_outq_head;
  wire [          TKN_SLOT_W-1:0] cbm_ing_wr_slot;
  wire                            cbm_dec_active;
  wire [          TKN_SLOT_W-1:0] cbm_rx_slot;
  wire [          TKN_SLOT_W-1:0] cbm_dec_slot;
  wire                            cbm_out_active;
  wire [               TKN_Z-1:0] cbm_drain_rd_data;
  reg                             cbm_drain_en_q;
  reg  [           TKN_COL_W-1:0] cbm_drain_col_q;
  wire                            cbm_wait_in_ready;

  // Soft working set, tied off without the soft path
  wire                            cbm_sws_pending;
  wire                            cbm_sws_held;
  wire                            cbm_sws_rd_s2;
  wire                            cbm_sws_ok;
  wire [           TKN_JOB_W-1:0] cbm_sws_job;
  wire [            TKN_CW_W-1:0] cbm_sws_cw;
  wire [          TKN_CODE_W-1:0] cbm_sws_code;
  wire [          TKN_ITER_W-1:0] cbm_sws_iters;

  // Open the ingest side one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_open_q <= 1'b0;
    end else begin
      cbm_open_q <= 1'b1;
    end
  end

  // Find free slots: the decoder takes the lowest, ingest the highest
  integer slot_index;
  integer entry;
  always @(*) begin
    cbm_free_count = {COUNT_W{1'b0}};
    cbm_free_low   = {TKN_SLOT_W{1'b0}};
    cbm_free_high  = {TKN_SLOT_W{1'b0}};
    for (slot_index = 0; slot_index < TKN_SLOTS; slot_index = slot_index + 1) begin
      cbm_free_mask[slot_index] = (cbm_owner_q[slot_index*OWN_W+:OWN_W] == OWN_FREE);
      cbm_free_count = cbm_free_count + {{(COUNT_W - 1) {1'b0}}, cbm_free_mask[slot_index]};
    end
    for (slot_index = TKN_SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (cbm_free_mask[slot_index]) begin
        cbm_free_low = slot_index[TKN_SLOT_W-1:0];
      end
    end
    for (slot_index = 0; slot_index < TKN_SLOTS; slot_index = slot_index + 1) begin
      if (cbm_free_mask[slot_index]) begin
        cbm_free_high = slot_index[TKN_SLOT_W-1:0];
      end
    end
  end

  assign cbm_free_any = (cbm_free_mask != {TKN_SLOTS{1'b0}});

  // Keep the last free slot for a waiting codeword's decision word while the
  // decoder is idle. This also keeps the two free-slot picks apart.
  assign cbm_priority_hold = !cbm_dec_busy_q && cbm_wait_valid && (cbm_free_count <= ONE_FREE);
  assign cbm_ing_avail = cbm_open_q && cbm_free_any && !cbm_priority_hold;

  // Grant a slot only to a request that ingest holds up. The slot changes
  // owner in the cycle of the decision and the grant follows from a
  // register. The request is still up while the grant is, so no second slot
  // goes out on it.
  assign cbm_ing_take = ing_cbm_req && !cbm_ing_grant && cbm_ing_avail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_ing_grant <= 1'b0;
    end else begin
      cbm_ing_grant <= cbm_ing_take;
    end
  end

  // Route a finished codeword
  assign cbm_done_wait = cbm_done_s1 && (cbm_done_meta_s1[M_KIND+:TKN_KIND_W] == TKN_KIND_DECODE);
  assign cbm_done_out = cbm_done_s1 && (cbm_done_meta_s1[M_KIND+:TKN_KIND_W] != TKN_KIND_DECODE);
  assign cbm_wait_in_valid = cbm_done_wait;

  tkn_fifo #(
      .WIDTH(TKN_SLOT_W),
      .DEPTH(TKN_SLOTS)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cbm_wait_in_valid),
      .in_ready (cbm_wait_in_ready),
      .in_data  (cbm_done_slot_s1),
      .out_valid(cbm_wait_valid),
      .out_ready(cbm_start),
      .out_data (cbm_wait_head),
      .count    (cbm_wait_count)
  );

  // Track the ingest slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_ing_count_q <= ING_NONE;
      cbm_ing_head_q  <= {TKN_SLOT_W{1'b0}};
      cbm_ing_tail_q  <= {TKN_SLOT_W{1'b0}};
      cbm_ing_wr_q    <= {TKN_SLOT_W{1'b0}};
    end else begin
      if (cbm_ing_take) begin
        cbm_ing_tail_q <= cbm_free_high;
        if (cbm_ing_count_q == ING_NONE || ing_cbm_done_valid) begin
          cbm_ing_head_q <= cbm_free_high;
        end
        if (!ing_cbm_done_valid) begin
          cbm_ing_count_q <= cbm_ing_count_q + 1'b1;
        end
      end else if (ing_cbm_done_valid) begin
        cbm_ing_head_q  <= cbm_ing_tail_q;
        cbm_ing_count_q <= cbm_ing_count_q - 1'b1;
      end

      // Column 0 opens the newest slot for writing
      if (ing_cbm_wr_en && ing_cbm_wr_col == FIRST_COL) begin
        cbm_ing_wr_q <= cbm_ing_tail_q;
      end
    end
  end

  assign cbm_ing_wr_slot = (ing_cbm_wr_col == FIRST_COL) ? cbm_ing_tail_q : cbm_ing_wr_q;

  // Register the ingest writes and done before the slot RAMs. The input ports
  // arrive late in the cycle and the RAMs are spread over the die, so a write
  // reaches its RAM one cycle after the port. The done and its slot move by
  // the same cycle, so the slot changes owner only after its last column is
  // written. The slot tracking above stays on the ports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_fill_en_s1   <= 1'b0;
      cbm_fill_slot_s1 <= {TKN_SLOT_W{1'b0}};
      cbm_fill_col_s1  <= FIRST_COL;
      cbm_done_s1      <= 1'b0;
      cbm_done_slot_s1 <= {TKN_SLOT_W{1'b0}};
      cbm_done_meta_s1 <= {META_W{1'b0}};
    end else begin
      cbm_fill_en_s1 <= ing_cbm_wr_en;
      if (ing_cbm_wr_en) begin
        cbm_fill_slot_s1 <= cbm_ing_wr_slot;
        cbm_fill_col_s1  <= ing_cbm_wr_col;
      end
      cbm_done_s1 <= ing_cbm_done_valid;
      if (ing_cbm_done_valid) begin
        cbm_done_slot_s1 <= cbm_ing_head_q;
        cbm_done_meta_s1 <= cbm_ing_meta;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_cbm_wr_en) begin
      cbm_fill_data_s1 <= ing_cbm_wr_data;
    end
  end

  // Dispatch the oldest waiting codeword with a free decision slot. The
  // decoder is idle exactly while no dispatch is open, so the decoder's own
  // busy flag is not consulted and no path crosses the block from it.
  assign cbm_start = cbm_open_q && !cbm_dec_busy_q && cbm_wait_valid && cbm_free_any;
  assign cbm_dec_done = cbm_dec_busy_q && bfd_cbm_done;

  assign cbm_bfd_start = cbm_start;
  assign cbm_bfd_copy = cbm_start && cbm_fresh_q && (cbm_wait_head == cbm_fresh_slot_q);
  assign cbm_bfd_weight = cbm_meta_q[cbm_wait_head*META_W+M_WEIGHT+:TKN_WEIGHT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_dec_busy_q   <= 1'b0;
      cbm_rx_slot_q    <= {TKN_SLOT_W{1'b0}};
      cbm_dec_slot_q   <= {TKN_SLOT_W{1'b0}};
      cbm_fresh_q      <= 1'b0;
      cbm_fresh_slot_q <= {TKN_SLOT_W{1'b0}};
    end else begin
      if (cbm_start) begin
        cbm_dec_busy_q <= 1'b1;
        cbm_rx_slot_q  <= cbm_wait_head;
        cbm_dec_slot_q <= cbm_free_low;
      end else if (cbm_dec_done) begin
        cbm_dec_busy_q <= 1'b0;
      end
      cbm_fresh_q      <= cbm_done_wait;
      cbm_fresh_slot_q <= cbm_done_slot_s1;
    end
  end

  // Offer the soft working set ahead of the hard queue, and only while output
  // holds nothing. An offer that output is not ready for stays as it is.
  assign cbm_out_holds = cbm_out_busy_q || cbm_sws_held;
  assign cbm_hard_pending = (cbm_outq_count_q != {COUNT_W{1'b0}});
  assign cbm_out_soft = cbm_offer_q ? cbm_offer_soft_q : cbm_sws_pending;
  assign cbm_out_valid = !cbm_out_holds && (cbm_out_soft ? cbm_sws_pending : cbm_hard_pending);

  assign cbm_out_take = cbm_out_valid && out_cbm_ready;
  assign cbm_hard_take = cbm_out_take && !cbm_out_soft;
  assign cbm_soft_take = cbm_out_take && cbm_out_soft;
  assign cbm_out_release = cbm_out_busy_q && out_cbm_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_offer_q      <= 1'b0;
      cbm_offer_soft_q <= 1'b0;
    end else begin
      cbm_offer_q      <= cbm_out_valid && !out_cbm_ready;
      cbm_offer_soft_q <= cbm_out_soft;
    end
  end

  // Queue slots for output. A decoder result and a clean or erased codeword
  // can arrive in one cycle, and the decoder's codeword is the older one.
  assign cbm_outq_head = cbm_outq_q[TKN_SLOT_W-1:0];

  always @(*) begin
    entry = 0;
    cbm_outq_next = cbm_outq_q;
    cbm_outq_count_next = cbm_outq_count_q;
    if (cbm_hard_take) begin
      cbm_outq_next = {{TKN_SLOT_W{1'b0}}, cbm_outq_q[TKN_SLOTS*TKN_SLOT_W-1:TKN_SLOT_W]};
      cbm_outq_count_next = cbm_outq_count_next - 1'b1;
    end
    if (cbm_dec_done) begin
      for (entry = 0; entry < TKN_SLOTS; entry = entry + 1) begin
        if (cbm_outq_count_next == entry[COUNT_W-1:0]) begin
          cbm_outq_next[entry*TKN_SLOT_W+:TKN_SLOT_W] = cbm_dec_slot_q;
        end
      end
      cbm_outq_count_next = cbm_outq_count_next + 1'b1;
    end
    if (cbm_done_out) begin
      for (entry = 0; entry < TKN_SLOTS; entry = entry + 1) begin
        if (cbm_outq_count_next == entry[COUNT_W-1:0]) begin
          cbm_outq_next[entry*TKN_SLOT_W+:TKN_SLOT_W] = cbm_done_slot_s1;
        end
      end
      cbm_outq_count_next = cbm_outq_count_next + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_outq_q       <= {(TKN_SLOTS * TKN_SLOT_W) {1'b0}};
      cbm_outq_count_q <= {COUNT_W{1'b0}};
      cbm_out_busy_q   <= 1'b0;
      cbm_out_slot_q   <= {TKN_SLOT_W{1'b0}};
    end else begin
      cbm_outq_q       <= cbm_outq_next;
      cbm_outq_count_q <= cbm_outq_count_next;
      if (cbm_hard_take) begin
        cbm_out_busy_q <= 1'b1;
        cbm_out_slot_q <= cbm_outq_head;
      end else if (cbm_out_release) begin
        cbm_out_busy_q <= 1'b0;
      end
    end
  end

  // Hand ownership on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_owner_q <= {TKN_SLOTS{OWN_FREE}};
    end else begin
      if (cbm_ing_take) begin
        cbm_owner_q[cbm_free_high*OWN_W+:OWN_W] <= OWN_ING;
      end
      if (cbm_done_wait) begin
        cbm_owner_q[cbm_done_slot_s1*OWN_W+:OWN_W] <= OWN_WAIT;
      end
      if (cbm_done_out) begin
        cbm_owner_q[cbm_done_slot_s1*OWN_W+:OWN_W] <= OWN_OUTQ;
      end
      if (cbm_start) begin
        cbm_owner_q[cbm_wait_head*OWN_W+:OWN_W] <= OWN_BFD_RX;
        cbm_owner_q[cbm_free_low*OWN_W+:OWN_W]  <= OWN_BFD_DEC;
      end
      if (cbm_dec_done) begin
        cbm_owner_q[cbm_rx_slot_q*OWN_W+:OWN_W]  <= OWN_FREE;
        cbm_owner_q[cbm_dec_slot_q*OWN_W+:OWN_W] <= OWN_OUTQ;
      end
      if (cbm_hard_take) begin
        cbm_owner_q[cbm_outq_head*OWN_W+:OWN_W] <= OWN_OUT;
      end
      if (cbm_out_release) begin
        cbm_owner_q[cbm_out_slot_q*OWN_W+:OWN_W] <= OWN_FREE;
      end
    end
  end

  // Record what each slot holds. The decision slot inherits the received
  // slot's fields with the decoder's results.
  assign cbm_ing_meta = {
    ing_cbm_done_ones,
    ing_cbm_done_weight,
    {TKN_CORR_W{1'b0}},
    {TKN_ITER_W{1'b0}},
    ing_cbm_done_code,
    ing_cbm_done_tag,
    ing_cbm_done_cw,
    ing_cbm_done_job,
    1'b0,
    ing_cbm_done_kind
  };
  assign cbm_rx_meta = cbm_meta_q[cbm_rx_slot_q*META_W+:META_W];
  assign cbm_dec_result = {
    {(META_W - M_CORR - TKN_CORR_W) {1'b0}},
    bfd_cbm_done_corr,
    bfd_cbm_done_iters,
    {(M_ITERS - M_OK - 1) {1'b0}},
    bfd_cbm_done_ok,
    {M_OK{1'b0}}
  };
  assign cbm_dec_meta = (cbm_rx_meta & ~RESULT_MASK) | cbm_dec_result;

  genvar slot;
  generate
    for (slot = 0; slot < TKN_SLOTS; slot = slot + 1) begin : g_meta
      localparam [TKN_SLOT_W-1:0] SLOT_ID = slot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cbm_meta_q[slot*META_W+:META_W] <= {META_W{1'b0}};
        end else if (cbm_done_s1 && cbm_done_slot_s1 == SLOT_ID) begin
          cbm_meta_q[slot*META_W+:META_W] <= cbm_done_meta_s1;
        end else if (cbm_dec_done && cbm_dec_slot_q == SLOT_ID) begin
          cbm_meta_q[slot*META_W+:META_W] <= cbm_dec_meta;
        end
      end
    end
  endgenerate

  // Present the offered entry. The soft working set is a decoded codeword
  // without a tag; its corrected-bit count comes later from the read-back.
  assign cbm_head_meta = cbm_meta_q[cbm_outq_head*META_W+:META_W];
  assign cbm_out_kind = cbm_out_soft ? TKN_KIND_DECODE : cbm_head_meta[M_KIND+:TKN_KIND_W];
  assign cbm_out_dec_ok = cbm_out_soft ? cbm_sws_ok : cbm_head_meta[M_OK];
  assign cbm_out_job = cbm_out_soft ? cbm_sws_job : cbm_head_meta[M_JOB+:TKN_JOB_W];
  assign cbm_out_cw = cbm_out_soft ? cbm_sws_cw : cbm_head_meta[M_CW+:TKN_CW_W];
  assign cbm_out_tag = cbm_out_soft ? {TKN_TAG_W{1'b0}} : cbm_head_meta[M_TAG+:TKN_TAG_W];
  assign cbm_out_code = cbm_out_soft ? cbm_sws_code : cbm_head_meta[M_CODE+:TKN_CODE_W];
  assign cbm_out_iters = cbm_out_soft ? cbm_sws_iters : cbm_head_meta[M_ITERS+:TKN_ITER_W];
  assign cbm_out_corr = cbm_out_soft ? {TKN_CORR_W{1'b0}} : cbm_head_meta[M_CORR+:TKN_CORR_W];
  assign cbm_out_weight = cbm_out_soft ? {TKN_WEIGHT_W{1'b0}} :
      cbm_head_meta[M_WEIGHT+:TKN_WEIGHT_W];
  assign cbm_out_ones = cbm_out_soft ? {TKN_ONES_W{1'b0}} : cbm_head_meta[M_ONES+:TKN_ONES_W];

  // Route the RAM ports to the slots their clients own. The decoder may use
  // its ports in the cycle it is handed its slots.
  assign cbm_dec_active = cbm_dec_busy_q || cbm_start;
  assign cbm_rx_slot = cbm_start ? cbm_wait_head : cbm_rx_slot_q;
  assign cbm_dec_slot = cbm_start ? cbm_free_low : cbm_dec_slot_q;
  assign cbm_out_active = cbm_out_busy_q || cbm_hard_take;

  // Register output reads before the slot RAMs, as the working set's reads
  // are registered before tkn_lsd, so both kinds return in the same cycle.
  // The slot is output's by then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbm_drain_en_q  <= 1'b0;
      cbm_drain_col_q <= FIRST_COL;
    end else begin
      cbm_drain_en_q <= out_cbm_rd_en && cbm_out_active;
      if (out_cbm_rd_en) begin
        cbm_drain_col_q <= out_cbm_rd_col;
      end
    end
  end

  tkn_cbm_bank u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .cbm_fill_wr_en   (cbm_fill_en_s1),
      .cbm_fill_wr_slot (cbm_fill_slot_s1),
      .cbm_fill_wr_col  (cbm_fill_col_s1),
      .cbm_fill_wr_data (cbm_fill_data_s1),
      .cbm_dec_wr_en    (bfd_cbm_dec_wr_en && cbm_dec_active),
      .cbm_dec_wr_slot  (cbm_dec_slot),
      .cbm_dec_wr_col   (bfd_cbm_dec_wr_col),
      .cbm_dec_wr_data  (bfd_cbm_dec_wr_data),
      .cbm_rx_rd_en     (bfd_cbm_rx_rd_en && cbm_dec_active),
      .cbm_rx_rd_slot   (cbm_rx_slot),
      .cbm_rx_rd_col    (bfd_cbm_rx_rd_col),
      .cbm_rx_rd_data   (cbm_bfd_rx_rd_data),
      .cbm_dec_rd_en    (bfd_cbm_dec_rd_en && cbm_dec_active),
      .cbm_dec_rd_slot  (cbm_dec_slot),
      .cbm_dec_rd_col   (bfd_cbm_dec_rd_col),
      .cbm_dec_rd_data  (cbm_bfd_dec_rd_data),
      .cbm_drain_rd_en  (cbm_drain_en_q),
      .cbm_drain_rd_slot(cbm_out_slot_q),
      .cbm_drain_rd_col (cbm_drain_col_q),
      .cbm_drain_rd_data(cbm_drain_rd_data)
  );

  // Register the output read data. The working set's hard decisions arrive
  // with the same latency as a slot read, four cycles after output's read.
  always @(posedge clk) begin
    cbm_out_rd_data <= cbm_sws_rd_s2 ? lsd_cbm_rd_sign : cbm_drain_rd_data;
  end

  generate
    if (TKN_SOFT != 0) begin : g_sws
      reg  [ TKN_SWS_W-1:0] cbm_sws_owner_q;
      reg                   cbm_sws_held_q;
      reg  [ TKN_JOB_W-1:0] cbm_sws_job_q;
      reg  [  TKN_CW_W-1:0] cbm_sws_cw_q;
      reg  [TKN_CODE_W-1:0] cbm_sws_code_q;
      reg                   cbm_sws_ok_q;
      reg  [TKN_ITER_W-1:0] cbm_sws_iters_q;
      reg                   cbm_lsd_start_q;
      reg                   cbm_sfb_rb_start_q;
      reg                   cbm_lsd_rd_en_q;
      reg   [TKN_COL_W-1:0] cbm_lsd_rd_col_q;
      reg                   cbm_sws_rd_s1;
      reg                   cbm_sws_rd_s2_q;
      wire                  cbm_sws_grant;
      wire                  cbm_sws_free;

      assign cbm_sws_grant = rrs_cbm_sws_valid && cbm_rrs_sws_ready;
      assign cbm_sws_free  = cbm_sws_held_q && out_cbm_free;

      // Owner of the working set
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cbm_sws_owner_q    <= TKN_SWS_FREE;
          cbm_sws_held_q     <= 1'b0;
          cbm_sws_job_q      <= {TKN_JOB_W{1'b0}};
          cbm_sws_cw_q       <= {TKN_CW_W{1'b0}};
          cbm_sws_code_q     <= {TKN_CODE_W{1'b0}};
          cbm_sws_ok_q       <= 1'b0;
          cbm_sws_iters_q    <= {TKN_ITER_W{1'b0}};
          cbm_lsd_start_q    <= 1'b0;
          cbm_sfb_rb_start_q <= 1'b0;
        end else begin
          cbm_lsd_start_q    <= 1'b0;
          cbm_sfb_rb_start_q <= 1'b0;
          case (cbm_sws_owner_q)
            TKN_SWS_FREE: begin
              if (cbm_sws_grant) begin
                cbm_sws_owner_q <= TKN_SWS_BUILD;
                cbm_sws_job_q   <= rrs_cbm_sws_job;
                cbm_sws_cw_q    <= rrs_cbm_sws_cw;
                cbm_sws_code_q  <= rrs_cbm_sws_code;
              end
            end
            TKN_SWS_BUILD: begin
              if (rrs_cbm_sws_release) begin
                cbm_sws_owner_q <= TKN_SWS_FREE;
              end else if (sfb_cbm_conv_done) begin
                cbm_sws_owner_q <= TKN_SWS_DECODE;
                cbm_lsd_start_q <= 1'b1;
              end
            end
            TKN_SWS_DECODE: begin
              if (lsd_cbm_done) begin
                cbm_sws_owner_q <= TKN_SWS_OUTPUT;
                cbm_sws_ok_q    <= lsd_cbm_done_ok;
                cbm_sws_iters_q <= lsd_cbm_done_iters;
              end
            end
            TKN_SWS_OUTPUT: begin
              if (cbm_soft_take) begin
                cbm_sws_held_q <= 1'b1;
              end else if (cbm_sws_free) begin
                cbm_sws_held_q     <= 1'b0;
                cbm_sws_owner_q    <= out_cbm_free_rb ? TKN_SWS_READBACK : TKN_SWS_FREE;
                cbm_sfb_rb_start_q <= out_cbm_free_rb;
              end
            end
            default: begin
              if (sfb_cbm_rb_done) begin
                cbm_sws_owner_q <= TKN_SWS_FREE;
              end
            end
          endcase
        end
      end

      // Output reads of the hard decisions, registered on their way to tkn_lsd
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cbm_lsd_rd_en_q  <= 1'b0;
          cbm_lsd_rd_col_q <= FIRST_COL;
          cbm_sws_rd_s1    <= 1'b0;
          cbm_sws_rd_s2_q  <= 1'b0;
        end else begin
          cbm_lsd_rd_en_q <= out_cbm_rd_en && (cbm_sws_held_q || cbm_soft_take);
          if (out_cbm_rd_en) begin
            cbm_lsd_rd_col_q <= out_cbm_rd_col;
          end
          cbm_sws_rd_s1   <= cbm_lsd_rd_en_q;
          cbm_sws_rd_s2_q <= cbm_sws_rd_s1;
        end
      end

      assign cbm_rrs_sws_ready = cbm_open_q && (cbm_sws_owner_q == TKN_SWS_FREE);
      assign cbm_sws_owner = cbm_sws_owner_q;
      assign cbm_sws_pending = (cbm_sws_owner_q == TKN_SWS_OUTPUT) && !cbm_sws_held_q;
      assign cbm_sws_held = cbm_sws_held_q;
      assign cbm_sws_ok = cbm_sws_ok_q;
      assign cbm_sws_job = cbm_sws_job_q;
      assign cbm_sws_cw = cbm_sws_cw_q;
      assign cbm_sws_code = cbm_sws_code_q;
      assign cbm_sws_iters = cbm_sws_iters_q;
      assign cbm_lsd_start = cbm_lsd_start_q;
      assign cbm_sfb_rb_start = cbm_sfb_rb_start_q;
      assign cbm_lsd_rd_en = cbm_lsd_rd_en_q;
      assign cbm_lsd_rd_col = cbm_lsd_rd_col_q;
      assign cbm_sws_rd_s2 = cbm_sws_rd_s2_q;
    end else begin : g_no_sws
      wire cbm_sws_unused;

      assign cbm_sws_unused = ^{rrs_cbm_sws_valid, rrs_cbm_sws_job, rrs_cbm_sws_cw,
          rrs_cbm_sws_code,
                            rrs_cbm_sws_release, sfb_cbm_conv_done, lsd_cbm_done,
                            lsd_cbm_done_ok, lsd_cbm_done_iters, lsd_cbm_rd_sign,
                            sfb_cbm_rb_done, out_cbm_free_rb, cbm_soft_take};
      assign cbm_rrs_sws_ready = 1'b0;
      assign cbm_sws_owner = TKN_SWS_FREE;
      assign cbm_sws_pending = 1'b0;
      assign cbm_sws_held = 1'b0;
      assign cbm_sws_ok = 1'b0;
      assign cbm_sws_job = {TKN_JOB_W{1'b0}};
      assign cbm_sws_cw = {TKN_CW_W{1'b0}};
      assign cbm_sws_code = {TKN_CODE_W{1'b0}};
      assign cbm_sws_iters = {TKN_ITER_W{1'b0}};
      assign cbm_lsd_start = 1'b0;
      assign cbm_sfb_rb_start = 1'b0;
      assign cbm_lsd_rd_en = 1'b0;
      assign cbm_lsd_rd_col = {TKN_COL_W{1'b0}};
      assign cbm_sws_rd_s2 = 1'b0;
    end
  endgenerate

  wire cbm_fill_unused;
  assign cbm_fill_unused = ^{cbm_wait_count, cbm_wait_in_ready};

endmodule
