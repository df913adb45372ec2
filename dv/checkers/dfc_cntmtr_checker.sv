// Counter and meter checker

`include "dfc_defs.vh"

module dfc_cntmtr_checker #(
    parameter int TOK_W     = 56,
    parameter int BANKS     = 4,
    parameter int END_DEPTH = 20,
    parameter int FILL_W    = 5
) (
    input logic clk,
    input logic rst,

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

  localparam int RSP_LAT = 4;
  localparam int COLOR_LAT = `DFC_POST_LAT;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_CNT_READ = 4'd0;

  int                failures = 0;
  logic              cnt_read;
  logic [FILL_W-1:0] end_fill     [2];

  assign end_fill[0] = end_fill0;
  assign end_fill[1] = end_fill1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  assign cnt_read = upd_ready && (upd_op == UOP_CNT_READ);

  // Slot markers
  header_upd_exclusive :
  assert property (!(in_valid && in_upd))
  else begin
    failures++;
    $error("%m: in_valid and in_upd set together");
  end

  // Update handshake
  ready_only_at_marker :
  assert property (upd_ready == (upd_valid && upd_target == `DFC_TGT_CNTMTR && in_upd))
  else begin
    failures++;
    $error("%m: upd_ready %0b with valid %0b target %0d marker %0b", upd_ready, upd_valid,
           upd_target, in_upd);
  end

  // Read responses
  one_read_in_flight :
  assert property (cnt_read |=> !cnt_read [* RSP_LAT])
  else begin
    failures++;
    $error("%m: a counter read was taken while another was in flight");
  end

  read_gets_response :
  assert property (cnt_read |-> ##RSP_LAT upd_rsp_valid)
  else begin
    failures++;
    $error("%m: no response %0d cycles after a counter read", RSP_LAT);
  end

  response_follows_read :
  assert property (upd_rsp_valid |-> $past(cnt_read, RSP_LAT))
  else begin
    failures++;
    $error("%m: response without a counter read");
  end

  response_quiet :
  assert property (!upd_rsp_valid |-> upd_rsp_data == '0)
  else begin
    failures++;
    $error("%m: response data not zero between responses");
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
    assert property (!$past(rst) && !bank_rsp_valid[b] |-> $stable(bank_word[b]))
    else begin
      failures++;
      $error("%m: bank %0d response data changed without a response", b);
    end
  end

  // Colors
  drop_only_red :
  assert property (out_meter_drop |-> out_color == `DFC_COLOR_RED)
  else begin
    failures++;
    $error("%m: meter drop with color %0d", out_color);
  end

  color_only_for_header :
  assert property (out_color != `DFC_COLOR_NONE |-> $past(in_valid, COLOR_LAT))
  else begin
    failures++;
    $error("%m: color %0d without a header %0d cycles earlier", out_color, COLOR_LAT);
  end

  // Frame ends and held updates
  for (genvar port = 0; port < 2; port++) begin : g_port
    end_queue_room :
    assert property (end_push[port] |-> end_fill[port] < END_DEPTH || end_pop[port])
    else begin
      failures++;
      $error("%m: port %0d frame end queue overflows at %0d entries", port, END_DEPTH);
    end

    end_queue_fill :
    assert property (end_fill[port] <= END_DEPTH)
    else begin
      failures++;
      $error("%m: port %0d frame end queue holds %0d entries", port, end_fill[port]);
    end

    // The previous held update of a port is made before its next header
    // without a known length arrives
    one_held_per_port :
    assert property (held_create[port] |-> !held[port])
    else begin
      failures++;
      $error("%m: port %0d holds a second update", port);
    end

    release_only_held :
    assert property (held_release[port] |-> held[port])
    else begin
      failures++;
      $error("%m: port %0d made an update it does not hold", port);
    end
  end

  fix_in_free_cycle :
  assert property (fix_valid |-> !in_valid && !in_upd && held_release != 2'b11)
  else begin
    failures++;
    $error("%m: a held update took a cycle with a header or update slot");
  end

  charge_green_or_yellow :
  assert property (fix_valid && fix_meter_v |->
      fix_color == `DFC_COLOR_GREEN || fix_color == `DFC_COLOR_YELLOW)
  else begin
    failures++;
    $error("%m: charge for a packet of color %0d", fix_color);
  end

  // Bucket limits
  tokens_under_cap :
  assert property (token_step |-> tc_new <= tc_full && tp_new <= tp_full)
  else begin
    failures++;
    $error("%m: tokens over the burst size");
  end

endmodule

bind dfc_cntmtr dfc_cntmtr_checker #(
    .BANKS    (BANKS),
    .END_DEPTH(END_DEPTH),
    .FILL_W   ($clog2(END_DEPTH + 1) + 1)
) u_cntmtr_checker (
    .clk           (clk),
    .rst           (rst),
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
