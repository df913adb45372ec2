// Meter token bucket step

module dfc_meter_bucket #(
    parameter BURST_W  = 32,
    parameter LEN_W    = 14,
    parameter FRAC_W   = 24,
    parameter REFILL_W = 57
) (
    input wire clk,

    input wire [REFILL_W-1:0] refill,
    input wire [ BURST_W-1:0] burst,
    input wire [   LEN_W-1:0] len,

    input  wire [BURST_W+FRAC_W-1:0] tokens,
    output wire [BURST_W+FRAC_W-1:0] filled,
    output wire [BURST_W+FRAC_W-1:0] charged,
    output wire                      enough,
    output wire [BURST_W+FRAC_W-1:0] full
);

  localparam TOK_W = BURST_W + FRAC_W;
  localparam SUM_W = TOK_W + 3;

  wire [SUM_W-1:0] cap;
  wire [SUM_W-1:0] charge;
  reg  [TOK_W-1:0] refill_reg;
  reg  [SUM_W-1:0] refill_less_cap_reg;
  reg  [SUM_W-1:0] refill_less_charge_reg;
  reg  [SUM_W-1:0] cap_less_charge_reg;
  reg  [TOK_W-1:0] cap_reg;
  wire [SUM_W-1:0] tokens_wide;
  wire [SUM_W-1:0] refilled_wide;
  wire [TOK_W-1:0] refilled;
  wire [SUM_W-1:0] over_cap;
  wire [SUM_W-1:0] after_charge;
  wire             capped;

  // Precompute the differences
  assign cap = {{(SUM_W - TOK_W) {1'b0}}, burst, {FRAC_W{1'b0}}};
  assign charge = {{(SUM_W - LEN_W - FRAC_W) {1'b0}}, len, {FRAC_W{1'b0}}};

  always @(posedge clk) begin
    refill_reg             <= refill[TOK_W-1:0];
    refill_less_cap_reg    <= {{(SUM_W - REFILL_W) {1'b0}}, refill} - cap;
    refill_less_charge_reg <= {{(SUM_W - REFILL_W) {1'b0}}, refill} - charge;
    cap_less_charge_reg    <= cap - charge;
    cap_reg                <= cap[TOK_W-1:0];
  end

  // Add the tokens to each difference. The plain sum is cut to the token
  // width because it is used only when it stays under the cap.
  assign tokens_wide = {{(SUM_W - TOK_W) {1'b0}}, tokens};
  assign refilled_wide = prefix_add(tokens_wide, {{(SUM_W - TOK_W) {1'b0}}, refill_reg});
  assign refilled = refilled_wide[TOK_W-1:0];

  // The refilled sum is cut to the token width
  wire unused_bits = &{1'b0, refilled_wide[SUM_W-1:TOK_W]};
  assign over_cap = prefix_add(tokens_wide, refill_less_cap_reg);
  assign after_charge = prefix_add(tokens_wide, refill_less_charge_reg);
  assign capped = !over_cap[SUM_W-1];

  assign filled = capped ? cap_reg : refilled;
  assign charged = capped ? cap_less_charge_reg[TOK_W-1:0] : after_charge[TOK_W-1:0];
  assign enough = capped ? !cap_less_charge_reg[SUM_W-1] : !after_charge[SUM_W-1];
  assign full = cap_reg;

  // Sum with a parallel prefix carry. The token loop closes through these
  // adds in one cycle, and synthesis builds a slow ripple chain from a plus
  // sign there.
  function [SUM_W-1:0] prefix_add;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    reg [SUM_W-1:0] generate_bits;
    reg [SUM_W-1:0] propagate_bits;
    integer span;
    integer i;
    begin
      generate_bits  = a & b;
      propagate_bits = a ^ b;
      for (span = 1; span < SUM_W; span = span * 2) begin
        for (i = SUM_W - 1; i >= span; i = i - 1) begin
          generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
          propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
        end
      end
      prefix_add = a ^ b ^ {generate_bits[SUM_W-2:0], 1'b0};
    end
  endfunction

endmodule
