module wtn_crc32
  import wtn_pkg::*;
(
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    output logic [31:0] crc_out
);

  // zlib bit order: bytes little-endian, least significant bit first
  localparam logic [31:0] POLY_REFLECTED = {<<{CRC32_POLY}};

  always_comb begin
    crc_out = crc_in ^ data;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      crc_out = {1'b0, crc_out[31:1]} ^ (crc_out[0] ? POLY_REFLECTED : '0);
    end
  end

endmodule
