// IPv6 extension header step

`include "dfc_defs.vh"

module dfc_parse_ext #(
    parameter BLOCK    = `DFC_HV_OUTER,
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

  localparam [7:0] NH_HOP_BY_HOP = 8'd0;
  localparam [7:0] NH_ROUTING = 8'd43;
  localparam [7:0] NH_FRAGMENT = 8'd44;
  localparam [7:0] NH_DEST_OPTIONS = 8'd60;

  localparam HEAD_BYTES = 4;
  localparam SUM_W = 12;
  localparam [SUM_W-1:0] FRAGMENT_BYTES = 8;
  localparam [SUM_W-1:0] UNIT_BYTES = 8;

  localparam HV_PROTO = 8 * (BLOCK + `DFC_L_PROTO);
  localparam HV_L3INFO = 8 * (BLOCK + `DFC_L_L3INFO);
  localparam HV_FRAG = 8 * (BLOCK + `DFC_L_FRAG);

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);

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

  // Size the header
  wire fragment = s_proto == NH_FRAGMENT;
  wire [7:0] next_header = head[7:0];
  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };
  wire [SUM_W-1:0] ext_bytes = fragment ? FRAGMENT_BYTES : ({1'b0, head[8*1+:8], 3'b000} + UNIT_BYTES);
  wire [SUM_W-1:0] ext_end = start + ext_bytes;
  wire fits = ext_end <= limit;

  // Decode the fragment word
  wire [12:0] fragment_offset = {head[8*2+:8], head[8*3+3+:5]};
  wire more_fragments = head[8*3];
  wire next_is_ext = next_header == NH_HOP_BY_HOP || next_header == NH_ROUTING ||
      next_header == NH_FRAGMENT || next_header == NH_DEST_OPTIONS;

  // Fill the extension fields
  always @* begin
    hv_next = s_hv;
    kind_next = s_kind;
    offset_next = s_offset;
    proto_next = s_proto;

    if (s_kind == `DFC_KIND_EXT) begin
      if (fits) begin
        hv_next[HV_PROTO+:8] = next_header;
        hv_next[HV_L3INFO+`DFC_L3I_EXT] = 1'b1;
        if (fragment) begin
          hv_next[HV_FRAG+:16] = head[8*2+:16];
          hv_next[HV_L3INFO+`DFC_L3I_FRAG] = more_fragments || fragment_offset != 13'd0;
          hv_next[HV_L3INFO+`DFC_L3I_FIRST_FRAG] = more_fragments && fragment_offset == 13'd0;
        end
        if (fragment && fragment_offset != 13'd0) begin
          kind_next = `DFC_KIND_L4_OPAQUE;
        end else begin
          kind_next = next_is_ext ? `DFC_KIND_EXT : `DFC_KIND_L4;
        end
        offset_next = ext_end[OFFSET_W-1:0];
        proto_next  = next_header;
      end else begin
        // Leave the cut header's type as the protocol
        hv_next[HV_PARSE_ERR] = 1'b1;
        kind_next = `DFC_KIND_NONE;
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
