// Field compression

`include "dfc_defs.vh"

module dfc_compress #(
    parameter LPM_ENTRIES = `DFC_LPM_ENTRIES,
    parameter RNG_ENTRIES = `DFC_RNG_ENTRIES
) (
    input wire clk,
    input wire rst,

    input  wire                   in_valid,
    input  wire                   in_upd,
    input  wire [  `DFC_HV_W-1:0] in_hv,
    input  wire [`DFC_META_W-1:0] in_meta,
    output wire                   out_valid,
    output wire                   out_upd,
    output wire [  `DFC_HV_W-1:0] out_hv,
    output wire [ `DFC_CLS_W-1:0] out_cls,
    output wire [`DFC_META_W-1:0] out_meta,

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

    input  wire [   `DFC_TGT_W-1:0] vq_target,
    input  wire [              1:0] vq_stage,
    input  wire [`DFC_UPD_VQ_W-1:0] vq_addr,
    output wire [            127:0] vq_vis
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(LPM_ENTRIES, 4, `DFC_LPM_ENTRIES)) begin : g_bad_lpm_entries
      dfc_bad_size_LPM_ENTRIES_not_power_of_two_from_4_to_32 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(RNG_ENTRIES, 2, `DFC_RNG_ENTRIES)) begin : g_bad_rng_entries
      dfc_bad_size_RNG_ENTRIES_not_power_of_two_from_2_to_16 u_bad ();
    end
  endgenerate

  localparam LAT = `DFC_CMP_LAT;
  localparam HV_BYTES = `DFC_HV_BYTES;
  localparam LPM_TABLES = `DFC_LPM_TABLES;
  localparam RNG_FIELDS = `DFC_RNG_FIELDS;
  localparam LPM_VIS_W = 2 * LPM_ENTRIES;
  localparam RNG_VIS_W = 2 * RNG_ENTRIES;

  // Raw field widths
  localparam ETYPE_W = 16;
  localparam PROTO_W = 8;
  localparam DSCP_W = 6;
  localparam IPV4_W = 32;
  localparam IPV6_W = 128;
  localparam TUN_ID_W = 32;
  localparam PORT_W = 16;
  localparam FIELD_W = IPV6_W;
  localparam ADDR_BYTES = 16;

  // Update address and data layout
  localparam LPM_ENTRY_W = `DFC_UPD_LPM_ENTRY_W;
  localparam LPM_TABLE_W = `DFC_UPD_LPM_TABLE_W;
  localparam RNG_ENTRY_W = `DFC_UPD_RNG_ENTRY_W;
  localparam REQ_DATA_W = `DFC_UPD_LPM_DATA_W;
  localparam REQ_ADDR_W = `DFC_UPD_LPM_TABLE + LPM_TABLE_W;
  localparam CLASS_BYTE_W = 8;

  function integer lpm_width;
    input integer table_index;
    begin
      case (table_index)
        `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: lpm_width = ETYPE_W;
        `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: lpm_width = PROTO_W;
        `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: lpm_width = DSCP_W;
        `DFC_CLS_V4_SRC, `DFC_CLS_V4_DST: lpm_width = IPV4_W;
        `DFC_CLS_TUN_ID: lpm_width = TUN_ID_W;
        default: lpm_width = IPV6_W;
      endcase
    end
  endfunction

  function integer lpm_class_width;
    input integer table_index;
    begin
      case (table_index)
        `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: lpm_class_width = `DFC_CLSW_ETYPE;
        `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: lpm_class_width = `DFC_CLSW_PROTO;
        `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: lpm_class_width = `DFC_CLSW_DSCP;
        `DFC_CLS_TUN_ID, `DFC_CLS_TUN_DST: lpm_class_width = `DFC_CLSW_TUN;
        default: lpm_class_width = `DFC_CLSW_ADDR;
      endcase
    end
  endfunction

  // Header fields, byte-reversed so that a field reads MSB first
  wire    [           `DFC_HV_W-1:0] hv_net;
  wire                               tunnel;
  wire    [                     7:0] inner_l3info;
  wire    [                     7:0] outer_l3info;
  wire    [                     7:0] l3info;
  wire    [              IPV6_W-1:0] inner_src;
  wire    [              IPV6_W-1:0] inner_dst;
  wire    [              IPV6_W-1:0] outer_src;
  wire    [              IPV6_W-1:0] outer_dst;
  wire    [              IPV6_W-1:0] src;
  wire    [              IPV6_W-1:0] dst;
  wire    [              PORT_W-1:0] sport;
  wire    [              PORT_W-1:0] dport;
  wire    [                     7:0] outer_tos;
  wire    [                     7:0] inner_tos;
  wire    [  FIELD_W*LPM_TABLES-1:0] lpm_field;
  wire    [          LPM_TABLES-1:0] lpm_field_valid;
  wire                               epoch;

  // Update request carried beside the marker
  reg                                req_valid_reg;
  reg     [       `DFC_UPD_OP_W-1:0] req_op_reg;
  reg     [          REQ_ADDR_W-1:0] req_addr_reg;
  reg     [                     1:0] req_vis_we_reg;
  reg     [                     1:0] req_vis_val_reg;
  reg     [          REQ_DATA_W-1:0] req_data_reg;
  wire                               lpm_write;
  wire                               lpm_vis;
  wire                               rng_write;
  wire                               rng_vis;
  wire    [         LPM_TABLE_W-1:0] req_table;
  wire                               req_field;

  // Table outputs
  wire    [LPM_VIS_W*LPM_TABLES-1:0] lpm_vis_all;
  wire    [        LPM_VIS_W*16-1:0] lpm_vis_query;
  wire    [RNG_VIS_W*RNG_FIELDS-1:0] rng_vis_all;
  reg     [                   127:0] vq_vis_next;
  reg     [                   127:0] vq_vis_reg;

  // Carried header state
  reg     [                 LAT-1:0] valid_pipe_reg;
  reg     [                 LAT-1:0] upd_pipe_reg;
  reg     [           `DFC_HV_W-1:0] hv_pipe_reg     [0:LAT-1];
  reg     [         `DFC_META_W-1:0] meta_pipe_reg   [0:LAT-1];
  integer                            s;

  genvar b;
  genvar t;

  // Register the unit's reset copy
  wire rst_unit;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Reverse byte order
  for (b = 0; b < HV_BYTES; b = b + 1) begin : g_hv_net
    assign hv_net[8*(HV_BYTES-1-b)+:8] = in_hv[8*b+:8];
  end

  // Pick the innermost layer
  assign tunnel = in_hv[`DFC_PF_HV_BIT(`DFC_PF_TUNNEL)];
  assign epoch = in_meta[`DFC_META_EPOCH];

  assign outer_l3info = in_hv[8*(`DFC_HV_OUTER+`DFC_L_L3INFO)+:8];
  assign inner_l3info = in_hv[8*(`DFC_HV_INNER+`DFC_L_L3INFO)+:8];
  assign outer_tos = in_hv[8*(`DFC_HV_OUTER+`DFC_L_TOS)+:8];
  assign inner_tos = in_hv[8*(`DFC_HV_INNER+`DFC_L_TOS)+:8];
  assign outer_src = hv_net[8*(HV_BYTES-`DFC_HV_OUTER-`DFC_L_SRC-ADDR_BYTES)+:IPV6_W];
  assign outer_dst = hv_net[8*(HV_BYTES-`DFC_HV_OUTER-`DFC_L_DST-ADDR_BYTES)+:IPV6_W];
  assign inner_src = hv_net[8*(HV_BYTES-`DFC_HV_INNER-`DFC_L_SRC-ADDR_BYTES)+:IPV6_W];
  assign inner_dst = hv_net[8*(HV_BYTES-`DFC_HV_INNER-`DFC_L_DST-ADDR_BYTES)+:IPV6_W];

  assign l3info = tunnel ? inner_l3info : outer_l3info;
  assign src = tunnel ? inner_src : outer_src;
  assign dst = tunnel ? inner_dst : outer_dst;
  assign sport = tunnel ? hv_net[8*(HV_BYTES-`DFC_HV_INNER-`DFC_L_SPORT-2)+:PORT_W] :
      hv_net[8*(HV_BYTES-`DFC_HV_OUTER-`DFC_L_SPORT-2)+:PORT_W];
  assign dport = tunnel ? hv_net[8*(HV_BYTES-`DFC_HV_INNER-`DFC_L_DPORT-2)+:PORT_W] :
      hv_net[8*(HV_BYTES-`DFC_HV_OUTER-`DFC_L_DPORT-2)+:PORT_W];

  // Table fields, zero-extended to the widest
  assign lpm_field[FIELD_W*`DFC_CLS_O_ETYPE+:FIELD_W] = {
    {(FIELD_W - ETYPE_W) {1'b0}}, hv_net[8*(HV_BYTES-`DFC_HV_OUTER-`DFC_L_ETYPE-2)+:ETYPE_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_O_PROTO+:FIELD_W] = {
    {(FIELD_W - PROTO_W) {1'b0}}, in_hv[8*(`DFC_HV_OUTER+`DFC_L_PROTO)+:PROTO_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_O_DSCP+:FIELD_W] = {
    {(FIELD_W - DSCP_W) {1'b0}}, outer_tos[7:8-DSCP_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_I_ETYPE+:FIELD_W] = {
    {(FIELD_W - ETYPE_W) {1'b0}}, hv_net[8*(HV_BYTES-`DFC_HV_INNER-`DFC_L_ETYPE-2)+:ETYPE_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_I_PROTO+:FIELD_W] = {
    {(FIELD_W - PROTO_W) {1'b0}}, in_hv[8*(`DFC_HV_INNER+`DFC_L_PROTO)+:PROTO_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_I_DSCP+:FIELD_W] = {
    {(FIELD_W - DSCP_W) {1'b0}}, inner_tos[7:8-DSCP_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_V4_SRC+:FIELD_W] = {
    {(FIELD_W - IPV4_W) {1'b0}}, src[IPV4_W-1:0]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_V4_DST+:FIELD_W] = {
    {(FIELD_W - IPV4_W) {1'b0}}, dst[IPV4_W-1:0]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_V6_SRC+:FIELD_W] = src;
  assign lpm_field[FIELD_W*`DFC_CLS_V6_DST+:FIELD_W] = dst;
  assign lpm_field[FIELD_W*`DFC_CLS_TUN_ID+:FIELD_W] = {
    {(FIELD_W - TUN_ID_W) {1'b0}}, hv_net[8*(HV_BYTES-`DFC_HV_TUN_ID-4)+:TUN_ID_W]
  };
  assign lpm_field[FIELD_W*`DFC_CLS_TUN_DST+:FIELD_W] = outer_dst;

  // Table conditions
  assign lpm_field_valid[`DFC_CLS_O_ETYPE] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_O_PROTO] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_O_DSCP] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_I_ETYPE] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_I_PROTO] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_I_DSCP] = 1'b1;
  assign lpm_field_valid[`DFC_CLS_V4_SRC] = l3info[`DFC_L3I_IPV4];
  assign lpm_field_valid[`DFC_CLS_V4_DST] = l3info[`DFC_L3I_IPV4];
  assign lpm_field_valid[`DFC_CLS_V6_SRC] = l3info[`DFC_L3I_IPV6];
  assign lpm_field_valid[`DFC_CLS_V6_DST] = l3info[`DFC_L3I_IPV6];
  assign lpm_field_valid[`DFC_CLS_TUN_ID] = tunnel;
  assign lpm_field_valid[`DFC_CLS_TUN_DST] = tunnel;

  // Accept a request while the marker is here
  assign upd_ready = upd_valid && (upd_target == `DFC_TGT_COMPRESS) && in_upd;
  assign upd_rsp_valid = 1'b0;
  assign upd_rsp_data = {`DFC_UPD_RSP_W{1'b0}};

  always @(posedge clk) begin
    if (rst_unit) begin
      req_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= upd_ready;
    end
  end

  always @(posedge clk) begin
    if (upd_ready) begin
      req_op_reg      <= upd_op;
      req_addr_reg    <= upd_addr[REQ_ADDR_W-1:0];
      req_vis_we_reg  <= upd_vis_we;
      req_vis_val_reg <= upd_vis_val;
      req_data_reg    <= upd_data[REQ_DATA_W-1:0];
    end
  end

  // Apply it one cycle later, when the marker reaches the entries
  assign lpm_write = req_valid_reg && (req_op_reg == `DFC_UOP_LPM_WRITE);
  assign lpm_vis = req_valid_reg &&
      ((req_op_reg == `DFC_UOP_LPM_WRITE) || (req_op_reg == `DFC_UOP_LPM_VIS));
  assign rng_write = req_valid_reg && (req_op_reg == `DFC_UOP_RNG_WRITE);
  assign rng_vis = req_valid_reg &&
      ((req_op_reg == `DFC_UOP_RNG_WRITE) || (req_op_reg == `DFC_UOP_RNG_VIS));
  assign req_table = req_addr_reg[`DFC_UPD_LPM_TABLE+:LPM_TABLE_W];
  assign req_field = req_addr_reg[`DFC_UPD_RNG_FIELD];

  // Prefix tables
  for (t = 0; t < LPM_TABLES; t = t + 1) begin : g_lpm
    localparam WIDTH = lpm_width(t);
    localparam CLASS_W = lpm_class_width(t);

    wire [CLASS_W-1:0] class_code;

    dfc_lpm_table #(
        .WIDTH  (WIDTH),
        .CLASS_W(CLASS_W),
        .ENTRIES(LPM_ENTRIES)
    ) u_table (
        .clk            (clk),
        .rst            (rst_unit),
        .field          (lpm_field[FIELD_W*t+:WIDTH]),
        .field_valid    (lpm_field_valid[t]),
        .epoch          (epoch),
        .class_code     (class_code),
        .write_en       (lpm_write && (req_table == t)),
        .vis_en         (lpm_vis && (req_table == t)),
        .write_entry    (req_addr_reg[`DFC_UPD_LPM_ENTRY+:LPM_ENTRY_W]),
        .write_value    (req_data_reg[`DFC_UPD_LPM_VALUE+:WIDTH]),
        .write_length   (req_data_reg[`DFC_UPD_LPM_LENGTH+:`DFC_UPD_LPM_LENGTH_W]),
        .write_class    (req_data_reg[`DFC_UPD_LPM_CLASS+:CLASS_W]),
        .vis_we         (req_vis_we_reg),
        .vis_val        (req_vis_val_reg),
        .view_copy      (view_copy),
        .view_copy_epoch(view_copy_epoch),
        .vis            (lpm_vis_all[LPM_VIS_W*t+:LPM_VIS_W])
    );

    assign out_cls[CLASS_BYTE_W*t+:CLASS_BYTE_W] = {{(CLASS_BYTE_W - CLASS_W) {1'b0}}, class_code};
  end

  // Port range fields
  for (t = 0; t < RNG_FIELDS; t = t + 1) begin : g_rng
    wire [`DFC_CLSW_RNG-1:0] class_code;

    dfc_range_table #(
        .WIDTH  (PORT_W),
        .CLASS_W(`DFC_CLSW_RNG),
        .ENTRIES(RNG_ENTRIES)
    ) u_table (
        .clk            (clk),
        .rst            (rst_unit),
        .field          ((t == 0) ? sport : dport),
        .epoch          (epoch),
        .class_code     (class_code),
        .write_en       (rng_write && (req_field == t)),
        .vis_en         (rng_vis && (req_field == t)),
        .write_entry    (req_addr_reg[`DFC_UPD_RNG_ENTRY+:RNG_ENTRY_W]),
        .write_low      (req_data_reg[`DFC_UPD_RNG_LOW+:PORT_W]),
        .write_high     (req_data_reg[`DFC_UPD_RNG_HIGH+:PORT_W]),
        .write_class    (req_data_reg[`DFC_UPD_RNG_CLASS+:`DFC_CLSW_RNG]),
        .vis_we         (req_vis_we_reg),
        .vis_val        (req_vis_val_reg),
        .view_copy      (view_copy),
        .view_copy_epoch(view_copy_epoch),
        .vis            (rng_vis_all[RNG_VIS_W*t+:RNG_VIS_W])
    );

    assign out_cls[CLASS_BYTE_W*(`DFC_CLS_SPORT+t)+:CLASS_BYTE_W] = {
      {(CLASS_BYTE_W - `DFC_CLSW_RNG) {1'b0}}, class_code
    };
  end

  // Unused class bytes
  assign out_cls[`DFC_CLS_W-1:CLASS_BYTE_W*(`DFC_CLS_SPORT+RNG_FIELDS)] = {
    (`DFC_CLS_W - CLASS_BYTE_W * (`DFC_CLS_SPORT + RNG_FIELDS)) {1'b0}
  };

  // Visibility query, padded to every table number
  assign lpm_vis_query = {{(LPM_VIS_W * (16 - LPM_TABLES)) {1'b0}}, lpm_vis_all};

  always @* begin
    vq_vis_next = 128'd0;
    if (vq_target == `DFC_TGT_COMPRESS) begin
      if (vq_addr[`DFC_UPD_VQ_RANGE]) begin
        if (vq_addr[`DFC_UPD_VQ_INDEX+:`DFC_UPD_VQ_INDEX_W] < RNG_FIELDS) begin
          vq_vis_next[RNG_VIS_W-1:0] = rng_vis_all[RNG_VIS_W*vq_addr[`DFC_UPD_VQ_INDEX]+:RNG_VIS_W];
        end
      end else begin
        vq_vis_next[LPM_VIS_W-1:0] = lpm_vis_query[LPM_VIS_W*vq_addr[`DFC_UPD_VQ_INDEX+:`DFC_UPD_VQ_INDEX_W]+:LPM_VIS_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      vq_vis_reg <= 128'd0;
    end else begin
      vq_vis_reg <= vq_vis_next;
    end
  end

  assign vq_vis = vq_vis_reg;

  // Carry the header beside the tables
  always @(posedge clk) begin
    if (rst_unit) begin
      valid_pipe_reg <= {LAT{1'b0}};
      upd_pipe_reg   <= {LAT{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LAT-2:0], in_valid};
      upd_pipe_reg   <= {upd_pipe_reg[LAT-2:0], in_upd};
    end
  end

  always @(posedge clk) begin
    hv_pipe_reg[0]   <= in_hv;
    meta_pipe_reg[0] <= in_meta;
    for (s = 1; s < LAT; s = s + 1) begin
      hv_pipe_reg[s]   <= hv_pipe_reg[s-1];
      meta_pipe_reg[s] <= meta_pipe_reg[s-1];
    end
  end

  assign out_valid = valid_pipe_reg[LAT-1];
  assign out_upd = upd_pipe_reg[LAT-1];
  assign out_hv = hv_pipe_reg[LAT-1];
  assign out_meta = meta_pipe_reg[LAT-1];

  // Bits this unit never reads
  wire unused_bits = &{
    1'b0,
    upd_stage,
    upd_mask,
    upd_data[`DFC_UPD_DATA_W-1:REQ_DATA_W],
    upd_addr[`DFC_UPD_ADDR_W-1:REQ_ADDR_W],
    vq_stage,
    hv_net,
    l3info,
    outer_tos,
    inner_tos,
    lpm_field
  };

endmodule
