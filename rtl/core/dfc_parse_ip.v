// IPv4 and IPv6 step

`include "dfc_defs.vh"

module dfc_parse_ip #(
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

  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] ETYPE_IPV6 = 16'h86DD;
  localparam [7:0] NH_HOP_BY_HOP = 8'd0;
  localparam [7:0] NH_ROUTING = 8'd43;
  localparam [7:0] NH_FRAGMENT = 8'd44;
  localparam [7:0] NH_DEST_OPTIONS = 8'd60;

  localparam HEAD_BYTES = 40;
  localparam SUM_W = 12;
  localparam [3:0] IPV4_MIN_IHL = 5;
  localparam [SUM_W-1:0] IPV6_BYTES = 40;
  localparam [SUM_W-1:0] IPV4_LEN_END = 4;
  localparam [SUM_W-1:0] IPV6_LEN_END = 6;

  localparam HV_ETYPE = 8 * (BLOCK + `DFC_L_ETYPE);
  localparam HV_PROTO = 8 * (BLOCK + `DFC_L_PROTO);
  localparam HV_TOS = 8 * (BLOCK + `DFC_L_TOS);
  localparam HV_TTL = 8 * (BLOCK + `DFC_L_TTL);
  localparam HV_L3INFO = 8 * (BLOCK + `DFC_L_L3INFO);
  localparam HV_FRAG = 8 * (BLOCK + `DFC_L_FRAG);
  localparam HV_FLOWLABEL = 8 * (BLOCK + `DFC_L_FLOWLABEL);
  localparam HV_SRC = 8 * (BLOCK + `DFC_L_SRC);
  localparam HV_DST = 8 * (BLOCK + `DFC_L_DST);
  localparam HV_IPLEN = 8 * (BLOCK + `DFC_L_IPLEN);
  localparam HV_FRAME_LEN = 8 * `DFC_HV_FRAME_LEN;

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);
  localparam HV_LEN_EST = `DFC_PF_HV_BIT(`DFC_PF_LEN_EST);
  localparam HV_L3_PARSED = `DFC_PF_HV_BIT(INNER != 0 ? `DFC_PF_INNER_L3 : `DFC_PF_OUTER_L3);

  reg                     valid_reg;
  reg                     upd_reg;
  reg  [  `DFC_WIN_W-1:0] data_reg;
  reg  [ `DFC_META_W-1:0] meta_reg;
  reg  [   `DFC_HV_W-1:0] hv_reg;
  reg  [ `DFC_KIND_W-1:0] kind_reg;
  reg  [    OFFSET_W-1:0] offset_reg;
  reg  [             7:0] proto_reg;

  reg  [   `DFC_HV_W-1:0] hv_fields;
  reg  [   `DFC_HV_W-1:0] hv_next;
  reg  [ `DFC_META_W-1:0] meta_next;
  reg  [ `DFC_KIND_W-1:0] kind_next;
  reg  [    OFFSET_W-1:0] offset_next;
  reg  [             7:0] proto_next;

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

  // Decode the version
  wire [3:0] version = head[7:4];
  wire [3:0] ihl = head[3:0];
  wire is_ipv4 = (s_kind == `DFC_KIND_IPV4 || s_kind == `DFC_KIND_IP_ANY) && version == 4'd4;
  wire is_ipv6 = (s_kind == `DFC_KIND_IPV6 || s_kind == `DFC_KIND_IP_ANY) && version == 4'd6;
  wire expected = s_kind == `DFC_KIND_IPV4 || s_kind == `DFC_KIND_IPV6 || s_kind == `DFC_KIND_IP_ANY;

  // Check the header against the window
  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };
  wire [SUM_W-1:0] ipv4_end = start + {{(SUM_W - 6) {1'b0}}, ihl, 2'b00};
  wire [SUM_W-1:0] ipv6_end = start + IPV6_BYTES;
  wire ipv4_ok = is_ipv4 && ihl >= IPV4_MIN_IHL && ipv4_end <= limit;
  wire ipv6_ok = is_ipv6 && ipv6_end <= limit;

  // Decode the IPv4 fragment word
  wire more_fragments = head[8*6+5];
  wire [12:0] fragment_offset = {head[8*6+:5], head[8*7+:8]};
  wire ipv4_fragment = more_fragments || fragment_offset != 13'd0;
  wire ipv4_first = more_fragments && fragment_offset == 13'd0;

  // Decode the IPv6 next header
  wire [7:0] next_header = head[8*6+:8];
  wire next_is_ext = next_header == NH_HOP_BY_HOP || next_header == NH_ROUTING ||
      next_header == NH_FRAGMENT || next_header == NH_DEST_OPTIONS;

  // Fill the L3 fields
  always @* begin
    hv_fields   = s_hv;
    kind_next   = s_kind;
    offset_next = s_offset;
    proto_next  = s_proto;

    if (ipv4_ok) begin
      hv_fields[HV_ETYPE+:16] = {ETYPE_IPV4[7:0], ETYPE_IPV4[15:8]};
      hv_fields[HV_PROTO+:8] = head[8*9+:8];
      hv_fields[HV_TOS+:8] = head[8*1+:8];
      hv_fields[HV_TTL+:8] = head[8*8+:8];
      hv_fields[HV_L3INFO+`DFC_L3I_IPV4] = 1'b1;
      hv_fields[HV_L3INFO+`DFC_L3I_OPTS] = ihl != IPV4_MIN_IHL;
      hv_fields[HV_L3INFO+`DFC_L3I_FRAG] = ipv4_fragment;
      hv_fields[HV_L3INFO+`DFC_L3I_FIRST_FRAG] = ipv4_first;
      hv_fields[HV_FRAG+:16] = head[8*6+:16];
      hv_fields[HV_SRC+8*12+:32] = head[8*12+:32];
      hv_fields[HV_DST+8*12+:32] = head[8*16+:32];
      hv_fields[HV_IPLEN+:16] = head[8*2+:16];
      hv_fields[HV_L3_PARSED] = 1'b1;
      kind_next = (fragment_offset != 13'd0) ? `DFC_KIND_L4_OPAQUE : `DFC_KIND_L4;
      offset_next = ipv4_end[OFFSET_W-1:0];
      proto_next = head[8*9+:8];
    end else if (ipv6_ok) begin
      hv_fields[HV_ETYPE+:16] = {ETYPE_IPV6[7:0], ETYPE_IPV6[15:8]};
      hv_fields[HV_PROTO+:8] = next_header;
      hv_fields[HV_TOS+:8] = {head[3:0], head[15:12]};
      hv_fields[HV_TTL+:8] = head[8*7+:8];
      hv_fields[HV_L3INFO+`DFC_L3I_IPV6] = 1'b1;
      hv_fields[HV_FLOWLABEL+:32] = {head[8*3+:8], head[8*2+:8], 4'h0, head[11:8], 8'h00};
      hv_fields[HV_SRC+:128] = head[8*8+:128];
      hv_fields[HV_DST+:128] = head[8*24+:128];
      hv_fields[HV_IPLEN+:16] = head[8*4+:16];
      hv_fields[HV_L3_PARSED] = 1'b1;
      kind_next = next_is_ext ? `DFC_KIND_EXT : `DFC_KIND_L4;
      offset_next = ipv6_end[OFFSET_W-1:0];
      proto_next = next_header;
    end else if (expected) begin
      hv_fields[HV_PARSE_ERR] = 1'b1;
      kind_next = `DFC_KIND_NONE;
    end
  end

  // Work out the frame length from the outer header
  generate
    if (INNER == 0) begin : g_length
      localparam [`DFC_LEN_W-1:0] LEN_MAX = {`DFC_LEN_W{1'b1}};
      localparam [`DFC_LEN_W-1:0] LEN_GUESS = `DFC_WIN_BYTES;
      localparam LENGTH_W = 18;

      wire ended = s_meta[`DFC_META_ENDED];
      wire [LENGTH_W-1:0] total_length = {2'b00, head[8*2+:8], head[8*3+:8]};
      wire [LENGTH_W-1:0] payload_length = {2'b00, head[8*4+:8], head[8*5+:8]};
      wire [LENGTH_W-1:0] header_start = {{(LENGTH_W - SUM_W) {1'b0}}, start};
      wire [LENGTH_W-1:0] ipv6_header = {{(LENGTH_W - SUM_W) {1'b0}}, IPV6_BYTES};
      wire [SUM_W-1:0] ipv4_len_end = start + IPV4_LEN_END;
      wire [SUM_W-1:0] ipv6_len_end = start + IPV6_LEN_END;
      wire ipv4_len_ok = s_kind == `DFC_KIND_IPV4 && version == 4'd4 && ipv4_len_end <= limit;
      wire ipv6_len_ok = s_kind == `DFC_KIND_IPV6 && version == 4'd6 && ipv6_len_end <= limit;
      wire [LENGTH_W-1:0] ip_length = ipv4_len_ok ? total_length + header_start :
          payload_length + ipv6_header + header_start;
      wire [LENGTH_W-1:0] length_max = {{(LENGTH_W - `DFC_LEN_W) {1'b0}}, LEN_MAX};
      wire [`DFC_LEN_W-1:0] ip_length_sat = (ip_length > length_max) ? LEN_MAX :
          ip_length[`DFC_LEN_W-1:0];
      wire length_known = ipv4_len_ok || ipv6_len_ok;
      wire [`DFC_LEN_W-1:0] length = ended ? {{(`DFC_LEN_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]} :
          (length_known ? ip_length_sat : LEN_GUESS);
      wire [15:0] length_word = {{(16 - `DFC_LEN_W) {1'b0}}, length};
      wire estimated = !ended && !length_known;

      // Record the length in meta and the header vector
      always @* begin
        hv_next = hv_fields;
        hv_next[HV_FRAME_LEN+:16] = {length_word[7:0], length_word[15:8]};
        hv_next[HV_LEN_EST] = estimated;
        meta_next = s_meta;
        meta_next[`DFC_META_LEN+:`DFC_LEN_W] = length;
        meta_next[`DFC_META_LEN_EST] = estimated;
      end
    end else begin : g_no_length
      always @* begin
        hv_next   = hv_fields;
        meta_next = s_meta;
      end
    end
  endgenerate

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
    meta_reg   <= meta_next;
    hv_reg     <= hv_next;
    kind_reg   <= kind_next;
    offset_reg <= offset_next;
    proto_reg  <= proto_next;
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
