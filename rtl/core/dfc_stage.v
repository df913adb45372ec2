// Lookup stage

`include "dfc_defs.vh"

module dfc_stage #(
    parameter STAGE      = 0,
    parameter NUM_STAGES = 4,
    parameter WC_RULES   = 1024,
    parameter EX_BUCKETS = 1024,
    // Smaller tables than the defaults serve reduced layout runs only
    parameter WC_ROWS    = `DFC_WC_ROWS,
    parameter GROUPS     = `DFC_GROUPS
) (
    input wire clk,
    input wire rst,

    input  wire                   in_valid,
    input  wire                   in_upd,
    input  wire [`DFC_META_W-1:0] in_meta,
    input  wire [  `DFC_HV_W-1:0] in_hv,
    input  wire [ `DFC_CLS_W-1:0] in_cls,
    input  wire [  `DFC_LS_W-1:0] in_ls,
    output wire                   out_valid,
    output wire                   out_upd,
    output wire [`DFC_META_W-1:0] out_meta,
    output wire [  `DFC_HV_W-1:0] out_hv,
    output wire [ `DFC_CLS_W-1:0] out_cls,
    output wire [  `DFC_LS_W-1:0] out_ls,

    input  wire                       upd_valid,
    input  wire [     `DFC_TGT_W-1:0] upd_target,
    input  wire [                1:0] upd_stage,
    input  wire [  `DFC_UPD_OP_W-1:0] upd_op,
    input  wire [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input  wire [                1:0] upd_vis_we,
    input  wire [                1:0] upd_vis_val,
    input  wire [`DFC_UPD_MASK_W-1:0] upd_mask,
    input  wire [`DFC_UPD_DATA_W-1:0] upd_data,
    input  wire                       view_copy,
    input  wire                       view_copy_epoch,
    output wire                       upd_ready,
    output wire                       upd_rsp_valid,
    output wire [ `DFC_UPD_RSP_W-1:0] upd_rsp_data,

    input  wire [     `DFC_TGT_W-1:0] vq_target,
    input  wire [                1:0] vq_stage,
    input  wire [`DFC_UPD_ADDR_W-1:0] vq_addr,
    output wire [              127:0] vq_vis,

    output wire [$clog2(`DFC_EX_STASH+1)-1:0] stash_count
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(EX_BUCKETS, 256, 1024)) begin : g_bad_ex_buckets
      dfc_bad_size_EX_BUCKETS_not_power_of_two_from_256_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(WC_ROWS, 2, `DFC_WC_ROWS)) begin : g_bad_wc_rows
      dfc_bad_size_WC_ROWS_not_power_of_two_from_2_to_16 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(GROUPS, 2, `DFC_GROUPS)) begin : g_bad_groups
      dfc_bad_size_GROUPS_not_power_of_two_from_2_to_16 u_bad ();
    end
  endgenerate

  localparam LAT = `DFC_STAGE_LAT;
  localparam WC_AT = `DFC_KB_LAT;
  localparam RSV_AT = `DFC_KB_LAT + `DFC_WC_LAT;
  localparam STAGE_W = 2;
  localparam INDEX_W = 11;
  localparam CARRY_W = `DFC_META_W + `DFC_HV_W + `DFC_CLS_W;

  // Reset copy of the carry pipes
  wire rst_glue;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_glue (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_glue)
  );

  // Header carried beside the units
  reg     [                LAT-1:0] valid_pipe_reg;
  reg     [                LAT-1:0] upd_pipe_reg;
  reg     [            CARRY_W-1:0] carry_pipe_reg  [   0:LAT-1];
  reg     [          `DFC_LS_W-1:0] ls_pipe_reg     [0:RSV_AT-1];
  reg     [       RSV_AT-WC_AT-1:0] lookup_pipe_reg;
  wire    [            CARRY_W-1:0] carry_out;
  wire                              resolve_epoch;
  wire    [          `DFC_LS_W-1:0] resolve_ls;
  integer                           s;

  // Unit connections
  wire                              lookup;
  wire                              kb_lookup;
  wire                              kb_upd;
  wire                              kb_epoch;
  wire    [      `DFC_EX_KEY_W-1:0] ex_key;
  wire                              ex_en;
  wire    [      `DFC_WC_KEY_W-1:0] wc_key;
  wire                              ex_hit;
  wire    [         `DFC_ACT_W-1:0] ex_action;
  wire                              wc_hit;
  wire    [            INDEX_W-1:0] wc_index;
  wire                              kb_ready;
  wire                              ex_ready;
  wire                              wc_ready;
  wire                              rsv_ready;
  wire                              kb_rsp_valid;
  wire                              ex_rsp_valid;
  wire                              wc_rsp_valid;
  wire                              rsv_rsp_valid;
  wire    [     `DFC_UPD_RSP_W-1:0] kb_rsp_data;
  wire    [     `DFC_UPD_RSP_W-1:0] ex_rsp_data;
  wire    [     `DFC_UPD_RSP_W-1:0] wc_rsp_data;
  wire    [     `DFC_UPD_RSP_W-1:0] rsv_rsp_data;
  wire    [2*`DFC_WC_SEG_RULES-1:0] wc_vq_vis;

  // Update bus behind the hop
  wire                              bus_valid;
  wire    [         `DFC_TGT_W-1:0] bus_target;
  wire    [                    1:0] bus_stage;
  wire    [      `DFC_UPD_OP_W-1:0] bus_op;
  wire    [    `DFC_UPD_ADDR_W-1:0] bus_addr;
  wire    [                    1:0] bus_vis_we;
  wire    [                    1:0] bus_vis_val;
  wire    [    `DFC_UPD_MASK_W-1:0] bus_mask;
  wire    [    `DFC_UPD_DATA_W-1:0] bus_data;
  wire                              bus_copy;
  wire                              bus_copy_epoch;
  wire                              unit_ready;
  wire                              unit_rsp_valid;
  wire    [     `DFC_UPD_RSP_W-1:0] unit_rsp_data;

  // Register the update bus at the stage pins
  dfc_update_hop u_hop (
      .clk              (clk),
      .rst              (rst),
      .s_upd_valid      (upd_valid),
      .s_upd_target     (upd_target),
      .s_upd_stage      (upd_stage),
      .s_upd_op         (upd_op),
      .s_upd_addr       (upd_addr),
      .s_upd_vis_we     (upd_vis_we),
      .s_upd_vis_val    (upd_vis_val),
      .s_upd_mask       (upd_mask),
      .s_upd_data       (upd_data),
      .s_view_copy      (view_copy),
      .s_view_copy_epoch(view_copy_epoch),
      .s_upd_ready      (upd_ready),
      .s_upd_rsp_valid  (upd_rsp_valid),
      .s_upd_rsp_data   (upd_rsp_data),
      .m_upd_valid      (bus_valid),
      .m_upd_target     (bus_target),
      .m_upd_stage      (bus_stage),
      .m_upd_op         (bus_op),
      .m_upd_addr       (bus_addr),
      .m_upd_vis_we     (bus_vis_we),
      .m_upd_vis_val    (bus_vis_val),
      .m_upd_mask       (bus_mask),
      .m_upd_data       (bus_data),
      .m_view_copy      (bus_copy),
      .m_view_copy_epoch(bus_copy_epoch),
      .m_upd_ready      (unit_ready),
      .m_upd_rsp_valid  (unit_rsp_valid),
      .m_upd_rsp_data   (unit_rsp_data)
  );

  // Look up when the header is active and aimed at this stage
  assign lookup = in_valid && in_ls[`DFC_LS_ACTIVE] &&
      (in_ls[`DFC_LS_STAGE+:STAGE_W] == STAGE[STAGE_W-1:0]);

  dfc_keybuild #(
      .STAGE (STAGE),
      .GROUPS(GROUPS)
  ) u_keybuild (
      .clk            (clk),
      .rst            (rst),
      .lookup         (lookup),
      .upd            (in_upd),
      .epoch          (in_meta[`DFC_META_EPOCH]),
      .group          (in_ls[`DFC_LS_GROUP+:`DFC_GROUP_W]),
      .hv             (in_hv),
      .cls            (in_cls),
      .out_lookup     (kb_lookup),
      .out_upd        (kb_upd),
      .out_epoch      (kb_epoch),
      .ex_key         (ex_key),
      .ex_en          (ex_en),
      .wc_key         (wc_key),
      .upd_valid      (bus_valid),
      .upd_target     (bus_target),
      .upd_stage      (bus_stage),
      .upd_op         (bus_op),
      .upd_addr       (bus_addr),
      .upd_vis_we     (bus_vis_we),
      .upd_vis_val    (bus_vis_val),
      .upd_mask       (bus_mask),
      .upd_data       (bus_data),
      .view_copy      (bus_copy),
      .view_copy_epoch(bus_copy_epoch),
      .upd_ready      (kb_ready),
      .upd_rsp_valid  (kb_rsp_valid),
      .upd_rsp_data   (kb_rsp_data)
  );

  // Exact lookup runs only where the profile enables it
  dfc_exact #(
      .STAGE     (STAGE),
      .EX_BUCKETS(EX_BUCKETS)
  ) u_exact (
      .clk            (clk),
      .rst            (rst),
      .lookup         (ex_en),
      .upd            (kb_upd),
      .epoch          (kb_epoch),
      .key            (ex_key),
      .ex_hit         (ex_hit),
      .ex_action      (ex_action),
      .upd_valid      (bus_valid),
      .upd_target     (bus_target),
      .upd_stage      (bus_stage),
      .upd_op         (bus_op),
      .upd_addr       (bus_addr),
      .upd_vis_we     (bus_vis_we),
      .upd_vis_val    (bus_vis_val),
      .upd_data       (bus_data),
      .upd_ready      (ex_ready),
      .upd_rsp_valid  (ex_rsp_valid),
      .upd_rsp_data   (ex_rsp_data),
      .view_copy      (bus_copy),
      .view_copy_epoch(bus_copy_epoch),
      .stash_count    (stash_count)
  );

  // The wcam takes its op with the marker one position ahead, because it
  // registers the row write beside its segments before the update slot
  dfc_wcam #(
      .STAGE   (STAGE),
      .WC_RULES(WC_RULES),
      .WC_ROWS (WC_ROWS)
  ) u_wcam (
      .clk            (clk),
      .rst            (rst),
      .lookup         (kb_lookup),
      .upd            (kb_upd),
      .upd_early      (upd_pipe_reg[WC_AT-2]),
      .epoch          (kb_epoch),
      .key            (wc_key),
      .wc_hit         (wc_hit),
      .wc_index       (wc_index),
      .upd_valid      (bus_valid),
      .upd_target     (bus_target),
      .upd_stage      (bus_stage),
      .upd_op         (bus_op),
      .upd_addr       (bus_addr),
      .upd_vis_we     (bus_vis_we),
      .upd_vis_val    (bus_vis_val),
      .upd_mask       (bus_mask),
      .upd_data       (bus_data),
      .upd_ready      (wc_ready),
      .upd_rsp_valid  (wc_rsp_valid),
      .upd_rsp_data   (wc_rsp_data),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (wc_vq_vis),
      .view_copy      (bus_copy),
      .view_copy_epoch(bus_copy_epoch)
  );

  // Carry meta, hv, cls and ls to their taps
  always @(posedge clk) begin
    if (rst_glue) begin
      valid_pipe_reg  <= {LAT{1'b0}};
      upd_pipe_reg    <= {LAT{1'b0}};
      lookup_pipe_reg <= {(RSV_AT - WC_AT) {1'b0}};
    end else begin
      valid_pipe_reg  <= {valid_pipe_reg[LAT-2:0], in_valid};
      upd_pipe_reg    <= {upd_pipe_reg[LAT-2:0], in_upd};
      lookup_pipe_reg <= {lookup_pipe_reg[RSV_AT-WC_AT-2:0], kb_lookup};
    end
  end

  always @(posedge clk) begin
    carry_pipe_reg[0] <= {in_cls, in_hv, in_meta};
    ls_pipe_reg[0]    <= in_ls;
    for (s = 1; s < LAT; s = s + 1) begin
      carry_pipe_reg[s] <= carry_pipe_reg[s-1];
    end
    for (s = 1; s < RSV_AT; s = s + 1) begin
      ls_pipe_reg[s] <= ls_pipe_reg[s-1];
    end
  end

  assign resolve_epoch = carry_pipe_reg[RSV_AT-1][`DFC_META_EPOCH];
  assign resolve_ls = ls_pipe_reg[RSV_AT-1];

  dfc_resolve #(
      .STAGE   (STAGE),
      .WC_RULES(WC_RULES)
  ) u_resolve (
      .clk            (clk),
      .rst            (rst),
      .lookup         (lookup_pipe_reg[RSV_AT-WC_AT-1]),
      .upd            (upd_pipe_reg[RSV_AT-1]),
      .epoch          (resolve_epoch),
      .group          (resolve_ls[`DFC_LS_GROUP+:`DFC_GROUP_W]),
      .wc_hit         (wc_hit),
      .wc_index       (wc_index),
      .ls             (resolve_ls),
      .ex_hit         (ex_hit),
      .ex_action      (ex_action),
      .out_ls         (out_ls),
      .upd_valid      (bus_valid),
      .upd_target     (bus_target),
      .upd_stage      (bus_stage),
      .upd_op         (bus_op),
      .upd_addr       (bus_addr),
      .upd_vis_we     (bus_vis_we),
      .upd_vis_val    (bus_vis_val),
      .upd_mask       (bus_mask),
      .upd_data       (bus_data),
      .view_copy      (bus_copy),
      .view_copy_epoch(bus_copy_epoch),
      .upd_ready      (rsv_ready),
      .upd_rsp_valid  (rsv_rsp_valid),
      .upd_rsp_data   (rsv_rsp_data)
  );

  // Stage outputs
  assign carry_out = carry_pipe_reg[LAT-1];
  assign out_valid = valid_pipe_reg[LAT-1];
  assign out_upd = upd_pipe_reg[LAT-1];
  assign out_meta = carry_out[`DFC_META_W-1:0];
  assign out_hv = carry_out[`DFC_META_W+:`DFC_HV_W];
  assign out_cls = carry_out[`DFC_META_W+`DFC_HV_W+:`DFC_CLS_W];

  // Responses from units not addressed are 0
  assign unit_ready = kb_ready || ex_ready || wc_ready || rsv_ready;
  assign unit_rsp_valid = kb_rsp_valid || ex_rsp_valid || wc_rsp_valid || rsv_rsp_valid;
  assign unit_rsp_data = kb_rsp_data | ex_rsp_data | wc_rsp_data | rsv_rsp_data;
  assign vq_vis = wc_vq_vis;

  // Jumps past the last stage are refused before they reach a table
  wire unused_bits = &{1'b0, NUM_STAGES[0]};

endmodule
