// Transport header step

`include "dfc_defs.vh"

module dfc_parse_l4 #(
    parameter BLOCK    = `DFC_HV_OUTER,
    parameter INNER    = 0,
    parameter OFFSET_W = 8
) (
    input  wire                   clk,
    input  wire                   rst,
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
    output wire [            7:0] m_proto
);

  localparam [7:0] PROTO_ICMP = 8'd1;
  localparam [7:0] PROTO_TCP = 8'd6;
  localparam [7:0] PROTO_UDP = 8'd17;
  localparam [7:0] PROTO_GRE = 8'd47;
  localparam [7:0] PROTO_ICMP6 = 8'd58;
  localparam [7:0] PROTO_SCTP = 8'd132;

  localparam HEAD_BYTES = 4;
  localparam SUM_W = 12;
  localparam [SUM_W-1:0] TCP_NEED = 14;
  localparam [SUM_W-1:0] PORTS_NEED = 4;
  localparam [SUM_W-1:0] ICMP_NEED = 2;
  localparam [SUM_W-1:0] NOTHING_NEEDED = 0;
  localparam [OFFSET_W-1:0] UDP_BYTES = 8;
  localparam [OFFSET_W-1:0] TCP_FLAGS_AT = 13;

  localparam HV_SPORT = 8 * (BLOCK + `DFC_L_SPORT);
  localparam HV_DPORT = 8 * (BLOCK + `DFC_L_DPORT);
  localparam HV_TCPFLAGS = 8 * (BLOCK + `DFC_L_TCPFLAGS);
  localparam HV_ICMPTYPE = 8 * (BLOCK + `DFC_L_ICMPTYPE);
  localparam HV_ICMPCODE = 8 * (BLOCK + `DFC_L_ICMPCODE);
  localparam HV_L4TYPE = 8 * (BLOCK + `DFC_L_L4TYPE);

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);
  localparam HV_L4_PARSED = `DFC_PF_HV_BIT(INNER != 0 ? `DFC_PF_INNER_L4 : `DFC_PF_OUTER_L4);

  reg                     valid_reg;
  reg                     upd_reg;
  reg  [  `DFC_WIN_W-1:0] data_reg;
  reg  [ `DFC_META_W-1:0] meta_reg;
  reg  [   `DFC_HV_W-1:0] hv_reg;
  reg  [ `DFC_KIND_W-1:0] kind_reg;
  reg  [    OFFSET_W-1:0] offset_reg;
  reg  [             7:0] proto_reg;

  reg  [   `DFC_HV_W-1:0] hv_next;
  reg  [ `DFC_KIND_W-1:0] kind_next;
  reg  [    OFFSET_W-1:0] offset_next;
  reg  [             7:0] l4_type;
  reg  [       SUM_W-1:0] need;

  wire [8*HEAD_BYTES-1:0] head;

  // Pick the header bytes
  dfc_parse_pick #(
      .BYTES   (HEAD_BYTES),
      .OFFSET_W(OFFSET_W)
  ) u_pick (
      .window(s_data),
      .offset(s_offset),
      .bytes (head)
  );

  // Pick the TCP flags
  wire [7:0] tcp_flags;
  wire [OFFSET_W-1:0] tcp_flags_at = s_offset + TCP_FLAGS_AT;

  dfc_parse_pick #(
      .BYTES   (1),
      .OFFSET_W(OFFSET_W)
  ) u_pick_flags (
      .window(s_data),
      .offset(tcp_flags_at),
      .bytes (tcp_flags)
  );

  // Classify the protocol
  always @* begin
    case (s_proto)
      PROTO_TCP: begin
        l4_type = `DFC_L4_TCP;
        need = TCP_NEED;
      end
      PROTO_UDP: begin
        l4_type = `DFC_L4_UDP;
        need = PORTS_NEED;
      end
      PROTO_SCTP: begin
        l4_type = `DFC_L4_SCTP;
        need = PORTS_NEED;
      end
      PROTO_ICMP: begin
        l4_type = `DFC_L4_ICMP;
        need = ICMP_NEED;
      end
      PROTO_ICMP6: begin
        l4_type = `DFC_L4_ICMP6;
        need = ICMP_NEED;
      end
      default: begin
        l4_type = `DFC_L4_OTHER;
        need = NOTHING_NEEDED;
      end
    endcase
  end

  // Check the header against the window
  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };
  wire [SUM_W-1:0] head_end = start + need;
  wire fits = head_end <= limit;
  wire known = l4_type != `DFC_L4_OTHER;
  wire has_ports = l4_type == `DFC_L4_TCP || l4_type == `DFC_L4_UDP || l4_type == `DFC_L4_SCTP;
  wire has_icmp = l4_type == `DFC_L4_ICMP || l4_type == `DFC_L4_ICMP6;
  wire [OFFSET_W-1:0] udp_end = s_offset + UDP_BYTES;

  // Fill the L4 fields
  always @* begin
    hv_next = s_hv;
    kind_next = s_kind;
    offset_next = s_offset;

    if (s_kind == `DFC_KIND_L4_OPAQUE || s_kind == `DFC_KIND_EXT) begin
      hv_next[HV_L4TYPE+:8] = `DFC_L4_OTHER;
      kind_next = `DFC_KIND_NONE;
    end else if (s_kind == `DFC_KIND_L4) begin
      kind_next = `DFC_KIND_NONE;
      if (!known) begin
        hv_next[HV_L4TYPE+:8] = `DFC_L4_OTHER;
        if (INNER == 0 && s_proto == PROTO_GRE) begin
          kind_next = `DFC_KIND_GRE;
        end
      end else if (fits) begin
        hv_next[HV_L4TYPE+:8] = l4_type;
        hv_next[HV_L4_PARSED] = 1'b1;
        if (has_ports) begin
          hv_next[HV_SPORT+:16] = head[0+:16];
          hv_next[HV_DPORT+:16] = head[16+:16];
        end
        if (l4_type == `DFC_L4_TCP) begin
          hv_next[HV_TCPFLAGS+:8] = tcp_flags;
        end
        if (has_icmp) begin
          hv_next[HV_ICMPTYPE+:8] = head[0+:8];
          hv_next[HV_ICMPCODE+:8] = head[8+:8];
        end
        if (INNER == 0 && l4_type == `DFC_L4_UDP) begin
          kind_next   = `DFC_KIND_UDP_PAYLOAD;
          offset_next = udp_end;
        end
      end else begin
        hv_next[HV_PARSE_ERR] = 1'b1;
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
    data_reg   <= s_data;
    meta_reg   <= s_meta;
    hv_reg     <= hv_next;
    kind_reg   <= kind_next;
    offset_reg <= offset_next;
    proto_reg  <= s_proto;
  end

  assign m_valid  = valid_reg;
  assign m_upd    = upd_reg;
  assign m_data   = data_reg;
  assign m_meta   = meta_reg;
  assign m_hv     = hv_reg;
  assign m_kind   = kind_reg;
  assign m_offset = offset_reg;
  assign m_proto  = proto_reg;

endmodule
