// CRC-16 of the header fields, byte 0 first and each byte MSB first.
module bnh_hdr_crc
  import bnh_pkg::*;
(
    input  logic [HDR_FIELD_W-1:0] fields,
    output logic [  HDR_CRC_W-1:0] crc
);

  localparam logic [HDR_CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam int unsigned FIELD_BYTES = HDR_FIELD_W / 8;

  logic [HDR_CRC_W-1:0] state;

  always_comb begin
    state = '1;
    for (int byte_index = 0; byte_index < FIELD_BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (state[HDR_CRC_W-1] ^ fields[8*byte_index+bit_index]) begin
          state = {state[HDR_CRC_W-2:0], 1'b0} ^ CRC_POLY;
        end else begin
          state = {state[HDR_CRC_W-2:0], 1'b0};
        end
      end
    end
  end

  assign crc = state;

endmodule
