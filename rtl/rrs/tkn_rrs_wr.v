// Write jobs: program requests, encoder hand-off and completions
module tkn_rrs_wr (
    clk,
    rst_n,
    wr_free,
    wr_slot,
    wr_alloc_valid,
    wr_alloc_job,
    wr_alloc_tag,
    wr_alloc_row,
    wr_sent_valid,
    wr_sent_tag,
    rrs_enc_valid,
    enc_rrs_ready,
    rrs_enc_job,
    rrs_enc_tag,
    rrs_enc_row,
    enc_rrs_done_valid,
    enc_rrs_done_job,
    enc_rrs_done_bad,
    wr_rsp_valid,
    wr_rsp_idx,
    wr_rsp_fail,
    wr_cpl_valid,
    wr_cpl_take,
    wr_cpl_record,
    wr_busy
);

  `include "tkn_defs.vh"

  // Request tags, set by tkn_rrs
  parameter integer TAGS = TKN_TAGS;

  localparam integer TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;

  // Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
  localparam integer CPL_W = TKN_JOB_W + TKN_CW_W + 4 + TKN_FL_W + 2 + TKN_CORR_W + TKN_ITER_W +
      TKN_READS_W + TKN_CODE_W + TKN_OFFSETS_W;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer IDX_W = 3;
  localparam [TKN_READS_W-1:0] READS_PROGRAM = 5'd1;

  input wire clk;
  input wire rst_n;

  output wire wr_free;
  output wire [IDX_W-1:0] wr_slot;
  input wire wr_alloc_valid;
  input wire [TKN_JOB_W-1:0] wr_alloc_job;
  input wire [TAG_W-1:0] wr_alloc_tag;
  input wire [TKN_ROW_W-1:0] wr_alloc_row;
  input wire wr_sent_valid;
  input wire [TAG_W-1:0] wr_sent_tag;

  output wire rrs_enc_valid;
  input wire enc_rrs_ready;
  output wire [TKN_JOB_W-1:0] rrs_enc_job;
  output wire [TAG_W-1:0] rrs_enc_tag;
  output wire [TKN_ROW_W-1:0] rrs_enc_row;
  input wire enc_rrs_done_valid;
  input wire [TKN_JOB_W-1:0] enc_rrs_done_job;
  input wire [TKN_MASK_W-1:0] enc_rrs_done_bad;

  input wire wr_rsp_valid;
  input wire [IDX_W-1:0] wr_rsp_idx;
  input wire wr_rsp_fail;

  output wire wr_cpl_valid;
  input wire wr_cpl_take;
  output wire [CPL_W-1:0] wr_cpl_record;
  output wire wr_busy;

  // Slots are used as a ring in admission order
  reg [SLOTS-1:0] rrs_slot_valid;
  reg [SLOTS-1:0] rrs_slot_sent;
  reg [SLOTS-1:0] rrs_slot_handed;
  reg [SLOTS-1:0] rrs_slot_rsp;
  reg [SLOTS-1:0] rrs_slot_fail;
  reg [SLOTS-1:0] rrs_slot_done;
  reg [TKN_MASK_W-1:0] rrs_slot_bad[0:SLOTS-1];
  reg [TKN_JOB_W-1:0] rrs_slot_job[0:SLOTS-1];
  reg [TAG_W-1:0] rrs_slot_tag[0:SLOTS-1];
  reg [TKN_ROW_W-1:0] rrs_slot_row[0:SLOTS-1];
  reg [SLOT_W-1:0] rrs_alloc_ptr;
  reg [SLOT_W-1:0] rrs_hand_ptr;
  reg [SLOT_W-1:0] rrs_cpl_ptr;
  reg [TKN_CW_W-1:0] rrs_cpl_cw;

  wire rrs_hand_valid;
  wire [SLOT_W-1:0] rrs_rsp_slot;
  wire rrs_cpl_fail;
  wire rrs_cpl_bad;
  wire [3:0] rrs_cpl_status;
  wire [TKN_FL_W-1:0] rrs_cpl_flags;

  integer index;

  assign wr_free = !rrs_slot_valid[rrs_alloc_ptr];
  assign wr_slot = {1'b0, rrs_alloc_ptr};
  assign rrs_rsp_slot = wr_rsp_idx[SLOT_W-1:0];

  // Slot indices travel in the tag table's context-index field
  wire rrs_unused_idx;
  assign rrs_unused_idx = wr_rsp_idx[IDX_W-1];

  // Hand pages to the encoder in order, each once its program request was taken
  assign rrs_hand_valid = rrs_slot_valid[rrs_hand_ptr] && rrs_slot_sent[rrs_hand_ptr] && !rrs_slot_handed[rrs_hand_ptr];
  assign rrs_enc_valid = rrs_hand_valid;
  assign rrs_enc_job = rrs_slot_job[rrs_hand_ptr];
  assign rrs_enc_tag = rrs_slot_tag[rrs_hand_ptr];
  assign rrs_enc_row = rrs_slot_row[rrs_hand_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrs_slot_valid  <= {SLOTS{1'b0}};
      rrs_slot_sent   <= {SLOTS{1'b0}};
      rrs_slot_handed <= {SLOTS{1'b0}};
      rrs_slot_rsp    <= {SLOTS{1'b0}};
      rrs_slot_fail   <= {SLOTS{1'b0}};
      rrs_slot_done   <= {SLOTS{1'b0}};
      rrs_alloc_ptr   <= {SLOT_W{1'b0}};
      rrs_hand_ptr    <= {SLOT_W{1'b0}};
      rrs_cpl_ptr     <= {SLOT_W{1'b0}};
      rrs_cpl_cw      <= {TKN_CW_W{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        rrs_slot_bad[index] <= {TKN_MASK_W{1'b0}};
        rrs_slot_job[index] <= {TKN_JOB_W{1'b0}};
        rrs_slot_tag[index] <= {TAG_W{1'b0}};
        rrs_slot_row[index] <= {TKN_ROW_W{1'b0}};
      end
    end else begin
      // Program request sent
      if (wr_alloc_valid) begin
        rrs_slot_valid[rrs_alloc_ptr]  <= 1'b1;
        rrs_slot_sent[rrs_alloc_ptr]   <= 1'b0;
        rrs_slot_handed[rrs_alloc_ptr] <= 1'b0;
        rrs_slot_rsp[rrs_alloc_ptr]    <= 1'b0;
        rrs_slot_done[rrs_alloc_ptr]   <= 1'b0;
        rrs_slot_job[rrs_alloc_ptr]    <= wr_alloc_job;
        rrs_slot_tag[rrs_alloc_ptr]    <= wr_alloc_tag;
        rrs_slot_row[rrs_alloc_ptr]    <= wr_alloc_row;
        rrs_alloc_ptr                  <= rrs_alloc_ptr + 1'b1;
      end

      // Program request taken on the request port
      if (wr_sent_valid) begin
        for (index = 0; index < SLOTS; index = index + 1) begin
          if (rrs_slot_valid[index] && !rrs_slot_sent[index] && (rrs_slot_tag[index] == wr_sent_tag)) begin
            rrs_slot_sent[index] <= 1'b1;
          end
        end
      end

      // Page taken by the encoder
      if (rrs_hand_valid && enc_rrs_ready) begin
        rrs_slot_handed[rrs_hand_ptr] <= 1'b1;
        rrs_hand_ptr <= rrs_hand_ptr + 1'b1;
      end

      // Page streamed, and the program response, in either order
      if (enc_rrs_done_valid) begin
        for (index = 0; index < SLOTS; index = index + 1) begin
          if (rrs_slot_valid[index] && rrs_slot_handed[index] && !rrs_slot_done[index] &&
              (rrs_slot_job[index] == enc_rrs_done_job)) begin
            rrs_slot_done[index] <= 1'b1;
            rrs_slot_bad[index]  <= enc_rrs_done_bad;
          end
        end
      end
      if (wr_rsp_valid) begin
        rrs_slot_rsp[rrs_rsp_slot]  <= 1'b1;
        rrs_slot_fail[rrs_rsp_slot] <= wr_rsp_fail;
      end

      // Eight completions in codeword order, then the slot is free
      if (wr_cpl_take) begin
        rrs_cpl_cw <= rrs_cpl_cw + 1'b1;
        if (rrs_cpl_cw == {TKN_CW_W{1'b1}}) begin
          rrs_slot_valid[rrs_cpl_ptr] <= 1'b0;
          rrs_cpl_ptr <= rrs_cpl_ptr + 1'b1;
        end
      end
    end
  end

  assign wr_cpl_valid = rrs_slot_valid[rrs_cpl_ptr] && rrs_slot_rsp[rrs_cpl_ptr] && rrs_slot_done[rrs_cpl_ptr];
  assign rrs_cpl_fail = rrs_slot_fail[rrs_cpl_ptr];
  assign rrs_cpl_bad = rrs_slot_bad[rrs_cpl_ptr][rrs_cpl_cw];
  assign rrs_cpl_status = (rrs_cpl_fail || rrs_cpl_bad) ? TKN_ST_UNCORR : TKN_ST_CLEAN;
  assign rrs_cpl_flags = {
    {(TKN_FL_W - TKN_FL_INVALID - 1) {1'b0}}, rrs_cpl_bad, 1'b0, rrs_cpl_fail
  };
  assign wr_cpl_record = {
    rrs_slot_job[rrs_cpl_ptr],
    rrs_cpl_cw,
    rrs_cpl_status,
    rrs_cpl_flags,
    TKN_DEC_NONE,
    {TKN_CORR_W{1'b0}},
    {TKN_ITER_W{1'b0}},
    READS_PROGRAM,
    TKN_CODE_NONE,
    {TKN_OFFSETS_W{1'b0}}
  };

  assign wr_busy = |rrs_slot_valid;

endmodule
