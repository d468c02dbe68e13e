// CRC-32 of one column block, in matrix form
module tkn_crc32 (
    clk,
    rst_n,
    crc_term_en,
    crc_term_tail,
    crc_data,
    crc_fold_en,
    crc_fold_tail,
    crc_init,
    crc_state
);

  `include "tkn_defs.vh"

  localparam integer CRC_W = 32;
  localparam integer DATA_W = TKN_Z;
  localparam integer FULL_BYTES = DATA_W / 8;
  localparam integer TAIL_BYTES = 12;
  localparam integer TAIL_W = 8 * TAIL_BYTES;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  input wire clk;
  input wire rst_n;
  input wire crc_term_en;
  input wire crc_term_tail;
  input wire [DATA_W-1:0] crc_data;
  input wire crc_fold_en;
  input wire crc_fold_tail;
  input wire crc_init;
  output reg [CRC_W-1:0] crc_state;

  // Advance a reflected CRC over bits, least significant bit first
  function [CRC_W-1:0] crc_bits;
    input [CRC_W-1:0] state;
    input [DATA_W-1:0] bits;
    input integer nbits;
    integer step;
    reg [CRC_W-1:0] value;
    begin
      value = state;
      for (step = 0; step < nbits; step = step + 1) begin
        if (value[0] ^ bits[step]) begin
          value = (value >> 1) ^ CRC_POLY;
        end else begin
          value = value >> 1;
        end
      end
      crc_bits = value;
    end
  endfunction

  // Row o holds the state bits that feed output bit o after nbytes zero bytes
  function [CRC_W*CRC_W-1:0] state_matrix;
    input integer nbytes;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      state_matrix = {(CRC_W * CRC_W) {1'b0}};
      for (column = 0; column < CRC_W; column = column + 1) begin
        image = crc_bits({{(CRC_W - 1) {1'b0}}, 1'b1} << column, {DATA_W{1'b0}}, 8 * nbytes);
        for (row = 0; row < CRC_W; row = row + 1) begin
          state_matrix[row*CRC_W+column] = image[row];
        end
      end
    end
  endfunction

  // Row o holds the data bits that feed output bit o from a zero state
  function [CRC_W*DATA_W-1:0] data_matrix;
    input integer nbytes;
    integer column;
    integer row;
    reg [CRC_W-1:0] image;
    begin
      data_matrix = {(CRC_W * DATA_W) {1'b0}};
      for (column = 0; column < 8 * nbytes; column = column + 1) begin
        image = crc_bits({CRC_W{1'b0}}, {{(DATA_W - 1) {1'b0}}, 1'b1} << column, 8 * nbytes);
        for (row = 0; row < CRC_W; row = row + 1) begin
          data_matrix[row*DATA_W+column] = image[row];
        end
      end
    end
  endfunction

  localparam [CRC_W*CRC_W-1:0] STATE_FULL = state_matrix(FULL_BYTES);
  localparam [CRC_W*CRC_W-1:0] STATE_TAIL = state_matrix(TAIL_BYTES);
  localparam [CRC_W*DATA_W-1:0] DATA_FULL = data_matrix(FULL_BYTES);

  reg [DATA_W-1:0] crc_term_data;
  reg [CRC_W-1:0] crc_term;
  reg [CRC_W-1:0] crc_term_q;
  reg [CRC_W-1:0] crc_carry;

  integer term_row;
  integer carry_row;

  // Column term from a zero state, registered before the loop. Zero bytes
  // ahead of a message leave a zero state unchanged, so the tail's bytes
  // are moved to the top of the column and share the full-column matrix.
  always @(*) begin
    crc_term_data = crc_term_tail ? {crc_data[TAIL_W-1:0], {(DATA_W - TAIL_W) {1'b0}}} : crc_data;
    for (term_row = 0; term_row < CRC_W; term_row = term_row + 1) begin
      crc_term[term_row] = ^(DATA_FULL[term_row*DATA_W+:DATA_W] & crc_term_data);
    end
  end

  // State carried over the column's bytes
  always @(*) begin
    for (carry_row = 0; carry_row < CRC_W; carry_row = carry_row + 1) begin
      crc_carry[carry_row] = crc_fold_tail ? ^(STATE_TAIL[carry_row*CRC_W+:CRC_W] & crc_state) :
          ^(STATE_FULL[carry_row*CRC_W+:CRC_W] & crc_state);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_term_q <= {CRC_W{1'b0}};
      crc_state  <= CRC_INIT;
    end else begin
      if (crc_term_en) begin
        crc_term_q <= crc_term;
      end
      if (crc_init) begin
        crc_state <= CRC_INIT;
      end else if (crc_fold_en) begin
        crc_state <= crc_carry ^ crc_term_q;
      end
    end
  end

endmodule
