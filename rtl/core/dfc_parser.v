// Header parser

`include "dfc_defs.vh"

module dfc_parser (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           15:0] vxlan_port,
    input  wire [           15:0] geneve_port,
    input  wire [           15:0] gtpu_port,
    input  wire                   in_valid,
    input  wire                   in_upd,
    input  wire [ `DFC_WIN_W-1:0] in_data,
    input  wire [`DFC_META_W-1:0] in_meta,
    output wire                   out_valid,
    output wire                   out_upd,
    output wire [  `DFC_HV_W-1:0] out_hv,
    output wire [`DFC_META_W-1:0] out_meta
);

  localparam OFFSET_W = 8;
  localparam HV_FRAME_ERR = `DFC_PF_HV_BIT(`DFC_PF_FRAME_ERR);

  // Step outputs
  wire                   outer_l2_valid;
  wire                   outer_l2_upd;
  wire [ `DFC_WIN_W-1:0] outer_l2_data;
  wire [`DFC_META_W-1:0] outer_l2_meta;
  wire [  `DFC_HV_W-1:0] outer_l2_hv;
  wire [`DFC_KIND_W-1:0] outer_l2_kind;
  wire [   OFFSET_W-1:0] outer_l2_offset;
  wire [            7:0] outer_l2_proto;

  wire                   outer_ip_valid;
  wire                   outer_ip_upd;
  wire [ `DFC_WIN_W-1:0] outer_ip_data;
  wire [`DFC_META_W-1:0] outer_ip_meta;
  wire [  `DFC_HV_W-1:0] outer_ip_hv;
  wire [`DFC_KIND_W-1:0] outer_ip_kind;
  wire [   OFFSET_W-1:0] outer_ip_offset;
  wire [            7:0] outer_ip_proto;

  wire                   outer_ext1_valid;
  wire                   outer_ext1_upd;
  wire [ `DFC_WIN_W-1:0] outer_ext1_data;
  wire [`DFC_META_W-1:0] outer_ext1_meta;
  wire [  `DFC_HV_W-1:0] outer_ext1_hv;
  wire [`DFC_KIND_W-1:0] outer_ext1_kind;
  wire [   OFFSET_W-1:0] outer_ext1_offset;
  wire [            7:0] outer_ext1_proto;

  wire                   outer_ext2_valid;
  wire                   outer_ext2_upd;
  wire [ `DFC_WIN_W-1:0] outer_ext2_data;
  wire [`DFC_META_W-1:0] outer_ext2_meta;
  wire [  `DFC_HV_W-1:0] outer_ext2_hv;
  wire [`DFC_KIND_W-1:0] outer_ext2_kind;
  wire [   OFFSET_W-1:0] outer_ext2_offset;
  wire [            7:0] outer_ext2_proto;

  wire                   outer_l4_valid;
  wire                   outer_l4_upd;
  wire [ `DFC_WIN_W-1:0] outer_l4_data;
  wire [`DFC_META_W-1:0] outer_l4_meta;
  wire [  `DFC_HV_W-1:0] outer_l4_hv;
  wire [`DFC_KIND_W-1:0] outer_l4_kind;
  wire [   OFFSET_W-1:0] outer_l4_offset;
  wire [            7:0] outer_l4_proto;

  wire                   tunnel_valid;
  wire                   tunnel_upd;
  wire [ `DFC_WIN_W-1:0] tunnel_data;
  wire [`DFC_META_W-1:0] tunnel_meta;
  wire [  `DFC_HV_W-1:0] tunnel_hv;
  wire [`DFC_KIND_W-1:0] tunnel_kind;
  wire [   OFFSET_W-1:0] tunnel_offset;
  wire [            7:0] tunnel_proto;

  wire                   tunnel_ext_valid;
  wire                   tunnel_ext_upd;
  wire [ `DFC_WIN_W-1:0] tunnel_ext_data;
  wire [`DFC_META_W-1:0] tunnel_ext_meta;
  wire [  `DFC_HV_W-1:0] tunnel_ext_hv;
  wire [`DFC_KIND_W-1:0] tunnel_ext_kind;
  wire [   OFFSET_W-1:0] tunnel_ext_offset;
  wire [            7:0] tunnel_ext_proto;

  wire                   inner_l2_valid;
  wire                   inner_l2_upd;
  wire [ `DFC_WIN_W-1:0] inner_l2_data;
  wire [`DFC_META_W-1:0] inner_l2_meta;
  wire [  `DFC_HV_W-1:0] inner_l2_hv;
  wire [`DFC_KIND_W-1:0] inner_l2_kind;
  wire [   OFFSET_W-1:0] inner_l2_offset;
  wire [            7:0] inner_l2_proto;

  wire                   inner_ip_valid;
  wire                   inner_ip_upd;
  wire [ `DFC_WIN_W-1:0] inner_ip_data;
  wire [`DFC_META_W-1:0] inner_ip_meta;
  wire [  `DFC_HV_W-1:0] inner_ip_hv;
  wire [`DFC_KIND_W-1:0] inner_ip_kind;
  wire [   OFFSET_W-1:0] inner_ip_offset;
  wire [            7:0] inner_ip_proto;

  wire                   inner_ext1_valid;
  wire                   inner_ext1_upd;
  wire [ `DFC_WIN_W-1:0] inner_ext1_data;
  wire [`DFC_META_W-1:0] inner_ext1_meta;
  wire [  `DFC_HV_W-1:0] inner_ext1_hv;
  wire [`DFC_KIND_W-1:0] inner_ext1_kind;
  wire [   OFFSET_W-1:0] inner_ext1_offset;
  wire [            7:0] inner_ext1_proto;

  wire                   inner_ext2_valid;
  wire                   inner_ext2_upd;
  wire [ `DFC_WIN_W-1:0] inner_ext2_data;
  wire [`DFC_META_W-1:0] inner_ext2_meta;
  wire [  `DFC_HV_W-1:0] inner_ext2_hv;
  wire [`DFC_KIND_W-1:0] inner_ext2_kind;
  wire [   OFFSET_W-1:0] inner_ext2_offset;
  wire [            7:0] inner_ext2_proto;

  // The last step's parse state goes nowhere.
  // verilator lint_off UNUSEDSIGNAL
  wire                   inner_l4_valid;
  wire                   inner_l4_upd;
  wire [ `DFC_WIN_W-1:0] inner_l4_data;
  wire [`DFC_META_W-1:0] inner_l4_meta;
  wire [  `DFC_HV_W-1:0] inner_l4_hv;
  wire [`DFC_KIND_W-1:0] inner_l4_kind;
  wire [   OFFSET_W-1:0] inner_l4_offset;
  wire [            7:0] inner_l4_proto;
  // verilator lint_on UNUSEDSIGNAL

  wire [            7:0] tunnel_type;
  wire [           31:0] tunnel_id;

  // Clear bytes past the capture window
  wire [            7:0] window_bytes = in_meta[`DFC_META_WIN+:`DFC_META_WIN_W];
  wire [ `DFC_WIN_W-1:0] window;

  genvar i;
  generate
    for (i = 0; i < `DFC_WIN_BYTES; i = i + 1) begin : g_window
      assign window[8*i+:8] = (i < window_bytes) ? in_data[8*i+:8] : 8'h00;
    end
  endgenerate

  // Start an empty header vector
  reg [`DFC_HV_W-1:0] hv_start;
  always @* begin
    hv_start = {`DFC_HV_W{1'b0}};
    hv_start[HV_FRAME_ERR] = in_meta[`DFC_META_FRAME_ERR];
  end

  // Register the unit's reset copy
  wire rst_unit;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Outer layers
  dfc_parse_l2 #(
      .BLOCK   (`DFC_HV_OUTER),
      .INNER   (0),
      .OFFSET_W(OFFSET_W)
  ) u_outer_l2 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (in_valid),
      .s_upd   (in_upd),
      .s_data  (window),
      .s_meta  (in_meta),
      .s_hv    (hv_start),
      .s_kind  (`DFC_KIND_ETH),
      .s_offset({OFFSET_W{1'b0}}),
      .s_proto (8'h00),
      .m_valid (outer_l2_valid),
      .m_upd   (outer_l2_upd),
      .m_data  (outer_l2_data),
      .m_meta  (outer_l2_meta),
      .m_hv    (outer_l2_hv),
      .m_kind  (outer_l2_kind),
      .m_offset(outer_l2_offset),
      .m_proto (outer_l2_proto)
  );

  dfc_parse_ip #(
      .BLOCK   (`DFC_HV_OUTER),
      .INNER   (0),
      .OFFSET_W(OFFSET_W)
  ) u_outer_ip (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (outer_l2_valid),
      .s_upd   (outer_l2_upd),
      .s_data  (outer_l2_data),
      .s_meta  (outer_l2_meta),
      .s_hv    (outer_l2_hv),
      .s_kind  (outer_l2_kind),
      .s_offset(outer_l2_offset),
      .s_proto (outer_l2_proto),
      .m_valid (outer_ip_valid),
      .m_upd   (outer_ip_upd),
      .m_data  (outer_ip_data),
      .m_meta  (outer_ip_meta),
      .m_hv    (outer_ip_hv),
      .m_kind  (outer_ip_kind),
      .m_offset(outer_ip_offset),
      .m_proto (outer_ip_proto)
  );

  dfc_parse_ext #(
      .BLOCK   (`DFC_HV_OUTER),
      .OFFSET_W(OFFSET_W)
  ) u_outer_ext1 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (outer_ip_valid),
      .s_upd   (outer_ip_upd),
      .s_data  (outer_ip_data),
      .s_meta  (outer_ip_meta),
      .s_hv    (outer_ip_hv),
      .s_kind  (outer_ip_kind),
      .s_offset(outer_ip_offset),
      .s_proto (outer_ip_proto),
      .m_valid (outer_ext1_valid),
      .m_upd   (outer_ext1_upd),
      .m_data  (outer_ext1_data),
      .m_meta  (outer_ext1_meta),
      .m_hv    (outer_ext1_hv),
      .m_kind  (outer_ext1_kind),
      .m_offset(outer_ext1_offset),
      .m_proto (outer_ext1_proto)
  );

  dfc_parse_ext #(
      .BLOCK   (`DFC_HV_OUTER),
      .OFFSET_W(OFFSET_W)
  ) u_outer_ext2 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (outer_ext1_valid),
      .s_upd   (outer_ext1_upd),
      .s_data  (outer_ext1_data),
      .s_meta  (outer_ext1_meta),
      .s_hv    (outer_ext1_hv),
      .s_kind  (outer_ext1_kind),
      .s_offset(outer_ext1_offset),
      .s_proto (outer_ext1_proto),
      .m_valid (outer_ext2_valid),
      .m_upd   (outer_ext2_upd),
      .m_data  (outer_ext2_data),
      .m_meta  (outer_ext2_meta),
      .m_hv    (outer_ext2_hv),
      .m_kind  (outer_ext2_kind),
      .m_offset(outer_ext2_offset),
      .m_proto (outer_ext2_proto)
  );

  dfc_parse_l4 #(
      .BLOCK   (`DFC_HV_OUTER),
      .INNER   (0),
      .OFFSET_W(OFFSET_W)
  ) u_outer_l4 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (outer_ext2_valid),
      .s_upd   (outer_ext2_upd),
      .s_data  (outer_ext2_data),
      .s_meta  (outer_ext2_meta),
      .s_hv    (outer_ext2_hv),
      .s_kind  (outer_ext2_kind),
      .s_offset(outer_ext2_offset),
      .s_proto (outer_ext2_proto),
      .m_valid (outer_l4_valid),
      .m_upd   (outer_l4_upd),
      .m_data  (outer_l4_data),
      .m_meta  (outer_l4_meta),
      .m_hv    (outer_l4_hv),
      .m_kind  (outer_l4_kind),
      .m_offset(outer_l4_offset),
      .m_proto (outer_l4_proto)
  );

  // Tunnel
  dfc_parse_tunnel #(
      .OFFSET_W(OFFSET_W)
  ) u_tunnel (
      .clk          (clk),
      .rst          (rst_unit),
      .vxlan_port   (vxlan_port),
      .geneve_port  (geneve_port),
      .gtpu_port    (gtpu_port),
      .s_valid      (outer_l4_valid),
      .s_upd        (outer_l4_upd),
      .s_data       (outer_l4_data),
      .s_meta       (outer_l4_meta),
      .s_hv         (outer_l4_hv),
      .s_kind       (outer_l4_kind),
      .s_offset     (outer_l4_offset),
      .s_proto      (outer_l4_proto),
      .m_tunnel_type(tunnel_type),
      .m_tunnel_id  (tunnel_id),
      .m_valid      (tunnel_valid),
      .m_upd        (tunnel_upd),
      .m_data       (tunnel_data),
      .m_meta       (tunnel_meta),
      .m_hv         (tunnel_hv),
      .m_kind       (tunnel_kind),
      .m_offset     (tunnel_offset),
      .m_proto      (tunnel_proto)
  );

  dfc_parse_tunnel_ext #(
      .OFFSET_W(OFFSET_W)
  ) u_tunnel_ext (
      .clk          (clk),
      .rst          (rst_unit),
      .s_valid      (tunnel_valid),
      .s_upd        (tunnel_upd),
      .s_data       (tunnel_data),
      .s_meta       (tunnel_meta),
      .s_hv         (tunnel_hv),
      .s_kind       (tunnel_kind),
      .s_offset     (tunnel_offset),
      .s_proto      (tunnel_proto),
      .s_tunnel_type(tunnel_type),
      .s_tunnel_id  (tunnel_id),
      .m_valid      (tunnel_ext_valid),
      .m_upd        (tunnel_ext_upd),
      .m_data       (tunnel_ext_data),
      .m_meta       (tunnel_ext_meta),
      .m_hv         (tunnel_ext_hv),
      .m_kind       (tunnel_ext_kind),
      .m_offset     (tunnel_ext_offset),
      .m_proto      (tunnel_ext_proto)
  );

  // Inner layers
  dfc_parse_l2 #(
      .BLOCK   (`DFC_HV_INNER),
      .INNER   (1),
      .OFFSET_W(OFFSET_W)
  ) u_inner_l2 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (tunnel_ext_valid),
      .s_upd   (tunnel_ext_upd),
      .s_data  (tunnel_ext_data),
      .s_meta  (tunnel_ext_meta),
      .s_hv    (tunnel_ext_hv),
      .s_kind  (tunnel_ext_kind),
      .s_offset(tunnel_ext_offset),
      .s_proto (tunnel_ext_proto),
      .m_valid (inner_l2_valid),
      .m_upd   (inner_l2_upd),
      .m_data  (inner_l2_data),
      .m_meta  (inner_l2_meta),
      .m_hv    (inner_l2_hv),
      .m_kind  (inner_l2_kind),
      .m_offset(inner_l2_offset),
      .m_proto (inner_l2_proto)
  );

  dfc_parse_ip #(
      .BLOCK   (`DFC_HV_INNER),
      .INNER   (1),
      .OFFSET_W(OFFSET_W)
  ) u_inner_ip (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (inner_l2_valid),
      .s_upd   (inner_l2_upd),
      .s_data  (inner_l2_data),
      .s_meta  (inner_l2_meta),
      .s_hv    (inner_l2_hv),
      .s_kind  (inner_l2_kind),
      .s_offset(inner_l2_offset),
      .s_proto (inner_l2_proto),
      .m_valid (inner_ip_valid),
      .m_upd   (inner_ip_upd),
      .m_data  (inner_ip_data),
      .m_meta  (inner_ip_meta),
      .m_hv    (inner_ip_hv),
      .m_kind  (inner_ip_kind),
      .m_offset(inner_ip_offset),
      .m_proto (inner_ip_proto)
  );

  dfc_parse_ext #(
      .BLOCK   (`DFC_HV_INNER),
      .OFFSET_W(OFFSET_W)
  ) u_inner_ext1 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (inner_ip_valid),
      .s_upd   (inner_ip_upd),
      .s_data  (inner_ip_data),
      .s_meta  (inner_ip_meta),
      .s_hv    (inner_ip_hv),
      .s_kind  (inner_ip_kind),
      .s_offset(inner_ip_offset),
      .s_proto (inner_ip_proto),
      .m_valid (inner_ext1_valid),
      .m_upd   (inner_ext1_upd),
      .m_data  (inner_ext1_data),
      .m_meta  (inner_ext1_meta),
      .m_hv    (inner_ext1_hv),
      .m_kind  (inner_ext1_kind),
      .m_offset(inner_ext1_offset),
      .m_proto (inner_ext1_proto)
  );

  dfc_parse_ext #(
      .BLOCK   (`DFC_HV_INNER),
      .OFFSET_W(OFFSET_W)
  ) u_inner_ext2 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (inner_ext1_valid),
      .s_upd   (inner_ext1_upd),
      .s_data  (inner_ext1_data),
      .s_meta  (inner_ext1_meta),
      .s_hv    (inner_ext1_hv),
      .s_kind  (inner_ext1_kind),
      .s_offset(inner_ext1_offset),
      .s_proto (inner_ext1_proto),
      .m_valid (inner_ext2_valid),
      .m_upd   (inner_ext2_upd),
      .m_data  (inner_ext2_data),
      .m_meta  (inner_ext2_meta),
      .m_hv    (inner_ext2_hv),
      .m_kind  (inner_ext2_kind),
      .m_offset(inner_ext2_offset),
      .m_proto (inner_ext2_proto)
  );

  dfc_parse_l4 #(
      .BLOCK   (`DFC_HV_INNER),
      .INNER   (1),
      .OFFSET_W(OFFSET_W)
  ) u_inner_l4 (
      .clk     (clk),
      .rst     (rst_unit),
      .s_valid (inner_ext2_valid),
      .s_upd   (inner_ext2_upd),
      .s_data  (inner_ext2_data),
      .s_meta  (inner_ext2_meta),
      .s_hv    (inner_ext2_hv),
      .s_kind  (inner_ext2_kind),
      .s_offset(inner_ext2_offset),
      .s_proto (inner_ext2_proto),
      .m_valid (inner_l4_valid),
      .m_upd   (inner_l4_upd),
      .m_data  (inner_l4_data),
      .m_meta  (inner_l4_meta),
      .m_hv    (inner_l4_hv),
      .m_kind  (inner_l4_kind),
      .m_offset(inner_l4_offset),
      .m_proto (inner_l4_proto)
  );

  assign out_valid = inner_l4_valid;
  assign out_upd   = inner_l4_upd;
  assign out_hv    = inner_l4_hv;
  assign out_meta  = inner_l4_meta;

endmodule
