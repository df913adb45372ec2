// Update command decoder

`include "dfc_defs.vh"

module dfc_update_decode #(
    parameter DIRECTION    = 0,
    parameter NUM_STAGES   = 4,
    parameter WC_RULES     = 1024,
    parameter LPM_ENTRIES  = `DFC_LPM_ENTRIES,
    parameter RNG_ENTRIES  = `DFC_RNG_ENTRIES,
    parameter COUNTERS     = 4096,
    parameter METERS       = 1024,
    parameter RSS_CONTEXTS = 64
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               s_cmd_tvalid,
    output wire                               s_cmd_tready,
    input  wire [             `DFC_CMD_W-1:0] s_cmd_tdata,
    input  wire                               s_cmd_tlast,
    output wire                               head_valid,
    output wire                               head_burst,
    output wire                               head_bank,
    output wire                               next_valid,
    output wire                               next_burst,
    output wire                               next_bank,
    input  wire                               head_pop,
    output wire [      `DFC_CMD_OPCODE_W-1:0] small_opcode,
    output wire [              `DFC_ST_W-1:0] small_status,
    output wire [         `DFC_CMD_TAG_W-1:0] small_tag,
    output wire [       `DFC_CMD_STAGE_W-1:0] small_stage,
    output wire [             `DFC_CMD_W-1:0] small_beat0,
    output wire [           3*`DFC_CMD_W-1:0] small_ext,
    output wire [       2*`DFC_CMD_TAG_W-1:0] bank_tag,
    output wire [            2*`DFC_ST_W-1:0] bank_status,
    output wire [     2*`DFC_CMD_STAGE_W-1:0] bank_stage,
    output wire [2*`DFC_CMD_WC_SEGMENT_W-1:0] bank_segment,
    output wire [    2*`DFC_WC_SEG_RULES-1:0] bank_rules,
    output wire                               store_value_en,
    output wire                               store_action_en,
    output wire                               store_bank,
    output wire [                        5:0] store_pos,
    output wire [             `DFC_CMD_W-1:0] store_data
);

  localparam DIR_RECEIVE = 0;
  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam SEGMENTS = WC_RULES / SEG_RULES + `DFC_WC_SPARE_SEGS;
  localparam [2:0] STAGE_LIMIT = NUM_STAGES[2:0];
  localparam [5:0] SEGMENT_LIMIT = SEGMENTS[5:0];
  localparam EXT_W = 3 * `DFC_CMD_W;
  localparam QUEUE_DEPTH = 4;

  // Table sizes, one bit wider than the fields that index them
  localparam [5:0] LPM_LIMIT = LPM_ENTRIES[5:0];
  localparam [4:0] RNG_LIMIT = RNG_ENTRIES[4:0];
  localparam [12:0] COUNTER_LIMIT = COUNTERS[12:0];
  localparam [16:0] METER_LIMIT = METERS[16:0];
  localparam [12:0] CONTEXT_LIMIT = RSS_CONTEXTS[12:0];
  localparam COUNTER_W = `DFC_UPD_CNT_INDEX_W;

  // Index bits of an RSS entry inside its group of sixteen
  localparam GROUP_ENTRY_W = `DFC_CMD_RSS_FIRST_ENTRY_W - `DFC_UPD_RSS_GROUP_W;

  // Field widths of the prefix tables
  localparam [7:0] WIDTH_ETYPE = 8'd16;
  localparam [7:0] WIDTH_PROTO = 8'd8;
  localparam [7:0] WIDTH_DSCP = 8'd6;
  localparam [7:0] WIDTH_IPV4 = 8'd32;
  localparam [7:0] WIDTH_IPV6 = 8'd128;
  localparam [7:0] WIDTH_TUN_ID = 8'd32;
  localparam [7:0] WIDTH_TUN_DST = 8'd128;

  // Command header fields
  wire [       `DFC_CMD_OPCODE_W-1:0] beat_opcode;
  wire [        `DFC_CMD_BEATS_W-1:0] beat_count;
  wire [          `DFC_CMD_TAG_W-1:0] beat_tag;
  wire [        `DFC_CMD_STAGE_W-1:0] beat_stage;
  wire [   `DFC_CMD_WC_SEGMENT_W-1:0] beat_segment;
  wire [`DFC_CMD_WC_FIRST_RULE_W-1:0] beat_offset;
  wire [         `DFC_CMD_WC_N_W-1:0] beat_rules;
  wire                                beat_is_burst;
  wire                                start_ok;
  wire                                beat_fire;
  wire                                free_bank;

  assign beat_opcode   = s_cmd_tdata[`DFC_CMD_OPCODE+:`DFC_CMD_OPCODE_W];
  assign beat_count    = s_cmd_tdata[`DFC_CMD_BEATS+:`DFC_CMD_BEATS_W];
  assign beat_tag      = s_cmd_tdata[`DFC_CMD_TAG+:`DFC_CMD_TAG_W];
  assign beat_stage    = s_cmd_tdata[`DFC_CMD_STAGE+:`DFC_CMD_STAGE_W];
  assign beat_segment  = s_cmd_tdata[`DFC_CMD_WC_SEGMENT+:`DFC_CMD_WC_SEGMENT_W];
  assign beat_offset   = s_cmd_tdata[`DFC_CMD_WC_FIRST_RULE+:`DFC_CMD_WC_FIRST_RULE_W];
  assign beat_rules    = s_cmd_tdata[`DFC_CMD_WC_N+:`DFC_CMD_WC_N_W];
  assign beat_is_burst = (beat_opcode == `DFC_OP_WC_BURST);

  // Command arguments
  wire [    `DFC_CMD_LPM_TABLE_W-1:0] beat_table;
  wire [    `DFC_CMD_LPM_ENTRY_W-1:0] beat_lpm_entry;
  wire [   `DFC_CMD_LPM_LENGTH_W-1:0] beat_length;
  wire [    `DFC_CMD_LPM_CLASS_W-1:0] beat_lpm_class;
  wire [    `DFC_CMD_RNG_ENTRY_W-1:0] beat_rng_entry;
  wire [    `DFC_CMD_RNG_CLASS_W-1:0] beat_rng_class;
  wire [      `DFC_CMD_RNG_LOW_W-1:0] beat_low;
  wire [     `DFC_CMD_RNG_HIGH_W-1:0] beat_high;
  wire [ `DFC_CMD_WC_RULE_MASK_W-1:0] beat_rule_mask;
  wire [`DFC_CMD_WC_POSITION_A_W-1:0] beat_position_a;
  wire [`DFC_CMD_WC_POSITION_B_W-1:0] beat_position_b;
  wire [    `DFC_CMD_CNT_INDEX_W-1:0] beat_counter;
  wire [    `DFC_CMD_MTR_METER_W-1:0] beat_meter;
  wire [     `DFC_CMD_RSS_TYPE_W-1:0] beat_hash_type;
  wire [  `DFC_CMD_RSS_CONTEXT_W-1:0] beat_context;

  assign beat_table      = s_cmd_tdata[`DFC_CMD_LPM_TABLE+:`DFC_CMD_LPM_TABLE_W];
  assign beat_lpm_entry  = s_cmd_tdata[`DFC_CMD_LPM_ENTRY+:`DFC_CMD_LPM_ENTRY_W];
  assign beat_length     = s_cmd_tdata[`DFC_CMD_LPM_LENGTH+:`DFC_CMD_LPM_LENGTH_W];
  assign beat_lpm_class  = s_cmd_tdata[`DFC_CMD_LPM_CLASS+:`DFC_CMD_LPM_CLASS_W];
  assign beat_rng_entry  = s_cmd_tdata[`DFC_CMD_RNG_ENTRY+:`DFC_CMD_RNG_ENTRY_W];
  assign beat_rng_class  = s_cmd_tdata[`DFC_CMD_RNG_CLASS+:`DFC_CMD_RNG_CLASS_W];
  assign beat_low        = s_cmd_tdata[`DFC_CMD_RNG_LOW+:`DFC_CMD_RNG_LOW_W];
  assign beat_high       = s_cmd_tdata[`DFC_CMD_RNG_HIGH+:`DFC_CMD_RNG_HIGH_W];
  assign beat_rule_mask  = s_cmd_tdata[`DFC_CMD_WC_RULE_MASK+:`DFC_CMD_WC_RULE_MASK_W];
  assign beat_position_a = s_cmd_tdata[`DFC_CMD_WC_POSITION_A+:`DFC_CMD_WC_POSITION_A_W];
  assign beat_position_b = s_cmd_tdata[`DFC_CMD_WC_POSITION_B+:`DFC_CMD_WC_POSITION_B_W];
  assign beat_counter    = s_cmd_tdata[`DFC_CMD_CNT_INDEX+:`DFC_CMD_CNT_INDEX_W];
  assign beat_meter      = s_cmd_tdata[`DFC_CMD_MTR_METER+:`DFC_CMD_MTR_METER_W];
  assign beat_hash_type  = s_cmd_tdata[`DFC_CMD_RSS_TYPE+:`DFC_CMD_RSS_TYPE_W];
  assign beat_context    = s_cmd_tdata[`DFC_CMD_RSS_CONTEXT+:`DFC_CMD_RSS_CONTEXT_W];

  // Command in progress
  reg                               in_cmd_reg;
  reg [                        8:0] beat_reg;
  reg [      `DFC_CMD_OPCODE_W-1:0] cur_opcode_reg;
  reg [       `DFC_CMD_STAGE_W-1:0] cur_stage_reg;
  reg [                        7:0] cur_expected_reg;
  reg                               cur_bad_opcode_reg;
  reg                               cur_bad_count_reg;
  reg                               cur_bad_arg_reg;
  reg                               cur_burst_reg;
  reg                               cur_bank_reg;
  reg [                        6:0] cur_pos_reg;

  // Storage
  reg                               small_busy_reg;
  reg [      `DFC_CMD_OPCODE_W-1:0] small_opcode_reg;
  reg [              `DFC_ST_W-1:0] small_status_reg;
  reg [         `DFC_CMD_TAG_W-1:0] small_tag_reg;
  reg [       `DFC_CMD_STAGE_W-1:0] small_stage_reg;
  reg [             `DFC_CMD_W-1:0] small_beat0_reg;
  reg [                  EXT_W-1:0] small_ext_reg;
  reg [                        1:0] bank_busy_reg;
  reg [       2*`DFC_CMD_TAG_W-1:0] bank_tag_reg;
  reg [            2*`DFC_ST_W-1:0] bank_status_reg;
  reg [     2*`DFC_CMD_STAGE_W-1:0] bank_stage_reg;
  reg [2*`DFC_CMD_WC_SEGMENT_W-1:0] bank_segment_reg;
  reg [            2*SEG_RULES-1:0] bank_rules_reg;

  // Order queue
  reg [          QUEUE_DEPTH*2-1:0] order_reg;
  reg [                        1:0] order_rd_reg;
  reg [                        1:0] order_wr_reg;
  reg [                        2:0] order_count_reg;

  // Take beat 0 only when its storage is free. A burst needs a bank and any other command the
  // small buffer, so ready looks at the opcode of the waiting beat.
  assign free_bank = bank_busy_reg[0];
  assign start_ok = beat_is_burst ? !(&bank_busy_reg) : !small_busy_reg;
  assign s_cmd_tready = !rst && (in_cmd_reg || start_ok);
  assign beat_fire = s_cmd_tvalid && s_cmd_tready;

  // Per-beat view of the command
  wire [`DFC_CMD_OPCODE_W-1:0] op_now;
  wire [                  8:0] index_now;
  wire [                  7:0] expected_now;
  wire                         burst_now;
  wire                         bank_now;
  reg  [                  7:0] beat0_expected;
  reg                          beat0_known;
  reg                          arg_bad;
  reg  [        `DFC_ST_W-1:0] status_now;

  assign op_now = in_cmd_reg ? cur_opcode_reg : beat_opcode;
  assign index_now = in_cmd_reg ? beat_reg : 9'd0;
  assign expected_now = in_cmd_reg ? cur_expected_reg : beat0_expected;
  assign burst_now = in_cmd_reg ? cur_burst_reg : beat_is_burst;
  assign bank_now = in_cmd_reg ? cur_bank_reg : free_bank;

  // Action checks, which read only the jump, counter, meter and fate fields
  /* verilator lint_off UNUSEDSIGNAL */
  function action_bad;
    input [`DFC_ACT_W-1:0] action;
    input [`DFC_CMD_STAGE_W-1:0] stage;
    reg [`DFC_ACT_JUMP_STAGE_W-1:0] jump_stage;
    reg [`DFC_ACT_CNT_BANK_W-1:0] cnt_bank;
    reg [COUNTER_W-1:0] cnt_index;
    reg [`DFC_ACT_MTR_W-1:0] meter;
    reg [`DFC_ACT_QUEUE_W-1:0] queue;
    begin
      jump_stage = action[`DFC_ACT_JUMP_STAGE+:`DFC_ACT_JUMP_STAGE_W];
      cnt_bank = action[`DFC_ACT_CNT_BANK+:`DFC_ACT_CNT_BANK_W];
      cnt_index = action[`DFC_ACT_CNT+:COUNTER_W];
      meter = action[`DFC_ACT_MTR+:`DFC_ACT_MTR_W];
      queue = action[`DFC_ACT_QUEUE+:`DFC_ACT_QUEUE_W];
      action_bad = (action[`DFC_ACT_JUMP_V] &&
                    ((jump_stage <= stage) || ({1'b0, jump_stage} >= STAGE_LIMIT))) ||
          ((DIRECTION == DIR_RECEIVE) && action[`DFC_ACT_CNT_V] && (cnt_bank != stage)) ||
          (action[`DFC_ACT_CNT_V] && ({1'b0, cnt_index} >= COUNTER_LIMIT)) ||
          (action[`DFC_ACT_MTR_V] && ({7'd0, meter} >= METER_LIMIT)) ||
          ((action[`DFC_ACT_FATE+:`DFC_ACT_FATE_W] == `DFC_FATE_RSS) && ({1'b0, queue} >= CONTEXT_LIMIT));
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Prefix table field width
  function [`DFC_CMD_LPM_LENGTH_W-1:0] lpm_width;
    input [`DFC_CMD_LPM_TABLE_W-1:0] table_id;
    begin
      case (table_id)
        `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: lpm_width = WIDTH_ETYPE;
        `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: lpm_width = WIDTH_PROTO;
        `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: lpm_width = WIDTH_DSCP;
        `DFC_CLS_V4_SRC, `DFC_CLS_V4_DST: lpm_width = WIDTH_IPV4;
        `DFC_CLS_V6_SRC, `DFC_CLS_V6_DST: lpm_width = WIDTH_IPV6;
        `DFC_CLS_TUN_ID: lpm_width = WIDTH_TUN_ID;
        default: lpm_width = WIDTH_TUN_DST;
      endcase
    end
  endfunction

  // Prefix table class code limit
  function lpm_class_bad;
    input [`DFC_CMD_LPM_TABLE_W-1:0] table_id;
    input [`DFC_CMD_LPM_CLASS_W-1:0] class_code;
    begin
      case (table_id)
        `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: lpm_class_bad = (class_code >> `DFC_CLSW_ETYPE) != 8'd0;
        `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: lpm_class_bad = (class_code >> `DFC_CLSW_PROTO) != 8'd0;
        `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: lpm_class_bad = (class_code >> `DFC_CLSW_DSCP) != 8'd0;
        `DFC_CLS_TUN_ID, `DFC_CLS_TUN_DST: lpm_class_bad = (class_code >> `DFC_CLSW_TUN) != 8'd0;
        default: lpm_class_bad = 1'b0;
      endcase
      lpm_class_bad = lpm_class_bad || (class_code == 8'd0);
    end
  endfunction

  // Expected beat count by opcode
  always @* begin
    beat0_known = 1'b1;
    beat0_expected = 8'd1;
    case (beat_opcode)
      `DFC_OP_NOP, `DFC_OP_DEFAULT, `DFC_OP_LPM_WRITE, `DFC_OP_LPM_DELETE, `DFC_OP_RNG_WRITE,
      `DFC_OP_RNG_DELETE, `DFC_OP_WC_DELETE, `DFC_OP_WC_SEGSWAP, `DFC_OP_COMMIT,
      `DFC_OP_CNT_READ, `DFC_OP_MTR_READ:
      beat0_expected = 8'd1;
      `DFC_OP_PROFILE: beat0_expected = 8'd4;
      `DFC_OP_EX_INSERT, `DFC_OP_EX_DELETE, `DFC_OP_MTR_CONFIG, `DFC_OP_RSS_TABLE:
      beat0_expected = 8'd2;
      `DFC_OP_RSS_KEY: beat0_expected = 8'd3;
      `DFC_OP_WC_BURST: beat0_expected = {beat_rules, 1'b1};
      default: beat0_known = 1'b0;
    endcase
  end

  // Argument checks of this beat
  integer b;
  integer q;
  integer position;
  integer beat_index;
  reg per_stage;
  always @* begin
    arg_bad = 1'b0;
    beat_index = {23'd0, beat_reg};
    position = 0;
    per_stage = (op_now == `DFC_OP_PROFILE) || (op_now == `DFC_OP_DEFAULT) ||
        (op_now == `DFC_OP_WC_BURST) || (op_now == `DFC_OP_WC_DELETE) ||
        (op_now == `DFC_OP_WC_SEGSWAP) || (op_now == `DFC_OP_EX_INSERT) ||
        (op_now == `DFC_OP_EX_DELETE);
    if (!in_cmd_reg) begin
      if (per_stage && ({1'b0, beat_stage} >= STAGE_LIMIT)) begin
        arg_bad = 1'b1;
      end
      case (beat_opcode)
        `DFC_OP_DEFAULT: begin
          if (action_bad(s_cmd_tdata[`DFC_CMD_DEF_ACTION+:`DFC_CMD_DEF_ACTION_W], beat_stage)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_LPM_WRITE: begin
          if ((beat_table >= `DFC_LPM_TABLES) || (beat_length > lpm_width(
                  beat_table
              )) || lpm_class_bad(
                  beat_table, beat_lpm_class
              ) || ({1'b0, beat_lpm_entry} >= LPM_LIMIT)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_LPM_DELETE: begin
          if ((beat_table >= `DFC_LPM_TABLES) || ({1'b0, beat_lpm_entry} >= LPM_LIMIT)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_RNG_WRITE: begin
          if ((beat_low > beat_high) || (beat_rng_class == 8'd0) ||
              ((beat_rng_class >> `DFC_CLSW_RNG) != 8'd0) ||
              ({1'b0, beat_rng_entry} >= RNG_LIMIT)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_RNG_DELETE: begin
          if ({1'b0, beat_rng_entry} >= RNG_LIMIT) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_WC_BURST: begin
          if (({1'b0, beat_segment} >= SEGMENT_LIMIT) || (beat_rules == 7'd0) ||
              ({2'b00, beat_offset} + {1'b0, beat_rules} > SEG_RULES)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_WC_DELETE: begin
          if (({1'b0, beat_segment} >= SEGMENT_LIMIT) || (beat_rule_mask == 64'd0)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_WC_SEGSWAP: begin
          if (({1'b0, beat_position_a} >= SEGMENT_LIMIT) ||
              ({1'b0, beat_position_b} >= SEGMENT_LIMIT)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_CNT_READ: begin
          if ({1'b0, beat_counter} >= COUNTER_LIMIT) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_MTR_CONFIG, `DFC_OP_MTR_READ: begin
          if ({1'b0, beat_meter} >= METER_LIMIT) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_RSS_KEY: begin
          if (((beat_hash_type >> 4) != 8'd0) || ({7'd0, beat_context} >= CONTEXT_LIMIT)) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_RSS_TABLE: begin
          if (s_cmd_tdata[`DFC_CMD_RSS_FIRST_ENTRY+:GROUP_ENTRY_W] != 4'd0) begin
            arg_bad = 1'b1;
          end
          if ({7'd0, beat_context} >= CONTEXT_LIMIT) begin
            arg_bad = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end else begin
      case (cur_opcode_reg)
        `DFC_OP_PROFILE: begin
          for (b = 0; b < `DFC_EX_SEL_N; b = b + 1) begin
            position = `DFC_CMD_PROF_BITS + `DFC_PROF_BSEL + `DFC_EX_SEL_W * b;
            if ((position / `DFC_CMD_W + 1 == beat_index) &&
                (s_cmd_tdata[position%`DFC_CMD_W+:`DFC_EX_SEL_W] >= `DFC_KSP_BYTES)) begin
              arg_bad = 1'b1;
            end
          end
          for (q = `DFC_PROF_W; q < `DFC_CMD_PROF_BITS_W; q = q + 1) begin
            position = `DFC_CMD_PROF_BITS + q;
            if ((position / `DFC_CMD_W + 1 == beat_index) && s_cmd_tdata[position%`DFC_CMD_W]) begin
              arg_bad = 1'b1;
            end
          end
        end
        `DFC_OP_EX_INSERT: begin
          if ((beat_reg == 9'd1) && action_bad(
                  s_cmd_tdata[`DFC_CMD_EX_ACTION+:`DFC_CMD_EX_ACTION_W], cur_stage_reg
              )) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_MTR_CONFIG: begin
          if ((beat_reg == 9'd1) && small_beat0_reg[`DFC_CMD_MTR_ENABLE] &&
              ((s_cmd_tdata[`DFC_CMD_MTR_CBS+:`DFC_CMD_MTR_CBS_W] == 32'd0) ||
               (s_cmd_tdata[`DFC_CMD_MTR_PBS+:`DFC_CMD_MTR_PBS_W] == 32'd0))) begin
            arg_bad = 1'b1;
          end
        end
        `DFC_OP_WC_BURST: begin
          if (!beat_reg[0] && (beat_reg < {1'b0, cur_expected_reg}) && action_bad(
                  s_cmd_tdata[`DFC_CMD_WC_ACTION+:`DFC_CMD_WC_ACTION_W], cur_stage_reg
              )) begin
            arg_bad = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Status of a command ending on this beat
  wire bad_opcode_now;
  wire bad_count_now;
  wire bad_arg_now;
  wire bad_last_now;

  assign bad_opcode_now = in_cmd_reg ? cur_bad_opcode_reg : !beat0_known;
  assign bad_count_now = in_cmd_reg ? cur_bad_count_reg : (beat_count != beat0_expected);
  assign bad_arg_now = (in_cmd_reg && cur_bad_arg_reg) || arg_bad;
  assign bad_last_now = (index_now != {1'b0, expected_now} - 9'd1);

  always @* begin
    if (bad_opcode_now) begin
      status_now = `DFC_ST_BAD_OPCODE;
    end else if (bad_count_now || bad_last_now) begin
      status_now = `DFC_ST_BAD_BEATS;
    end else if (bad_arg_now) begin
      status_now = `DFC_ST_BAD_ARG;
    end else begin
      status_now = `DFC_ST_OK;
    end
  end

  // Track the command across its beats
  always @(posedge clk) begin
    if (rst) begin
      in_cmd_reg         <= 1'b0;
      beat_reg           <= 9'd0;
      cur_opcode_reg     <= 8'd0;
      cur_stage_reg      <= 2'd0;
      cur_expected_reg   <= 8'd0;
      cur_bad_opcode_reg <= 1'b0;
      cur_bad_count_reg  <= 1'b0;
      cur_bad_arg_reg    <= 1'b0;
      cur_burst_reg      <= 1'b0;
      cur_bank_reg       <= 1'b0;
      cur_pos_reg        <= 7'd0;
    end else if (beat_fire) begin
      in_cmd_reg      <= !s_cmd_tlast;
      cur_bad_arg_reg <= bad_arg_now;
      if (!in_cmd_reg) begin
        beat_reg           <= 9'd1;
        cur_opcode_reg     <= beat_opcode;
        cur_stage_reg      <= beat_stage;
        cur_expected_reg   <= beat0_expected;
        cur_bad_opcode_reg <= !beat0_known;
        cur_bad_count_reg  <= (beat_count != beat0_expected);
        cur_burst_reg      <= beat_is_burst;
        cur_bank_reg       <= free_bank;
        cur_pos_reg        <= {1'b0, beat_offset};
      end else begin
        if (beat_reg != 9'h1ff) begin
          beat_reg <= beat_reg + 9'd1;
        end
        if (cur_burst_reg && !beat_reg[0] && (beat_reg < {1'b0, cur_expected_reg})) begin
          cur_pos_reg <= cur_pos_reg + 7'd1;
        end
      end
    end
  end

  // Rule writes into the burst bank
  wire rule_beat;

  assign rule_beat = in_cmd_reg && beat_fire && cur_burst_reg &&
      (beat_reg < {1'b0, cur_expected_reg}) && !cur_pos_reg[6];
  assign store_value_en = rule_beat && beat_reg[0];
  assign store_action_en = rule_beat && !beat_reg[0];
  assign store_bank = cur_bank_reg;
  assign store_pos = cur_pos_reg[5:0];
  assign store_data = s_cmd_tdata;

  // Rules covered by a burst
  reg [SEG_RULES-1:0] beat0_rule_mask;
  integer j;
  integer rule_first;
  integer rule_count;
  always @* begin
    rule_first = {26'd0, beat_offset};
    rule_count = {25'd0, beat_rules};
    for (j = 0; j < SEG_RULES; j = j + 1) begin
      beat0_rule_mask[j] = (j >= rule_first) && (j < rule_first + rule_count);
    end
  end

  // Small command buffer
  always @(posedge clk) begin
    if (beat_fire && !burst_now) begin
      if (!in_cmd_reg) begin
        small_opcode_reg <= beat_opcode;
        small_tag_reg    <= beat_tag;
        small_stage_reg  <= beat_stage;
        small_beat0_reg  <= s_cmd_tdata;
      end else if (beat_reg == 9'd1) begin
        small_ext_reg[0+:`DFC_CMD_W] <= s_cmd_tdata;
      end else if (beat_reg == 9'd2) begin
        small_ext_reg[`DFC_CMD_W+:`DFC_CMD_W] <= s_cmd_tdata;
      end else if (beat_reg == 9'd3) begin
        small_ext_reg[2*`DFC_CMD_W+:`DFC_CMD_W] <= s_cmd_tdata;
      end
    end
  end

  // Burst bank fields
  always @(posedge clk) begin
    if (beat_fire && burst_now && !in_cmd_reg) begin
      bank_tag_reg[`DFC_CMD_TAG_W*free_bank+:`DFC_CMD_TAG_W] <= beat_tag;
      bank_stage_reg[`DFC_CMD_STAGE_W*free_bank+:`DFC_CMD_STAGE_W] <= beat_stage;
      bank_segment_reg[`DFC_CMD_WC_SEGMENT_W*free_bank+:`DFC_CMD_WC_SEGMENT_W] <= beat_segment;
      bank_rules_reg[SEG_RULES*free_bank+:SEG_RULES] <= beat0_rule_mask;
    end
  end

  // Reserve storage at beat 0, release it when the command retires
  wire head_burst_int;
  wire head_bank_int;
  wire push;

  assign push = beat_fire && s_cmd_tlast;
  assign head_burst_int = order_reg[2*order_rd_reg+1];
  assign head_bank_int = order_reg[2*order_rd_reg];

  always @(posedge clk) begin
    if (rst) begin
      small_busy_reg   <= 1'b0;
      small_status_reg <= `DFC_ST_OK;
      bank_busy_reg    <= 2'b00;
      bank_status_reg  <= {2{`DFC_ST_OK}};
    end else begin
      if (head_pop) begin
        if (head_burst_int) begin
          bank_busy_reg[head_bank_int] <= 1'b0;
        end else begin
          small_busy_reg <= 1'b0;
        end
      end
      if (beat_fire && !in_cmd_reg) begin
        if (beat_is_burst) begin
          bank_busy_reg[free_bank] <= 1'b1;
        end else begin
          small_busy_reg <= 1'b1;
        end
      end
      if (push) begin
        if (burst_now) begin
          bank_status_reg[`DFC_ST_W*bank_now+:`DFC_ST_W] <= status_now;
        end else begin
          small_status_reg <= status_now;
        end
      end
    end
  end

  // Commands in arrival order
  wire [1:0] order_next_rd;

  assign order_next_rd = order_rd_reg + 2'd1;

  always @(posedge clk) begin
    if (rst) begin
      order_reg       <= {QUEUE_DEPTH * 2{1'b0}};
      order_rd_reg    <= 2'd0;
      order_wr_reg    <= 2'd0;
      order_count_reg <= 3'd0;
    end else begin
      if (push) begin
        order_reg[2*order_wr_reg+:2] <= {burst_now, bank_now};
        order_wr_reg <= order_wr_reg + 2'd1;
      end
      if (head_pop) begin
        order_rd_reg <= order_next_rd;
      end
      order_count_reg <= order_count_reg + {2'b00, push} - {2'b00, head_pop};
    end
  end

  assign head_valid = (order_count_reg != 3'd0);
  assign head_burst = head_burst_int;
  assign head_bank = head_bank_int;
  assign next_valid = (order_count_reg > 3'd1);
  assign next_burst = order_reg[2*order_next_rd+1];
  assign next_bank = order_reg[2*order_next_rd];

  assign small_opcode = small_opcode_reg;
  assign small_status = small_status_reg;
  assign small_tag = small_tag_reg;
  assign small_stage = small_stage_reg;
  assign small_beat0 = small_beat0_reg;
  assign small_ext = small_ext_reg;
  assign bank_tag = bank_tag_reg;
  assign bank_status = bank_status_reg;
  assign bank_stage = bank_stage_reg;
  assign bank_segment = bank_segment_reg;
  assign bank_rules = bank_rules_reg;

endmodule
