// Tunnel header step

`include "dfc_defs.vh"

module dfc_parse_tunnel #(
    parameter OFFSET_W = 8
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           15:0] vxlan_port,
    input  wire [           15:0] geneve_port,
    input  wire [           15:0] gtpu_port,
    input  wire                   s_valid,
    input  wire                   s_upd,
    input  wire [ `DFC_WIN_W-1:0] s_data,
    input  wire [`DFC_META_W-1:0] s_meta,
    input  wire [  `DFC_HV_W-1:0] s_hv,
    input  wire [`DFC_KIND_W-1:0] s_kind,
    input  wire [   OFFSET_W-1:0] s_offset,
    input  wire [            7:0] s_proto,
    output wire                   m_valid,
    output wire                   m_upd,
    output wire [ `DFC_WIN_W-1:0] m_data,
    output wire [`DFC_META_W-1:0] m_meta,
    output wire [  `DFC_HV_W-1:0] m_hv,
    output wire [`DFC_KIND_W-1:0] m_kind,
    output wire [   OFFSET_W-1:0] m_offset,
    output wire [            7:0] m_proto,
    output wire [            7:0] m_tunnel_type,
    output wire [           31:0] m_tunnel_id
);

  localparam [15:0] ETYPE_TEB = 16'h6558;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] ETYPE_IPV6 = 16'h86DD;
  localparam [7:0] GTPU_GPDU = 8'hFF;

  localparam HEAD_BYTES = 13;
  localparam SUM_W = 12;
  localparam [SUM_W-1:0] VXLAN_BYTES = 8;
  localparam [SUM_W-1:0] GENEVE_BYTES = 8;
  localparam [SUM_W-1:0] GRE_BYTES = 4;
  localparam [SUM_W-1:0] GRE_WORD_BYTES = 4;
  localparam [SUM_W-1:0] NO_BYTES = 0;
  localparam [SUM_W-1:0] GTPU_BYTES = 8;
  localparam [SUM_W-1:0] GTPU_OPT_BYTES = 12;

  localparam HV_DPORT = 8 * (`DFC_HV_OUTER + `DFC_L_DPORT);

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);

  reg                     valid_reg;
  reg                     upd_reg;
  reg  [  `DFC_WIN_W-1:0] data_reg;
  reg  [ `DFC_META_W-1:0] meta_reg;
  reg  [   `DFC_HV_W-1:0] hv_reg;
  reg  [ `DFC_KIND_W-1:0] kind_reg;
  reg  [    OFFSET_W-1:0] offset_reg;
  reg  [             7:0] proto_reg;
  reg  [             7:0] tunnel_type_reg;
  reg  [            31:0] tunnel_id_reg;

  reg  [   `DFC_HV_W-1:0] hv_next;
  reg  [ `DFC_KIND_W-1:0] kind_next;
  reg  [    OFFSET_W-1:0] offset_next;
  reg  [             7:0] tunnel_type_next;
  reg  [            31:0] tunnel_id_next;
  reg  [ `DFC_KIND_W-1:0] payload_kind;
  reg  [       SUM_W-1:0] head_end;

  // The GRE routing bit (byte 0 bit 6) is ignored, and a header with it set
  // is parsed as if it were clear.
  // verilator lint_off UNUSEDSIGNAL
  wire [8*HEAD_BYTES-1:0] head;
  // verilator lint_on UNUSEDSIGNAL

  // Pick the header bytes
  dfc_parse_pick #(
      .BYTES   (HEAD_BYTES),
      .OFFSET_W(OFFSET_W)
  ) u_pick (
      .window(s_data),
      .offset(s_offset),
      .bytes (head)
  );

  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };

  // Match the outer UDP port
  wire [15:0] udp_port = {s_hv[HV_DPORT+:8], s_hv[HV_DPORT+8+:8]};
  wire on_udp = s_kind == `DFC_KIND_UDP_PAYLOAD;
  wire is_vxlan = on_udp && udp_port == vxlan_port;
  wire is_geneve = on_udp && !is_vxlan && udp_port == geneve_port;
  wire is_gtpu = on_udp && !is_vxlan && !is_geneve && udp_port == gtpu_port;
  wire is_gre = s_kind == `DFC_KIND_GRE;

  // Decode the protocol type of GENEVE and GRE
  wire [15:0] protocol_type = {head[8*2+:8], head[8*3+:8]};
  always @* begin
    case (protocol_type)
      ETYPE_TEB:  payload_kind = `DFC_KIND_ETH;
      ETYPE_IPV4: payload_kind = `DFC_KIND_IPV4;
      ETYPE_IPV6: payload_kind = `DFC_KIND_IPV6;
      default:    payload_kind = `DFC_KIND_NONE;
    endcase
  end

  // Size the GENEVE header
  wire [SUM_W-1:0] geneve_end = start + GENEVE_BYTES + {{(SUM_W - 8) {1'b0}}, head[5:0], 2'b00};

  // Size the GRE header
  wire gre_checksum = head[7];
  wire gre_key = head[5];
  wire gre_sequence = head[4];
  wire [SUM_W-1:0] gre_end = start + GRE_BYTES + (gre_checksum ? GRE_WORD_BYTES : NO_BYTES) +
      (gre_key ? GRE_WORD_BYTES : NO_BYTES) + (gre_sequence ? GRE_WORD_BYTES : NO_BYTES);
  wire [31:0] gre_key_bytes = gre_checksum ? head[8*8+:32] : head[8*4+:32];

  // Size the GTP-U header and its first extension
  wire gtpu_gpdu = head[8*1+:8] == GTPU_GPDU;
  wire gtpu_optional = head[2:0] != 3'b000;
  wire gtpu_ext = head[2] && head[8*11+:8] != 8'h00;
  wire [7:0] gtpu_ext_words = head[8*12+:8];
  wire [SUM_W-1:0] gtpu_end = start + (gtpu_optional ? GTPU_OPT_BYTES : GTPU_BYTES);
  wire [SUM_W-1:0] gtpu_ext_end = start + GTPU_OPT_BYTES + {{(SUM_W - 10) {1'b0}}, gtpu_ext_words, 2'b00};

  // Pick the header length
  always @* begin
    if (is_vxlan) begin
      head_end = start + VXLAN_BYTES;
    end else if (is_geneve) begin
      head_end = geneve_end;
    end else if (is_gre) begin
      head_end = gre_end;
    end else if (is_gtpu && gtpu_gpdu) begin
      head_end = gtpu_end;
    end else begin
      head_end = start + GTPU_BYTES;
    end
  end

  wire fits = head_end <= limit;
  wire recognised = is_vxlan || is_geneve || is_gre || (is_gtpu && gtpu_gpdu);
  wire gtpu_ext_fits = gtpu_ext_end <= limit && gtpu_ext_words != 8'h00;

  // Decode the tunnel
  always @* begin
    hv_next = s_hv;
    kind_next = s_kind;
    offset_next = head_end[OFFSET_W-1:0];
    tunnel_type_next = `DFC_TUN_NONE;
    tunnel_id_next = 32'd0;

    if (on_udp || is_gre) begin
      kind_next = `DFC_KIND_NONE;
      if ((is_gtpu || recognised) && !fits) begin
        hv_next[HV_PARSE_ERR] = 1'b1;
      end else if (is_vxlan) begin
        tunnel_type_next = `DFC_TUN_VXLAN;
        tunnel_id_next = {head[8*4+:24], 8'h00};
        kind_next = `DFC_KIND_ETH;
      end else if (is_geneve) begin
        tunnel_type_next = `DFC_TUN_GENEVE;
        tunnel_id_next = {head[8*4+:24], 8'h00};
        kind_next = payload_kind;
      end else if (is_gre) begin
        tunnel_type_next = `DFC_TUN_GRE;
        tunnel_id_next = gre_key ? gre_key_bytes : 32'd0;
        kind_next = payload_kind;
      end else if (is_gtpu && gtpu_gpdu) begin
        tunnel_type_next = `DFC_TUN_GTPU;
        tunnel_id_next   = head[8*4+:32];
        if (!gtpu_ext) begin
          kind_next = `DFC_KIND_IP_ANY;
        end else if (gtpu_ext_fits) begin
          kind_next   = `DFC_KIND_GTPU_EXT;
          offset_next = gtpu_ext_end[OFFSET_W-1:0];
        end else begin
          // Keep the tunnel of a GTP-U header that fit before a cut extension
          hv_next[HV_PARSE_ERR] = 1'b1;
        end
      end
    end
  end

  // Step register
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      upd_reg   <= 1'b0;
    end else begin
      valid_reg <= s_valid;
      upd_reg   <= s_upd;
    end
  end

  always @(posedge clk) begin
    data_reg        <= s_data;
    meta_reg        <= s_meta;
    hv_reg          <= hv_next;
    kind_reg        <= kind_next;
    offset_reg      <= offset_next;
    proto_reg       <= s_proto;
    tunnel_type_reg <= tunnel_type_next;
    tunnel_id_reg   <= tunnel_id_next;
  end

  assign m_valid       = valid_reg;
  assign m_upd         = upd_reg;
  assign m_data        = data_reg;
  assign m_meta        = meta_reg;
  assign m_hv          = hv_reg;
  assign m_kind        = kind_reg;
  assign m_offset      = offset_reg;
  assign m_proto       = proto_reg;
  assign m_tunnel_type = tunnel_type_reg;
  assign m_tunnel_id   = tunnel_id_reg;

endmodule
