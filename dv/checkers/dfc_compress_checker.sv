// Compress checker

`include "dfc_defs.vh"

module dfc_compress_checker #(
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    // Registers from the ingress: its issue register and the parser steps
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT,
    // Registers from the command slice: decode queue, sequencer state, bus
    // register and the compress hop
    parameter int UPDATE_OFFSET = 4,
    parameter int LPM_ENTRIES   = `DFC_LPM_ENTRIES,
    parameter int RNG_ENTRIES   = `DFC_RNG_ENTRIES
) (
    input logic clk,
    input logic rst_port,
    input logic rst,

    input logic                   in_valid,
    input logic                   in_upd,
    input logic [  `DFC_HV_W-1:0] in_hv,
    input logic [`DFC_META_W-1:0] in_meta,
    input logic                   out_valid,
    input logic                   out_upd,
    input logic [  `DFC_HV_W-1:0] out_hv,
    input logic [ `DFC_CLS_W-1:0] out_cls,
    input logic [`DFC_META_W-1:0] out_meta,

    input logic                      upd_valid,
    input logic [    `DFC_TGT_W-1:0] upd_target,
    input logic                      upd_ready,
    input logic                      upd_rsp_valid,
    input logic [`DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input logic                      view_copy,
    input logic                      view_copy_epoch,
    input logic [    `DFC_TGT_W-1:0] vq_target,
    input logic [             127:0] vq_vis,

    input logic                                     req_valid,
    input logic [                `DFC_UPD_OP_W-1:0] req_op,
    input logic [                              8:0] req_addr,
    input logic [                              1:0] req_vis_we,
    input logic [2*LPM_ENTRIES*`DFC_LPM_TABLES-1:0] lpm_vis,
    input logic [2*RNG_ENTRIES*`DFC_RNG_FIELDS-1:0] rng_vis
);

  localparam int LAT = `DFC_CMP_LAT;
  localparam int LPM_VIS_W = 2 * LPM_ENTRIES;
  localparam int RNG_VIS_W = 2 * RNG_ENTRIES;
  localparam int USED_CLS_BYTES = `DFC_CLS_SPORT + `DFC_RNG_FIELDS;

  int failures = 0;

  default clocking @(posedge clk);
  endclocking

  // Hold the checks until the unit copy has cleared the unit once, because
  // the copy starts from an unknown value
  logic cleared = 1'b0;
  logic checks_off;

  always_ff @(posedge clk) begin
    if (rst) cleared <= 1'b1;
  end

  assign checks_off = rst || !cleared;

  default disable iff (checks_off);

  // Entry addressed by the carried request
  logic [    3:0] req_table;
  logic [    4:0] req_lpm_entry;
  logic           req_field;
  logic [    3:0] req_rng_entry;
  logic [    1:0] req_lpm_bits;
  logic [    1:0] req_rng_bits;
  logic           req_lpm_write;
  logic           req_rng_write;
  logic           req_any_vis;
  logic           req_lpm_op;
  logic           req_rng_op;
  logic           req_lpm_missing;
  logic           req_rng_missing;
  logic           class_overflow;

  // Input history, cleared by reset
  logic [LAT-1:0] valid_history;
  logic [LAT-1:0] upd_history;
  logic           ready_last;
  logic           vis_change_last;
  logic           vq_target_last;
  logic           settled;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_history   <= '0;
      upd_history     <= '0;
      ready_last      <= 1'b0;
      vis_change_last <= 1'b0;
      vq_target_last  <= 1'b0;
      settled         <= 1'b0;
    end else begin
      valid_history   <= {valid_history[LAT-2:0], in_valid};
      upd_history     <= {upd_history[LAT-2:0], in_upd};
      ready_last      <= upd_ready;
      vis_change_last <= req_any_vis || view_copy;
      vq_target_last  <= (vq_target == `DFC_TGT_COMPRESS);
      settled         <= 1'b1;
    end
  end

  assign req_table = req_addr[8:5];
  assign req_lpm_entry = req_addr[4:0];
  assign req_field = req_addr[4];
  assign req_rng_entry = req_addr[3:0];
  assign req_lpm_missing = (req_table >= `DFC_LPM_TABLES) || (req_lpm_entry >= LPM_ENTRIES);
  assign req_rng_missing = (req_rng_entry >= RNG_ENTRIES);
  assign req_lpm_bits = req_lpm_missing ? 2'b00 :
      lpm_vis[LPM_VIS_W*req_table+2*req_lpm_entry+:2];
  assign req_rng_bits = req_rng_missing ? 2'b00 :
      rng_vis[RNG_VIS_W*req_field+2*req_rng_entry+:2];
  assign req_lpm_op = req_valid && (req_op inside {`DFC_UOP_LPM_WRITE, `DFC_UOP_LPM_VIS});
  assign req_rng_op = req_valid && (req_op inside {`DFC_UOP_RNG_WRITE, `DFC_UOP_RNG_VIS});
  assign req_lpm_write = req_valid && (req_op == `DFC_UOP_LPM_WRITE);
  assign req_rng_write = req_valid && (req_op == `DFC_UOP_RNG_WRITE);
  assign req_any_vis = req_valid && (req_vis_we != 2'b00) &&
      (req_op inside {`DFC_UOP_LPM_WRITE, `DFC_UOP_LPM_VIS, `DFC_UOP_RNG_WRITE, `DFC_UOP_RNG_VIS});

  // Class bits above each table's width
  assign class_overflow = |{
    out_cls[8*`DFC_CLS_O_DSCP+`DFC_CLSW_DSCP+:8-`DFC_CLSW_DSCP],
    out_cls[8*`DFC_CLS_I_DSCP+`DFC_CLSW_DSCP+:8-`DFC_CLSW_DSCP],
    out_cls[8*`DFC_CLS_TUN_ID+`DFC_CLSW_TUN+:8-`DFC_CLSW_TUN],
    out_cls[8*`DFC_CLS_TUN_DST+`DFC_CLSW_TUN+:8-`DFC_CLSW_TUN],
    out_cls[8*`DFC_CLS_SPORT+`DFC_CLSW_RNG+:8-`DFC_CLSW_RNG],
    out_cls[8*`DFC_CLS_DPORT+`DFC_CLSW_RNG+:8-`DFC_CLSW_RNG],
    out_cls[`DFC_CLS_W-1:8*USED_CLS_BYTES]
  };

  // Bound the reset copy by both offsets
  if (RESET_DEPTH > LOOKUP_OFFSET) begin : g_deeper_than_lookup
    $error("%m: reset copy depth %0d above the lookup offset %0d", RESET_DEPTH, LOOKUP_OFFSET);
  end

  if (RESET_DEPTH > UPDATE_OFFSET) begin : g_deeper_than_update
    $error("%m: reset copy depth %0d above the update offset %0d", RESET_DEPTH, UPDATE_OFFSET);
  end

  // Count the first cycles, before the copy has seen the port reset
  int   cycles_run = 0;
  logic copy_known;

  always_ff @(posedge clk) begin
    if (cycles_run <= RESET_DEPTH) cycles_run <= cycles_run + 1;
  end

  assign copy_known = cycles_run > RESET_DEPTH;

  // Reset copy
  reset_copy_delay :
  assert property (disable iff (1'b0) copy_known |-> rst == $past(rst_port, RESET_DEPTH))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
  end

  // Slot markers
  valid_upd_exclusive :
  assert property (!(in_valid && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid and upd set together at the input");
  end

  // Update handshake
  ready_only_at_marker :
  assert property (upd_ready == (upd_valid && upd_target == `DFC_TGT_COMPRESS && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: upd_ready %0b with valid %0b target %0d marker %0b", upd_ready, upd_valid,
           upd_target, in_upd);
  end

  request_follows_ready :
  assert property (req_valid == ready_last)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: request not carried one cycle behind the handshake");
  end

  no_response :
  assert property (!upd_rsp_valid && upd_rsp_data == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response driven by a unit without read ops");
  end

  // Fixed latency
  valid_latency :
  assert property (out_valid == valid_history[LAT-1] && out_upd == upd_history[LAT-1])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid or upd not delayed by %0d cycles", LAT);
  end

  header_latency :
  assert property (out_valid |-> out_hv == $past(in_hv, LAT) && out_meta == $past(in_meta, LAT))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: header or metadata changed on the way through");
  end

  class_widths :
  assert property (out_valid |-> !class_overflow)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: class code wider than its table");
  end

  // Visibility rules
  empty_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) $fell(rst) |-> lpm_vis == '0 && rng_vis == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: an entry is visible right after reset");
  end

  lpm_write_invisible :
  assert property (req_lpm_write |-> req_lpm_bits == 2'b00)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: LPM write into table %0d entry %0d visible as %b", req_table, req_lpm_entry,
           req_lpm_bits);
  end

  rng_write_invisible :
  assert property (req_rng_write |-> req_rng_bits == 2'b00)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: range write into field %0d entry %0d visible as %b", req_field, req_rng_entry,
           req_rng_bits);
  end

  // A request that names no existing entry is dropped
  missing_entry_untouched :
  assert property (((req_lpm_op && req_lpm_missing) || (req_rng_op && req_rng_missing)) &&
                   !view_copy |=> $stable(lpm_vis) && $stable(rng_vis))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: request to a missing entry changed visibility (table or field %0d, entry %0d)",
           req_lpm_op ? req_table : req_field, req_lpm_op ? req_lpm_entry : req_rng_entry);
  end

  vis_changes_only_by_request :
  assert property (settled && !vis_change_last |-> $stable(lpm_vis) && $stable(rng_vis))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: visibility changed without a request or view copy");
  end

  for (genvar e = 0; e < LPM_ENTRIES * `DFC_LPM_TABLES; e++) begin : g_lpm_copy
    view_copy_lpm :
    assert property (view_copy && !req_any_vis |=> lpm_vis[2*e] == lpm_vis[2*e+1])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: LPM visibility of slot %0d differs after a view copy", e);
    end
  end

  for (genvar e = 0; e < RNG_ENTRIES * `DFC_RNG_FIELDS; e++) begin : g_rng_copy
    view_copy_rng :
    assert property (view_copy && !req_any_vis |=> rng_vis[2*e] == rng_vis[2*e+1])
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: range visibility of slot %0d differs after a view copy", e);
    end
  end

  // Query port stays quiet for other targets
  vq_quiet :
  assert property (settled && !vq_target_last |-> vq_vis == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: visibility query answered for another target");
  end

  // Unused here
  logic unused_ok;
  assign unused_ok = &{1'b0, view_copy_epoch};

endmodule

bind dfc_compress dfc_compress_checker #(
    .LPM_ENTRIES(LPM_ENTRIES),
    .RNG_ENTRIES(RNG_ENTRIES)
) u_compress_checker (
    .clk            (clk),
    .rst_port       (rst),
    .rst            (rst_unit),
    .in_valid       (in_valid),
    .in_upd         (in_upd),
    .in_hv          (in_hv),
    .in_meta        (in_meta),
    .out_valid      (out_valid),
    .out_upd        (out_upd),
    .out_hv         (out_hv),
    .out_cls        (out_cls),
    .out_meta       (out_meta),
    .upd_valid      (upd_valid),
    .upd_target     (upd_target),
    .upd_ready      (upd_ready),
    .upd_rsp_valid  (upd_rsp_valid),
    .upd_rsp_data   (upd_rsp_data),
    .view_copy      (view_copy),
    .view_copy_epoch(view_copy_epoch),
    .vq_target      (vq_target),
    .vq_vis         (vq_vis),
    .req_valid      (req_valid_reg),
    .req_op         (req_op_reg),
    .req_addr       (req_addr_reg),
    .req_vis_we     (req_vis_we_reg),
    .lpm_vis        (lpm_vis_all),
    .rng_vis        (rng_vis_all)
);
