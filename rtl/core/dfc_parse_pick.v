// Header byte pick

`include "dfc_defs.vh"

module dfc_parse_pick #(
    parameter BYTES    = 8,
    parameter OFFSET_W = 8
) (
    input  wire [`DFC_WIN_W-1:0] window,
    input  wire [  OFFSET_W-1:0] offset,
    output wire [   8*BYTES-1:0] bytes
);

  localparam INDEX_W = $clog2(`DFC_WIN_BYTES);

  // Select each byte by its index
  genvar i;
  generate
    for (i = 0; i < BYTES; i = i + 1) begin : g_byte
      localparam [OFFSET_W:0] STEP = i;
      wire [OFFSET_W:0] index = {1'b0, offset} + STEP;
      wire in_window = index < `DFC_WIN_BYTES;
      assign bytes[8*i+:8] = in_window ? window[8*index[INDEX_W-1:0]+:8] : 8'h00;
    end
  endgenerate

endmodule
