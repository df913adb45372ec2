// Lookup key builder

`include "dfc_defs.vh"

module dfc_keybuild #(
    parameter STAGE  = 0,
    // Fewer groups (a power of two, at least 2) serve reduced layout runs only
    parameter GROUPS = `DFC_GROUPS
) (
    input wire clk,
    input wire rst,

    input  wire                     lookup,
    input  wire                     upd,
    input  wire                     epoch,
    input  wire [ `DFC_GROUP_W-1:0] group,
    input  wire [    `DFC_HV_W-1:0] hv,
    input  wire [   `DFC_CLS_W-1:0] cls,
    output wire                     out_lookup,
    output wire                     out_upd,
    output wire                     out_epoch,
    output wire [`DFC_EX_KEY_W-1:0] ex_key,
    output wire                     ex_en,
    output wire [`DFC_WC_KEY_W-1:0] wc_key,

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
    output wire [ `DFC_UPD_RSP_W-1:0] upd_rsp_data
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(GROUPS, 2, `DFC_GROUPS)) begin : g_bad_groups
      dfc_bad_size_GROUPS_not_power_of_two_from_2_to_16 u_bad ();
    end
  endgenerate

  localparam GROUP_W = `DFC_GROUP_W;
  localparam GROUP_SEL_W = $clog2(GROUPS);
  localparam PROF_W = `DFC_PROF_W;
  localparam SEL_W = `DFC_EX_SEL_W;
  localparam NSEL_W = `DFC_WC_SEL_W;
  localparam SFV_W = `DFC_SFV_W;
  localparam PORT_BYTES = 2;

  // Reset copies, the unit's own and one for each epoch's profiles
  wire       rst_unit;
  wire [1:0] rst_profiles;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_rst_profiles
      dfc_reset_copy #(
          .DEPTH(1)
      ) u_rst_profiles (
          .clk    (clk),
          .rst_in (rst_unit),
          .rst_out(rst_profiles[e])
      );
    end
  endgenerate

  // Profiles, copy for epoch p at p * GROUPS + group
  wire    [2*GROUPS*PROF_W-1:0] profiles;
  wire                          write_profile;

  // First cycle
  reg                           lookup_reg;
  reg                           upd_reg;
  reg                           epoch_reg;
  reg     [        GROUP_W-1:0] group_reg;
  reg     [         PROF_W-1:0] selected_reg;
  reg     [      `DFC_HV_W-1:0] hv_reg;
  reg     [     `DFC_CLS_W-1:0] cls_reg;

  // Second cycle
  wire    [             2047:0] key_space;
  wire    [          SFV_W-1:0] sfv;
  wire                          tunnel;
  reg     [  `DFC_EX_KEY_W-1:0] ex_key_next;
  reg     [  `DFC_WC_KEY_W-1:0] wc_key_next;
  reg     [          SEL_W-1:0] byte_select;
  reg     [         NSEL_W-1:0] nibble_select;
  reg                           out_lookup_reg;
  reg                           out_upd_reg;
  reg                           out_epoch_reg;
  reg     [  `DFC_EX_KEY_W-1:0] ex_key_reg;
  reg                           ex_en_reg;
  reg     [  `DFC_WC_KEY_W-1:0] wc_key_reg;

  integer                       j;
  integer                       k;

  // Write profiles at the marker, over any copy in the same cycle
  assign upd_ready = upd_valid && (upd_target == `DFC_TGT_KEYBUILD) &&
      (upd_stage == STAGE[1:0]) && upd;
  assign write_profile = upd_ready && (upd_op == `DFC_UOP_PROF_WRITE);
  assign upd_rsp_valid = 1'b0;
  assign upd_rsp_data = {`DFC_UPD_RSP_W{1'b0}};

  // Keep each copy in a flat register of its own, so that no memory is
  // inferred. A view copy takes the other epoch's copy of the same group.
  genvar c;
  generate
    for (c = 0; c < 2 * GROUPS; c = c + 1) begin : g_profile
      localparam [0:0] COPY_EPOCH = c >= GROUPS;
      localparam GROUP = c % GROUPS;
      localparam OTHER = (1 - c / GROUPS) * GROUPS + c % GROUPS;

      reg  [PROF_W-1:0] profile_reg;
      wire              written;

      assign written = write_profile && upd_vis_we[COPY_EPOCH] && (upd_addr[`DFC_UPD_GROUP+:GROUP_W] == GROUP[GROUP_W-1:0]);

      always @(posedge clk) begin
        if (rst_profiles[COPY_EPOCH]) begin
          profile_reg <= {PROF_W{1'b0}};
        end else if (written) begin
          profile_reg <= upd_data[PROF_W-1:0];
        end else if (view_copy && (view_copy_epoch != COPY_EPOCH)) begin
          profile_reg <= profiles[OTHER*PROF_W+:PROF_W];
        end
      end

      assign profiles[c*PROF_W+:PROF_W] = profile_reg;
    end
  endgenerate

  // Select the profile
  always @(posedge clk) begin
    if (rst_unit) begin
      lookup_reg <= 1'b0;
      upd_reg    <= 1'b0;
    end else begin
      lookup_reg <= lookup;
      upd_reg    <= upd;
    end
  end

  always @(posedge clk) begin
    epoch_reg    <= epoch;
    group_reg    <= group;
    selected_reg <= profiles[{epoch, group[GROUP_SEL_W-1:0]}*PROF_W+:PROF_W];
    hv_reg       <= hv;
    cls_reg      <= cls;
  end

  // Short field vector, multi-byte fields most significant byte first
  // Pad to every selector value, so selectors past the key space read 0
  assign key_space = {{(2048 - `DFC_KSP_W) {1'b0}}, cls_reg, hv_reg};
  assign tunnel = hv_reg[`DFC_PF_HV_BIT(`DFC_PF_TUNNEL)];

  assign sfv[8*`DFC_SFV_CLS+:`DFC_CLS_W] = cls_reg;
  assign sfv[8*`DFC_SFV_SPORT+:8*PORT_BYTES] = tunnel ?
      hv_reg[8*(`DFC_HV_INNER+`DFC_L_SPORT)+:8*PORT_BYTES] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_SPORT)+:8*PORT_BYTES];
  assign sfv[8*`DFC_SFV_DPORT+:8*PORT_BYTES] = tunnel ?
      hv_reg[8*(`DFC_HV_INNER+`DFC_L_DPORT)+:8*PORT_BYTES] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_DPORT)+:8*PORT_BYTES];
  assign sfv[8*`DFC_SFV_TCPFLAGS+:8] = tunnel ? hv_reg[8*(`DFC_HV_INNER+`DFC_L_TCPFLAGS)+:8] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_TCPFLAGS)+:8];
  assign sfv[8*`DFC_SFV_ICMPTYPE+:8] = tunnel ? hv_reg[8*(`DFC_HV_INNER+`DFC_L_ICMPTYPE)+:8] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_ICMPTYPE)+:8];
  assign sfv[8*`DFC_SFV_ICMPCODE+:8] = tunnel ? hv_reg[8*(`DFC_HV_INNER+`DFC_L_ICMPCODE)+:8] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_ICMPCODE)+:8];
  assign sfv[8*`DFC_SFV_L4TYPE+:8] = tunnel ? hv_reg[8*(`DFC_HV_INNER+`DFC_L_L4TYPE)+:8] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_L4TYPE)+:8];
  assign sfv[8*`DFC_SFV_L3INFO+:8] = tunnel ? hv_reg[8*(`DFC_HV_INNER+`DFC_L_L3INFO)+:8] :
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_L3INFO)+:8];
  assign sfv[8*`DFC_SFV_PFLAGS+:16] = hv_reg[8*`DFC_HV_PFLAGS+:16];
  assign sfv[8*`DFC_SFV_TUN_TYPE+:8] = hv_reg[8*`DFC_HV_TUN_TYPE+:8];
  assign sfv[8*`DFC_SFV_O_DPORT+:8*PORT_BYTES] =
      hv_reg[8*(`DFC_HV_OUTER+`DFC_L_DPORT)+:8*PORT_BYTES];
  assign sfv[8*`DFC_SFV_O_L4TYPE+:8] = hv_reg[8*(`DFC_HV_OUTER+`DFC_L_L4TYPE)+:8];
  assign sfv[8*`DFC_SFV_O_L3INFO+:8] = hv_reg[8*(`DFC_HV_OUTER+`DFC_L_L3INFO)+:8];

  // Gather key bytes and nibbles
  always @* begin
    ex_key_next = {`DFC_EX_KEY_W{1'b0}};
    for (j = 0; j < `DFC_EX_SEL_N; j = j + 1) begin
      byte_select = selected_reg[`DFC_PROF_BSEL+SEL_W*j+:SEL_W];
      ex_key_next[8*j+:8] = key_space[8*byte_select+:8] & selected_reg[`DFC_PROF_MASK+8*j+:8];
    end
    ex_key_next[`DFC_EX_KEY_W-1-:GROUP_W] = group_reg;

    wc_key_next = {`DFC_WC_KEY_W{1'b0}};
    for (k = 0; k < `DFC_WC_SEL_N; k = k + 1) begin
      nibble_select = selected_reg[`DFC_PROF_NSEL+NSEL_W*k+:NSEL_W];
      wc_key_next[4*k+:4] = sfv[4*nibble_select+:4];
    end
    wc_key_next[`DFC_WC_KEY_W-1-:GROUP_W] = group_reg;
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      out_lookup_reg <= 1'b0;
      out_upd_reg    <= 1'b0;
      ex_en_reg      <= 1'b0;
    end else begin
      out_lookup_reg <= lookup_reg;
      out_upd_reg    <= upd_reg;
      ex_en_reg      <= lookup_reg && selected_reg[`DFC_PROF_EXEN];
    end
  end

  always @(posedge clk) begin
    out_epoch_reg <= epoch_reg;
    ex_key_reg    <= ex_key_next;
    wc_key_reg    <= wc_key_next;
  end

  assign out_lookup = out_lookup_reg;
  assign out_upd = out_upd_reg;
  assign out_epoch = out_epoch_reg;
  assign ex_key = ex_key_reg;
  assign ex_en = ex_en_reg;
  assign wc_key = wc_key_reg;

  // Bits this unit never reads
  wire unused_bits = &{
    1'b0,
    upd_vis_val,
    upd_mask,
    upd_addr[`DFC_UPD_ADDR_W-1:`DFC_UPD_GROUP+GROUP_W],
    upd_data[`DFC_UPD_DATA_W-1:PROF_W]
  };

endmodule
