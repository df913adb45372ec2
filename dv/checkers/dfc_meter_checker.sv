// Meter checker

`include "dfc_defs.vh"

module dfc_meter_checker #(
    parameter int METERS = 1024
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      time_active,
    input logic                      time_charge,
    input logic [$clog2(METERS)-1:0] time_meter,
    input logic [   `DFC_TIME_W-1:0] time_old,
    input logic [   `DFC_TIME_W-1:0] time_new,
    input logic                      token_active,
    input logic                      token_charge,
    input logic [$clog2(METERS)-1:0] token_meter,
    input logic [              55:0] tc_old,
    input logic [              55:0] tp_old,
    input logic [              55:0] tc_new,
    input logic [              55:0] tp_new
);

  int failures = 0;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Sequential model: each meter keeps the time and tokens its last operation left
  logic [     METERS-1:0] time_known;
  logic [     METERS-1:0] tokens_known;
  logic [`DFC_TIME_W-1:0] last_model   [METERS];
  logic [           55:0] tc_model     [METERS];
  logic [           55:0] tp_model     [METERS];

  always_ff @(posedge clk) begin
    if (rst) begin
      time_known   <= '0;
      tokens_known <= '0;
    end else begin
      if (time_active) begin
        time_known[time_meter] <= 1'b1;
        last_model[time_meter] <= time_new;
      end
      if (token_active) begin
        tokens_known[token_meter] <= 1'b1;
        tc_model[token_meter]     <= tc_new;
        tp_model[token_meter]     <= tp_new;
      end
    end
  end

  time_forwarded :
  assert property (time_charge && time_known[time_meter] |-> time_old == last_model[time_meter])
  else begin
    failures++;
    $error("%m: meter %0d steps from time %0d, its last operation left %0d", time_meter, time_old,
           last_model[time_meter]);
  end

  tokens_forwarded :
  assert property (token_charge && tokens_known[token_meter] |->
      tc_old == tc_model[token_meter] && tp_old == tp_model[token_meter])
  else begin
    failures++;
    $error("%m: meter %0d charges tokens %0d/%0d, its last operation left %0d/%0d", token_meter,
           tc_old, tp_old, tc_model[token_meter], tp_model[token_meter]);
  end

  charge_after_config :
  assert property (token_charge |-> tokens_known[token_meter])
  else begin
    failures++;
    $error("%m: meter %0d charged before its configuration since reset", token_meter);
  end

endmodule

bind dfc_meter dfc_meter_checker #(
    .METERS(METERS)
) u_meter_checker (
    .clk         (clk),
    .rst         (rst),
    .time_active (active[TIME_STAGE]),
    .time_charge (active[TIME_STAGE] && !init_reg[TIME_STAGE]),
    .time_meter  (meter_reg[TIME_STAGE]),
    .time_old    (last_old_2),
    .time_new    (keep_last_2 ? last_old_2 : ts_reg[TIME_STAGE]),
    .token_active(active[TOKEN_STAGE]),
    .token_charge(active[TOKEN_STAGE] && !init_reg[TOKEN_STAGE]),
    .token_meter (meter_reg[TOKEN_STAGE]),
    .tc_old      (prev_token_match_6_reg ? tc_loop_reg : base_tc_6_reg),
    .tp_old      (prev_token_match_6_reg ? tp_loop_reg : base_tp_6_reg),
    .tc_new      (tc_new_6),
    .tp_new      (tp_new_6)
);
