// Encoder host sector intake
module tkn_enc_host (
    clk,
    rst_n,
    enc_host_start,
    enc_host_idle,
    s_host_tvalid,
    s_host_tready,
    s_host_tdata,
    s_host_tlast,
    enc_host_col_valid,
    enc_host_col_ready,
    enc_host_col_data,
    enc_host_col_bad,
    enc_host_err
);

  `include "tkn_defs.vh"

  localparam integer HOST_W = TKN_AXI_DATA_W;
  localparam integer BEAT_W = 9;
  localparam integer LAST_BEAT_INDEX = 2 * TKN_INFO_COLS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam [BEAT_W-1:0] FIRST_BEAT = {BEAT_W{1'b0}};
  localparam integer CRC_W = 32;
  localparam integer CRC_LSB = TKN_Z - CRC_W;
  localparam integer LAST_SECTOR_INDEX = TKN_CWS - 1;
  localparam [TKN_CW_W-1:0] LAST_SECTOR = LAST_SECTOR_INDEX[TKN_CW_W-1:0];
  localparam [TKN_CW_W-1:0] FIRST_SECTOR = {TKN_CW_W{1'b0}};

  // Intake states
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_DATA = 2'd1;
  localparam [STATE_W-1:0] ST_PAD = 2'd2;
  localparam [STATE_W-1:0] ST_DISCARD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire enc_host_start;
  output wire enc_host_idle;

  input wire s_host_tvalid;
  output wire s_host_tready;
  input wire [HOST_W-1:0] s_host_tdata;
  input wire s_host_tlast;

  output wire enc_host_col_valid;
  input wire enc_host_col_ready;
  output wire [TKN_Z-1:0] enc_host_col_data;
  output wire enc_host_col_bad;
  output wire enc_host_err;

  reg [STATE_W-1:0] enc_host_state_q;
  reg [BEAT_W-1:0] enc_host_beat_q;
  reg [TKN_CW_W-1:0] enc_host_sector_q;
  reg enc_host_bad_q;
  reg [HOST_W-1:0] enc_host_half_q;
  reg enc_host_err_q;

  reg enc_col_valid_s1;
  reg [TKN_Z-1:0] enc_col_data_s1;
  reg enc_col_last_s1;
  reg enc_col_bad_s1;
  reg enc_crc_term_s1;
  reg enc_crc_fold_s2;
  reg enc_crc_fold_last_s2;
  reg enc_crc_ready_q;

  wire enc_beat_odd;
  wire enc_at_last_beat;
  wire enc_col_push;
  wire enc_s1_free;
  wire enc_beat_room;
  wire enc_host_take;
  wire enc_pad_take;
  wire enc_beat_take;
  wire [HOST_W-1:0] enc_beat_data;
  wire enc_short_end;
  wire enc_long_end;
  wire enc_discard_end;
  wire enc_sector_end;
  wire enc_col_complete;
  wire [CRC_W-1:0] enc_crc_state;
  wire [CRC_W-1:0] enc_crc_insert;

  // Beat acceptance. An odd beat completes a column and needs the column
  // register, which frees when its column moves into the queue.
  assign enc_beat_odd = enc_host_beat_q[0];
  assign enc_at_last_beat = (enc_host_beat_q == LAST_BEAT);
  assign enc_col_push = enc_col_valid_s1 && enc_host_col_ready &&
      (!enc_col_last_s1 || enc_crc_ready_q);
  assign enc_s1_free = !enc_col_valid_s1 || enc_col_push;
  assign enc_beat_room = !enc_beat_odd || enc_s1_free;

  assign s_host_tready = ((enc_host_state_q == ST_DATA) && enc_beat_room) ||
      (enc_host_state_q == ST_DISCARD);

  assign enc_host_take = (enc_host_state_q == ST_DATA) && enc_beat_room && s_host_tvalid;
  assign enc_pad_take = (enc_host_state_q == ST_PAD) && enc_beat_room;
  assign enc_beat_take = enc_host_take || enc_pad_take;
  assign enc_beat_data = enc_host_take ? s_host_tdata : {HOST_W{1'b0}};
  assign enc_col_complete = enc_beat_take && enc_beat_odd;

  // Framing of the sector
  assign enc_short_end = enc_host_take && s_host_tlast && !enc_at_last_beat;
  assign enc_long_end = enc_host_take && !s_host_tlast && enc_at_last_beat;
  assign enc_discard_end = (enc_host_state_q == ST_DISCARD) && s_host_tvalid && s_host_tlast;
  assign enc_sector_end = enc_beat_take && enc_at_last_beat;

  // Sector and page sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_host_state_q  <= ST_IDLE;
      enc_host_beat_q   <= FIRST_BEAT;
      enc_host_sector_q <= FIRST_SECTOR;
      enc_host_bad_q    <= 1'b0;
      enc_host_err_q    <= 1'b0;
    end else begin
      enc_host_err_q <= enc_short_end || enc_long_end;

      if (enc_beat_take) begin
        enc_host_beat_q <= enc_at_last_beat ? FIRST_BEAT : enc_host_beat_q + 1'b1;
      end

      if (enc_sector_end) begin
        enc_host_bad_q    <= 1'b0;
        enc_host_sector_q <= enc_host_sector_q + 1'b1;
      end else if (enc_short_end) begin
        enc_host_bad_q <= 1'b1;
      end

      case (enc_host_state_q)
        ST_IDLE: begin
          if (enc_host_start) begin
            enc_host_state_q  <= ST_DATA;
            enc_host_beat_q   <= FIRST_BEAT;
            enc_host_sector_q <= FIRST_SECTOR;
            enc_host_bad_q    <= 1'b0;
          end
        end
        ST_DATA: begin
          if (enc_long_end) begin
            enc_host_state_q <= ST_DISCARD;
          end else if (enc_sector_end) begin
            enc_host_state_q <= (enc_host_sector_q == LAST_SECTOR) ? ST_IDLE : ST_DATA;
          end else if (enc_short_end) begin
            enc_host_state_q <= ST_PAD;
          end
        end
        ST_PAD: begin
          if (enc_sector_end) begin
            enc_host_state_q <= (enc_host_sector_q == LAST_SECTOR) ? ST_IDLE : ST_DATA;
          end
        end
        default: begin
          // The sector count has already wrapped when the page's last sector was long
          if (enc_discard_end) begin
            enc_host_state_q <= (enc_host_sector_q == FIRST_SECTOR) ? ST_IDLE : ST_DATA;
          end
        end
      endcase
    end
  end

  // Assemble columns from beat pairs
  always @(posedge clk) begin
    if (enc_beat_take && !enc_beat_odd) begin
      enc_host_half_q <= enc_beat_data;
    end
    if (enc_col_complete) begin
      enc_col_data_s1 <= {enc_beat_data, enc_host_half_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_col_valid_s1 <= 1'b0;
      enc_col_last_s1  <= 1'b0;
      enc_col_bad_s1   <= 1'b0;
      enc_crc_term_s1  <= 1'b0;
    end else begin
      enc_crc_term_s1 <= enc_col_complete;
      if (enc_col_complete) begin
        enc_col_valid_s1 <= 1'b1;
        enc_col_last_s1  <= enc_at_last_beat;
        enc_col_bad_s1   <= enc_at_last_beat && (enc_host_bad_q || enc_long_end);
      end else if (enc_col_push) begin
        enc_col_valid_s1 <= 1'b0;
      end
    end
  end

  // Fold each column into the CRC one cycle after its term
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_crc_fold_s2      <= 1'b0;
      enc_crc_fold_last_s2 <= 1'b0;
      enc_crc_ready_q      <= 1'b0;
    end else begin
      enc_crc_fold_s2      <= enc_crc_term_s1;
      enc_crc_fold_last_s2 <= enc_crc_term_s1 && enc_col_last_s1;
      if (enc_col_push && enc_col_last_s1) begin
        enc_crc_ready_q <= 1'b0;
      end else if (enc_crc_fold_s2 && enc_crc_fold_last_s2) begin
        enc_crc_ready_q <= 1'b1;
      end
    end
  end

  tkn_crc32 u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .crc_term_en  (enc_crc_term_s1),
      .crc_term_tail(enc_col_last_s1),
      .crc_data     (enc_col_data_s1),
      .crc_fold_en  (enc_crc_fold_s2),
      .crc_fold_tail(enc_crc_fold_last_s2),
      .crc_init     (enc_col_push && enc_col_last_s1),
      .crc_state    (enc_crc_state)
  );

  // The register holds the complemented CRC, which is what a misframed
  // sector carries
  assign enc_crc_insert = enc_col_bad_s1 ? enc_crc_state : ~enc_crc_state;

  assign enc_host_col_valid = enc_col_valid_s1 && (!enc_col_last_s1 || enc_crc_ready_q);
  assign enc_host_col_data = enc_col_last_s1 ? {enc_crc_insert, enc_col_data_s1[CRC_LSB-1:0]} :
      enc_col_data_s1;
  assign enc_host_col_bad = enc_col_bad_s1;
  assign enc_host_err = enc_host_err_q;
  assign enc_host_idle = (enc_host_state_q == ST_IDLE);

endmodule
