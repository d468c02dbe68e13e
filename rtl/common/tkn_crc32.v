// CRC-32 slice

module tkn_crc32 #(
    parameter BYTES   = 8,
    parameter COUNT_W = value_bits(BYTES)
) (
    input  wire [       31:0] crc_in,
    input  wire [8*BYTES-1:0] data,
    input  wire [COUNT_W-1:0] nbytes,
    output reg  [       31:0] crc_out
);

  function integer value_bits;
    input integer value;
    begin
      value_bits = 1;
      while ((1 << value_bits) <= value) begin
        value_bits = value_bits + 1;
      end
    end
  endfunction

  localparam CRC_W = 32;
  localparam BYTE_W = 8;
  localparam [CRC_W-1:0] POLYNOMIAL = 32'hEDB88320;

  // Fold one byte, least significant bit first
  function [CRC_W-1:0] fold_byte;
    input [CRC_W-1:0] fold_state;
    input [BYTE_W-1:0] fold_value;
    integer bit_index;
    begin
      fold_byte = fold_state ^ {{(CRC_W - BYTE_W) {1'b0}}, fold_value};
      for (bit_index = 0; bit_index < BYTE_W; bit_index = bit_index + 1) begin
        fold_byte = (fold_byte >> 1) ^ (POLYNOMIAL & {CRC_W{fold_byte[0]}});
      end
    end
  endfunction

  // Every prefix is folded as a plain XOR chain and selected at the end. The
  // byte count then adds one mux level rather than one per byte.
  wire [(BYTES+1)*CRC_W-1:0] prefix;

  assign prefix[CRC_W-1:0] = crc_in;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
      assign prefix[(byte_index+1)*CRC_W+:CRC_W] = fold_byte(
          prefix[byte_index*CRC_W+:CRC_W], data[byte_index*BYTE_W+:BYTE_W]
      );
    end
  endgenerate

  // Select the prefix of nbytes bytes
  integer count;
  always @(*) begin
    crc_out = crc_in;
    for (count = 1; count <= BYTES; count = count + 1) begin
      if (nbytes == count[COUNT_W-1:0]) begin
        crc_out = prefix[count*CRC_W+:CRC_W];
      end
    end
  end

endmodule
