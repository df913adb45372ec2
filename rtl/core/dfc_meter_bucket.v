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

    input  wire [        FRAC_W-1:0] base_fraction,
    input  wire                      use_loop,
    input  wire [BURST_W+FRAC_W-1:0] tokens_loop,
    input  wire [BURST_W+FRAC_W-1:0] tokens_base,
    output wire [BURST_W+FRAC_W-1:0] filled,
    output wire [BURST_W+FRAC_W-1:0] charged,
    output wire                      enough,
    output wire [BURST_W+FRAC_W-1:0] full
);

  localparam TOK_W = BURST_W + FRAC_W;
  localparam HIGH_W = BURST_W;
  localparam HIGH_SUM_W = HIGH_W + 3;
  localparam REFILL_HIGH_W = REFILL_W - FRAC_W;

  wire [REFILL_HIGH_W-1:0] refill_high;
  wire [   HIGH_SUM_W-1:0] refill_high_wide;
  wire [   HIGH_SUM_W-1:0] cap_high;
  wire [   HIGH_SUM_W-1:0] charge_high;
  reg  [       FRAC_W-1:0] refill_low_reg;
  reg  [       HIGH_W-1:0] refill_high_reg;
  reg  [   HIGH_SUM_W-1:0] refill_less_cap_reg;
  reg  [   HIGH_SUM_W-1:0] refill_less_charge_reg;
  reg  [   HIGH_SUM_W-1:0] cap_less_charge_reg;
  reg  [       HIGH_W-1:0] cap_reg;
  reg  [         FRAC_W:0] base_low_reg;
  reg  [         FRAC_W:0] ahead_low_reg;
  wire                     loop_low_empty;
  wire [       FRAC_W-1:0] loop_low;
  wire                     loop_carry;
  wire [       FRAC_W-1:0] low;
  wire [   HIGH_SUM_W-1:0] loop_wide;
  wire [   HIGH_SUM_W-1:0] base_wide;
  wire [   HIGH_SUM_W-1:0] refilled_wide          [0:1];
  wire [   HIGH_SUM_W-1:0] over_cap               [0:1];
  wire [   HIGH_SUM_W-1:0] after_charge           [0:1];
  wire [   HIGH_SUM_W-1:0] refilled_pick;
  wire [   HIGH_SUM_W-1:0] over_cap_pick;
  wire [   HIGH_SUM_W-1:0] after_charge_pick;
  wire                     capped;

  // Split the refill at the binary point. The cap and the charge are whole
  // bytes, so only the carry out of the fraction reaches the compares.
  assign refill_high = refill[REFILL_W-1:FRAC_W];
  assign refill_high_wide = {{(HIGH_SUM_W - REFILL_HIGH_W) {1'b0}}, refill_high};
  assign cap_high = {{(HIGH_SUM_W - HIGH_W) {1'b0}}, burst};
  assign charge_high = {{(HIGH_SUM_W - LEN_W) {1'b0}}, len};

  // Precompute the differences and the fraction of the base tokens
  always @(posedge clk) begin
    refill_low_reg         <= refill[FRAC_W-1:0];
    refill_high_reg        <= refill_high[HIGH_W-1:0];
    refill_less_cap_reg    <= refill_high_wide - cap_high;
    refill_less_charge_reg <= refill_high_wide - charge_high;
    cap_less_charge_reg    <= cap_high - charge_high;
    cap_reg                <= burst;
    base_low_reg           <= {1'b0, base_fraction} + {1'b0, refill[FRAC_W-1:0]};
  end

  // Add the next refill to this step's fraction a cycle ahead, so a charge
  // that follows on the same meter has its carry ready. The loop tokens keep
  // either that fraction or zero, and zero adds nothing.
  always @(posedge clk) begin
    ahead_low_reg <= {1'b0, low} + {1'b0, refill[FRAC_W-1:0]};
  end

  assign loop_low_empty = ~|tokens_loop[FRAC_W-1:0];
  assign loop_low = loop_low_empty ? refill_low_reg : ahead_low_reg[FRAC_W-1:0];
  assign loop_carry = !loop_low_empty && ahead_low_reg[FRAC_W];
  assign low = use_loop ? loop_low : base_low_reg[FRAC_W-1:0];

  // Add each candidate's whole bytes to each difference with prefix adders,
  // and pick the candidate last. The token loop closes through these adds in
  // one cycle, and the candidate select has a large fan-out. The plain sum is
  // cut to the burst width because it is used only when it stays under the
  // cap.
  assign loop_wide = {{(HIGH_SUM_W - HIGH_W) {1'b0}}, tokens_loop[TOK_W-1:FRAC_W]};
  assign base_wide = {{(HIGH_SUM_W - HIGH_W) {1'b0}}, tokens_base[TOK_W-1:FRAC_W]};

  genvar candidate;
  generate
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin : g_candidate
      dfc_prefix_add #(
          .WIDTH(HIGH_SUM_W)
      ) u_refilled (
          .a       (candidate ? loop_wide : base_wide),
          .b       ({{(HIGH_SUM_W - HIGH_W) {1'b0}}, refill_high_reg}),
          .carry_in(candidate ? loop_carry : base_low_reg[FRAC_W]),
          .sum     (refilled_wide[candidate])
      );

      dfc_prefix_add #(
          .WIDTH(HIGH_SUM_W)
      ) u_over_cap (
          .a       (candidate ? loop_wide : base_wide),
          .b       (refill_less_cap_reg),
          .carry_in(candidate ? loop_carry : base_low_reg[FRAC_W]),
          .sum     (over_cap[candidate])
      );

      dfc_prefix_add #(
          .WIDTH(HIGH_SUM_W)
      ) u_after_charge (
          .a       (candidate ? loop_wide : base_wide),
          .b       (refill_less_charge_reg),
          .carry_in(candidate ? loop_carry : base_low_reg[FRAC_W]),
          .sum     (after_charge[candidate])
      );
    end
  endgenerate

  assign refilled_pick = use_loop ? refilled_wide[1] : refilled_wide[0];
  assign over_cap_pick = use_loop ? over_cap[1] : over_cap[0];
  assign after_charge_pick = use_loop ? after_charge[1] : after_charge[0];

  // Cap the refill, then charge. A bucket has enough exactly when both the
  // refilled tokens and the cap cover the charge, so the test does not wait
  // for the cap compare.
  assign capped = !over_cap_pick[HIGH_SUM_W-1];

  assign filled = capped ? {cap_reg, {FRAC_W{1'b0}}} : {refilled_pick[HIGH_W-1:0], low};
  assign charged = capped ? {cap_less_charge_reg[HIGH_W-1:0], {FRAC_W{1'b0}}} :
      {after_charge_pick[HIGH_W-1:0], low};
  assign enough = !after_charge_pick[HIGH_SUM_W-1] && !cap_less_charge_reg[HIGH_SUM_W-1];
  assign full = {cap_reg, {FRAC_W{1'b0}}};

  // Bits this unit never reads
  wire unused_bits = &{1'b0, refilled_pick[HIGH_SUM_W-1:HIGH_W], tokens_base[FRAC_W-1:0]};

endmodule
