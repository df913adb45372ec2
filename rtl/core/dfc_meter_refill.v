// Meter refill product

module dfc_meter_refill #(
    parameter RATE_W    = 32,
    parameter ELAPSED_W = 40,
    parameter REFILL_W  = 57
) (
    input wire clk,

    input  wire [   RATE_W-1:0] rate,
    input  wire [ELAPSED_W-1:0] elapsed,
    output wire [ REFILL_W-1:0] refill
);

  // Both factors are cut into bytes, so RATE_W and ELAPSED_W must be
  // multiples of 8.
  localparam SLICE_W = 8;
  localparam RATE_SLICES = RATE_W / SLICE_W;
  localparam ELAPSED_SLICES = ELAPSED_W / SLICE_W;
  localparam COLUMNS = RATE_SLICES + ELAPSED_SLICES;
  localparam COLUMN_W = SLICE_W + 4;
  localparam PRODUCT_W = COLUMNS * SLICE_W;
  localparam LIMIT_W = REFILL_W - 1;
  localparam DONE_W = 2 * SLICE_W;
  localparam PART_W = 2 * SLICE_W;
  localparam PARTS = RATE_SLICES * ELAPSED_SLICES;

  reg     [               RATE_W-1:0] rate_reg;
  reg     [RATE_SLICES*ELAPSED_W-1:0] elapsed_reg;
  reg     [         PARTS*PART_W-1:0] part;
  reg     [     COLUMNS*COLUMN_W-1:0] column;
  reg     [     COLUMNS*COLUMN_W-1:0] column_reg;
  reg     [            PRODUCT_W-1:0] digits;
  reg     [       PRODUCT_W-1:DONE_W] carries;
  wire    [         LIMIT_W-DONE_W:0] middle;
  reg     [              LIMIT_W-1:0] low_reg;
  reg                                 over_reg;
  integer                             i;
  integer                             j;
  integer                             k;

  // Give each rate byte its own copy of the elapsed time, so that every
  // elapsed bit drives a single byte multiplier. A copy is cleared while its
  // rate byte is zero, which leaves the product as it is and keeps synthesis
  // from joining the copies back into one register.
  always @(posedge clk) begin
    rate_reg <= rate;
    for (i = 0; i < RATE_SLICES; i = i + 1) begin
      elapsed_reg[i*ELAPSED_W+:ELAPSED_W] <= (|rate[i*SLICE_W+:SLICE_W]) ? elapsed : {ELAPSED_W{1'b0}};
    end
  end

  // Multiply byte by byte, add up each byte column and register the sums,
  // so that the carries across the columns have a cycle of their own
  always @* begin
    column = {(COLUMNS * COLUMN_W) {1'b0}};
    for (i = 0; i < RATE_SLICES; i = i + 1) begin
      for (j = 0; j < ELAPSED_SLICES; j = j + 1) begin
        part[(i*ELAPSED_SLICES+j)*PART_W+:PART_W] =
            rate_reg[i*SLICE_W+:SLICE_W] * elapsed_reg[i*ELAPSED_W+j*SLICE_W+:SLICE_W];
        column[(i+j)*COLUMN_W+:COLUMN_W] = column[(i+j)*COLUMN_W+:COLUMN_W] +
            {{(COLUMN_W - SLICE_W) {1'b0}}, part[(i*ELAPSED_SLICES+j)*PART_W+:SLICE_W]};
        column[(i+j+1)*COLUMN_W+:COLUMN_W] = column[(i+j+1)*COLUMN_W+:COLUMN_W] +
            {{(COLUMN_W - SLICE_W) {1'b0}},
             part[(i*ELAPSED_SLICES+j)*PART_W+SLICE_W+:SLICE_W]};
      end
    end
  end

  always @(posedge clk) begin
    column_reg <= column;
  end

  // Lay the column sums out as two words. The first and last columns hold one
  // byte each and never carry, so the two lowest bytes are final already.
  always @* begin
    digits  = {PRODUCT_W{1'b0}};
    carries = {(PRODUCT_W - DONE_W) {1'b0}};
    for (k = 0; k < COLUMNS; k = k + 1) begin
      digits[k*SLICE_W+:SLICE_W] = column_reg[k*COLUMN_W+:SLICE_W];
      if ((k > 0) && (k < COLUMNS - 1)) begin
        carries[(k+1)*SLICE_W+:COLUMN_W-SLICE_W] = column_reg[k*COLUMN_W+SLICE_W+:COLUMN_W-SLICE_W];
      end
    end
  end

  // Add the words up to the limit. Above it the product is only tested for
  // zero, so the carry into the limit stands in for the rest of the add.
  assign middle = {1'b0, digits[LIMIT_W-1:DONE_W]} + {1'b0, carries[LIMIT_W-1:DONE_W]};

  always @(posedge clk) begin
    low_reg <= {middle[LIMIT_W-DONE_W-1:0], digits[DONE_W-1:0]};
    over_reg <= middle[LIMIT_W-DONE_W] || (|digits[PRODUCT_W-1:LIMIT_W]) ||
        (|carries[PRODUCT_W-1:LIMIT_W]);
  end

  // Saturate above every burst size
  assign refill = over_reg ? {1'b1, {LIMIT_W{1'b0}}} : {1'b0, low_reg};

endmodule
