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

    input  wire                      use_loop,
    input  wire [BURST_W+FRAC_W-1:0] tokens_loop,
    input  wire [BURST_W+FRAC_W-1:0] tokens_base,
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
  wire [SUM_W-1:0] loop_wide;
  wire [SUM_W-1:0] base_wide;
  wire [SUM_W-1:0] refilled_wide          [0:1];
  wire [SUM_W-1:0] over_cap               [0:1];
  wire [SUM_W-1:0] after_charge           [0:1];
  wire [SUM_W-1:0] refilled_pick;
  wire [SUM_W-1:0] over_cap_pick;
  wire [SUM_W-1:0] after_charge_pick;
  wire [TOK_W-1:0] refilled;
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

  // Add each candidate's tokens to each difference with prefix adders, and
  // pick the candidate last. The token loop closes through these adds in one
  // cycle, and the candidate select has a large fan-out. The plain sum is cut
  // to the token width because it is used only when it stays under the cap.
  assign loop_wide = {{(SUM_W - TOK_W) {1'b0}}, tokens_loop};
  assign base_wide = {{(SUM_W - TOK_W) {1'b0}}, tokens_base};

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      dfc_prefix_add #(
          .WIDTH(SUM_W)
      ) u_refilled (
          .a       (candidate ? loop_wide : base_wide),
          .b       ({{(SUM_W - TOK_W) {1'b0}}, refill_reg}),
          .carry_in(1'b0),
          .sum     (refilled_wide[candidate])
      );

      dfc_prefix_add #(
          .WIDTH(SUM_W)
      ) u_over_cap (
          .a       (candidate ? loop_wide : base_wide),
          .b       (refill_less_cap_reg),
          .carry_in(1'b0),
          .sum     (over_cap[candidate])
      );

      dfc_prefix_add #(
          .WIDTH(SUM_W)
      ) u_after_charge (
          .a       (candidate ? loop_wide : base_wide),
          .b       (refill_less_charge_reg),
          .carry_in(1'b0),
          .sum     (after_charge[candidate])
      );
    end
  endgenerate

  assign refilled_pick = use_loop ? refilled_wide[1] : refilled_wide[0];
  assign over_cap_pick = use_loop ? over_cap[1] : over_cap[0];
  assign after_charge_pick = use_loop ? after_charge[1] : after_charge[0];

  assign refilled = refilled_pick[TOK_W-1:0];
  assign capped = !over_cap_pick[SUM_W-1];

  assign filled = capped ? cap_reg : refilled;
  assign charged = capped ? cap_less_charge_reg[TOK_W-1:0] : after_charge_pick[TOK_W-1:0];
  assign enough = capped ? !cap_less_charge_reg[SUM_W-1] : !after_charge_pick[SUM_W-1];
  assign full = cap_reg;

  // Bits this unit never reads
  wire unused_bits = &{1'b0, refilled_pick[SUM_W-1:TOK_W]};

endmodule
