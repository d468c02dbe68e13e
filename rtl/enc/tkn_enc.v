// Write-path encoder
module tkn_enc (
    clk,
    rst_n,
    s_host_tvalid,
    s_host_tready,
    s_host_tdata,
    s_host_tlast,
    m_wr_tvalid,
    m_wr_tready,
    m_wr_tdata,
    m_wr_tlast,
    m_wr_tid,
    rrs_enc_valid,
    enc_rrs_ready,
    rrs_enc_job,
    rrs_enc_tag,
    rrs_enc_row,
    enc_rrs_done_valid,
    enc_rrs_done_job,
    enc_rrs_done_bad,
    enc_reg_host_err
);

  `include "tkn_defs.vh"

  localparam integer HOST_W = TKN_AXI_DATA_W;
  localparam integer WORD_W = 16;
  localparam integer WORD_IDX_W = 3;
  localparam integer PAR_W = 4;
  localparam integer QUEUE_W = TKN_Z + 1;
  localparam integer QUEUE_DEPTH = 1;
  localparam integer QUEUE_COUNT_W = 1;
  localparam [WORD_IDX_W-1:0] LAST_WORD = 3'd7;
  localparam integer LAST_COL_INDEX = TKN_COLS - 1;
  localparam [TKN_COL_W-1:0] LAST_COL = LAST_COL_INDEX[TKN_COL_W-1:0];
  localparam integer LAST_INFO_INDEX = TKN_INFO_COLS - 1;
  localparam [TKN_COL_W-1:0] LAST_INFO_COL = LAST_INFO_INDEX[TKN_COL_W-1:0];
  localparam [TKN_COL_W-1:0] FIRST_PAR_COL = TKN_INFO_COLS[TKN_COL_W-1:0];
  localparam integer LAST_CW_INDEX = TKN_CWS - 1;
  localparam [TKN_CW_W-1:0] LAST_CW = LAST_CW_INDEX[TKN_CW_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire s_host_tvalid;
  output wire s_host_tready;
  input wire [HOST_W-1:0] s_host_tdata;
  input wire s_host_tlast;

  output wire m_wr_tvalid;
  input wire m_wr_tready;
  output wire [WORD_W-1:0] m_wr_tdata;
  output wire m_wr_tlast;
  output wire [TKN_TAG_W-1:0] m_wr_tid;

  input wire rrs_enc_valid;
  output wire enc_rrs_ready;
  input wire [TKN_JOB_W-1:0] rrs_enc_job;
  input wire [TKN_TAG_W-1:0] rrs_enc_tag;
  input wire [TKN_ROW_W-1:0] rrs_enc_row;

  output wire enc_rrs_done_valid;
  output wire [TKN_JOB_W-1:0] enc_rrs_done_job;
  output wire [TKN_MASK_W-1:0] enc_rrs_done_bad;
  output wire enc_reg_host_err;

  reg enc_live_q;

  // Page on the channel stream and the page after it
  reg enc_cur_valid_q;
  reg [TKN_JOB_W-1:0] enc_cur_job_q;
  reg [TKN_TAG_W-1:0] enc_cur_tag_q;
  reg [TKN_ROW_W-1:0] enc_cur_row_q;
  reg enc_nxt_valid_q;
  reg [TKN_JOB_W-1:0] enc_nxt_job_q;
  reg [TKN_TAG_W-1:0] enc_nxt_tag_q;
  reg [TKN_ROW_W-1:0] enc_nxt_row_q;

  // Column being streamed
  reg enc_col_valid_q;
  reg [TKN_Z-1:0] enc_col_q;
  reg [TKN_COL_W-1:0] enc_col_index_q;
  reg [TKN_COL_W-1:0] enc_next_col_q;
  reg [WORD_IDX_W-1:0] enc_word_q;
  reg [TKN_CW_W-1:0] enc_cw_q;
  reg [TKN_MASK_W-1:0] enc_bad_q;
  reg enc_armed_q;

  // Channel stream register and page end
  reg enc_wr_valid_q;
  reg [WORD_W-1:0] enc_wr_data_q;
  reg enc_wr_last_q;
  reg [TKN_TAG_W-1:0] enc_wr_tid_q;
  reg enc_wr_page_end_q;
  reg enc_done_valid_q;
  reg [TKN_JOB_W-1:0] enc_done_job_q;
  reg [TKN_MASK_W-1:0] enc_done_bad_q;

  reg [WORD_W-1:0] enc_word_data;
  reg [TKN_MASK_W-1:0] enc_bad_next;

  wire enc_page_take;
  wire enc_host_idle;
  wire enc_host_col_valid;
  wire enc_host_col_ready;
  wire [TKN_Z-1:0] enc_host_col_data;
  wire enc_host_col_bad;
  wire enc_host_err;

  wire enc_queue_valid;
  wire enc_queue_pop;
  wire [QUEUE_W-1:0] enc_queue_data;
  wire [QUEUE_COUNT_W-1:0] enc_queue_count_unused;

  wire enc_out_room;
  wire enc_word_take;
  wire enc_col_end;
  wire enc_cw_end;
  wire enc_page_end;
  wire enc_col_free;
  wire enc_next_info;
  wire enc_load_info;
  wire enc_load_par;
  wire enc_load;
  wire [PAR_W-1:0] enc_par_index;
  wire enc_par_ready;
  wire [TKN_Z-1:0] enc_par_data;
  wire enc_seed_load;
  wire [TKN_CW_W-1:0] enc_seed_cw;
  wire [TKN_ROW_W-1:0] enc_seed_row;
  wire [WORD_W-1:0] enc_keystream;

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_live_q <= 1'b0;
    end else begin
      enc_live_q <= 1'b1;
    end
  end

  // Take a page while the host side is idle and the page queue has room
  assign enc_rrs_ready = enc_live_q && enc_host_idle && !enc_nxt_valid_q;
  assign enc_page_take = rrs_enc_valid && enc_rrs_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_cur_valid_q <= 1'b0;
      enc_nxt_valid_q <= 1'b0;
    end else if (enc_page_end) begin
      enc_cur_valid_q <= enc_nxt_valid_q || enc_page_take;
      enc_nxt_valid_q <= 1'b0;
    end else if (enc_page_take) begin
      enc_cur_valid_q <= 1'b1;
      enc_nxt_valid_q <= enc_cur_valid_q;
    end
  end

  always @(posedge clk) begin
    if (enc_page_end) begin
      enc_cur_job_q <= enc_nxt_valid_q ? enc_nxt_job_q : rrs_enc_job;
      enc_cur_tag_q <= enc_nxt_valid_q ? enc_nxt_tag_q : rrs_enc_tag;
      enc_cur_row_q <= enc_nxt_valid_q ? enc_nxt_row_q : rrs_enc_row;
    end else if (enc_page_take && !enc_cur_valid_q) begin
      enc_cur_job_q <= rrs_enc_job;
      enc_cur_tag_q <= rrs_enc_tag;
      enc_cur_row_q <= rrs_enc_row;
    end
    if (enc_page_take && enc_cur_valid_q && !enc_page_end) begin
      enc_nxt_job_q <= rrs_enc_job;
      enc_nxt_tag_q <= rrs_enc_tag;
      enc_nxt_row_q <= rrs_enc_row;
    end
  end

  // Host sectors to columns with the CRC in place
  tkn_enc_host u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .enc_host_start    (enc_page_take),
      .enc_host_idle     (enc_host_idle),
      .s_host_tvalid     (s_host_tvalid),
      .s_host_tready     (s_host_tready),
      .s_host_tdata      (s_host_tdata),
      .s_host_tlast      (s_host_tlast),
      .enc_host_col_valid(enc_host_col_valid),
      .enc_host_col_ready(enc_host_col_ready),
      .enc_host_col_data (enc_host_col_data),
      .enc_host_col_bad  (enc_host_col_bad),
      .enc_host_err      (enc_host_err)
  );

  // Column queue ahead of the channel stream. A column streams for eight
  // cycles and the host refills the queue in three, so one entry keeps the
  // channel stream free of gaps.
  tkn_fifo #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_host_col_valid),
      .in_ready (enc_host_col_ready),
      .in_data  ({enc_host_col_bad, enc_host_col_data}),
      .out_valid(enc_queue_valid),
      .out_ready(enc_queue_pop),
      .out_data (enc_queue_data),
      .count    (enc_queue_count_unused)
  );

  // Word sequencing
  assign enc_out_room = !enc_wr_valid_q || m_wr_tready;
  assign enc_word_take = enc_col_valid_q && enc_armed_q && enc_out_room;
  assign enc_col_end = enc_word_take && (enc_word_q == LAST_WORD);
  assign enc_cw_end = enc_col_end && (enc_col_index_q == LAST_COL);
  assign enc_page_end = enc_cw_end && (enc_cw_q == LAST_CW);

  // Load the next column as the last word of the current one leaves
  assign enc_col_free = !enc_col_valid_q || enc_col_end;
  assign enc_next_info = (enc_next_col_q <= LAST_INFO_COL);
  assign enc_load_info = enc_col_free && enc_next_info && enc_queue_valid;
  assign enc_load_par = enc_col_free && !enc_next_info && enc_par_ready;
  assign enc_load = enc_load_info || enc_load_par;
  assign enc_queue_pop = enc_load_info;
  assign enc_par_index = enc_next_col_q[PAR_W-1:0] - FIRST_PAR_COL[PAR_W-1:0];

  always @(*) begin
    enc_bad_next = enc_page_end ? {TKN_MASK_W{1'b0}} : enc_bad_q;
    if (enc_load_info && enc_next_col_q == LAST_INFO_COL) begin
      enc_bad_next[enc_cw_q] = enc_queue_data[TKN_Z];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_col_valid_q <= 1'b0;
      enc_col_index_q <= {TKN_COL_W{1'b0}};
      enc_next_col_q  <= {TKN_COL_W{1'b0}};
      enc_word_q      <= {WORD_IDX_W{1'b0}};
      enc_cw_q        <= {TKN_CW_W{1'b0}};
      enc_bad_q       <= {TKN_MASK_W{1'b0}};
    end else begin
      enc_bad_q <= enc_bad_next;
      if (enc_load) begin
        enc_col_valid_q <= 1'b1;
        enc_col_index_q <= enc_next_col_q;
        enc_next_col_q  <= (enc_next_col_q == LAST_COL) ? {TKN_COL_W{1'b0}} : enc_next_col_q + 1'b1;
        enc_word_q      <= {WORD_IDX_W{1'b0}};
      end else if (enc_col_end) begin
        enc_col_valid_q <= 1'b0;
      end else if (enc_word_take) begin
        enc_word_q <= enc_word_q + 1'b1;
      end
      if (enc_cw_end) begin
        enc_cw_q <= enc_cw_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_load) begin
      enc_col_q <= enc_load_info ? enc_queue_data[TKN_Z-1:0] : enc_par_data;
    end
  end

  // Information columns feed the parity rows, parity blocks come back
  tkn_enc_par u_par (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_fold_start(enc_load_info),
      .enc_fold_col  (enc_next_col_q),
      .enc_col_data  (enc_col_q),
      .enc_par_take  (enc_load_par),
      .enc_par_index (enc_par_index),
      .enc_par_ready (enc_par_ready),
      .enc_par_data  (enc_par_data)
  );

  // Seed the keystream of the next codeword as the current one ends, or
  // as soon as a page arrives when none was known
  assign enc_seed_load = enc_cw_end || (!enc_armed_q && enc_cur_valid_q);
  assign enc_seed_cw   = enc_cw_end ? enc_cw_q + 1'b1 : enc_cw_q;
  assign enc_seed_row  = (enc_cw_end && enc_cw_q == LAST_CW) ? enc_nxt_row_q : enc_cur_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_armed_q <= 1'b0;
    end else if (enc_page_end) begin
      enc_armed_q <= enc_nxt_valid_q;
    end else if (enc_seed_load) begin
      enc_armed_q <= 1'b1;
    end
  end

  tkn_scr_lfsr u_lfsr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (enc_seed_load),
      .seed_cw  (enc_seed_cw),
      .seed_row (enc_seed_row),
      .advance  (enc_word_take),
      .keystream(enc_keystream)
  );

  // Select the word of the column
  integer word;
  always @(*) begin
    enc_word_data = {WORD_W{1'b0}};
    for (word = 0; word < TKN_BEATS_PER_COL; word = word + 1) begin
      enc_word_data = enc_word_data | ({WORD_W{enc_word_q == word[WORD_IDX_W-1:0]}} &
          enc_col_q[word*WORD_W+:WORD_W]);
    end
  end

  // Scramble into the stream register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_wr_valid_q    <= 1'b0;
      enc_wr_data_q     <= {WORD_W{1'b0}};
      enc_wr_last_q     <= 1'b0;
      enc_wr_tid_q      <= {TKN_TAG_W{1'b0}};
      enc_wr_page_end_q <= 1'b0;
    end else if (enc_word_take) begin
      enc_wr_valid_q    <= 1'b1;
      enc_wr_data_q     <= enc_word_data ^ enc_keystream;
      enc_wr_last_q     <= enc_cw_end;
      enc_wr_tid_q      <= enc_cur_tag_q;
      enc_wr_page_end_q <= enc_page_end;
    end else if (m_wr_tready) begin
      enc_wr_valid_q <= 1'b0;
    end
  end

  // Report the page after its last beat has gone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_done_valid_q <= 1'b0;
      enc_done_job_q   <= {TKN_JOB_W{1'b0}};
      enc_done_bad_q   <= {TKN_MASK_W{1'b0}};
    end else begin
      enc_done_valid_q <= enc_wr_valid_q && m_wr_tready && enc_wr_page_end_q;
      if (enc_page_end) begin
        enc_done_job_q <= enc_cur_job_q;
        enc_done_bad_q <= enc_bad_q;
      end
    end
  end

  assign m_wr_tvalid = enc_wr_valid_q;
  assign m_wr_tdata = enc_wr_data_q;
  assign m_wr_tlast = enc_wr_last_q;
  assign m_wr_tid = enc_wr_tid_q;
  assign enc_rrs_done_valid = enc_done_valid_q;
  assign enc_rrs_done_job = enc_done_job_q;
  assign enc_rrs_done_bad = enc_done_bad_q;
  assign enc_reg_host_err = enc_host_err;

endmodule
