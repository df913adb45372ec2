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

  localparam HALF_W = ELAPSED_W / 2;
  localparam PART_W = RATE_W + HALF_W;
  localparam LIMIT_W = REFILL_W - 1;
  localparam HIGH_KEEP_W = LIMIT_W - HALF_W;

  reg  [  PART_W-1:0] low_part_reg;
  reg  [  PART_W-1:0] high_part_reg;
  wire                high_over;
  wire [REFILL_W-1:0] sum;
  reg  [REFILL_W-1:0] refill_reg;

  // Multiply each half of the elapsed time
  always @(posedge clk) begin
    low_part_reg  <= rate * elapsed[HALF_W-1:0];
    high_part_reg <= rate * elapsed[ELAPSED_W-1:HALF_W];
  end

  // Add the halves and saturate above every burst size
  assign high_over = |high_part_reg[PART_W-1:HIGH_KEEP_W];
  assign sum = {{(REFILL_W - PART_W) {1'b0}}, low_part_reg} +
      {1'b0, high_part_reg[HIGH_KEEP_W-1:0], {HALF_W{1'b0}}};

  always @(posedge clk) begin
    if (high_over || sum[LIMIT_W]) begin
      refill_reg <= {1'b1, {LIMIT_W{1'b0}}};
    end else begin
      refill_reg <= sum;
    end
  end

  assign refill = refill_reg;

endmodule
