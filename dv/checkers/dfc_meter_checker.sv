// Meter checker

`include "dfc_defs.vh"

module dfc_meter_checker #(
    parameter int METERS        = 1024,
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    parameter int GROUP_DEPTH   = `DFC_RST_GROUP_DEPTH,
    // Registers from acceptance at the ingress to the post section in the
    // transmit instance, which has the fewest
    parameter int LOOKUP_OFFSET = `DFC_L(1) - `DFC_POST_LAT - `DFC_RESULT_LAT,
    // Registers from the command slice: the decoder's order queue, the
    // sequencer state, the engine's bus request and the post hop
    parameter int UPDATE_OFFSET = 4
) (
    input logic                      clk,
    input logic                      rst_port,
    input logic                      rst,
    input logic                      rst_flags,
    input logic                      op_valid,
    input logic                      time_active,
    input logic                      time_charge,
    input logic                      time_read,
    input logic [$clog2(METERS)-1:0] time_meter,
    input logic [   `DFC_TIME_W-1:0] time_old,
    input logic [   `DFC_TIME_W-1:0] time_new,
    input logic [   `DFC_TIME_W-1:0] time_stamp,
    input logic [     `DFC_TIME_W:0] time_since,
    input logic                      token_active,
    input logic                      token_charge,
    input logic                      token_read,
    input logic                      read_enable,
    input logic [$clog2(METERS)-1:0] token_meter,
    input logic [              55:0] tc_old,
    input logic [              55:0] tp_old,
    input logic [              55:0] tc_new,
    input logic [              55:0] tp_new,
    input logic                      state_read,
    input logic [$clog2(METERS)-1:0] state_read_meter,
    input logic                      state_write,
    input logic [$clog2(METERS)-1:0] state_write_meter
);

  int failures = 0;

  default clocking @(posedge clk);
  endclocking

  // Hold the checks off until the reset copies have seen the port reset,
  // because the registers start from random values
  int unsigned cycles_run = 0;

  // Also hold them off at the edge where the copy falls, because disable
  // iff reads the copy after that edge while the checks sample the last
  // reset cycle
  logic rst_last_reg = 1'b1;

  always_ff @(posedge clk) rst_last_reg <= rst;

  default disable iff (rst || rst_last_reg || cycles_run <= GROUP_DEPTH);

  // Bound the copies by the offsets. The flags take the group copy and are
  // written by a configuration at the unit input.
  if (RESET_DEPTH > LOOKUP_OFFSET || RESET_DEPTH > UPDATE_OFFSET) begin : g_unit_too_deep
    $error(
        "%m: reset copy depth %0d above the lookup offset %0d or the update offset %0d",
        RESET_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_too_deep
    $error(
        "%m: flag copy depth %0d above the lookup offset %0d or the update offset %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  // Reset copies
  logic [GROUP_DEPTH:1] port_history;

  always_ff @(posedge clk) begin
    if (cycles_run <= GROUP_DEPTH) cycles_run <= cycles_run + 1;
    port_history <= (port_history << 1) | GROUP_DEPTH'(rst_port);
  end

  reset_copy_delay :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > RESET_DEPTH |-> rst == port_history[RESET_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
  end

  flag_copy_delay :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH |-> rst_flags == port_history[GROUP_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: flag reset copy %0b is not the port reset of %0d cycles before", rst_flags,
           GROUP_DEPTH);
  end

  // The flag copy still clears the enable flags for a cycle after the unit
  // copy, so an operation then would read a stale flag
  idle_under_flag_copy :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH && !rst && (|port_history) |-> !op_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: operation while the flag reset copy is high");
  end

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
  assert property ((time_charge || time_read) && time_known[time_meter] |->
      time_old == last_model[time_meter])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter %0d steps from time %0d, its last operation left %0d", time_meter, time_old,
           last_model[time_meter]);
  end

  // The time difference is joined from pieces that were partly taken a
  // cycle ahead
  time_since_exact :
  assert property ((time_charge || time_read) |->
      time_since == {1'b0, time_stamp} - {1'b0, time_old})
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter %0d steps from time %0d to %0d with difference %0h", time_meter, time_old,
           time_stamp, time_since);
  end

  tokens_forwarded :
  assert property ((token_charge || token_read) && tokens_known[token_meter] |->
      tc_old == tc_model[token_meter] && tp_old == tp_model[token_meter])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter %0d charges tokens %0d/%0d, its last operation left %0d/%0d", token_meter,
           tc_old, tp_old, tc_model[token_meter], tp_model[token_meter]);
  end

  charge_after_config :
  assert property (token_charge |-> tokens_known[token_meter])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter %0d charged before its configuration since reset", token_meter);
  end

  // A read finds a meter enabled only when a configuration went ahead of it
  read_after_config :
  assert property (token_read && read_enable |-> tokens_known[token_meter])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: read of meter %0d finds it enabled before its configuration", token_meter);
  end

  // The state read skips a meter that the write stage writes
  state_read_skips_write :
  assert property (!(state_read && state_write && state_read_meter == state_write_meter))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: state of meter %0d read and written in one cycle", state_read_meter);
  end

endmodule

bind dfc_meter dfc_meter_checker #(
    .METERS(METERS)
) u_meter_checker (
    .clk         (clk),
    .rst_port    (rst),
    .rst         (rst_unit),
    .rst_flags   (rst_flags),
    .op_valid    (in_valid || fix_valid || cfg_valid || read_valid),
    .time_active (active[TIME_STAGE]),
    .time_charge (active[TIME_STAGE] && !init_reg[TIME_STAGE]),
    .time_read   (read_reg[TIME_STAGE]),
    .time_meter  (meter_reg[TIME_STAGE]),
    .time_old    (last_old_2),
    .time_new    (keep_last_2 ? last_old_2 : ts_reg[TIME_STAGE]),
    .time_stamp  (ts_reg[TIME_STAGE]),
    .time_since  (since_last_2),
    .token_active(active[TOKEN_STAGE]),
    .token_charge(active[TOKEN_STAGE] && !init_reg[TOKEN_STAGE]),
    .token_read  (read_reg[TOKEN_STAGE]),
    .read_enable (read_enable),
    .token_meter (meter_reg[TOKEN_STAGE]),
    .tc_old      (tc_old_6),
    .tp_old      (tp_old_6),
    .tc_new      (tc_new_6),
    .tp_new      (tp_new_6),
    .state_read       (state_ren),
    .state_read_meter (op_meter),
    .state_write      (active[WRITE_STAGE]),
    .state_write_meter(meter_reg[WRITE_STAGE])
);
