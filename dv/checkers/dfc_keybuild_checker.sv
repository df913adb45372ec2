// Key build checker

`include "dfc_defs.vh"

module dfc_keybuild_checker #(
    parameter int STAGE = 0,
    // Registers from the port reset to the keybuild input (stage cycle 0): the ingress issue
    // register, the parser, compress and the stages ahead on the lookup path, and the decode
    // queue, sequencer state, bus register and stage hop on the update bus
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE,
    parameter int UPDATE_OFFSET = 4,
    parameter int GROUPS = `DFC_GROUPS
) (
    input logic                       clk,
    input logic                       rst_port,
    input logic                       rst,
    input logic [                1:0] rst_profiles,
    input logic                       lookup,
    input logic                       upd,
    input logic                       epoch,
    input logic [   `DFC_GROUP_W-1:0] group,
    input logic [      `DFC_HV_W-1:0] hv,
    input logic [     `DFC_CLS_W-1:0] cls,
    input logic                       out_lookup,
    input logic                       out_upd,
    input logic [  `DFC_EX_KEY_W-1:0] ex_key,
    input logic                       ex_en,
    input logic [  `DFC_WC_KEY_W-1:0] wc_key,
    input logic                       upd_valid,
    input logic [     `DFC_TGT_W-1:0] upd_target,
    input logic [                1:0] upd_stage,
    input logic [  `DFC_UPD_OP_W-1:0] upd_op,
    input logic [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic [                1:0] upd_vis_we,
    input logic [`DFC_UPD_DATA_W-1:0] upd_data,
    input logic                       view_copy,
    input logic                       view_copy_epoch
);

  localparam int UNIT_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;

  int   failures = 0;

  // A unit is in reset while the port reset or its own copy is high, and the
  // copy holds no known value before the first edge. Hold the checks off one
  // cycle longer, because disable iff reads the current value, and at the
  // edge that samples the unit's last reset cycle the copy has already fallen.
  logic in_reset;
  logic in_reset_reg = 1'b1;

  always_ff @(posedge clk) begin
    in_reset_reg <= rst_port || rst;
  end

  assign in_reset = rst_port || rst || in_reset_reg;

  default clocking @(posedge clk);
  endclocking

  default disable iff (in_reset);

  // Count a failure here and in the shared package
  function automatic void fail();
    failures++;
    dfc_check_pkg::count_failure();
  endfunction

  // Reset copies
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "keybuild: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_depth
    $error(
        "keybuild: profile reset depth %0d exceeds the offset %0d or %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= GROUP_DEPTH) cycles <= cycles + 1;
  end

  unit_reset_copy :
  assert property (disable iff (1'b0) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  profile_reset_copies :
  assert property (disable iff (1'b0) (cycles >= GROUP_DEPTH) |-> rst_profiles == {2{$past(
      rst_port, GROUP_DEPTH
  )}})
  else begin
    fail();
    $error("%m: profile reset copies %b are not the port reset of %0d cycles before", rst_profiles,
           GROUP_DEPTH);
  end

  // Input history, cleared by reset as the markers are
  logic [1:0] lookup_history;
  logic [1:0] upd_history;

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history <= '0;
      upd_history    <= '0;
    end else begin
      lookup_history <= {lookup_history[0], lookup};
      upd_history    <= {upd_history[0], upd};
    end
  end

  // Markers leave two cycles after they enter
  markers_follow_input :
  assert property ((out_lookup == lookup_history[1]) && (out_upd == upd_history[1]))
  else begin
    fail();
    $error("%m: output markers lookup %0b upd %0b do not follow the inputs", out_lookup, out_upd);
  end

  // Profile model, reset by the port reset GROUP_DEPTH cycles late
  localparam int PROF_W = `DFC_PROF_W;

  logic [GROUP_DEPTH:0] profile_reset_history = '1;
  logic                 profile_reset;
  logic                 profile_write;
  logic [   PROF_W-1:0] profile_model         [2][GROUPS];

  always_ff @(posedge clk) begin
    profile_reset_history <= {profile_reset_history[GROUP_DEPTH-1:0], rst_port};
  end

  assign profile_reset = profile_reset_history[GROUP_DEPTH-1];
  assign profile_write = upd && upd_valid && (upd_target == `DFC_TGT_KEYBUILD) &&
      (upd_stage == 2'(STAGE)) && (upd_op == `DFC_UOP_PROF_WRITE);

  // Write the copies named by vis_we, else copy the view to the other epoch.
  // The loops run only in the cycles that change a profile, to keep the
  // harness fast.
  always_ff @(posedge clk) begin
    if (profile_reset || profile_write || view_copy) begin
      for (int copy = 0; copy < 2; copy++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (profile_reset) begin
            profile_model[copy][g] <= '0;
          end else if (profile_write && upd_vis_we[copy] &&
                       (int'(upd_addr[`DFC_GROUP_W-1:0]) == g)) begin
            profile_model[copy][g] <= upd_data[PROF_W-1:0];
          end else if (view_copy && (int'(view_copy_epoch) != copy)) begin
            profile_model[copy][g] <= profile_model[1-copy][g];
          end
        end
      end
    end
  end

  // Short field vector, from the innermost layer block where the field has one
  function automatic logic [`DFC_SFV_W-1:0] short_fields(logic [`DFC_HV_W-1:0] header,
                                                         logic [`DFC_CLS_W-1:0] codes);
    logic [`DFC_SFV_W-1:0] fields;
    int inner;
    inner = header[`DFC_PF_HV_BIT(`DFC_PF_TUNNEL)] ? `DFC_HV_INNER : `DFC_HV_OUTER;
    fields = '0;
    fields[8*`DFC_SFV_CLS+:`DFC_CLS_W] = codes;
    fields[8*`DFC_SFV_SPORT+:16] = header[8*(inner+`DFC_L_SPORT)+:16];
    fields[8*`DFC_SFV_DPORT+:16] = header[8*(inner+`DFC_L_DPORT)+:16];
    fields[8*`DFC_SFV_TCPFLAGS+:8] = header[8*(inner+`DFC_L_TCPFLAGS)+:8];
    fields[8*`DFC_SFV_ICMPTYPE+:8] = header[8*(inner+`DFC_L_ICMPTYPE)+:8];
    fields[8*`DFC_SFV_ICMPCODE+:8] = header[8*(inner+`DFC_L_ICMPCODE)+:8];
    fields[8*`DFC_SFV_L4TYPE+:8] = header[8*(inner+`DFC_L_L4TYPE)+:8];
    fields[8*`DFC_SFV_L3INFO+:8] = header[8*(inner+`DFC_L_L3INFO)+:8];
    fields[8*`DFC_SFV_PFLAGS+:16] = header[8*`DFC_HV_PFLAGS+:16];
    fields[8*`DFC_SFV_TUN_TYPE+:8] = header[8*`DFC_HV_TUN_TYPE+:8];
    fields[8*`DFC_SFV_O_DPORT+:16] = header[8*(`DFC_HV_OUTER+`DFC_L_DPORT)+:16];
    fields[8*`DFC_SFV_O_L4TYPE+:8] = header[8*(`DFC_HV_OUTER+`DFC_L_L4TYPE)+:8];
    fields[8*`DFC_SFV_O_L3INFO+:8] = header[8*(`DFC_HV_OUTER+`DFC_L_L3INFO)+:8];
    return fields;
  endfunction

  // Expected keys of a lookup in the input cycle, from the profile of its epoch
  // and group. A selector past the class codes reads 0.
  logic [       PROF_W-1:0] profile;
  logic [   `DFC_KSP_W-1:0] key_space;
  logic [   `DFC_SFV_W-1:0] fields;
  int                       index;
  logic [`DFC_EX_KEY_W-1:0] expected_ex_key;
  logic [`DFC_WC_KEY_W-1:0] expected_wc_key;
  logic                     expected_ex_en;

  always_comb begin
    profile = '0;
    key_space = '0;
    fields = '0;
    index = 0;
    expected_ex_key = '0;
    expected_wc_key = '0;
    expected_ex_en = 1'b0;

    if (lookup) begin
      profile = profile_model[epoch][int'(group)%GROUPS];

      key_space = {cls, hv};
      for (int j = 0; j < `DFC_EX_SEL_N; j++) begin
        index = int'(profile[`DFC_PROF_BSEL+`DFC_EX_SEL_W*j+:`DFC_EX_SEL_W]);
        if (index < `DFC_KSP_BYTES) begin
          expected_ex_key[8*j+:8] = key_space[8*index+:8] & profile[`DFC_PROF_MASK+8*j+:8];
        end
      end
      expected_ex_key[`DFC_EX_KEY_W-1-:`DFC_GROUP_W] = group;

      fields = short_fields(hv, cls);
      for (int k = 0; k < `DFC_WC_SEL_N; k++) begin
        index = int'(profile[`DFC_PROF_NSEL+`DFC_WC_SEL_W*k+:`DFC_WC_SEL_W]);
        expected_wc_key[4*k+:4] = fields[4*index+:4];
      end
      expected_wc_key[`DFC_WC_KEY_W-1-:`DFC_GROUP_W] = group;

      expected_ex_en = profile[`DFC_PROF_EXEN];
    end
  end

  // Carry them to the output cycle
  logic [`DFC_EX_KEY_W-1:0] expected_ex_key_pipe[2];
  logic [`DFC_WC_KEY_W-1:0] expected_wc_key_pipe[2];
  logic [              1:0] expected_ex_en_pipe;

  always_ff @(posedge clk) begin
    expected_ex_key_pipe <= '{expected_ex_key, expected_ex_key_pipe[0]};
    expected_wc_key_pipe <= '{expected_wc_key, expected_wc_key_pipe[0]};
    expected_ex_en_pipe  <= {expected_ex_en_pipe[0], expected_ex_en};
  end

  // Keys of every lookup, and the exact enable in every cycle
  int unsigned keys_checked = 0;

  always_ff @(posedge clk) begin
    if (!in_reset && lookup_history[1]) keys_checked <= keys_checked + 1;
  end

  exact_key_built :
  assert property (lookup_history[1] |-> ex_key == expected_ex_key_pipe[1])
  else begin
    fail();
    $error("%m: exact key %h, expected %h", ex_key, expected_ex_key_pipe[1]);
  end

  wildcard_key_built :
  assert property (lookup_history[1] |-> wc_key == expected_wc_key_pipe[1])
  else begin
    fail();
    $error("%m: wildcard key %h, expected %h", wc_key, expected_wc_key_pipe[1]);
  end

  exact_enable :
  assert property (ex_en == (lookup_history[1] && expected_ex_en_pipe[1]))
  else begin
    fail();
    $error("%m: exact enable %0b, expected %0b", ex_en,
           lookup_history[1] && expected_ex_en_pipe[1]);
  end

  final begin
    $display("keybuild stage %0d: %0d keys checked", STAGE, keys_checked);
  end

endmodule

bind dfc_keybuild dfc_keybuild_checker #(
    .STAGE (STAGE),
    .GROUPS(GROUPS)
) u_keybuild_checker (
    .clk            (clk),
    .rst_port       (rst),
    .rst            (rst_unit),
    .rst_profiles   (rst_profiles),
    .lookup         (lookup),
    .upd            (upd),
    .epoch          (epoch),
    .group          (group),
    .hv             (hv),
    .cls            (cls),
    .out_lookup     (out_lookup),
    .out_upd        (out_upd),
    .ex_key         (ex_key),
    .ex_en          (ex_en),
    .wc_key         (wc_key),
    .upd_valid      (upd_valid),
    .upd_target     (upd_target),
    .upd_stage      (upd_stage),
    .upd_op         (upd_op),
    .upd_addr       (upd_addr),
    .upd_vis_we     (upd_vis_we),
    .upd_data       (upd_data),
    .view_copy      (view_copy),
    .view_copy_epoch(view_copy_epoch)
);
