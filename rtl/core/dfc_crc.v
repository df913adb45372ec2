// Reflected CRC of the exact key

`include "dfc_defs.vh"

module dfc_crc #(
    parameter [31:0] POLY    = 32'hEDB88320,
    parameter        INDEX_W = 10
) (
    input  wire [`DFC_EX_KEY_W-1:0] key,
    output wire [      INDEX_W-1:0] index
);

  localparam KEY_W = `DFC_EX_KEY_W;
  localparam KEY_BYTES = KEY_W / 8;
  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [CRC_W-1:0] CRC_FINAL_XOR = 32'hFFFFFFFF;
  localparam TERM_W = KEY_W + 1;

  // Each index bit is the XOR of a fixed set of key bits and a constant. The
  // sets are found here by running the CRC shift register on key bit masks,
  // so that synthesis sees one balanced XOR tree per bit instead of a chain
  // of 320 dependent steps.
  function [INDEX_W*TERM_W-1:0] crc_terms;
    input [CRC_W-1:0] poly;
    reg     [CRC_W*KEY_W-1:0] taps;
    reg     [      KEY_W-1:0] feedback;
    reg     [      CRC_W-1:0] constant;
    reg                       feedback_constant;
    integer                   byte_index;
    integer                   bit_index;
    integer                   i;
    begin
      for (i = 0; i < CRC_W; i = i + 1) begin
        taps[i*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      end
      constant = CRC_INIT;

      // Shift the key in from byte 39 down to byte 0, low bit of each byte first
      for (byte_index = KEY_BYTES - 1; byte_index >= 0; byte_index = byte_index - 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          feedback = taps[0+:KEY_W];
          feedback[8*byte_index+bit_index] = !feedback[8*byte_index+bit_index];
          feedback_constant = constant[0];
          for (i = 0; i < CRC_W - 1; i = i + 1) begin
            taps[i*KEY_W+:KEY_W] = taps[(i+1)*KEY_W+:KEY_W] ^ ({KEY_W{poly[i]}} & feedback);
          end
          taps[(CRC_W-1)*KEY_W+:KEY_W] = {KEY_W{poly[CRC_W-1]}} & feedback;
          constant = (constant >> 1) ^ ({CRC_W{feedback_constant}} & poly);
        end
      end
      constant  = constant ^ CRC_FINAL_XOR;

      // Keep the index bits
      crc_terms = {INDEX_W * TERM_W{1'b0}};
      for (i = 0; i < INDEX_W; i = i + 1) begin
        crc_terms[i*TERM_W+:TERM_W] = {constant[i], taps[i*KEY_W+:KEY_W]};
      end
    end
  endfunction

  localparam [INDEX_W*TERM_W-1:0] TERMS = crc_terms(POLY);

  genvar g;
  generate
    for (g = 0; g < INDEX_W; g = g + 1) begin : g_bit
      assign index[g] = ^(key & TERMS[g*TERM_W+:KEY_W]) ^ TERMS[g*TERM_W+KEY_W];
    end
  endgenerate

endmodule
