// Codeword buffer manager
module tkn_cbm (
    clk,
    rst_n,
    cbm_ing_avail,
    ing_cbm_take,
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
    bfd_busy,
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
    cbm_out_valid,
    out_cbm_ready,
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
    out_cbm_free
);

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
  output wire cbm_ing_avail;
  input wire ing_cbm_take;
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
  input wire bfd_busy;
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

  // Output
  output wire cbm_out_valid;
  input wire out_cbm_ready;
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
  output wire [TKN_Z-1:0] cbm_out_rd_data;
  input wire out_cbm_free;

  reg                             open_q;
  reg  [     TKN_SLOTS*OWN_W-1:0] owner_q;

  // Ingest slots in take order: the one whose codeword awaits its done, then
  // the one being filled
  reg  [         ING_COUNT_W-1:0] ing_count_q;
  reg  [          TKN_SLOT_W-1:0] ing_head_q;
  reg  [          TKN_SLOT_W-1:0] ing_tail_q;
  reg  [          TKN_SLOT_W-1:0] ing_wr_q;

  // Decoder pair
  reg                             dec_busy_q;
  reg  [          TKN_SLOT_W-1:0] rx_slot_q;
  reg  [          TKN_SLOT_W-1:0] dec_slot_q;
  reg                             fresh_q;
  reg  [          TKN_SLOT_W-1:0] fresh_slot_q;

  // Output queue in arrival order and the slot output holds
  reg  [TKN_SLOTS*TKN_SLOT_W-1:0] outq_q;
  reg  [             COUNT_W-1:0] outq_count_q;
  reg  [TKN_SLOTS*TKN_SLOT_W-1:0] outq_next;
  reg  [             COUNT_W-1:0] outq_count_next;
  reg                             out_busy_q;
  reg  [          TKN_SLOT_W-1:0] out_slot_q;

  // Slot metadata, one word per slot
  reg  [    TKN_SLOTS*META_W-1:0] meta_q;
  wire [              META_W-1:0] ing_meta;
  wire [              META_W-1:0] rx_meta;
  wire [              META_W-1:0] dec_result;
  wire [              META_W-1:0] dec_meta;
  wire [              META_W-1:0] head_meta;

  reg  [           TKN_SLOTS-1:0] free_mask;
  reg  [             COUNT_W-1:0] free_count;
  reg  [          TKN_SLOT_W-1:0] free_low;
  reg  [          TKN_SLOT_W-1:0] free_high;

  wire                            free_any;
  wire                            priority_hold;
  wire                            wait_in_valid;
  wire                            wait_valid;
  wire [          TKN_SLOT_W-1:0] wait_head;
  wire [             COUNT_W-1:0] wait_count_unused;
  wire                            done_wait;
  wire                            done_out;
  wire                            start;
  wire                            dec_done;
  wire                            out_take;
  wire                            out_release;
  wire [          TKN_SLOT_W-1:0] outq_head;
  wire [          TKN_SLOT_W-1:0] ing_wr_slot;
  wire                            dec_active;
  wire [          TKN_SLOT_W-1:0] rx_slot;
  wire [          TKN_SLOT_W-1:0] dec_slot;
  wire                            out_active;
  wire [          TKN_SLOT_W-1:0] out_slot;
  wire                            wait_in_ready_unused;

  // Open the ingest side one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Find free slots: the decoder takes the lowest, ingest the highest
  integer slot_index;
  integer entry;
  always @(*) begin
    free_count = {COUNT_W{1'b0}};
    free_low   = {TKN_SLOT_W{1'b0}};
    free_high  = {TKN_SLOT_W{1'b0}};
    for (slot_index = 0; slot_index < TKN_SLOTS; slot_index = slot_index + 1) begin
      free_mask[slot_index] = (owner_q[slot_index*OWN_W+:OWN_W] == OWN_FREE);
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, free_mask[slot_index]};
    end
    for (slot_index = TKN_SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (free_mask[slot_index]) begin
        free_low = slot_index[TKN_SLOT_W-1:0];
      end
    end
    for (slot_index = 0; slot_index < TKN_SLOTS; slot_index = slot_index + 1) begin
      if (free_mask[slot_index]) begin
        free_high = slot_index[TKN_SLOT_W-1:0];
      end
    end
  end

  assign free_any = (free_mask != {TKN_SLOTS{1'b0}});

  // Keep the last free slot for a waiting codeword's decision word while the
  // decoder is idle. This also keeps the two free-slot picks apart.
  assign priority_hold = !dec_busy_q && wait_valid && (free_count <= ONE_FREE);
  assign cbm_ing_avail = open_q && free_any && !priority_hold;

  // Route a finished codeword
  assign done_wait = ing_cbm_done_valid && (ing_cbm_done_kind == TKN_KIND_DECODE);
  assign done_out = ing_cbm_done_valid && (ing_cbm_done_kind != TKN_KIND_DECODE);
  assign wait_in_valid = done_wait;

  tkn_fifo #(
      .WIDTH(TKN_SLOT_W),
      .DEPTH(TKN_SLOTS)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wait_in_valid),
      .in_ready (wait_in_ready_unused),
      .in_data  (ing_head_q),
      .out_valid(wait_valid),
      .out_ready(start),
      .out_data (wait_head),
      .count    (wait_count_unused)
  );

  // Track the ingest slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_count_q <= ING_NONE;
      ing_head_q  <= {TKN_SLOT_W{1'b0}};
      ing_tail_q  <= {TKN_SLOT_W{1'b0}};
      ing_wr_q    <= {TKN_SLOT_W{1'b0}};
    end else begin
      if (ing_cbm_take) begin
        ing_tail_q <= free_high;
        if (ing_count_q == ING_NONE || ing_cbm_done_valid) begin
          ing_head_q <= free_high;
        end
        if (!ing_cbm_done_valid) begin
          ing_count_q <= ing_count_q + 1'b1;
        end
      end else if (ing_cbm_done_valid) begin
        ing_head_q  <= ing_tail_q;
        ing_count_q <= ing_count_q - 1'b1;
      end

      // Column 0 opens the newest slot for writing
      if (ing_cbm_wr_en && ing_cbm_wr_col == FIRST_COL) begin
        ing_wr_q <= ing_tail_q;
      end
    end
  end

  assign ing_wr_slot = (ing_cbm_wr_col == FIRST_COL) ? ing_tail_q : ing_wr_q;

  // Dispatch the oldest waiting codeword with a free decision slot
  assign start = open_q && !dec_busy_q && !bfd_busy && wait_valid && free_any;
  assign dec_done = dec_busy_q && bfd_cbm_done;

  assign cbm_bfd_start = start;
  assign cbm_bfd_copy = start && fresh_q && (wait_head == fresh_slot_q);
  assign cbm_bfd_weight = meta_q[wait_head*META_W+M_WEIGHT+:TKN_WEIGHT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_busy_q   <= 1'b0;
      rx_slot_q    <= {TKN_SLOT_W{1'b0}};
      dec_slot_q   <= {TKN_SLOT_W{1'b0}};
      fresh_q      <= 1'b0;
      fresh_slot_q <= {TKN_SLOT_W{1'b0}};
    end else begin
      if (start) begin
        dec_busy_q <= 1'b1;
        rx_slot_q  <= wait_head;
        dec_slot_q <= free_low;
      end else if (dec_done) begin
        dec_busy_q <= 1'b0;
      end
      fresh_q      <= done_wait;
      fresh_slot_q <= ing_head_q;
    end
  end

  // Queue slots for output. A decoder result and a clean or erased codeword
  // can arrive in one cycle, and the decoder's codeword is the older one.
  assign out_take = cbm_out_valid && out_cbm_ready;
  assign out_release = out_busy_q && out_cbm_free;
  assign outq_head = outq_q[TKN_SLOT_W-1:0];

  always @(*) begin
    entry = 0;
    outq_next = outq_q;
    outq_count_next = outq_count_q;
    if (out_take) begin
      outq_next = {{TKN_SLOT_W{1'b0}}, outq_q[TKN_SLOTS*TKN_SLOT_W-1:TKN_SLOT_W]};
      outq_count_next = outq_count_next - 1'b1;
    end
    if (dec_done) begin
      for (entry = 0; entry < TKN_SLOTS; entry = entry + 1) begin
        if (outq_count_next == entry[COUNT_W-1:0]) begin
          outq_next[entry*TKN_SLOT_W+:TKN_SLOT_W] = dec_slot_q;
        end
      end
      outq_count_next = outq_count_next + 1'b1;
    end
    if (done_out) begin
      for (entry = 0; entry < TKN_SLOTS; entry = entry + 1) begin
        if (outq_count_next == entry[COUNT_W-1:0]) begin
          outq_next[entry*TKN_SLOT_W+:TKN_SLOT_W] = ing_head_q;
        end
      end
      outq_count_next = outq_count_next + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outq_q       <= {(TKN_SLOTS * TKN_SLOT_W) {1'b0}};
      outq_count_q <= {COUNT_W{1'b0}};
      out_busy_q   <= 1'b0;
      out_slot_q   <= {TKN_SLOT_W{1'b0}};
    end else begin
      outq_q       <= outq_next;
      outq_count_q <= outq_count_next;
      if (out_take) begin
        out_busy_q <= 1'b1;
        out_slot_q <= outq_head;
      end else if (out_release) begin
        out_busy_q <= 1'b0;
      end
    end
  end

  // Hand ownership on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= {TKN_SLOTS{OWN_FREE}};
    end else begin
      if (ing_cbm_take) begin
        owner_q[free_high*OWN_W+:OWN_W] <= OWN_ING;
      end
      if (done_wait) begin
        owner_q[ing_head_q*OWN_W+:OWN_W] <= OWN_WAIT;
      end
      if (done_out) begin
        owner_q[ing_head_q*OWN_W+:OWN_W] <= OWN_OUTQ;
      end
      if (start) begin
        owner_q[wait_head*OWN_W+:OWN_W] <= OWN_BFD_RX;
        owner_q[free_low*OWN_W+:OWN_W]  <= OWN_BFD_DEC;
      end
      if (dec_done) begin
        owner_q[rx_slot_q*OWN_W+:OWN_W]  <= OWN_FREE;
        owner_q[dec_slot_q*OWN_W+:OWN_W] <= OWN_OUTQ;
      end
      if (out_take) begin
        owner_q[outq_head*OWN_W+:OWN_W] <= OWN_OUT;
      end
      if (out_release) begin
        owner_q[out_slot_q*OWN_W+:OWN_W] <= OWN_FREE;
      end
    end
  end

  // Record what each slot holds. The decision slot inherits the received
  // slot's fields with the decoder's results.
  assign ing_meta = {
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
  assign rx_meta = meta_q[rx_slot_q*META_W+:META_W];
  assign dec_result = {
    {(META_W - M_CORR - TKN_CORR_W) {1'b0}},
    bfd_cbm_done_corr,
    bfd_cbm_done_iters,
    {(M_ITERS - M_OK - 1) {1'b0}},
    bfd_cbm_done_ok,
    {M_OK{1'b0}}
  };
  assign dec_meta = (rx_meta & ~RESULT_MASK) | dec_result;

  genvar slot;
  generate
    for (slot = 0; slot < TKN_SLOTS; slot = slot + 1) begin : g_meta
      localparam [TKN_SLOT_W-1:0] SLOT_ID = slot;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          meta_q[slot*META_W+:META_W] <= {META_W{1'b0}};
        end else if (ing_cbm_done_valid && ing_head_q == SLOT_ID) begin
          meta_q[slot*META_W+:META_W] <= ing_meta;
        end else if (dec_done && dec_slot_q == SLOT_ID) begin
          meta_q[slot*META_W+:META_W] <= dec_meta;
        end
      end
    end
  endgenerate

  // Serve the hard output queue. The soft working set is served ahead of it
  // once the soft path exists.
  assign head_meta = meta_q[outq_head*META_W+:META_W];
  assign cbm_out_valid = (outq_count_q != {COUNT_W{1'b0}});
  assign cbm_out_kind = head_meta[M_KIND+:TKN_KIND_W];
  assign cbm_out_dec_ok = head_meta[M_OK];
  assign cbm_out_job = head_meta[M_JOB+:TKN_JOB_W];
  assign cbm_out_cw = head_meta[M_CW+:TKN_CW_W];
  assign cbm_out_tag = head_meta[M_TAG+:TKN_TAG_W];
  assign cbm_out_code = head_meta[M_CODE+:TKN_CODE_W];
  assign cbm_out_iters = head_meta[M_ITERS+:TKN_ITER_W];
  assign cbm_out_corr = head_meta[M_CORR+:TKN_CORR_W];
  assign cbm_out_weight = head_meta[M_WEIGHT+:TKN_WEIGHT_W];
  assign cbm_out_ones = head_meta[M_ONES+:TKN_ONES_W];

  // Route the RAM ports to the slots their clients own. A client may use its
  // port in the cycle it is handed the slot.
  assign dec_active = dec_busy_q || start;
  assign rx_slot = start ? wait_head : rx_slot_q;
  assign dec_slot = start ? free_low : dec_slot_q;
  assign out_active = out_busy_q || out_take;
  assign out_slot = out_take ? outq_head : out_slot_q;

  tkn_cbm_bank u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .ing_wr_en  (ing_cbm_wr_en),
      .ing_wr_slot(ing_wr_slot),
      .ing_wr_col (ing_cbm_wr_col),
      .ing_wr_data(ing_cbm_wr_data),
      .dec_wr_en  (bfd_cbm_dec_wr_en && dec_active),
      .dec_wr_slot(dec_slot),
      .dec_wr_col (bfd_cbm_dec_wr_col),
      .dec_wr_data(bfd_cbm_dec_wr_data),
      .rx_rd_en   (bfd_cbm_rx_rd_en && dec_active),
      .rx_rd_slot (rx_slot),
      .rx_rd_col  (bfd_cbm_rx_rd_col),
      .rx_rd_data (cbm_bfd_rx_rd_data),
      .dec_rd_en  (bfd_cbm_dec_rd_en && dec_active),
      .dec_rd_slot(dec_slot),
      .dec_rd_col (bfd_cbm_dec_rd_col),
      .dec_rd_data(cbm_bfd_dec_rd_data),
      .out_rd_en  (out_cbm_rd_en && out_active),
      .out_rd_slot(out_slot),
      .out_rd_col (out_cbm_rd_col),
      .out_rd_data(cbm_out_rd_data)
  );

endmodule
