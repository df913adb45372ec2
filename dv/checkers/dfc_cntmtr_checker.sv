// Counter and meter checker

`include "dfc_defs.vh"

module dfc_cntmtr_checker #(
    parameter int TOK_W         = 56,
    parameter int BANKS         = 4,
    parameter int END_DEPTH     = 20,
    parameter int FILL_W        = 5,
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    parameter int GROUP_DEPTH   = `DFC_RST_GROUP_DEPTH,
    // Registers from acceptance at the ingress to the post section, by default
    // those of the transmit instance, which has the fewest
    parameter int LOOKUP_OFFSET = `DFC_L(1) - `DFC_POST_LAT - `DFC_RESULT_LAT,
    // Registers from the command slice: the decoder's order queue, the
    // sequencer state, the engine's bus request and the post hop
    parameter int UPDATE_OFFSET = 4,
    // The netlist keeps no names for the copies, so its bind turns this off
    // and the checker rebuilds the unit copy from the port reset
    parameter bit PROBE_COPIES  = 1'b1
) (
    input logic clk,
    input logic rst_port,
    input logic rst,
    input logic rst_len_fix,

    input logic       in_valid,
    input logic       in_upd,
    input logic [1:0] out_color,
    input logic       out_meter_drop,

    input logic                      upd_valid,
    input logic [    `DFC_TGT_W-1:0] upd_target,
    input logic [ `DFC_UPD_OP_W-1:0] upd_op,
    input logic                      upd_ready,
    input logic                      upd_rsp_valid,
    input logic [`DFC_UPD_RSP_W-1:0] upd_rsp_data,

    input logic [BANKS-1:0] bank_rsp_valid,
    input logic [     63:0] bank_packets  [BANKS],
    input logic [     63:0] bank_bytes    [BANKS],

    input logic             token_step,
    input logic [TOK_W-1:0] tc_new,
    input logic [TOK_W-1:0] tp_new,
    input logic [TOK_W-1:0] tc_full,
    input logic [TOK_W-1:0] tp_full,

    input logic [       1:0] end_valid,
    input logic [       1:0] end_push,
    input logic [       1:0] end_pop,
    input logic [FILL_W-1:0] end_fill0,
    input logic [FILL_W-1:0] end_fill1,
    input logic [       1:0] held,
    input logic [       1:0] held_create,
    input logic [       1:0] held_release,
    input logic              fix_valid,
    input logic              fix_meter_v,
    input logic [       1:0] fix_color
);

  localparam int CNT_RSP_LAT = 4;
  localparam int MTR_RSP_LAT = `DFC_POST_LAT;
  localparam int MAX_RSP_LAT = (MTR_RSP_LAT > CNT_RSP_LAT) ? MTR_RSP_LAT : CNT_RSP_LAT;
  localparam int COLOR_LAT = `DFC_POST_LAT;
  localparam int FRAC_W = `DFC_MTR_FRAC_W;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_CNT_READ = `DFC_UOP_CNT_READ;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_MTR_READ = `DFC_UOP_MTR_READ;

  int                failures = 0;
  logic              cnt_read;
  logic              mtr_read;
  logic              any_read;
  logic [FILL_W-1:0] end_fill     [2];

  assign end_fill[0] = end_fill0;
  assign end_fill[1] = end_fill1;

  default clocking @(posedge clk);
  endclocking

  // Hold the checks off until the reset copies have seen the port reset,
  // because the registers start from random values
  int unsigned                 cycles_run = 0;
  logic        [GROUP_DEPTH:1] port_history = '1;
  logic                        unit_rst;

  // Also hold them off at the edge where the copy falls, because disable
  // iff reads the copy after that edge while the checks sample the last
  // reset cycle
  logic                        rst_last_reg = 1'b1;

  always_ff @(posedge clk) rst_last_reg <= unit_rst;

  default disable iff (unit_rst || rst_last_reg || cycles_run <= GROUP_DEPTH);

  assign cnt_read = upd_ready && (upd_op == UOP_CNT_READ);
  assign mtr_read = upd_ready && (upd_op == UOP_MTR_READ);
  assign any_read = cnt_read || mtr_read;

  // Bound the copies by the offsets. The group copies of the banks and the
  // meter clear flags that an update sets at the unit input.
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
        "%m: group copy depth %0d above the lookup offset %0d or the update offset %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  // Keep the port reset of the last cycles
  always_ff @(posedge clk) begin
    if (cycles_run <= GROUP_DEPTH) cycles_run <= cycles_run + 1;
    port_history <= (port_history << 1) | GROUP_DEPTH'(rst_port);
  end

  assign unit_rst = PROBE_COPIES ? rst : port_history[RESET_DEPTH];

  // Reset copies of this unit and of the length fix
  if (PROBE_COPIES) begin : g_copies
    reset_copy_delay :
    assert property (@(posedge clk) disable iff (1'b0)
                     cycles_run > RESET_DEPTH |-> rst == port_history[RESET_DEPTH])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
    end

    len_fix_copy_delay :
    assert property (@(posedge clk) disable iff (1'b0)
                     cycles_run > RESET_DEPTH |-> rst_len_fix == port_history[RESET_DEPTH])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: length fix reset copy %0b is not the port reset of %0d cycles before",
             rst_len_fix, RESET_DEPTH);
    end
  end

  // The group copies of the banks and the meter still clear their flags for
  // a cycle after the unit copy. A header then would read a stale enable
  // flag, and a configuration would be lost.
  idle_under_group_copy :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH && !unit_rst && (|port_history) |->
      !in_valid && !in_upd)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: header %0b or marker %0b while a group reset copy is high", in_valid, in_upd);
  end

  // Slot markers
  header_upd_exclusive :
  assert property (!(in_valid && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: in_valid and in_upd set together");
  end

  // Update handshake
  ready_only_at_marker :
  assert property (upd_ready == (upd_valid && upd_target == `DFC_TGT_CNTMTR && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: upd_ready %0b with valid %0b target %0d marker %0b", upd_ready, upd_valid,
           upd_target, in_upd);
  end

  // Read responses
  one_read_in_flight :
  assert property (any_read |=> !any_read [* MAX_RSP_LAT])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: a read was taken while another was in flight");
  end

  counter_read_gets_response :
  assert property (cnt_read |-> ##CNT_RSP_LAT upd_rsp_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: no response %0d cycles after a counter read", CNT_RSP_LAT);
  end

  meter_read_gets_response :
  assert property (mtr_read |-> ##MTR_RSP_LAT upd_rsp_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: no response %0d cycles after a meter read", MTR_RSP_LAT);
  end

  response_follows_read :
  assert property (upd_rsp_valid |-> $past(cnt_read, CNT_RSP_LAT) || $past(mtr_read, MTR_RSP_LAT))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response without a read");
  end

  response_quiet :
  assert property (!upd_rsp_valid |-> upd_rsp_data == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response data not zero between responses");
  end

  // A meter read holds no bits outside its fields, and tokens never exceed
  // the burst sizes it reports
  logic [MTR_RSP_LAT:1] mtr_read_history;
  logic                 meter_response;

  always_ff @(posedge clk) begin
    if (unit_rst) mtr_read_history <= '0;
    else mtr_read_history <= {mtr_read_history[MTR_RSP_LAT-1:1], mtr_read};
  end

  assign meter_response = upd_rsp_valid && mtr_read_history[MTR_RSP_LAT];

  meter_read_reserved_zero :
  assert property (meter_response |->
      upd_rsp_data[`DFC_MTR_RSP_TC-1:`DFC_MTR_RSP_ENABLE+1] == '0 &&
      upd_rsp_data[`DFC_UPD_RSP_W-1:`DFC_MTR_RSP_W] == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter read sets bits outside its fields");
  end

  meter_read_tokens_capped :
  assert property (meter_response |->
      upd_rsp_data[`DFC_MTR_RSP_TC+:TOK_W] <= {upd_rsp_data[`DFC_MTR_RSP_CBS+:32], FRAC_W'(0)} &&
      upd_rsp_data[`DFC_MTR_RSP_TP+:TOK_W] <= {upd_rsp_data[`DFC_MTR_RSP_PBS+:32], FRAC_W'(0)})
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter read gives tokens %0h/%0h over bursts %0d/%0d",
           upd_rsp_data[`DFC_MTR_RSP_TC+:TOK_W], upd_rsp_data[`DFC_MTR_RSP_TP+:TOK_W],
           upd_rsp_data[`DFC_MTR_RSP_CBS+:32], upd_rsp_data[`DFC_MTR_RSP_PBS+:32]);
  end

  // A bank's response register loads only for a read, so its data holds
  // between responses. The first cycle after reset is skipped, because a
  // read in flight when reset rose may still load it.
  // Copy the responses into a packed array, because Verilator refuses a
  // sampled-value function on elements of an unpacked array port.
  logic [BANKS-1:0][127:0] bank_word;

  always_comb begin
    for (int i = 0; i < BANKS; i++) bank_word[i] = {bank_bytes[i], bank_packets[i]};
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_response_held :
    assert property (!$past(unit_rst) && !bank_rsp_valid[b] |-> $stable(bank_word[b]))
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: bank %0d response data changed without a response", b);
    end
  end

  // Colors
  drop_only_red :
  assert property (out_meter_drop |-> out_color == `DFC_COLOR_RED)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meter drop with color %0d", out_color);
  end

  color_only_for_header :
  assert property (out_color != `DFC_COLOR_NONE |-> $past(in_valid, COLOR_LAT))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: color %0d without a header %0d cycles earlier", out_color, COLOR_LAT);
  end

  // Frame ends and held updates
  for (genvar port = 0; port < 2; port++) begin : g_port
    end_queue_room :
    assert property (end_push[port] |-> end_fill[port] < END_DEPTH || end_pop[port])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: port %0d frame end queue overflows at %0d entries", port, END_DEPTH);
    end

    end_queue_fill :
    assert property (end_fill[port] <= END_DEPTH)
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: port %0d frame end queue holds %0d entries", port, end_fill[port]);
    end

    // The previous held update of a port is made before its next header
    // without a known length arrives
    one_held_per_port :
    assert property (held_create[port] |-> !held[port])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: port %0d holds a second update", port);
    end

    release_only_held :
    assert property (held_release[port] |-> held[port])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: port %0d made an update it does not hold", port);
    end
  end

  fix_in_free_cycle :
  assert property (fix_valid |-> !in_valid && !in_upd && held_release != 2'b11)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: a held update took a cycle with a header or update slot");
  end

  charge_green_or_yellow :
  assert property (fix_valid && fix_meter_v |->
      fix_color == `DFC_COLOR_GREEN || fix_color == `DFC_COLOR_YELLOW)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: charge for a packet of color %0d", fix_color);
  end

  // Bucket limits
  tokens_under_cap :
  assert property (token_step |-> tc_new <= tc_full && tp_new <= tp_full)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: tokens over the burst size");
  end

endmodule

bind dfc_cntmtr dfc_cntmtr_checker #(
    .BANKS        (BANKS),
    .END_DEPTH    (END_DEPTH),
    .FILL_W       ($clog2(END_DEPTH + 1) + 1),
    .LOOKUP_OFFSET(L - `DFC_POST_LAT - `DFC_RESULT_LAT)
) u_cntmtr_checker (
    .clk           (clk),
    .rst_port      (rst),
    .rst           (rst_unit),
    .rst_len_fix   (u_len_fix.rst_unit),
    .in_valid      (in_valid),
    .in_upd        (in_upd),
    .out_color     (out_color),
    .out_meter_drop(out_meter_drop),
    .upd_valid     (upd_valid),
    .upd_target    (upd_target),
    .upd_op        (upd_op),
    .upd_ready     (upd_ready),
    .upd_rsp_valid (upd_rsp_valid),
    .upd_rsp_data  (upd_rsp_data),
    .bank_rsp_valid(bank_rsp_valid),
    .bank_packets  (bank_packets),
    .bank_bytes    (bank_bytes),
    .token_step    (u_meter.active[u_meter.TOKEN_STAGE]),
    .tc_new        (u_meter.tc_new_6),
    .tp_new        (u_meter.tp_new_6),
    .tc_full       (u_meter.tc_full_6),
    .tp_full       (u_meter.tp_full_6),
    .end_valid     (end_valid),
    .end_push      ({u_len_fix.g_port[1].push, u_len_fix.g_port[0].push}),
    .end_pop       ({u_len_fix.g_port[1].pop, u_len_fix.g_port[0].pop}),
    .end_fill0     (u_len_fix.g_port[0].u_queue.count_reg),
    .end_fill1     (u_len_fix.g_port[1].u_queue.count_reg),
    .held          ({u_len_fix.g_port[1].held_reg, u_len_fix.g_port[0].held_reg}),
    .held_create   (u_len_fix.create),
    .held_release  (u_len_fix.release_port),
    .fix_valid     (fix_valid),
    .fix_meter_v   (fix_meter_v),
    .fix_color     (fix_color)
);
