// Ethernet and VLAN step

`include "dfc_defs.vh"

module dfc_parse_l2 #(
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

  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [15:0] TPID_STAG = 16'h88A8;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] ETYPE_IPV6 = 16'h86DD;

  localparam HEAD_BYTES = 22;
  localparam SUM_W = 12;
  localparam [SUM_W-1:0] ETH_BYTES = 14;

  localparam HV_DMAC = 8 * (BLOCK + `DFC_L_DMAC);
  localparam HV_SMAC = 8 * (BLOCK + `DFC_L_SMAC);
  localparam HV_VLAN0 = 8 * (BLOCK + `DFC_L_VLAN0);
  localparam HV_VLAN1 = 8 * (BLOCK + `DFC_L_VLAN1);
  localparam HV_ETYPE = 8 * (BLOCK + `DFC_L_ETYPE);
  localparam HV_VLANS = 8 * (BLOCK + `DFC_L_L3INFO) + `DFC_L3I_VLANS;

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);
  localparam HV_INNER_L2 = `DFC_PF_HV_BIT(`DFC_PF_INNER_L2);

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

  // Count the tags
  wire [15:0] type0 = {head[8*12+:8], head[8*13+:8]};
  wire [15:0] type1 = {head[8*16+:8], head[8*17+:8]};
  wire [15:0] type2 = {head[8*20+:8], head[8*21+:8]};
  wire tag0 = type0 == TPID_CTAG || type0 == TPID_STAG;
  wire tag1 = tag0 && (type1 == TPID_CTAG || type1 == TPID_STAG);
  wire [1:0] tags = {tag1, tag0 && !tag1};
  wire [15:0] ether_type = tag1 ? type2 : (tag0 ? type1 : type0);

  // Check the header against the window
  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };
  wire [SUM_W-1:0] head_end = start + ETH_BYTES + {{(SUM_W - 4) {1'b0}}, tags, 2'b00};
  wire fits = head_end <= limit;

  // Fill the L2 fields
  always @* begin
    hv_next = s_hv;
    kind_next = s_kind;
    offset_next = s_offset;

    if (s_kind == `DFC_KIND_ETH) begin
      if (fits) begin
        hv_next[HV_DMAC+:48] = head[0+:48];
        hv_next[HV_SMAC+:48] = head[48+:48];
        if (tag0) begin
          hv_next[HV_VLAN0+:16] = head[8*14+:16];
        end
        if (tag1) begin
          hv_next[HV_VLAN1+:16] = head[8*18+:16];
        end
        hv_next[HV_ETYPE+:16] = {ether_type[7:0], ether_type[15:8]};
        hv_next[HV_VLANS+:2]  = tags;
        if (INNER != 0) begin
          hv_next[HV_INNER_L2] = 1'b1;
        end
        if (ether_type == ETYPE_IPV4) begin
          kind_next = `DFC_KIND_IPV4;
        end else if (ether_type == ETYPE_IPV6) begin
          kind_next = `DFC_KIND_IPV6;
        end else begin
          kind_next = `DFC_KIND_NONE;
        end
        offset_next = head_end[OFFSET_W-1:0];
      end else begin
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
