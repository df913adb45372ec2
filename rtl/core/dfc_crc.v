// Reflected CRC of the exact key

`include "dfc_defs.vh"

module dfc_crc #(
    parameter [31:0] POLY    = 32'hEDB88320,
    parameter        INDEX_W = 10
) (
    input  wire [`DFC_EX_KEY_W-1:0] key,
    output wire [      INDEX_W-1:0] index
);

  localparam KEY_BYTES = `DFC_EX_KEY_W / 8;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [31:0] CRC_FINAL_XOR = 32'hFFFFFFFF;

  reg     [31:0] crc;
  reg            feedback;
  integer        byte_index;
  integer        bit_index;

  // Shift the key in from byte 39 down to byte 0, low bit of each byte first
  always @* begin
    crc = CRC_INIT;
    for (byte_index = KEY_BYTES - 1; byte_index >= 0; byte_index = byte_index - 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        feedback = crc[0] ^ key[8*byte_index+bit_index];
        crc = (crc >> 1) ^ ({32{feedback}} & POLY);
      end
    end
    crc = crc ^ CRC_FINAL_XOR;
  end

  assign index = crc[INDEX_W-1:0];

endmodule
