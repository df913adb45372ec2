// Tunnel extension step

`include "dfc_defs.vh"

module dfc_parse_tunnel_ext #(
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
    input  wire [            7:0] s_tunnel_type,
    input  wire [           31:0] s_tunnel_id,
    output wire                   m_valid,
    output wire                   m_upd,
    output wire [ `DFC_WIN_W-1:0] m_data,
    output wire [`DFC_META_W-1:0] m_meta,
    output wire [  `DFC_HV_W-1:0] m_hv,
    output wire [`DFC_KIND_W-1:0] m_kind,
    output wire [   OFFSET_W-1:0] m_offset,
    output wire [            7:0] m_proto
);

  localparam SUM_W = 11;

  localparam HV_TUN_TYPE = 8 * `DFC_HV_TUN_TYPE;
  localparam HV_TUN_ID = 8 * `DFC_HV_TUN_ID;

  localparam HV_PARSE_ERR = `DFC_PF_HV_BIT(`DFC_PF_PARSE_ERR);
  localparam HV_TUNNEL = `DFC_PF_HV_BIT(`DFC_PF_TUNNEL);

  reg                    valid_reg;
  reg                    upd_reg;
  reg  [ `DFC_WIN_W-1:0] data_reg;
  reg  [`DFC_META_W-1:0] meta_reg;
  reg  [  `DFC_HV_W-1:0] hv_reg;
  reg  [`DFC_KIND_W-1:0] kind_reg;
  reg  [   OFFSET_W-1:0] offset_reg;
  reg  [            7:0] proto_reg;

  reg  [  `DFC_HV_W-1:0] hv_next;
  reg  [`DFC_KIND_W-1:0] kind_next;
  reg  [   OFFSET_W-1:0] offset_next;

  wire [           15:0] first_tail;
  wire [            7:0] second_last;

  // Pick the first extension's next type and the second's length
  wire [   OFFSET_W-1:0] first_last_at = s_offset - 1'b1;

  dfc_parse_pick #(
      .BYTES   (2),
      .OFFSET_W(OFFSET_W)
  ) u_pick_first (
      .window(s_data),
      .offset(first_last_at),
      .bytes (first_tail)
  );

  wire [7:0] first_next = first_tail[7:0];
  wire [7:0] second_words = first_tail[15:8];
  wire [SUM_W-1:0] start = {{(SUM_W - OFFSET_W) {1'b0}}, s_offset};
  wire [SUM_W-1:0] limit = {
    {(SUM_W - `DFC_META_WIN_W) {1'b0}}, s_meta[`DFC_META_WIN+:`DFC_META_WIN_W]
  };
  wire [SUM_W-1:0] second_end = start + {{(SUM_W - 10) {1'b0}}, second_words, 2'b00};
  wire [SUM_W-1:0] second_last_at = second_end - 1'b1;

  // Pick the second extension's next type
  dfc_parse_pick #(
      .BYTES   (1),
      .OFFSET_W(SUM_W)
  ) u_pick_second (
      .window(s_data),
      .offset(second_last_at),
      .bytes (second_last)
  );

  wire second_fits = second_words != 8'h00 && second_end <= limit;

  // Skip the extension headers and record the tunnel
  always @* begin
    hv_next = s_hv;
    kind_next = s_kind;
    offset_next = s_offset;

    if (s_kind == `DFC_KIND_GTPU_EXT) begin
      if (first_next == 8'h00) begin
        kind_next = `DFC_KIND_IP_ANY;
      end else if (!second_fits) begin
        hv_next[HV_PARSE_ERR] = 1'b1;
        kind_next = `DFC_KIND_NONE;
      end else if (second_last == 8'h00) begin
        kind_next   = `DFC_KIND_IP_ANY;
        offset_next = second_end[OFFSET_W-1:0];
      end else begin
        kind_next = `DFC_KIND_NONE;
      end
    end

    if (s_tunnel_type != `DFC_TUN_NONE) begin
      hv_next[HV_TUN_TYPE+:8] = s_tunnel_type;
      hv_next[HV_TUN_ID+:32] = s_tunnel_id;
      hv_next[HV_TUNNEL] = 1'b1;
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
