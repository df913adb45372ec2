// Action resolve and merge

`include "dfc_defs.vh"

module dfc_resolve #(
    parameter STAGE    = 0,
    parameter WC_RULES = 1024
) (
    input wire clk,
    input wire rst,

    input  wire                    lookup,
    input  wire                    upd,
    input  wire                    epoch,
    input  wire [`DFC_GROUP_W-1:0] group,
    input  wire                    wc_hit,
    input  wire [            10:0] wc_index,
    input  wire [   `DFC_LS_W-1:0] ls,
    input  wire                    ex_hit,
    input  wire [  `DFC_ACT_W-1:0] ex_action,
    output wire [   `DFC_LS_W-1:0] out_ls,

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
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
  endgenerate

  localparam GROUPS = `DFC_GROUPS;
  localparam GROUP_W = `DFC_GROUP_W;
  localparam ACT_W = `DFC_ACT_W;
  localparam LS_W = `DFC_LS_W;
  localparam INDEX_W = 11;
  localparam BANKS = 4;
  localparam BANK_SEL_W = `DFC_UPD_ACT_SLOT_W;
  localparam RULES = WC_RULES + `DFC_WC_SPARE_SEGS * `DFC_WC_SEG_RULES;
  localparam BANK_DEPTH = RULES / BANKS;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);

  // Reset copy
  wire rst_unit;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Action and lookup state fields
  localparam FATE_W = `DFC_ACT_FATE_W;
  localparam STAGE_W = `DFC_ACT_JUMP_STAGE_W;
  localparam QUEUE_W = `DFC_ACT_QUEUE_W;
  localparam MARK_W = `DFC_ACT_JUMP_V - `DFC_ACT_MARK;
  localparam MTR_W = `DFC_ACT_MTR_W;
  localparam EDIT_W = `DFC_ACT_EDIT_W;
  localparam CNT_IDX_W = `DFC_LS_CNT_IDX_W;
  localparam CNT_BANKS = `DFC_LS_CNT - `DFC_LS_CNT_V;
  localparam CNT_BANK_W = `DFC_ACT_CNT_W - CNT_IDX_W;

  // Update request carried beside the marker
  reg                         req_valid_reg;
  reg     [`DFC_UPD_OP_W-1:0] req_op_reg;
  reg     [      INDEX_W-1:0] req_addr_reg;
  reg     [        BANKS-1:0] req_mask_reg;
  reg     [              1:0] req_vis_we_reg;
  reg     [  BANKS*ACT_W-1:0] req_data_reg;
  wire                        write_actions;
  wire                        write_default;

  // Group defaults, copy for epoch p at p * GROUPS + group
  reg     [        ACT_W-1:0] default_reg     [0:2*GROUPS-1];

  // Cycle 1: action RAM access
  reg                         lookup_1_reg;
  reg                         epoch_1_reg;
  reg     [      GROUP_W-1:0] group_1_reg;
  reg                         wc_hit_1_reg;
  reg     [      INDEX_W-1:0] wc_index_1_reg;
  reg     [         LS_W-1:0] ls_1_reg;
  wire    [  BANKS*ACT_W-1:0] bank_rdata;

  // Cycle 2: precedence
  reg                         lookup_2_reg;
  reg                         epoch_2_reg;
  reg     [      GROUP_W-1:0] group_2_reg;
  reg                         wc_hit_2_reg;
  reg                         ex_hit_2_reg;
  reg     [        ACT_W-1:0] ex_action_2_reg;
  reg     [   BANK_SEL_W-1:0] bank_2_reg;
  reg     [         LS_W-1:0] ls_2_reg;
  wire    [        ACT_W-1:0] wc_action;
  wire    [        ACT_W-1:0] default_action;
  wire    [        ACT_W-1:0] action_next;

  // Cycle 3: merge
  reg                         lookup_3_reg;
  reg     [        ACT_W-1:0] action_3_reg;
  reg     [         LS_W-1:0] ls_3_reg;
  reg     [         LS_W-1:0] merged;
  reg     [         LS_W-1:0] out_ls_reg;
  wire    [       FATE_W-1:0] fate;
  wire    [    CNT_IDX_W-1:0] cnt_index;
  wire    [   CNT_BANK_W-1:0] cnt_bank;

  integer                     g;
  genvar b;

  // Accept a request while the marker is here
  assign upd_ready = upd_valid && (upd_target == `DFC_TGT_RESOLVE) &&
      (upd_stage == STAGE[1:0]) && upd;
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
      req_op_reg     <= upd_op;
      req_addr_reg   <= upd_addr[INDEX_W-1:0];
      req_mask_reg   <= upd_mask[BANKS-1:0];
      req_vis_we_reg <= upd_vis_we;
      req_data_reg   <= upd_data[BANKS*ACT_W-1:0];
    end
  end

  // Apply it one cycle later, in the slot where no header reads the RAM
  assign write_actions = req_valid_reg && (req_op_reg == `DFC_UOP_ACT_WRITE);
  assign write_default = req_valid_reg && (req_op_reg == `DFC_UOP_DEF_WRITE);

  // Group defaults, a write wins over a copy of the same group
  always @(posedge clk) begin
    if (rst_unit) begin
      for (g = 0; g < 2 * GROUPS; g = g + 1) begin
        default_reg[g] <= {ACT_W{1'b0}};
      end
    end else begin
      if (view_copy) begin
        for (g = 0; g < GROUPS; g = g + 1) begin
          default_reg[(!view_copy_epoch)*GROUPS+g] <= default_reg[view_copy_epoch*GROUPS+g];
        end
      end
      if (write_default && req_vis_we_reg[0]) begin
        default_reg[{1'b0, req_addr_reg[`DFC_UPD_GROUP+:GROUP_W]}] <= req_data_reg[ACT_W-1:0];
      end
      if (write_default && req_vis_we_reg[1]) begin
        default_reg[{1'b1, req_addr_reg[`DFC_UPD_GROUP+:GROUP_W]}] <= req_data_reg[ACT_W-1:0];
      end
    end
  end

  // Register the stage inputs
  always @(posedge clk) begin
    if (rst_unit) begin
      lookup_1_reg <= 1'b0;
      lookup_2_reg <= 1'b0;
      lookup_3_reg <= 1'b0;
    end else begin
      lookup_1_reg <= lookup;
      lookup_2_reg <= lookup_1_reg;
      lookup_3_reg <= lookup_2_reg;
    end
  end

  always @(posedge clk) begin
    epoch_1_reg    <= epoch;
    group_1_reg    <= group;
    wc_hit_1_reg   <= wc_hit;
    wc_index_1_reg <= wc_index;
    ls_1_reg       <= ls;
  end

  // Action banks by rule index modulo 4
  for (b = 0; b < BANKS; b = b + 1) begin : g_bank
    wire                   read_bank;
    wire                   write_bank;
    wire [BANK_ADDR_W-1:0] address;

    assign read_bank = lookup_1_reg && wc_hit_1_reg && (wc_index_1_reg[BANK_SEL_W-1:0] == b);
    assign write_bank = write_actions && req_mask_reg[b];
    assign address = write_actions ? req_addr_reg[`DFC_UPD_ACT_ROW+:BANK_ADDR_W] :
        wc_index_1_reg[BANK_SEL_W+:BANK_ADDR_W];

    dfc_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ACT_W)
    ) u_bank (
        .clk  (clk),
        .en   (read_bank || write_bank),
        .we   (write_bank),
        .addr (address),
        .wdata(req_data_reg[ACT_W*b+:ACT_W]),
        .wmask({ACT_W{1'b1}}),
        .rdata(bank_rdata[ACT_W*b+:ACT_W])
    );
  end

  // The exact result arrives in cycle 1, beside the action RAM read
  always @(posedge clk) begin
    epoch_2_reg     <= epoch_1_reg;
    group_2_reg     <= group_1_reg;
    wc_hit_2_reg    <= wc_hit_1_reg;
    bank_2_reg      <= wc_index_1_reg[BANK_SEL_W-1:0];
    ls_2_reg        <= ls_1_reg;
    ex_hit_2_reg    <= ex_hit;
    ex_action_2_reg <= ex_action;
  end

  // Exact hit, then wildcard hit, then the group default
  assign wc_action = bank_rdata[ACT_W*bank_2_reg+:ACT_W];
  assign default_action = default_reg[{epoch_2_reg, group_2_reg}];
  assign action_next = ex_hit_2_reg ? ex_action_2_reg : (wc_hit_2_reg ? wc_action : default_action);

  always @(posedge clk) begin
    action_3_reg <= action_next;
    ls_3_reg     <= ls_2_reg;
  end

  // Merge the action into the lookup state
  assign fate = action_3_reg[`DFC_ACT_FATE+:FATE_W];
  assign cnt_index = action_3_reg[`DFC_ACT_CNT+:CNT_IDX_W];
  assign cnt_bank = action_3_reg[`DFC_ACT_CNT+CNT_IDX_W+:CNT_BANK_W];

  always @* begin
    merged = ls_3_reg;
    if (fate != `DFC_FATE_NONE) begin
      merged[`DFC_LS_FATE+:FATE_W]   = fate;
      merged[`DFC_LS_QUEUE+:QUEUE_W] = action_3_reg[`DFC_ACT_QUEUE+:QUEUE_W];
    end
    if (action_3_reg[`DFC_ACT_MARK_V]) begin
      merged[`DFC_LS_MARK_V]       = 1'b1;
      merged[`DFC_LS_MARK+:MARK_W] = action_3_reg[`DFC_ACT_MARK+:MARK_W];
    end
    if (action_3_reg[`DFC_ACT_MTR_V]) begin
      merged[`DFC_LS_MTR_V]      = 1'b1;
      merged[`DFC_LS_MTR+:MTR_W] = action_3_reg[`DFC_ACT_MTR+:MTR_W];
    end
    if (action_3_reg[`DFC_ACT_EDIT_V]) begin
      merged[`DFC_LS_EDIT_V]       = 1'b1;
      merged[`DFC_LS_EDIT+:EDIT_W] = action_3_reg[`DFC_ACT_EDIT+:EDIT_W];
    end
    for (g = 0; g < CNT_BANKS; g = g + 1) begin
      if (action_3_reg[`DFC_ACT_CNT_V] && (cnt_bank == g[CNT_BANK_W-1:0])) begin
        merged[`DFC_LS_CNT_V+g]                    = 1'b1;
        merged[`DFC_LS_CNT+CNT_IDX_W*g+:CNT_IDX_W] = cnt_index;
      end
    end

    if (merged[`DFC_LS_FATE+:FATE_W] == `DFC_FATE_DROP) begin
      merged[`DFC_LS_ACTIVE] = 1'b0;
    end else if (action_3_reg[`DFC_ACT_JUMP_V]) begin
      merged[`DFC_LS_ACTIVE]         = 1'b1;
      merged[`DFC_LS_STAGE+:STAGE_W] = action_3_reg[`DFC_ACT_JUMP_STAGE+:STAGE_W];
      merged[`DFC_LS_GROUP+:GROUP_W] = action_3_reg[`DFC_ACT_JUMP_GROUP+:GROUP_W];
    end else begin
      merged[`DFC_LS_ACTIVE] = 1'b0;
    end
  end

  // Headers not looked up pass unchanged
  always @(posedge clk) begin
    out_ls_reg <= lookup_3_reg ? merged : ls_3_reg;
  end

  assign out_ls = out_ls_reg;

  // Bits this unit never reads
  wire unused_bits = &{
    1'b0,
    upd_vis_val,
    upd_addr[`DFC_UPD_ADDR_W-1:INDEX_W],
    upd_mask[`DFC_UPD_MASK_W-1:BANKS],
    upd_data[`DFC_UPD_DATA_W-1:BANKS*ACT_W],
    action_3_reg[ACT_W-1:`DFC_ACT_RSVD],
    req_addr_reg[INDEX_W-1],
    wc_index_1_reg[INDEX_W-1]
  };

endmodule
