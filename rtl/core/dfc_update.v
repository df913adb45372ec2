// Update engine

`include "dfc_defs.vh"

module dfc_update #(
    parameter DIRECTION    = 0,
    parameter NUM_STAGES   = 4,
    parameter WC_RULES     = 1024,
    // Bucket indices come back in the search responses, so the size is not used here
    /* verilator lint_off UNUSEDPARAM */
    parameter EX_BUCKETS   = 1024,
    /* verilator lint_on UNUSEDPARAM */
    parameter L            = 60,
    parameter LPM_ENTRIES  = `DFC_LPM_ENTRIES,
    parameter RNG_ENTRIES  = `DFC_RNG_ENTRIES,
    parameter COUNTERS     = 4096,
    parameter METERS       = 1024,
    parameter RSS_CONTEXTS = 64
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           s_cmd_tvalid,
    output wire                           s_cmd_tready,
    input  wire [         `DFC_CMD_W-1:0] s_cmd_tdata,
    input  wire                           s_cmd_tlast,
    output wire                           m_cpl_tvalid,
    input  wire                           m_cpl_tready,
    output wire [         `DFC_CPL_W-1:0] m_cpl_tdata,
    output wire                           commit_valid,
    output wire [        `DFC_TIME_W-1:0] commit_time,
    input  wire                           commit_switch,
    input  wire                           active_epoch,
    output wire                           view_copy,
    output wire                           view_copy_epoch,
    output wire                           upd_valid,
    output wire [         `DFC_TGT_W-1:0] upd_target,
    output wire [                    1:0] upd_stage,
    output wire [      `DFC_UPD_OP_W-1:0] upd_op,
    output wire [    `DFC_UPD_ADDR_W-1:0] upd_addr,
    output wire [                    1:0] upd_vis_we,
    output wire [                    1:0] upd_vis_val,
    output wire [    `DFC_UPD_MASK_W-1:0] upd_mask,
    output wire [    `DFC_UPD_DATA_W-1:0] upd_data,
    input  wire                           upd_ready,
    input  wire                           upd_rsp_valid,
    // Only the exact, counter and meter responses are read, and they fill the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [         `DFC_TGT_W-1:0] vq_target,
    output wire [                    1:0] vq_stage,
    output wire [    `DFC_UPD_ADDR_W-1:0] vq_addr,
    input  wire [2*`DFC_WC_SEG_RULES-1:0] vq_vis,
    output wire                           ev_cmd_done,
    output wire [                    6:0] ev_cmd_err,
    output wire                           ev_commit,
    output wire                           ev_ex_refused
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(LPM_ENTRIES, 4, `DFC_LPM_ENTRIES)) begin : g_bad_lpm_entries
      dfc_bad_size_LPM_ENTRIES_not_power_of_two_from_4_to_32 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(RNG_ENTRIES, 2, `DFC_RNG_ENTRIES)) begin : g_bad_rng_entries
      dfc_bad_size_RNG_ENTRIES_not_power_of_two_from_2_to_16 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(COUNTERS, 2, 4096)) begin : g_bad_counters
      dfc_bad_size_COUNTERS_not_power_of_two_from_2_to_4096 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(METERS, 2, 1024)) begin : g_bad_meters
      dfc_bad_size_METERS_not_power_of_two_from_2_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(RSS_CONTEXTS, 2, 64)) begin : g_bad_rss_contexts
      dfc_bad_size_RSS_CONTEXTS_not_power_of_two_from_2_to_64 u_bad ();
    end
  endgenerate

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam CPL_ENTRY_W = `DFC_CPL_MTR_TIME + `DFC_TIME_W;
  localparam CPL_DEPTH = 4;

  // Bus owners
  localparam [1:0] OWNER_SEQ = 2'd0;
  localparam [1:0] OWNER_EXACT = 2'd1;
  localparam [1:0] OWNER_WRITER = 2'd2;

  // Decoder outputs
  wire                               head_valid;
  wire                               head_burst;
  wire                               head_bank;
  wire                               next_valid;
  wire                               next_burst;
  wire                               next_bank;
  wire                               head_pop;
  wire [      `DFC_CMD_OPCODE_W-1:0] small_opcode;
  wire [              `DFC_ST_W-1:0] small_status;
  wire [         `DFC_CMD_TAG_W-1:0] small_tag;
  wire [       `DFC_CMD_STAGE_W-1:0] small_stage;
  wire [             `DFC_CMD_W-1:0] small_beat0;
  wire [           3*`DFC_CMD_W-1:0] small_ext;
  wire [       2*`DFC_CMD_TAG_W-1:0] bank_tag;
  wire [            2*`DFC_ST_W-1:0] bank_status;
  wire [     2*`DFC_CMD_STAGE_W-1:0] bank_stage;
  wire [2*`DFC_CMD_WC_SEGMENT_W-1:0] bank_segment;
  wire [            2*SEG_RULES-1:0] bank_rules;
  wire                               store_value_en;
  wire                               store_action_en;
  wire                               store_bank;
  wire [                        5:0] store_pos;
  wire [             `DFC_CMD_W-1:0] store_data;

  // Writer and buffer
  wire                               writer_start;
  wire                               writer_bank;
  wire [                        1:0] writer_stage;
  wire [  `DFC_UPD_WC_SEGMENT_W-1:0] writer_segment;
  wire [              SEG_RULES-1:0] writer_rules;
  wire                               writer_release;
  wire                               writer_idle;
  wire                               writer_finished;
  wire                               writer_vis_set;
  wire                               read_bank;
  wire [      `DFC_UPD_WC_ROW_W-1:0] read_row;
  wire [      `DFC_UPD_WC_ROW_W-1:0] read_group;
  wire [              SEG_RULES-1:0] read_rules;
  wire [        `DFC_UPD_DATA_W-1:0] row_bits;
  wire [           4*`DFC_ACT_W-1:0] group_actions;

  // Exact sequencer
  wire                               exact_insert;
  wire                               exact_delete;
  wire                               exact_move;
  wire [                        1:0] exact_stage;
  wire                               exact_done;
  wire [              `DFC_ST_W-1:0] exact_status;
  wire [                       31:0] exact_info;
  wire [          `DFC_EX_KEY_W-1:0] exact_key;
  wire [             `DFC_ACT_W-1:0] exact_action;

  // Commit and completions
  wire                               commit_pending;
  wire                               cpl_full;
  wire                               cpl_push;
  wire [            CPL_ENTRY_W-1:0] cpl_entry;
  wire                               cpl_empty;
  wire [            CPL_ENTRY_W-1:0] cpl_head;
  wire                               shadow_epoch;

  assign shadow_epoch = !active_epoch;

  // Requests
  wire                       bus_fire;
  wire                       seq_done;
  wire                       exact_done_fire;
  wire                       writer_done;
  wire                       seq_req_valid;
  wire [     `DFC_TGT_W-1:0] seq_req_target;
  wire [                1:0] seq_req_stage;
  wire [  `DFC_UPD_OP_W-1:0] seq_req_op;
  wire [`DFC_UPD_ADDR_W-1:0] seq_req_addr;
  wire [                1:0] seq_req_vis_we;
  wire [                1:0] seq_req_vis_val;
  wire [`DFC_UPD_MASK_W-1:0] seq_req_mask;
  wire [`DFC_UPD_DATA_W-1:0] seq_req_data;
  wire                       exact_req_valid;
  wire [     `DFC_TGT_W-1:0] exact_req_target;
  wire [                1:0] exact_req_stage;
  wire [  `DFC_UPD_OP_W-1:0] exact_req_op;
  wire [`DFC_UPD_ADDR_W-1:0] exact_req_addr;
  wire [                1:0] exact_req_vis_we;
  wire [                1:0] exact_req_vis_val;
  wire [`DFC_UPD_MASK_W-1:0] exact_req_mask;
  wire [`DFC_UPD_DATA_W-1:0] exact_req_data;
  wire                       writer_req_valid;
  wire [     `DFC_TGT_W-1:0] writer_req_target;
  wire [                1:0] writer_req_stage;
  wire [  `DFC_UPD_OP_W-1:0] writer_req_op;
  wire [`DFC_UPD_ADDR_W-1:0] writer_req_addr;
  wire [                1:0] writer_req_vis_we;
  wire [                1:0] writer_req_vis_val;
  wire [`DFC_UPD_MASK_W-1:0] writer_req_mask;
  wire [`DFC_UPD_DATA_W-1:0] writer_req_data;

  // Reset copy of the engine
  wire                       engine_rst;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_reset_copy (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(engine_rst)
  );

  // Ignore the engine during the port reset and its tail. The engine clears a
  // cycle after the port, so a completion it gives in those cycles belongs to
  // a command taken before the reset.
  wire engine_ignored;

  dfc_reset_tail #(
      .TAIL(`DFC_RST_TAIL)
  ) u_tail (
      .clk     (clk),
      .rst     (rst),
      .rst_tail(engine_ignored)
  );

  // Command input slice
  wire                  cmd_tvalid;
  wire                  cmd_tready;
  wire [`DFC_CMD_W-1:0] cmd_tdata;
  wire                  cmd_tlast;
  wire                  decode_tvalid;
  wire                  decode_tready;

  dfc_axis_slice #(
      .WIDTH(`DFC_CMD_W)
  ) u_cmd_slice (
      .clk     (clk),
      .rst     (rst),
      .s_tvalid(s_cmd_tvalid),
      .s_tready(s_cmd_tready),
      .s_tdata (s_cmd_tdata),
      .s_tlast (s_cmd_tlast),
      .m_tvalid(cmd_tvalid),
      .m_tready(cmd_tready),
      .m_tdata (cmd_tdata),
      .m_tlast (cmd_tlast)
  );

  assign decode_tvalid = cmd_tvalid && !engine_ignored;
  assign cmd_tready = decode_tready && !engine_ignored;

  dfc_update_decode #(
      .DIRECTION   (DIRECTION),
      .NUM_STAGES  (NUM_STAGES),
      .WC_RULES    (WC_RULES),
      .LPM_ENTRIES (LPM_ENTRIES),
      .RNG_ENTRIES (RNG_ENTRIES),
      .COUNTERS    (COUNTERS),
      .METERS      (METERS),
      .RSS_CONTEXTS(RSS_CONTEXTS)
  ) u_decode (
      .clk            (clk),
      .rst            (engine_rst),
      .s_cmd_tvalid   (decode_tvalid),
      .s_cmd_tready   (decode_tready),
      .s_cmd_tdata    (cmd_tdata),
      .s_cmd_tlast    (cmd_tlast),
      .head_valid     (head_valid),
      .head_burst     (head_burst),
      .head_bank      (head_bank),
      .next_valid     (next_valid),
      .next_burst     (next_burst),
      .next_bank      (next_bank),
      .head_pop       (head_pop),
      .small_opcode   (small_opcode),
      .small_status   (small_status),
      .small_tag      (small_tag),
      .small_stage    (small_stage),
      .small_beat0    (small_beat0),
      .small_ext      (small_ext),
      .bank_tag       (bank_tag),
      .bank_status    (bank_status),
      .bank_stage     (bank_stage),
      .bank_segment   (bank_segment),
      .bank_rules     (bank_rules),
      .store_value_en (store_value_en),
      .store_action_en(store_action_en),
      .store_bank     (store_bank),
      .store_pos      (store_pos),
      .store_data     (store_data)
  );

  dfc_update_burst_buf u_burst_buf (
      .clk            (clk),
      .store_value_en (store_value_en),
      .store_action_en(store_action_en),
      .store_bank     (store_bank),
      .store_pos      (store_pos),
      .store_data     (store_data),
      .read_bank      (read_bank),
      .read_row       (read_row),
      .read_group     (read_group),
      .read_rules     (read_rules),
      .row_bits       (row_bits),
      .group_actions  (group_actions)
  );

  dfc_update_wc_writer u_wc_writer (
      .clk           (clk),
      .rst           (engine_rst),
      .start         (writer_start),
      .start_bank    (writer_bank),
      .start_stage   (writer_stage),
      .start_segment (writer_segment),
      .start_rules   (writer_rules),
      .release_done  (writer_release),
      .commit_pending(commit_pending),
      .shadow_epoch  (shadow_epoch),
      .idle          (writer_idle),
      .finished      (writer_finished),
      .vis_set       (writer_vis_set),
      .read_bank     (read_bank),
      .read_row      (read_row),
      .read_group    (read_group),
      .read_rules    (read_rules),
      .row_bits      (row_bits),
      .group_actions (group_actions),
      .req_valid     (writer_req_valid),
      .req_target    (writer_req_target),
      .req_stage     (writer_req_stage),
      .req_op        (writer_req_op),
      .req_addr      (writer_req_addr),
      .req_vis_we    (writer_req_vis_we),
      .req_vis_val   (writer_req_vis_val),
      .req_mask      (writer_req_mask),
      .req_data      (writer_req_data),
      .req_done      (writer_done)
  );

  // Key and action of an exact insert or delete
  assign exact_key = {
    small_ext[`DFC_CMD_EX_KEY_HIGH+:`DFC_CMD_EX_KEY_HIGH_W],
    small_beat0[`DFC_CMD_EX_KEY_LOW+:`DFC_CMD_EX_KEY_LOW_W]
  };
  assign exact_action = small_ext[`DFC_CMD_EX_ACTION+:`DFC_CMD_EX_ACTION_W];

  dfc_update_exact #(
      .NUM_STAGES(NUM_STAGES)
  ) u_exact (
      .clk         (clk),
      .rst         (engine_rst),
      .start_insert(exact_insert),
      .start_delete(exact_delete),
      .start_move  (exact_move),
      .start_stage (exact_stage),
      .key         (exact_key),
      .action      (exact_action),
      .shadow_epoch(shadow_epoch),
      .done        (exact_done),
      .status      (exact_status),
      .info        (exact_info),
      .req_valid   (exact_req_valid),
      .req_target  (exact_req_target),
      .req_stage   (exact_req_stage),
      .req_op      (exact_req_op),
      .req_addr    (exact_req_addr),
      .req_vis_we  (exact_req_vis_we),
      .req_vis_val (exact_req_vis_val),
      .req_mask    (exact_req_mask),
      .req_data    (exact_req_data),
      .req_done    (exact_done_fire),
      .rsp_valid   (upd_rsp_valid),
      .rsp_data    (upd_rsp_data[0+:`DFC_EXR_READ_W])
  );

  dfc_update_seq #(
      .L          (L),
      .CPL_ENTRY_W(CPL_ENTRY_W)
  ) u_seq (
      .clk            (clk),
      .rst            (engine_rst),
      .head_valid     (head_valid),
      .head_burst     (head_burst),
      .head_bank      (head_bank),
      .next_valid     (next_valid),
      .next_burst     (next_burst),
      .next_bank      (next_bank),
      .head_pop       (head_pop),
      .small_opcode   (small_opcode),
      .small_status   (small_status),
      .small_tag      (small_tag),
      .small_stage    (small_stage),
      .small_beat0    (small_beat0),
      .small_ext      (small_ext),
      .bank_tag       (bank_tag),
      .bank_status    (bank_status),
      .bank_stage     (bank_stage),
      .bank_segment   (bank_segment),
      .bank_rules     (bank_rules),
      .writer_start   (writer_start),
      .writer_bank    (writer_bank),
      .writer_stage   (writer_stage),
      .writer_segment (writer_segment),
      .writer_rules   (writer_rules),
      .writer_release (writer_release),
      .writer_idle    (writer_idle),
      .writer_finished(writer_finished),
      .writer_vis_set (writer_vis_set),
      .exact_insert   (exact_insert),
      .exact_delete   (exact_delete),
      .exact_move     (exact_move),
      .exact_stage    (exact_stage),
      .exact_done     (exact_done),
      .exact_status   (exact_status),
      .exact_info     (exact_info),
      .bus_fire       (bus_fire),
      .req_valid      (seq_req_valid),
      .req_target     (seq_req_target),
      .req_stage      (seq_req_stage),
      .req_op         (seq_req_op),
      .req_addr       (seq_req_addr),
      .req_vis_we     (seq_req_vis_we),
      .req_vis_val    (seq_req_vis_val),
      .req_mask       (seq_req_mask),
      .req_data       (seq_req_data),
      .req_done       (seq_done),
      .rsp_valid      (upd_rsp_valid),
      .rsp_data       (upd_rsp_data[`DFC_MTR_RSP_W-1:0]),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (vq_vis),
      .commit_valid   (commit_valid),
      .commit_time    (commit_time),
      .commit_switch  (commit_switch),
      .active_epoch   (active_epoch),
      .commit_pending (commit_pending),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .cpl_full       (cpl_full),
      .cpl_push       (cpl_push),
      .cpl_entry      (cpl_entry)
  );

  // Bus request register, loaded from one requester at a time
  reg                        upd_valid_reg;
  reg  [                1:0] owner_reg;
  reg  [     `DFC_TGT_W-1:0] upd_target_reg;
  reg  [                1:0] upd_stage_reg;
  reg  [  `DFC_UPD_OP_W-1:0] upd_op_reg;
  reg  [`DFC_UPD_ADDR_W-1:0] upd_addr_reg;
  reg  [                1:0] upd_vis_we_reg;
  reg  [                1:0] upd_vis_val_reg;
  reg  [`DFC_UPD_MASK_W-1:0] upd_mask_reg;
  reg  [`DFC_UPD_DATA_W-1:0] upd_data_reg;
  wire                       load;

  assign bus_fire = upd_valid_reg && upd_ready;
  assign seq_done = bus_fire && (owner_reg == OWNER_SEQ);
  assign exact_done_fire = bus_fire && (owner_reg == OWNER_EXACT);
  assign writer_done = bus_fire && (owner_reg == OWNER_WRITER);
  assign load = !upd_valid_reg && (seq_req_valid || exact_req_valid || writer_req_valid);

  always @(posedge clk) begin
    if (engine_rst) begin
      upd_valid_reg   <= 1'b0;
      owner_reg       <= OWNER_SEQ;
      upd_target_reg  <= `DFC_TGT_COMPRESS;
      upd_stage_reg   <= 2'd0;
      upd_op_reg      <= {`DFC_UPD_OP_W{1'b0}};
      upd_addr_reg    <= {`DFC_UPD_ADDR_W{1'b0}};
      upd_vis_we_reg  <= 2'b00;
      upd_vis_val_reg <= 2'b00;
      upd_mask_reg    <= {`DFC_UPD_MASK_W{1'b0}};
    end else if (load) begin
      upd_valid_reg <= 1'b1;
      if (seq_req_valid) begin
        owner_reg       <= OWNER_SEQ;
        upd_target_reg  <= seq_req_target;
        upd_stage_reg   <= seq_req_stage;
        upd_op_reg      <= seq_req_op;
        upd_addr_reg    <= seq_req_addr;
        upd_vis_we_reg  <= seq_req_vis_we;
        upd_vis_val_reg <= seq_req_vis_val;
        upd_mask_reg    <= seq_req_mask;
      end else if (exact_req_valid) begin
        owner_reg       <= OWNER_EXACT;
        upd_target_reg  <= exact_req_target;
        upd_stage_reg   <= exact_req_stage;
        upd_op_reg      <= exact_req_op;
        upd_addr_reg    <= exact_req_addr;
        upd_vis_we_reg  <= exact_req_vis_we;
        upd_vis_val_reg <= exact_req_vis_val;
        upd_mask_reg    <= exact_req_mask;
      end else begin
        owner_reg       <= OWNER_WRITER;
        upd_target_reg  <= writer_req_target;
        upd_stage_reg   <= writer_req_stage;
        upd_op_reg      <= writer_req_op;
        upd_addr_reg    <= writer_req_addr;
        upd_vis_we_reg  <= writer_req_vis_we;
        upd_vis_val_reg <= writer_req_vis_val;
        upd_mask_reg    <= writer_req_mask;
      end
    end else if (bus_fire) begin
      upd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      if (seq_req_valid) begin
        upd_data_reg <= seq_req_data;
      end else if (exact_req_valid) begin
        upd_data_reg <= exact_req_data;
      end else begin
        upd_data_reg <= writer_req_data;
      end
    end
  end

  assign upd_valid = upd_valid_reg;
  assign upd_target = upd_target_reg;
  assign upd_stage = upd_stage_reg;
  assign upd_op = upd_op_reg;
  assign upd_addr = upd_addr_reg;
  assign upd_vis_we = upd_vis_we_reg;
  assign upd_vis_val = upd_vis_val_reg;
  assign upd_mask = upd_mask_reg;
  assign upd_data = upd_data_reg;

  // Completions
  wire cpl_taken;

  assign cpl_taken = cpl_push && !engine_ignored;

  dfc_fifo #(
      .DEPTH(CPL_DEPTH),
      .WIDTH(CPL_ENTRY_W)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (cpl_taken),
      .push_data(cpl_entry),
      .full     (cpl_full),
      .pop      (m_cpl_tvalid && m_cpl_tready),
      .empty    (cpl_empty),
      .head_data(cpl_head)
  );

  assign m_cpl_tvalid = !rst && !cpl_empty;
  assign m_cpl_tdata  = {{(`DFC_CPL_W - CPL_ENTRY_W) {1'b0}}, cpl_head};

  // Statistic pulses
  reg                          ev_cmd_done_reg;
  reg  [                  6:0] ev_cmd_err_reg;
  reg                          ev_commit_reg;
  reg                          ev_ex_refused_reg;
  wire [        `DFC_ST_W-1:0] cpl_status;
  wire [`DFC_CMD_OPCODE_W-1:0] cpl_opcode;

  assign cpl_status = cpl_entry[`DFC_CPL_STATUS+:`DFC_ST_W];
  assign cpl_opcode = cpl_entry[`DFC_CPL_OPCODE+:`DFC_CMD_OPCODE_W];

  always @(posedge clk) begin
    if (engine_rst) begin
      ev_cmd_done_reg   <= 1'b0;
      ev_cmd_err_reg    <= 7'd0;
      ev_commit_reg     <= 1'b0;
      ev_ex_refused_reg <= 1'b0;
    end else begin
      ev_cmd_done_reg <= cpl_taken;
      ev_cmd_err_reg    <= {7{cpl_taken}} & (7'd1 << (cpl_status[2:0] - 3'd1)) &
          {7{cpl_status != `DFC_ST_OK}};
      ev_commit_reg <= cpl_taken && (cpl_opcode == `DFC_OP_COMMIT) && (cpl_status == `DFC_ST_OK);
      ev_ex_refused_reg <= cpl_taken && (cpl_status == `DFC_ST_STASH_FULL);
    end
  end

  assign ev_cmd_done = ev_cmd_done_reg;
  assign ev_cmd_err = ev_cmd_err_reg;
  assign ev_commit = ev_commit_reg;
  assign ev_ex_refused = ev_ex_refused_reg;

endmodule
