// Wildcard burst writer

`include "dfc_defs.vh"

module dfc_update_wc_writer (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             start,
    input  wire                             start_bank,
    input  wire [                      1:0] start_stage,
    input  wire [`DFC_UPD_WC_SEGMENT_W-1:0] start_segment,
    input  wire [    `DFC_WC_SEG_RULES-1:0] start_rules,
    input  wire                             release_done,
    input  wire                             commit_pending,
    input  wire                             shadow_epoch,
    output wire                             idle,
    output wire                             finished,
    output wire                             vis_set,
    output wire                             read_bank,
    output wire [    `DFC_UPD_WC_ROW_W-1:0] read_row,
    output wire [    `DFC_UPD_WC_ROW_W-1:0] read_group,
    output wire [    `DFC_WC_SEG_RULES-1:0] read_rules,
    input  wire [      `DFC_UPD_DATA_W-1:0] row_bits,
    input  wire [         4*`DFC_ACT_W-1:0] group_actions,
    output wire                             req_valid,
    output reg  [           `DFC_TGT_W-1:0] req_target,
    output wire [                      1:0] req_stage,
    output reg  [        `DFC_UPD_OP_W-1:0] req_op,
    output reg  [      `DFC_UPD_ADDR_W-1:0] req_addr,
    output reg  [                      1:0] req_vis_we,
    output reg  [                      1:0] req_vis_val,
    output reg  [      `DFC_UPD_MASK_W-1:0] req_mask,
    output reg  [      `DFC_UPD_DATA_W-1:0] req_data,
    input  wire                             req_done
);

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam SEG_W = `DFC_UPD_WC_SEGMENT_W;
  localparam ROW_W = `DFC_UPD_WC_ROW_W;
  localparam ROW_RULES = 1 << `DFC_UPD_ACT_SLOT_W;
  localparam LAST_ROW_INDEX = `DFC_WC_ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_W-1:0];

  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_ROW = 2'd1;
  localparam [1:0] W_ACTION = 2'd2;
  localparam [1:0] W_FINISHED = 2'd3;

  reg  [          1:0] state_reg;
  reg                  bank_reg;
  reg  [          1:0] stage_reg;
  reg  [    SEG_W-1:0] segment_reg;
  reg  [SEG_RULES-1:0] rules_reg;
  reg  [    ROW_W-1:0] row_reg;
  reg                  last_vis_reg;
  reg                  vis_set_reg;

  wire                 group_used;
  wire [          1:0] shadow_onehot;

  assign group_used = |rules_reg[ROW_RULES*row_reg+:ROW_RULES];
  assign shadow_onehot = shadow_epoch ? 2'b10 : 2'b01;

  // Step through the rows, each with its action group
  // The last row sets the shadow visibility unless a commit is pending, and then the sequencer
  // sends WC_VIS after the view copy. The action group of that slot reaches the resolve unit
  // behind the row in the same update slot, so no header sees one without the other.
  wire [ROW_W-1:0] row_next;
  wire             enter_last;

  assign row_next   = row_reg + {{(ROW_W - 1) {1'b0}}, 1'b1};
  assign enter_last = (row_next == LAST_ROW);

  always @(posedge clk) begin
    if (rst) begin
      state_reg    <= W_IDLE;
      bank_reg     <= 1'b0;
      stage_reg    <= 2'd0;
      segment_reg  <= {SEG_W{1'b0}};
      rules_reg    <= {SEG_RULES{1'b0}};
      row_reg      <= {ROW_W{1'b0}};
      last_vis_reg <= 1'b0;
      vis_set_reg  <= 1'b0;
    end else begin
      case (state_reg)
        W_IDLE: begin
          if (start) begin
            state_reg    <= W_ROW;
            bank_reg     <= start_bank;
            stage_reg    <= start_stage;
            segment_reg  <= start_segment;
            rules_reg    <= start_rules;
            row_reg      <= {ROW_W{1'b0}};
            last_vis_reg <= 1'b0;
            vis_set_reg  <= 1'b0;
          end
        end
        W_ROW: begin
          if (req_done) begin
            vis_set_reg <= last_vis_reg;
            if (group_used) begin
              state_reg <= W_ACTION;
            end else if (row_reg == LAST_ROW) begin
              state_reg <= W_FINISHED;
            end else begin
              row_reg      <= row_next;
              last_vis_reg <= enter_last && !commit_pending;
            end
          end
        end
        W_ACTION: begin
          if (req_done) begin
            state_reg    <= (row_reg == LAST_ROW) ? W_FINISHED : W_ROW;
            row_reg      <= row_next;
            last_vis_reg <= enter_last && !commit_pending;
          end
        end
        default: begin
          if (release_done) begin
            state_reg <= W_IDLE;
          end
        end
      endcase
    end
  end

  assign idle = (state_reg == W_IDLE);
  assign finished = (state_reg == W_FINISHED);
  assign vis_set = vis_set_reg;
  assign read_bank = bank_reg;
  assign read_row = row_reg;
  assign read_group = row_reg;
  assign read_rules = rules_reg;

  // Request of the current step
  assign req_stage = stage_reg;
  assign req_valid = (state_reg == W_ACTION) || (state_reg == W_ROW);

  always @* begin
    req_target                           = `DFC_TGT_WCAM;
    req_op                               = `DFC_UOP_WC_ROW;
    req_addr                             = {`DFC_UPD_ADDR_W{1'b0}};
    req_addr[`DFC_UPD_WC_SEGMENT+:SEG_W] = segment_reg;
    req_addr[`DFC_UPD_WC_ROW+:ROW_W]     = row_reg;
    req_vis_we                           = last_vis_reg ? shadow_onehot : 2'b00;
    req_vis_val                          = last_vis_reg ? shadow_onehot : 2'b00;
    req_mask                             = rules_reg;
    req_data                             = row_bits;
    if (state_reg == W_ACTION) begin
      req_target = `DFC_TGT_RESOLVE;
      req_op = `DFC_UOP_ACT_WRITE;
      req_addr = {`DFC_UPD_ADDR_W{1'b0}};
      req_addr[`DFC_UPD_ACT_SEGMENT+:SEG_W] = segment_reg;
      req_addr[`DFC_UPD_ACT_ROW+:ROW_W] = row_reg;
      req_vis_we = 2'b00;
      req_vis_val = 2'b00;
      req_mask = {{(`DFC_UPD_MASK_W - ROW_RULES) {1'b0}}, rules_reg[ROW_RULES*row_reg+:ROW_RULES]};
      req_data = {{(`DFC_UPD_DATA_W - 4 * `DFC_ACT_W) {1'b0}}, group_actions};
    end
  end

endmodule
