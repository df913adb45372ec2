// Update command sequencer

`include "dfc_defs.vh"

module dfc_update_seq #(
    parameter L           = 60,
    parameter CPL_ENTRY_W = `DFC_CPL_MTR_TIME + `DFC_TIME_W
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               head_valid,
    input  wire                               head_burst,
    input  wire                               head_bank,
    input  wire                               next_valid,
    input  wire                               next_burst,
    input  wire                               next_bank,
    output wire                               head_pop,
    input  wire [      `DFC_CMD_OPCODE_W-1:0] small_opcode,
    input  wire [              `DFC_ST_W-1:0] small_status,
    input  wire [         `DFC_CMD_TAG_W-1:0] small_tag,
    input  wire [       `DFC_CMD_STAGE_W-1:0] small_stage,
    // Each opcode reads its own fields of the buffered beats
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `DFC_CMD_W-1:0] small_beat0,
    input  wire [           3*`DFC_CMD_W-1:0] small_ext,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       2*`DFC_CMD_TAG_W-1:0] bank_tag,
    input  wire [            2*`DFC_ST_W-1:0] bank_status,
    input  wire [     2*`DFC_CMD_STAGE_W-1:0] bank_stage,
    input  wire [2*`DFC_CMD_WC_SEGMENT_W-1:0] bank_segment,
    input  wire [    2*`DFC_WC_SEG_RULES-1:0] bank_rules,
    output wire                               writer_start,
    output wire                               writer_bank,
    output wire [                        1:0] writer_stage,
    output wire [  `DFC_UPD_WC_SEGMENT_W-1:0] writer_segment,
    output wire [      `DFC_WC_SEG_RULES-1:0] writer_rules,
    output wire                               writer_release,
    input  wire                               writer_idle,
    input  wire                               writer_finished,
    input  wire                               writer_vis_set,
    output wire                               exact_insert,
    output wire                               exact_delete,
    output wire                               exact_move,
    output wire [                        1:0] exact_stage,
    input  wire                               exact_done,
    input  wire [              `DFC_ST_W-1:0] exact_status,
    input  wire [                       31:0] exact_info,
    input  wire                               bus_fire,
    output wire                               req_valid,
    output reg  [             `DFC_TGT_W-1:0] req_target,
    output reg  [                        1:0] req_stage,
    output reg  [          `DFC_UPD_OP_W-1:0] req_op,
    output reg  [        `DFC_UPD_ADDR_W-1:0] req_addr,
    output reg  [                        1:0] req_vis_we,
    output reg  [                        1:0] req_vis_val,
    output reg  [        `DFC_UPD_MASK_W-1:0] req_mask,
    output reg  [        `DFC_UPD_DATA_W-1:0] req_data,
    input  wire                               req_done,
    input  wire                               rsp_valid,
    // The meter reply has a gap between its flags and its tokens
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `DFC_MTR_RSP_W-1:0] rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [             `DFC_TGT_W-1:0] vq_target,
    output wire [                        1:0] vq_stage,
    output wire [        `DFC_UPD_ADDR_W-1:0] vq_addr,
    input  wire [    2*`DFC_WC_SEG_RULES-1:0] vq_vis,
    output wire                               commit_valid,
    output wire [            `DFC_TIME_W-1:0] commit_time,
    input  wire                               commit_switch,
    input  wire                               active_epoch,
    output wire                               commit_pending,
    output wire                               view_copy,
    output wire                               view_copy_epoch,
    input  wire                               cpl_full,
    output wire                               cpl_push,
    output wire [            CPL_ENTRY_W-1:0] cpl_entry
);

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam DATA_W = CPL_ENTRY_W - `DFC_CPL_DATA;
  localparam CNT_W = `DFC_UPD_CNT_BYTES + 64;
  localparam TOKEN_W = `DFC_MTR_TOKEN_W;

  // Index bits of an RSS entry inside its group of sixteen
  localparam GROUP_ENTRY_W = `DFC_CMD_RSS_FIRST_ENTRY_W - `DFC_UPD_RSS_GROUP_W;

  localparam DRAIN_W = 8;
  localparam DRAIN_CYCLES = L - 1;
  localparam [DRAIN_W-1:0] DRAIN_START = DRAIN_CYCLES[DRAIN_W-1:0];

  // A visibility query waits this long after any update transfer, so that the
  // table has applied it when the query reads the bits.
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_QUERY = 4'd1;
  localparam [3:0] S_CHECK = 4'd2;
  localparam [3:0] S_OP = 4'd3;
  localparam [3:0] S_EXACT = 4'd4;
  localparam [3:0] S_BURST_QUERY = 4'd5;
  localparam [3:0] S_BURST_CHECK = 4'd6;
  localparam [3:0] S_BURST_RUN = 4'd7;
  localparam [3:0] S_BURST_VIS = 4'd8;
  localparam [3:0] S_SWITCH = 4'd9;
  localparam [3:0] S_DRAIN = 4'd10;
  localparam [3:0] S_COPY = 4'd11;
  localparam [3:0] S_MOVE = 4'd12;
  localparam [3:0] S_COMPLETE = 4'd13;
  localparam [3:0] S_READ = 4'd14;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_QUERY = 2'd1;
  localparam [1:0] E_CHECK = 2'd2;

  reg  [                        3:0] state_reg;
  reg  [                        1:0] early_state_reg;
  reg  [      `DFC_CMD_OPCODE_W-1:0] opcode_reg;
  reg  [         `DFC_CMD_TAG_W-1:0] tag_reg;
  reg  [       `DFC_CMD_STAGE_W-1:0] stage_reg;
  reg  [              `DFC_ST_W-1:0] status_reg;
  reg  [                       31:0] info_reg;
  reg  [                 DATA_W-1:0] data_reg;
  reg                                burst_reg;
  reg                                bank_reg;
  reg  [                        2:0] settle_reg;
  reg  [                DRAIN_W-1:0] drain_reg;
  reg                                commit_valid_reg;
  reg  [            `DFC_TIME_W-1:0] commit_time_reg;
  reg                                commit_pending_reg;
  reg                                new_epoch_reg;
  reg                                view_copy_reg;
  reg                                early_active_reg;
  reg                                early_bank_reg;
  reg                                early_tried_reg;
  reg  [             `DFC_TGT_W-1:0] vq_target_reg;
  reg  [                        1:0] vq_stage_reg;
  reg  [        `DFC_UPD_ADDR_W-1:0] vq_addr_reg;

  // Command arguments
  wire [       `DFC_CMD_GROUP_W-1:0] arg_group;
  wire [   `DFC_CMD_LPM_TABLE_W-1:0] arg_table;
  wire [   `DFC_CMD_LPM_ENTRY_W-1:0] arg_lpm_entry;
  wire                               arg_field;
  wire [   `DFC_CMD_RNG_ENTRY_W-1:0] arg_rng_entry;
  wire [  `DFC_CMD_WC_SEGMENT_W-1:0] arg_segment;
  wire [`DFC_CMD_WC_RULE_MASK_W-1:0] arg_rule_mask;

  assign arg_group = small_beat0[`DFC_CMD_GROUP+:`DFC_CMD_GROUP_W];
  assign arg_table = small_beat0[`DFC_CMD_LPM_TABLE+:`DFC_CMD_LPM_TABLE_W];
  assign arg_lpm_entry = small_beat0[`DFC_CMD_LPM_ENTRY+:`DFC_CMD_LPM_ENTRY_W];
  assign arg_field = small_beat0[`DFC_CMD_RNG_FIELD];
  assign arg_rng_entry = small_beat0[`DFC_CMD_RNG_ENTRY+:`DFC_CMD_RNG_ENTRY_W];
  assign arg_segment = small_beat0[`DFC_CMD_WC_SEGMENT+:`DFC_CMD_WC_SEGMENT_W];
  assign arg_rule_mask = small_beat0[`DFC_CMD_WC_RULE_MASK+:`DFC_CMD_WC_RULE_MASK_W];

  // Burst bank fields
  wire [     `DFC_CMD_STAGE_W-1:0] head_bank_stage;
  wire [`DFC_CMD_WC_SEGMENT_W-1:0] head_bank_segment;
  wire [            SEG_RULES-1:0] head_bank_rules;
  wire [            `DFC_ST_W-1:0] head_bank_status;
  wire [     `DFC_CMD_STAGE_W-1:0] next_bank_stage;
  wire [`DFC_CMD_WC_SEGMENT_W-1:0] next_bank_segment;
  wire [            SEG_RULES-1:0] next_bank_rules;
  wire [            `DFC_ST_W-1:0] next_bank_status;
  wire [            SEG_RULES-1:0] run_rules;
  wire [`DFC_CMD_WC_SEGMENT_W-1:0] run_segment;
  wire [     `DFC_CMD_STAGE_W-1:0] run_stage;

  assign head_bank_stage = bank_stage[`DFC_CMD_STAGE_W*head_bank+:`DFC_CMD_STAGE_W];
  assign head_bank_segment = bank_segment[`DFC_CMD_WC_SEGMENT_W*head_bank+:`DFC_CMD_WC_SEGMENT_W];
  assign head_bank_rules = bank_rules[SEG_RULES*head_bank+:SEG_RULES];
  assign head_bank_status = bank_status[`DFC_ST_W*head_bank+:`DFC_ST_W];
  assign next_bank_stage = bank_stage[`DFC_CMD_STAGE_W*next_bank+:`DFC_CMD_STAGE_W];
  assign next_bank_segment = bank_segment[`DFC_CMD_WC_SEGMENT_W*next_bank+:`DFC_CMD_WC_SEGMENT_W];
  assign next_bank_rules = bank_rules[SEG_RULES*next_bank+:SEG_RULES];
  assign next_bank_status = bank_status[`DFC_ST_W*next_bank+:`DFC_ST_W];
  assign run_rules = bank_rules[SEG_RULES*bank_reg+:SEG_RULES];
  assign run_segment = bank_segment[`DFC_CMD_WC_SEGMENT_W*bank_reg+:`DFC_CMD_WC_SEGMENT_W];
  assign run_stage = bank_stage[`DFC_CMD_STAGE_W*bank_reg+:`DFC_CMD_STAGE_W];

  // Visibility bits from the query port
  reg [SEG_RULES-1:0] vis_epoch0;
  reg [SEG_RULES-1:0] vis_epoch1;
  reg [SEG_RULES-1:0] vis_shadow;
  reg [SEG_RULES-1:0] vis_either;
  integer r;
  always @* begin
    for (r = 0; r < SEG_RULES; r = r + 1) begin
      vis_epoch0[r] = vq_vis[2*r];
      vis_epoch1[r] = vq_vis[2*r+1];
    end
    vis_shadow = active_epoch ? vis_epoch0 : vis_epoch1;
    vis_either = vis_epoch0 | vis_epoch1;
  end

  wire [SEG_RULES-1:0] entry_onehot;
  wire                 entry_visible;
  wire                 entry_shadow;
  wire                 is_lpm;
  wire                 is_write;
  wire                 is_read;

  assign is_lpm = (opcode_reg == `DFC_OP_LPM_WRITE) || (opcode_reg == `DFC_OP_LPM_DELETE);
  assign is_read = (opcode_reg == `DFC_OP_CNT_READ) || (opcode_reg == `DFC_OP_MTR_READ);
  assign is_write = (opcode_reg == `DFC_OP_LPM_WRITE) || (opcode_reg == `DFC_OP_RNG_WRITE);
  assign entry_onehot = {{(SEG_RULES - 1) {1'b0}}, 1'b1} <<
      (is_lpm ? arg_lpm_entry : {1'b0, arg_rng_entry});
  assign entry_visible = |(entry_onehot & vis_either);
  assign entry_shadow = |(entry_onehot & vis_shadow);

  // Meter read completion, all zero for a meter that is not enabled
  wire              meter_enable;
  wire              meter_config;
  reg  [      31:0] meter_info;
  reg  [DATA_W-1:0] meter_data;

  assign meter_enable = rsp_data[`DFC_MTR_RSP_ENABLE];
  assign meter_config = small_beat0[`DFC_CMD_MTR_CONFIG];

  always @* begin
    meter_info = 32'd0;
    meter_data = {DATA_W{1'b0}};
    if (meter_enable) begin
      meter_info[`DFC_CPL_MTR_ENABLE-`DFC_CPL_INFO] = 1'b1;
      meter_info[`DFC_CPL_MTR_AWARE-`DFC_CPL_INFO]  = rsp_data[`DFC_MTR_RSP_AWARE];
      meter_info[`DFC_CPL_MTR_DROP-`DFC_CPL_INFO]   = rsp_data[`DFC_MTR_RSP_DROP];
      if (meter_config) begin
        meter_data[`DFC_CPL_MTR_CIR-`DFC_CPL_DATA+:`DFC_MTR_RATE_W] =
            rsp_data[`DFC_MTR_RSP_CIR+:`DFC_MTR_RATE_W];
        meter_data[`DFC_CPL_MTR_PIR-`DFC_CPL_DATA+:`DFC_MTR_RATE_W] =
            rsp_data[`DFC_MTR_RSP_PIR+:`DFC_MTR_RATE_W];
        meter_data[`DFC_CPL_MTR_CBS-`DFC_CPL_DATA+:`DFC_MTR_BURST_W] =
            rsp_data[`DFC_MTR_RSP_CBS+:`DFC_MTR_BURST_W];
        meter_data[`DFC_CPL_MTR_PBS-`DFC_CPL_DATA+:`DFC_MTR_BURST_W] =
            rsp_data[`DFC_MTR_RSP_PBS+:`DFC_MTR_BURST_W];
      end else begin
        meter_data[`DFC_CPL_MTR_TC-`DFC_CPL_DATA+:TOKEN_W] = rsp_data[`DFC_MTR_RSP_TC+:TOKEN_W];
        meter_data[`DFC_CPL_MTR_TP-`DFC_CPL_DATA+:TOKEN_W] = rsp_data[`DFC_MTR_RSP_TP+:TOKEN_W];
        meter_data[`DFC_CPL_MTR_TIME-`DFC_CPL_DATA+:`DFC_TIME_W] =
            rsp_data[`DFC_MTR_RSP_TIME+:`DFC_TIME_W];
      end
    end
  end

  // Start the burst behind a pending commit when all its rules are invisible in both epochs.
  // Its rows and actions go out during the drain and its visibility after the view copy.
  wire commit_waiting;
  wire early_ok;

  assign commit_waiting = (state_reg == S_SWITCH) || (state_reg == S_DRAIN) ||
      (state_reg == S_COPY) || (state_reg == S_MOVE);
  assign early_ok = commit_waiting && !early_active_reg && !early_tried_reg && next_valid &&
      next_burst && (next_bank_status == `DFC_ST_OK) && writer_idle && (settle_reg == 3'd0);

  // Main sequence
  wire cpl_fire;
  wire start_query;
  wire burst_clear;

  assign cpl_fire = (state_reg == S_COMPLETE) && !cpl_full;
  assign start_query = (settle_reg == 3'd0);
  assign burst_clear = ~|(head_bank_rules & vis_either);

  always @(posedge clk) begin
    if (rst) begin
      state_reg          <= S_IDLE;
      opcode_reg         <= 8'd0;
      tag_reg            <= 16'd0;
      stage_reg          <= 2'd0;
      status_reg         <= `DFC_ST_OK;
      info_reg           <= 32'd0;
      data_reg           <= {DATA_W{1'b0}};
      burst_reg          <= 1'b0;
      bank_reg           <= 1'b0;
      drain_reg          <= {DRAIN_W{1'b0}};
      commit_valid_reg   <= 1'b0;
      commit_time_reg    <= {`DFC_TIME_W{1'b0}};
      commit_pending_reg <= 1'b0;
      new_epoch_reg      <= 1'b0;
      view_copy_reg      <= 1'b0;
    end else begin
      commit_valid_reg <= 1'b0;
      view_copy_reg    <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (head_valid && (early_state_reg == E_IDLE)) begin
            info_reg  <= 32'd0;
            data_reg  <= {DATA_W{1'b0}};
            burst_reg <= head_burst;
            bank_reg  <= head_bank;
            if (head_burst) begin
              opcode_reg <= `DFC_OP_WC_BURST;
              tag_reg    <= bank_tag[`DFC_CMD_TAG_W*head_bank+:`DFC_CMD_TAG_W];
              stage_reg  <= head_bank_stage;
              status_reg <= head_bank_status;
              if (head_bank_status != `DFC_ST_OK) begin
                state_reg <= S_COMPLETE;
              end else if (early_active_reg && (early_bank_reg == head_bank)) begin
                state_reg <= S_BURST_RUN;
              end else begin
                state_reg <= S_BURST_QUERY;
              end
            end else begin
              opcode_reg <= small_opcode;
              tag_reg    <= small_tag;
              stage_reg  <= small_stage;
              status_reg <= small_status;
              if (small_status != `DFC_ST_OK) begin
                state_reg <= S_COMPLETE;
              end else begin
                case (small_opcode)
                  `DFC_OP_PROFILE, `DFC_OP_DEFAULT, `DFC_OP_WC_SEGSWAP, `DFC_OP_CNT_READ,
                  `DFC_OP_MTR_CONFIG, `DFC_OP_MTR_READ, `DFC_OP_RSS_KEY, `DFC_OP_RSS_TABLE:
                  state_reg <= S_OP;
                  `DFC_OP_LPM_WRITE, `DFC_OP_LPM_DELETE, `DFC_OP_RNG_WRITE, `DFC_OP_RNG_DELETE,
                  `DFC_OP_WC_DELETE:
                  state_reg <= S_QUERY;
                  `DFC_OP_EX_INSERT, `DFC_OP_EX_DELETE: state_reg <= S_EXACT;
                  `DFC_OP_COMMIT: begin
                    commit_valid_reg   <= 1'b1;
                    commit_time_reg    <= small_beat0[`DFC_CMD_COMMIT_TIME+:`DFC_CMD_COMMIT_TIME_W];
                    commit_pending_reg <= 1'b1;
                    new_epoch_reg      <= !active_epoch;
                    state_reg          <= S_SWITCH;
                  end
                  default: state_reg <= S_COMPLETE;
                endcase
              end
            end
          end
        end
        S_QUERY: begin
          if (start_query) begin
            state_reg <= S_CHECK;
          end
        end
        S_CHECK: begin
          state_reg <= S_OP;
          if (opcode_reg == `DFC_OP_WC_DELETE) begin
            if (|(arg_rule_mask & ~vis_shadow)) begin
              status_reg <= `DFC_ST_MISSING;
              state_reg  <= S_COMPLETE;
            end
          end else if (is_write) begin
            if (entry_visible) begin
              status_reg <= `DFC_ST_VISIBLE;
              state_reg  <= S_COMPLETE;
            end
          end else if (!entry_shadow) begin
            status_reg <= `DFC_ST_MISSING;
            state_reg  <= S_COMPLETE;
          end
        end
        S_OP: begin
          if (req_done) begin
            state_reg <= is_read ? S_READ : S_COMPLETE;
          end
        end
        S_READ: begin
          if (rsp_valid) begin
            state_reg <= S_COMPLETE;
            if (opcode_reg == `DFC_OP_MTR_READ) begin
              info_reg <= meter_info;
              data_reg <= meter_data;
            end else begin
              data_reg <= {{(DATA_W - CNT_W) {1'b0}}, rsp_data[CNT_W-1:0]};
            end
          end
        end
        S_EXACT: begin
          if (exact_done) begin
            status_reg <= exact_status;
            info_reg   <= exact_info;
            state_reg  <= S_COMPLETE;
          end
        end
        S_BURST_QUERY: begin
          if (start_query) begin
            state_reg <= S_BURST_CHECK;
          end
        end
        S_BURST_CHECK: begin
          if (burst_clear) begin
            state_reg <= S_BURST_RUN;
          end else begin
            status_reg <= `DFC_ST_VISIBLE;
            state_reg  <= S_COMPLETE;
          end
        end
        S_BURST_RUN: begin
          if (writer_finished) begin
            state_reg <= writer_vis_set ? S_COMPLETE : S_BURST_VIS;
          end
        end
        S_BURST_VIS: begin
          if (req_done) begin
            state_reg <= S_COMPLETE;
          end
        end
        S_SWITCH: begin
          if (commit_switch) begin
            drain_reg <= DRAIN_START;
            state_reg <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          drain_reg <= drain_reg - {{(DRAIN_W - 1) {1'b0}}, 1'b1};
          if (drain_reg == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) begin
            view_copy_reg <= 1'b1;
            state_reg     <= S_COPY;
          end
        end
        S_COPY: begin
          state_reg <= S_MOVE;
        end
        S_MOVE: begin
          if (exact_done) begin
            state_reg <= S_COMPLETE;
          end
        end
        S_COMPLETE: begin
          if (!cpl_full) begin
            state_reg <= S_IDLE;
            if (opcode_reg == `DFC_OP_COMMIT) begin
              commit_pending_reg <= 1'b0;
            end
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // Build visibility query addresses
  function [`DFC_UPD_ADDR_W-1:0] segment_query;
    input [`DFC_UPD_WC_SEGMENT_W-1:0] segment;
    begin
      segment_query = {`DFC_UPD_ADDR_W{1'b0}};
      segment_query[`DFC_UPD_VQ_SEGMENT+:`DFC_UPD_WC_SEGMENT_W] = segment;
    end
  endfunction

  function [`DFC_UPD_ADDR_W-1:0] table_query;
    input [`DFC_UPD_VQ_INDEX_W-1:0] index;
    input range;
    begin
      table_query = {`DFC_UPD_ADDR_W{1'b0}};
      table_query[`DFC_UPD_VQ_INDEX+:`DFC_UPD_VQ_INDEX_W] = index;
      table_query[`DFC_UPD_VQ_RANGE] = range;
    end
  endfunction

  // Query address and the early burst check
  always @(posedge clk) begin
    if (rst) begin
      early_state_reg  <= E_IDLE;
      early_active_reg <= 1'b0;
      early_bank_reg   <= 1'b0;
      early_tried_reg  <= 1'b0;
      vq_target_reg    <= `DFC_TGT_COMPRESS;
      vq_stage_reg     <= 2'd0;
      vq_addr_reg      <= {`DFC_UPD_ADDR_W{1'b0}};
    end else begin
      case (early_state_reg)
        E_IDLE: begin
          if (early_ok) begin
            early_state_reg <= E_QUERY;
            vq_target_reg   <= `DFC_TGT_WCAM;
            vq_stage_reg    <= next_bank_stage;
            vq_addr_reg     <= segment_query(next_bank_segment);
          end
        end
        E_QUERY: begin
          // Drop the check if the commit completes now, because the next command becomes the head
          early_state_reg <= head_pop ? E_IDLE : E_CHECK;
        end
        default: begin
          early_state_reg <= E_IDLE;
          if (~|(next_bank_rules & vis_either)) begin
            early_active_reg <= 1'b1;
            early_bank_reg   <= next_bank;
          end else begin
            early_tried_reg <= 1'b1;
          end
        end
      endcase
      if (cpl_fire && burst_reg) begin
        early_active_reg <= 1'b0;
      end
      if (!commit_waiting && (early_state_reg == E_IDLE)) begin
        early_tried_reg <= 1'b0;
      end
      if ((state_reg == S_IDLE) && head_valid && (early_state_reg == E_IDLE)) begin
        if (head_burst) begin
          vq_target_reg <= `DFC_TGT_WCAM;
          vq_stage_reg  <= head_bank_stage;
          vq_addr_reg   <= segment_query(head_bank_segment);
        end else if ((small_opcode == `DFC_OP_LPM_WRITE) || (small_opcode == `DFC_OP_LPM_DELETE)) begin
          vq_target_reg <= `DFC_TGT_COMPRESS;
          vq_stage_reg  <= 2'd0;
          vq_addr_reg   <= table_query(arg_table, 1'b0);
        end else if ((small_opcode == `DFC_OP_RNG_WRITE) || (small_opcode == `DFC_OP_RNG_DELETE)) begin
          vq_target_reg <= `DFC_TGT_COMPRESS;
          vq_stage_reg  <= 2'd0;
          vq_addr_reg   <= table_query({{(`DFC_UPD_VQ_INDEX_W - 1) {1'b0}}, arg_field}, 1'b1);
        end else begin
          vq_target_reg <= `DFC_TGT_WCAM;
          vq_stage_reg  <= small_stage;
          vq_addr_reg   <= segment_query(arg_segment);
        end
      end
    end
  end

  // Settle time after update transfers
  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= 3'd0;
    end else if (bus_fire) begin
      settle_reg <= SETTLE_CYCLES;
    end else if (settle_reg != 3'd0) begin
      settle_reg <= settle_reg - 3'd1;
    end
  end

  // Requests of this sequencer
  wire [1:0] shadow_onehot;

  assign shadow_onehot = active_epoch ? 2'b01 : 2'b10;
  assign req_valid = (state_reg == S_OP) || (state_reg == S_BURST_VIS);

  always @* begin
    req_target  = `DFC_TGT_WCAM;
    req_stage   = stage_reg;
    req_op      = `DFC_UOP_WC_VIS;
    req_addr    = {`DFC_UPD_ADDR_W{1'b0}};
    req_vis_we  = shadow_onehot;
    req_vis_val = shadow_onehot;
    req_mask    = {`DFC_UPD_MASK_W{1'b0}};
    req_data    = {`DFC_UPD_DATA_W{1'b0}};
    if (state_reg == S_BURST_VIS) begin
      req_stage                                            = run_stage;
      req_addr[`DFC_UPD_WC_SEGMENT+:`DFC_UPD_WC_SEGMENT_W] = run_segment;
      req_mask                                             = run_rules;
    end else begin
      case (opcode_reg)
        `DFC_OP_PROFILE: begin
          req_target = `DFC_TGT_KEYBUILD;
          req_op = `DFC_UOP_PROF_WRITE;
          req_addr[`DFC_UPD_GROUP+:`DFC_UPD_GROUP_W] = arg_group;
          req_data[0+:`DFC_PROF_W] = small_ext[`DFC_CMD_PROF_BITS+:`DFC_PROF_W];
        end
        `DFC_OP_DEFAULT: begin
          req_target = `DFC_TGT_RESOLVE;
          req_op = `DFC_UOP_DEF_WRITE;
          req_addr[`DFC_UPD_GROUP+:`DFC_UPD_GROUP_W] = arg_group;
          req_data[0+:`DFC_ACT_W] = small_beat0[`DFC_CMD_DEF_ACTION+:`DFC_CMD_DEF_ACTION_W];
        end
        `DFC_OP_LPM_WRITE, `DFC_OP_LPM_DELETE: begin
          req_target = `DFC_TGT_COMPRESS;
          req_stage = 2'd0;
          req_op = is_write ? `DFC_UOP_LPM_WRITE : `DFC_UOP_LPM_VIS;
          req_addr[`DFC_UPD_LPM_TABLE+:`DFC_UPD_LPM_TABLE_W] = arg_table;
          req_addr[`DFC_UPD_LPM_ENTRY+:`DFC_UPD_LPM_ENTRY_W] = arg_lpm_entry;
          req_vis_val = is_write ? shadow_onehot : 2'b00;
          req_data[`DFC_UPD_LPM_VALUE+:`DFC_UPD_LPM_VALUE_W] =
              small_beat0[`DFC_CMD_LPM_VALUE+:`DFC_CMD_LPM_VALUE_W];
          req_data[`DFC_UPD_LPM_LENGTH+:`DFC_UPD_LPM_LENGTH_W] =
              small_beat0[`DFC_CMD_LPM_LENGTH+:`DFC_CMD_LPM_LENGTH_W];
          req_data[`DFC_UPD_LPM_CLASS+:`DFC_UPD_CLASS_W] =
              small_beat0[`DFC_CMD_LPM_CLASS+:`DFC_CMD_LPM_CLASS_W];
        end
        `DFC_OP_RNG_WRITE, `DFC_OP_RNG_DELETE: begin
          req_target = `DFC_TGT_COMPRESS;
          req_stage = 2'd0;
          req_op = is_write ? `DFC_UOP_RNG_WRITE : `DFC_UOP_RNG_VIS;
          req_addr[`DFC_UPD_RNG_FIELD] = arg_field;
          req_addr[`DFC_UPD_RNG_ENTRY+:`DFC_UPD_RNG_ENTRY_W] = arg_rng_entry;
          req_vis_val = is_write ? shadow_onehot : 2'b00;
          req_data[`DFC_UPD_RNG_LOW+:`DFC_UPD_RNG_BOUND_W] =
              small_beat0[`DFC_CMD_RNG_LOW+:`DFC_CMD_RNG_LOW_W];
          req_data[`DFC_UPD_RNG_HIGH+:`DFC_UPD_RNG_BOUND_W] =
              small_beat0[`DFC_CMD_RNG_HIGH+:`DFC_CMD_RNG_HIGH_W];
          req_data[`DFC_UPD_RNG_CLASS+:`DFC_UPD_CLASS_W] =
              small_beat0[`DFC_CMD_RNG_CLASS+:`DFC_CMD_RNG_CLASS_W];
        end
        `DFC_OP_WC_DELETE: begin
          req_addr[`DFC_UPD_WC_SEGMENT+:`DFC_UPD_WC_SEGMENT_W] = arg_segment;
          req_vis_val                                          = 2'b00;
          req_mask                                             = arg_rule_mask;
        end
        `DFC_OP_CNT_READ: begin
          req_target = `DFC_TGT_CNTMTR;
          req_op = `DFC_UOP_CNT_READ;
          req_vis_we = 2'b00;
          req_vis_val = 2'b00;
          req_addr[`DFC_UPD_CNT_BANK+:`DFC_UPD_CNT_BANK_W] =
              small_beat0[`DFC_CMD_CNT_BANK+:`DFC_CMD_CNT_BANK_W];
          req_addr[`DFC_UPD_CNT_INDEX+:`DFC_UPD_CNT_INDEX_W] =
              small_beat0[`DFC_CMD_CNT_INDEX+:`DFC_CMD_CNT_INDEX_W];
          req_data[`DFC_UPD_CNT_CLEAR] = small_beat0[`DFC_CMD_CNT_CLEAR];
        end
        `DFC_OP_MTR_READ: begin
          req_target = `DFC_TGT_CNTMTR;
          req_op = `DFC_UOP_MTR_READ;
          req_vis_we = 2'b00;
          req_vis_val = 2'b00;
          req_addr[`DFC_UPD_MTR_METER+:`DFC_UPD_MTR_METER_W] =
              small_beat0[`DFC_CMD_MTR_METER+:`DFC_UPD_MTR_METER_W];
        end
        `DFC_OP_MTR_CONFIG: begin
          req_target = `DFC_TGT_CNTMTR;
          req_op = `DFC_UOP_MTR_WRITE;
          req_vis_we = 2'b00;
          req_vis_val = 2'b00;
          req_addr[`DFC_UPD_MTR_METER+:`DFC_UPD_MTR_METER_W] =
              small_beat0[`DFC_CMD_MTR_METER+:`DFC_UPD_MTR_METER_W];
          req_data[`DFC_UPD_MTR_CIR+:`DFC_MTR_RATE_W] =
              small_ext[`DFC_CMD_MTR_CIR+:`DFC_CMD_MTR_CIR_W];
          req_data[`DFC_UPD_MTR_PIR+:`DFC_MTR_RATE_W] =
              small_ext[`DFC_CMD_MTR_PIR+:`DFC_CMD_MTR_PIR_W];
          req_data[`DFC_UPD_MTR_CBS+:`DFC_MTR_BURST_W] =
              small_ext[`DFC_CMD_MTR_CBS+:`DFC_CMD_MTR_CBS_W];
          req_data[`DFC_UPD_MTR_PBS+:`DFC_MTR_BURST_W] =
              small_ext[`DFC_CMD_MTR_PBS+:`DFC_CMD_MTR_PBS_W];
          req_data[`DFC_UPD_MTR_AWARE] = small_beat0[`DFC_CMD_MTR_AWARE];
          req_data[`DFC_UPD_MTR_DROP] = small_beat0[`DFC_CMD_MTR_DROP];
          req_data[`DFC_UPD_MTR_ENABLE] = small_beat0[`DFC_CMD_MTR_ENABLE];
        end
        `DFC_OP_RSS_KEY: begin
          req_target = `DFC_TGT_RSS;
          req_op = `DFC_UOP_RSS_KEY;
          req_vis_we = 2'b00;
          req_vis_val = 2'b00;
          req_addr[`DFC_UPD_RSS_CONTEXT+:`DFC_UPD_RSS_CONTEXT_W] =
              small_beat0[`DFC_CMD_RSS_CONTEXT+:`DFC_CMD_RSS_CONTEXT_W];
          req_data[`DFC_UPD_RSS_KEY+:`DFC_UPD_RSS_KEY_W] =
              small_ext[`DFC_CMD_RSS_KEY+:`DFC_CMD_RSS_KEY_W];
          req_data[`DFC_UPD_RSS_TYPE+:`DFC_UPD_RSS_TYPE_W] =
              small_beat0[`DFC_CMD_RSS_TYPE+:`DFC_CMD_RSS_TYPE_W];
        end
        `DFC_OP_RSS_TABLE: begin
          req_target = `DFC_TGT_RSS;
          req_op = `DFC_UOP_RSS_TABLE;
          req_vis_we = 2'b00;
          req_vis_val = 2'b00;
          req_addr[`DFC_UPD_RSS_CONTEXT+:`DFC_UPD_RSS_CONTEXT_W] =
              small_beat0[`DFC_CMD_RSS_CONTEXT+:`DFC_CMD_RSS_CONTEXT_W];
          req_addr[`DFC_UPD_RSS_GROUP+:`DFC_UPD_RSS_GROUP_W] =
              small_beat0[`DFC_CMD_RSS_FIRST_ENTRY+GROUP_ENTRY_W+:`DFC_UPD_RSS_GROUP_W];
          req_data[`DFC_UPD_RSS_QUEUES+:`DFC_UPD_RSS_QUEUES_W] =
              small_ext[`DFC_CMD_RSS_QUEUES+:`DFC_CMD_RSS_QUEUES_W];
        end
        default: begin
          req_op = `DFC_UOP_WC_SEGSWAP;
          req_addr[`DFC_UPD_WC_POSITION_A+:`DFC_UPD_WC_POSITION_W] =
              small_beat0[`DFC_CMD_WC_POSITION_A+:`DFC_CMD_WC_POSITION_A_W];
          req_addr[`DFC_UPD_WC_POSITION_B+:`DFC_UPD_WC_POSITION_W] =
              small_beat0[`DFC_CMD_WC_POSITION_B+:`DFC_CMD_WC_POSITION_B_W];
        end
      endcase
    end
  end

  // Starts of the burst writer and the exact sequencer
  assign writer_start = ((state_reg == S_BURST_CHECK) && burst_clear) ||
      ((early_state_reg == E_CHECK) && ~|(next_bank_rules & vis_either));
  assign writer_bank = (early_state_reg == E_CHECK) ? next_bank : head_bank;
  assign writer_stage = (early_state_reg == E_CHECK) ? next_bank_stage : head_bank_stage;
  assign writer_segment = (early_state_reg == E_CHECK) ? next_bank_segment : head_bank_segment;
  assign writer_rules = (early_state_reg == E_CHECK) ? next_bank_rules : head_bank_rules;
  assign writer_release = cpl_fire && burst_reg;

  assign exact_insert = (state_reg == S_IDLE) && head_valid && !head_burst &&
      (early_state_reg == E_IDLE) && (small_status == `DFC_ST_OK) &&
      (small_opcode == `DFC_OP_EX_INSERT);
  assign exact_delete = (state_reg == S_IDLE) && head_valid && !head_burst &&
      (early_state_reg == E_IDLE) && (small_status == `DFC_ST_OK) &&
      (small_opcode == `DFC_OP_EX_DELETE);
  assign exact_move = (state_reg == S_COPY);
  assign exact_stage = small_stage;

  // Outputs
  assign head_pop = cpl_fire;
  assign cpl_push = cpl_fire;
  assign cpl_entry = {data_reg, info_reg, tag_reg, status_reg, opcode_reg};
  assign vq_target = vq_target_reg;
  assign vq_stage = vq_stage_reg;
  assign vq_addr = vq_addr_reg;
  assign commit_valid = commit_valid_reg;
  assign commit_time = commit_time_reg;
  assign commit_pending = commit_pending_reg;
  assign view_copy = view_copy_reg;
  assign view_copy_epoch = new_epoch_reg;

endmodule
