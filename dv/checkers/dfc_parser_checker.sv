// Parser checker

`include "dfc_defs.vh"

module dfc_parser_checker #(
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    // Registers from the ingress: its issue register
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT,
    // The netlist keeps no name for the copy, so its bind turns this off and
    // the checker rebuilds the unit copy from the port reset
    parameter bit PROBE_COPY    = 1'b1
) (
    input logic                   clk,
    input logic                   rst_port,
    input logic                   rst,
    input logic                   in_valid,
    input logic                   in_upd,
    input logic [`DFC_META_W-1:0] in_meta,
    input logic                   out_valid,
    input logic                   out_upd,
    input logic [  `DFC_HV_W-1:0] out_hv,
    input logic [`DFC_META_W-1:0] out_meta
);

  localparam int LAT = `DFC_PARSE_LAT;
  localparam int LEN_W = `DFC_LEN_W;
  localparam int WIN_W = `DFC_META_WIN_W;
  localparam int HV_INNER = 8 * `DFC_HV_INNER;
  localparam int HV_BLOCK_W = 8 * `DFC_HV_BLOCK_BYTES;
  localparam int HV_TUN_TYPE = 8 * `DFC_HV_TUN_TYPE;
  localparam int HV_TUN_ID = 8 * `DFC_HV_TUN_ID;
  localparam int HV_SPARE = 8 * (`DFC_HV_FRAME_LEN + 2);
  localparam int HV_SPARE_W = `DFC_HV_W - HV_SPARE;
  localparam int HV_OUTER_L4TYPE = 8 * (`DFC_HV_OUTER + `DFC_L_L4TYPE);
  localparam int HV_INNER_L4TYPE = 8 * (`DFC_HV_INNER + `DFC_L_L4TYPE);

  int                    failures = 0;

  // Unpack the fields under check
  logic [     WIN_W-1:0] in_window;
  logic [     WIN_W-1:0] out_window;
  logic [     LEN_W-1:0] out_length;
  logic                  out_estimated;
  logic                  out_ended;
  logic [          15:0] frame_length;
  logic [          15:0] pflags;
  logic [           7:0] tunnel_type;
  logic [          31:0] tunnel_id;
  logic [HV_BLOCK_W-1:0] inner_block;
  logic [          23:0] tunnel_pad;
  logic [HV_SPARE_W-1:0] tail_pad;

  assign in_window = in_meta[`DFC_META_WIN+:WIN_W];
  assign out_window = out_meta[`DFC_META_WIN+:WIN_W];
  assign out_length = out_meta[`DFC_META_LEN+:LEN_W];
  assign out_estimated = out_meta[`DFC_META_LEN_EST];
  assign out_ended = out_meta[`DFC_META_ENDED];
  assign frame_length = {out_hv[8*`DFC_HV_FRAME_LEN+:8], out_hv[8*`DFC_HV_FRAME_LEN+8+:8]};
  assign pflags = {out_hv[8*`DFC_HV_PFLAGS+:8], out_hv[8*`DFC_HV_PFLAGS+8+:8]};
  assign tunnel_type = out_hv[HV_TUN_TYPE+:8];
  assign tunnel_id = out_hv[HV_TUN_ID+:32];
  assign inner_block = out_hv[HV_INNER+:HV_BLOCK_W];
  assign tunnel_pad = out_hv[HV_TUN_TYPE+8+:24];
  assign tail_pad = out_hv[HV_SPARE+:HV_SPARE_W];

  // Keep the port reset of the last cycles, and rebuild the copy from it
  int                   cycles_run = 0;
  logic                 copy_known;
  logic [RESET_DEPTH:1] port_history = '1;
  logic                 unit_rst;

  always_ff @(posedge clk) begin
    if (cycles_run <= RESET_DEPTH) cycles_run <= cycles_run + 1;
    port_history <= (port_history << 1) | RESET_DEPTH'(rst_port);
  end

  assign copy_known = cycles_run > RESET_DEPTH;
  assign unit_rst   = PROBE_COPY ? rst : port_history[RESET_DEPTH];

  // Track the slots that must come out
  logic [LAT-1:0] valid_line;
  logic [LAT-1:0] upd_line;
  logic [`DFC_META_LEN-1:0] meta_line[LAT];

  always_ff @(posedge clk) begin
    if (unit_rst) begin
      valid_line <= '0;
      upd_line   <= '0;
    end else begin
      valid_line <= {valid_line[LAT-2:0], in_valid};
      upd_line   <= {upd_line[LAT-2:0], in_upd};
    end
  end

  always_ff @(posedge clk) begin
    meta_line[0] <= in_meta[`DFC_META_LEN-1:0];
    for (int i = 1; i < LAT; i++) begin
      meta_line[i] <= meta_line[i-1];
    end
  end

  // Bound the reset copy by the offset
  if (RESET_DEPTH > LOOKUP_OFFSET) begin : g_deeper_than_lookup
    $error("%m: reset copy depth %0d above the lookup offset %0d", RESET_DEPTH, LOOKUP_OFFSET);
  end

  // Hold the checks until the unit copy has cleared the unit once, because
  // the copy starts from an unknown value
  logic cleared = 1'b0;
  logic checks_off;

  always_ff @(posedge clk) begin
    if (unit_rst) cleared <= 1'b1;
  end

  assign checks_off = unit_rst || !cleared;

  // Reset copy
  if (PROBE_COPY) begin : g_copy
    reset_copy_delay :
    assert property (@(posedge clk) copy_known |-> rst == $past(rst_port, RESET_DEPTH))
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
    end
  end

  // The unit copy still clears the steps in the first cycle after the port
  // reset, so a header or marker there would be lost. The ingress issue
  // register is cleared by the port reset and keeps that cycle empty.
  input_idle_after_reset :
  assert property (@(posedge clk) copy_known && unit_rst && !rst_port |-> !in_valid && !in_upd)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid %0b or upd %0b in the first cycle after the port reset", in_valid, in_upd);
  end

  // Inputs
  input_not_both :
  assert property (@(posedge clk) disable iff (checks_off) !(in_valid && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid and upd together at the input");
  end

  input_meta_known :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> !$isunknown(in_meta))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: input meta has X bits");
  end

  input_window_size :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> in_window <= `DFC_WIN_BYTES)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: captured byte count %0d past the window", in_window);
  end

  // Fixed latency
  valid_latency :
  assert property (@(posedge clk) disable iff (checks_off) out_valid == valid_line[LAT-1])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: out_valid is not in_valid delayed by %0d cycles", LAT);
  end

  upd_latency :
  assert property (@(posedge clk) disable iff (checks_off) out_upd == upd_line[LAT-1])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: out_upd is not in_upd delayed by %0d cycles", LAT);
  end

  meta_passes :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> out_meta[`DFC_META_LEN-1:0] == meta_line[LAT-1])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: meta fields changed on the way through");
  end

  // Outputs known
  hv_known :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> !$isunknown(out_hv))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: header vector has X bits");
  end

  meta_known :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> !$isunknown(out_meta))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: output meta has X bits");
  end

  // Length and flags agree with meta
  frame_length_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> frame_length == 16'(out_length))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: frame length %0d differs from meta length %0d", frame_length, out_length);
  end

  ended_length :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && out_ended |-> out_length == LEN_W'(out_window) && !out_estimated)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: an ended frame is not given its captured length");
  end

  estimate_value :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && out_estimated |-> out_length == LEN_W'(`DFC_WIN_BYTES))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: an estimated length is not the window size");
  end

  len_est_flag :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> pflags[`DFC_PF_LEN_EST] == out_estimated)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: len_est flag differs from meta");
  end

  frame_err_flag :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> pflags[`DFC_PF_FRAME_ERR] == out_meta[`DFC_META_FRAME_ERR])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: frame_err flag differs from meta");
  end

  // Tunnel fields
  tunnel_type_matches_flag :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> pflags[`DFC_PF_TUNNEL] == (tunnel_type != `DFC_TUN_NONE))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: tunnel flag and tunnel type %0d disagree", tunnel_type);
  end

  tunnel_type_known :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> tunnel_type <= `DFC_TUN_GTPU)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: unknown tunnel type %0d", tunnel_type);
  end

  no_tunnel_no_inner :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !pflags[`DFC_PF_TUNNEL] |-> inner_block == '0 && tunnel_id == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: inner or tunnel fields set without a tunnel");
  end

  // Layer flags nest
  inner_needs_tunnel :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && (pflags[`DFC_PF_INNER_L2] || pflags[`DFC_PF_INNER_L3]) |->
          pflags[`DFC_PF_TUNNEL])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: inner layer flag without a tunnel");
  end

  inner_l4_needs_l3 :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && pflags[`DFC_PF_INNER_L4] |-> pflags[`DFC_PF_INNER_L3])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: inner L4 flag without inner L3");
  end

  outer_l4_needs_l3 :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && pflags[`DFC_PF_OUTER_L4] |-> pflags[`DFC_PF_OUTER_L3])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: outer L4 flag without outer L3");
  end

  tunnel_needs_outer_l3 :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && pflags[`DFC_PF_TUNNEL] |-> pflags[`DFC_PF_OUTER_L3])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: tunnel without an outer L3 header");
  end

  l4_type_known :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> out_hv[HV_OUTER_L4TYPE+:8] <= `DFC_L4_OTHER &&
          out_hv[HV_INNER_L4TYPE+:8] <= `DFC_L4_OTHER)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: unknown L4 type");
  end

  // Unused bytes stay clear
  spare_bytes_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> tunnel_pad == '0 && tail_pad == '0 && pflags[15:9] == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: spare header vector bits are not 0");
  end

  // Coverage
  cover_parse_error :
  cover property (@(posedge clk) disable iff (checks_off) out_valid && pflags[`DFC_PF_PARSE_ERR]);

  cover_length_estimated :
  cover property (@(posedge clk) disable iff (checks_off) out_valid && out_estimated);

  cover_inner_l4 :
  cover property (@(posedge clk) disable iff (checks_off) out_valid && pflags[`DFC_PF_INNER_L4]);

  cover_upd_passes :
  cover property (@(posedge clk) disable iff (checks_off) out_upd);

  for (genvar t = 1; t <= 4; t++) begin : g_tunnel_cover
    cover_tunnel :
    cover property (@(posedge clk) disable iff (checks_off) out_valid && tunnel_type == t);
  end

endmodule

bind dfc_parser dfc_parser_checker u_parser_checker (
    .clk      (clk),
    .rst_port (rst),
    .rst      (rst_unit),
    .in_valid (in_valid),
    .in_upd   (in_upd),
    .in_meta  (in_meta),
    .out_valid(out_valid),
    .out_upd  (out_upd),
    .out_hv   (out_hv),
    .out_meta (out_meta)
);
