// Counters and meters

`include "dfc_defs.vh"

module dfc_cntmtr #(
    parameter DIRECTION = 0,
    parameter BANKS     = 4,
    parameter COUNTERS  = 4096,
    parameter METERS    = 1024,
    parameter L         = 60
) (
    input wire clk,
    input wire rst,

    input wire [`DFC_TIME_W-1:0] time_ns,

    input wire                   in_valid,
    input wire                   in_upd,
    input wire [`DFC_META_W-1:0] in_meta,
    input wire [  `DFC_LS_W-1:0] in_ls,
    input wire [  `DFC_HV_W-1:0] in_hv,
    input wire [          127:0] dscp_color,

    input wire [           1:0] end_valid,
    input wire [`DFC_LEN_W-1:0] end_len0,
    input wire [`DFC_LEN_W-1:0] end_len1,

    output wire [1:0] out_color,
    output wire       out_meter_drop,

    input  wire                       upd_valid,
    input  wire [     `DFC_TGT_W-1:0] upd_target,
    input  wire [                1:0] upd_stage,
    input  wire [  `DFC_UPD_OP_W-1:0] upd_op,
    input  wire [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input  wire [                1:0] upd_vis_we,
    input  wire [                1:0] upd_vis_val,
    input  wire [`DFC_UPD_MASK_W-1:0] upd_mask,
    input  wire [`DFC_UPD_DATA_W-1:0] upd_data,
    output wire                       upd_ready,
    output wire                       upd_rsp_valid,
    output wire [ `DFC_UPD_RSP_W-1:0] upd_rsp_data
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(COUNTERS, 2, 4096)) begin : g_bad_counters
      dfc_bad_size_COUNTERS_not_power_of_two_from_2_to_4096 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(METERS, 2, 1024)) begin : g_bad_meters
      dfc_bad_size_METERS_not_power_of_two_from_2_to_1024 u_bad ();
    end
  endgenerate

  localparam INDEX_W = $clog2(COUNTERS);
  localparam METER_W = $clog2(METERS);
  localparam BANK_W = `DFC_UPD_CNT_BANK_W;
  localparam LEN_W = `DFC_LEN_W;
  localparam COUNT_W = 64;
  localparam RATE_W = `DFC_MTR_RATE_W;
  localparam BURST_W = `DFC_MTR_BURST_W;
  localparam TOK_W = `DFC_MTR_TOKEN_W;
  localparam TIME_W = `DFC_TIME_W;
  localparam RSP_USED_W = `DFC_MTR_RSP_W;

  // A port's long frames end at least three cycles apart, and an end waits at
  // most L - 2 cycles for its header
  localparam END_DEPTH = (L + 1) / 3;

  // Outer DSCP, the top six bits of the TOS byte
  localparam DSCP_BIT = 8 * (`DFC_HV_OUTER + `DFC_L_TOS) + 2;

  wire                        rst_unit;
  wire                        header;
  wire                        cnt_read;
  wire                        mtr_write;
  wire                        mtr_read;
  wire    [       BANK_W-1:0] read_bank;
  wire    [              5:0] dscp;
  wire    [              1:0] pre_color;
  wire    [        BANKS-1:0] bank_rsp_valid;
  wire    [      COUNT_W-1:0] bank_packets      [0:BANKS-1];
  wire    [      COUNT_W-1:0] bank_bytes        [0:BANKS-1];
  reg     [   RSP_USED_W-1:0] rsp_data;

  // Meter read response
  wire                        read_answer;
  wire                        read_enable;
  wire    [       RATE_W-1:0] read_cir;
  wire    [       RATE_W-1:0] read_pir;
  wire    [      BURST_W-1:0] read_cbs;
  wire    [      BURST_W-1:0] read_pbs;
  wire                        read_aware;
  wire                        read_drop_red;
  wire    [        TOK_W-1:0] read_tc;
  wire    [        TOK_W-1:0] read_tp;
  wire    [       TIME_W-1:0] read_time;
  reg     [   RSP_USED_W-1:0] mtr_rsp_next;
  reg                         mtr_rsp_valid_reg;
  reg     [   RSP_USED_W-1:0] mtr_rsp_reg;

  // Length correction
  wire    [        BANKS-1:0] hdr_count;
  wire    [BANKS*INDEX_W-1:0] hdr_index;
  wire                        hdr_meter_v;
  wire    [        LEN_W-1:0] hdr_len;
  wire                        hdr_hold;
  wire                        fix_valid;
  wire    [        BANKS-1:0] fix_count;
  wire    [BANKS*INDEX_W-1:0] fix_index;
  wire    [        LEN_W-1:0] fix_len;
  wire                        fix_meter_v;
  wire    [      METER_W-1:0] fix_meter;
  wire    [              1:0] fix_color;
  wire    [          LEN_W:0] fix_delta;

  integer                     b;
  genvar g;

  // Copy the port reset for the response register
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Take a request while the update marker is at the input
  assign upd_ready = !rst_unit && upd_valid && (upd_target == `DFC_TGT_CNTMTR) && in_upd;
  assign cnt_read  = upd_ready && (upd_op == `DFC_UOP_CNT_READ);
  assign mtr_write = upd_ready && (upd_op == `DFC_UOP_MTR_WRITE);
  assign mtr_read  = upd_ready && (upd_op == `DFC_UOP_MTR_READ);
  assign read_bank = upd_addr[`DFC_UPD_CNT_BANK+:BANK_W];

  // Leave the read index bits past the last counter unread
  if (INDEX_W < `DFC_UPD_CNT_INDEX_W) begin : g_short_read_index
    wire unused_read_bits = &{
      1'b0, upd_addr[`DFC_UPD_CNT_INDEX+INDEX_W+:`DFC_UPD_CNT_INDEX_W-INDEX_W]
    };
  end

  // Skip frame-error headers
  assign header = in_valid && !in_meta[`DFC_META_FRAME_ERR];

  // Counters and meter named by the header
  for (g = 0; g < BANKS; g = g + 1) begin : g_slot
    assign hdr_count[g] = header && in_ls[`DFC_LS_CNT_V+g];
    assign hdr_index[INDEX_W*g+:INDEX_W] = in_ls[`DFC_LS_CNT+`DFC_LS_CNT_IDX_W*g+:INDEX_W];

    // Leave the index bits past the last counter unread
    if (INDEX_W < `DFC_LS_CNT_IDX_W) begin : g_short_index
      wire unused_index_bits = &{
        1'b0, in_ls[`DFC_LS_CNT+`DFC_LS_CNT_IDX_W*g+INDEX_W+:`DFC_LS_CNT_IDX_W-INDEX_W]
      };
    end
  end

  assign hdr_meter_v = header && in_ls[`DFC_LS_MTR_V];

  // Match frame ends to headers and hold the updates of open frames
  dfc_len_fix #(
      .BANKS   (BANKS),
      .COUNTERS(COUNTERS),
      .METERS  (METERS),
      .DEPTH   (END_DEPTH)
  ) u_len_fix (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (in_valid),
      .in_upd     (in_upd),
      .in_port    (in_meta[`DFC_META_PORT]),
      .in_ended   (in_meta[`DFC_META_ENDED]),
      .in_len     (in_meta[`DFC_META_LEN+:LEN_W]),
      .in_count   (hdr_count),
      .in_index   (hdr_index),
      .in_meter_v (hdr_meter_v),
      .in_meter   (in_ls[`DFC_LS_MTR+:METER_W]),
      .in_color   (out_color),
      .end_valid  (end_valid),
      .end_len0   (end_len0),
      .end_len1   (end_len1),
      .hdr_len    (hdr_len),
      .hdr_hold   (hdr_hold),
      .fix_valid  (fix_valid),
      .fix_count  (fix_count),
      .fix_index  (fix_index),
      .fix_len    (fix_len),
      .fix_meter_v(fix_meter_v),
      .fix_meter  (fix_meter),
      .fix_color  (fix_color),
      .fix_delta  (fix_delta)
  );

  // Counter banks
  for (g = 0; g < BANKS; g = g + 1) begin : g_bank
    dfc_counter_bank #(
        .COUNTERS(COUNTERS)
    ) u_bank (
        .clk(clk),
        .rst(rst),
        .in_count(fix_valid ? fix_count[g] : (hdr_count[g] && !hdr_hold)),
        .in_read(cnt_read && (read_bank == g)),
        .in_clear(upd_data[`DFC_UPD_CNT_CLEAR]),
        .in_index   (cnt_read ? upd_addr[`DFC_UPD_CNT_INDEX+:INDEX_W] :
            fix_valid ? fix_index[INDEX_W*g+:INDEX_W] : hdr_index[INDEX_W*g+:INDEX_W]),
        .in_len(fix_valid ? fix_len : hdr_len),
        .rsp_valid(bank_rsp_valid[g]),
        .rsp_packets(bank_packets[g]),
        .rsp_bytes(bank_bytes[g])
    );
  end

  // Lay out a meter read, all zero for a meter that is not enabled
  always @* begin
    mtr_rsp_next = {RSP_USED_W{1'b0}};
    mtr_rsp_next[`DFC_MTR_RSP_CIR+:RATE_W] = read_cir;
    mtr_rsp_next[`DFC_MTR_RSP_PIR+:RATE_W] = read_pir;
    mtr_rsp_next[`DFC_MTR_RSP_CBS+:BURST_W] = read_cbs;
    mtr_rsp_next[`DFC_MTR_RSP_PBS+:BURST_W] = read_pbs;
    mtr_rsp_next[`DFC_MTR_RSP_AWARE] = read_aware;
    mtr_rsp_next[`DFC_MTR_RSP_DROP] = read_drop_red;
    mtr_rsp_next[`DFC_MTR_RSP_ENABLE] = read_enable;
    mtr_rsp_next[`DFC_MTR_RSP_TC+:TOK_W] = read_tc;
    mtr_rsp_next[`DFC_MTR_RSP_TP+:TOK_W] = read_tp;
    mtr_rsp_next[`DFC_MTR_RSP_TIME+:TIME_W] = read_time;
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      mtr_rsp_valid_reg <= 1'b0;
    end else begin
      mtr_rsp_valid_reg <= read_answer;
    end
  end

  always @(posedge clk) begin
    if (read_answer) begin
      mtr_rsp_reg <= read_enable ? mtr_rsp_next : {RSP_USED_W{1'b0}};
    end
  end

  // Merge the bank and meter responses
  always @* begin
    rsp_data = {RSP_USED_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (bank_rsp_valid[b]) begin
        rsp_data = rsp_data | {{(RSP_USED_W - 2 * COUNT_W) {1'b0}}, bank_bytes[b], bank_packets[b]};
      end
    end
    if (mtr_rsp_valid_reg) begin
      rsp_data = rsp_data | mtr_rsp_reg;
    end
  end

  assign upd_rsp_valid = (|bank_rsp_valid) || mtr_rsp_valid_reg;
  assign upd_rsp_data = {{(`DFC_UPD_RSP_W - RSP_USED_W) {1'b0}}, rsp_data};

  // Look up the pre-color
  assign dscp = in_hv[DSCP_BIT+:6];
  assign pre_color = dscp_color[2*dscp+:2];

  // Meters
  dfc_meter #(
      .METERS(METERS)
  ) u_meter (
      .clk          (clk),
      .rst          (rst),
      .time_ns      (time_ns),
      .in_valid     (hdr_meter_v),
      .in_meter     (in_ls[`DFC_LS_MTR+:METER_W]),
      .in_ts        (in_meta[`DFC_META_TS+:`DFC_TIME_W]),
      .in_len       (hdr_len),
      .in_pre_color (pre_color),
      .fix_valid    (fix_valid && fix_meter_v),
      .fix_meter    (fix_meter),
      .fix_color    (fix_color),
      .fix_delta    (fix_delta),
      .cfg_valid    (mtr_write),
      .cfg_meter    (upd_addr[`DFC_UPD_MTR_METER+:METER_W]),
      .cfg_cir      (upd_data[`DFC_UPD_MTR_CIR+:`DFC_MTR_RATE_W]),
      .cfg_pir      (upd_data[`DFC_UPD_MTR_PIR+:`DFC_MTR_RATE_W]),
      .cfg_cbs      (upd_data[`DFC_UPD_MTR_CBS+:`DFC_MTR_BURST_W]),
      .cfg_pbs      (upd_data[`DFC_UPD_MTR_PBS+:`DFC_MTR_BURST_W]),
      .cfg_aware    (upd_data[`DFC_UPD_MTR_AWARE]),
      .cfg_drop_red (upd_data[`DFC_UPD_MTR_DROP]),
      .cfg_enable   (upd_data[`DFC_UPD_MTR_ENABLE]),
      .read_valid   (mtr_read),
      .out_color    (out_color),
      .out_drop     (out_meter_drop),
      .read_answer  (read_answer),
      .read_enable  (read_enable),
      .read_cir     (read_cir),
      .read_pir     (read_pir),
      .read_cbs     (read_cbs),
      .read_pbs     (read_pbs),
      .read_aware   (read_aware),
      .read_drop_red(read_drop_red),
      .read_tc      (read_tc),
      .read_tp      (read_tp),
      .read_time    (read_time)
  );

  // Bits this unit never reads
  wire unused_bits = &{
    1'b0,
    DIRECTION[0],
    upd_stage,
    upd_vis_we,
    upd_vis_val,
    upd_mask,
    upd_data[`DFC_UPD_DATA_W-1:`DFC_UPD_MTR_ENABLE+1],
    upd_addr[`DFC_UPD_ADDR_W-1:`DFC_UPD_CNT_BANK+BANK_W],
    in_meta[`DFC_META_W-1:`DFC_META_LEN+LEN_W],
    in_meta[`DFC_META_LEN-1:`DFC_META_ENDED+1],
    in_meta[`DFC_META_TS-1:`DFC_META_PORT+1],
    in_ls[`DFC_LS_MTR_V-1:0],
    in_ls[`DFC_LS_CNT_V-1:`DFC_LS_MTR+METER_W],
    in_hv[`DFC_HV_W-1:DSCP_BIT+6],
    in_hv[DSCP_BIT-1:0]
  };

endmodule
