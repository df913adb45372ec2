// Update engine checker

`include "dfc_defs.vh"

module dfc_update_checker #(
    parameter int CPL_DEPTH   = 4,
    parameter int CPL_ENTRY_W = `DFC_CPL_W,
    parameter int RESET_DEPTH = `DFC_RST_UNIT_DEPTH,
    parameter int METERS      = 1024,
    // Registers from the port to the engine: the command slice's output beat
    parameter int CMD_OFFSET  = 1
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       engine_rst,
    input logic                       engine_ignored,
    input logic                       engine_push,
    input logic                       s_cmd_tvalid,
    input logic                       s_cmd_tready,
    input logic [     `DFC_CMD_W-1:0] s_cmd_tdata,
    input logic                       s_cmd_tlast,
    input logic                       m_cpl_tvalid,
    input logic                       m_cpl_tready,
    input logic [     `DFC_CPL_W-1:0] m_cpl_tdata,
    input logic                       commit_valid,
    input logic                       view_copy,
    input logic                       upd_valid,
    input logic                       upd_ready,
    input logic [     `DFC_TGT_W-1:0] upd_target,
    input logic [                1:0] upd_stage,
    input logic [  `DFC_UPD_OP_W-1:0] upd_op,
    input logic [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic [                1:0] upd_vis_we,
    input logic [                1:0] upd_vis_val,
    input logic [`DFC_UPD_MASK_W-1:0] upd_mask,
    input logic [`DFC_UPD_DATA_W-1:0] upd_data,
    input logic                       cpl_push,
    input logic                       cpl_full,
    input logic                       cpl_pop,
    input logic                       cpl_empty,
    input logic [    CPL_ENTRY_W-1:0] cpl_entry,
    input logic [    CPL_ENTRY_W-1:0] cpl_head,
    input logic [$clog2(CPL_DEPTH):0] cpl_count,
    input logic                       writer_start,
    input logic                       writer_idle
);

  int failures = 0;

  // Reset copy no deeper than the command offset
  if (RESET_DEPTH > CMD_OFFSET) begin : g_depth_check
    $error(
        "engine reset copy of depth %0d is deeper than its command offset %0d",
        RESET_DEPTH,
        CMD_OFFSET
    );
  end

  // Check the engine only once its reset copy has been high, because the copy
  // starts from any state
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (engine_rst) reset_seen <= 1'b1;
  end

  // Reset copy follows the port reset
  int unsigned cycles_seen = 0;

  always @(posedge clk) begin
    if (cycles_seen <= RESET_DEPTH) cycles_seen <= cycles_seen + 1;
  end

  a_reset_copy :
  assert property (@(posedge clk) cycles_seen > RESET_DEPTH |-> engine_rst == $past(
      rst, RESET_DEPTH
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("engine reset copy differs from the port reset %0d cycles before", RESET_DEPTH);
  end

  // A completion that the front end ignores belongs to a command taken before the reset
  logic taken_since_reset;

  always @(posedge clk) begin
    if (rst) taken_since_reset <= 1'b0;
    else if (s_cmd_tvalid && s_cmd_tready) taken_since_reset <= 1'b1;
  end

  a_ignored_stale :
  assert property (@(posedge clk) engine_push && engine_ignored && !rst |-> !taken_since_reset)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion of a command taken after the reset ignored");
  end

  // Quiet ports in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_cmd_tready && !m_cpl_tvalid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("s_cmd ready or m_cpl valid during reset");
  end

  // Stream handshakes
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      s_cmd_tdata
  ) && $stable(
      s_cmd_tlast
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("s_cmd beat changed before it was taken");
  end

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("m_cpl beat changed before it was taken");
  end

  // Only a meter read fills data above bit 191
  logic [7:0] cpl_opcode;

  assign cpl_opcode = m_cpl_tdata[`DFC_CPL_OPCODE+:8];

  a_cpl_zero :
  assert property (@(posedge clk) disable iff (rst)
      m_cpl_tvalid |-> (m_cpl_tdata[`DFC_CPL_W-1:CPL_ENTRY_W] == '0) &&
      ((cpl_opcode == `DFC_OP_MTR_READ) || (m_cpl_tdata[CPL_ENTRY_W-1:192] == '0)))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion of opcode %h has data bits set above its layout", cpl_opcode);
  end

  // Update request held until taken
  a_upd_hold :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen)
      upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_target
  ) && $stable(
      upd_stage
  ) && $stable(
      upd_op
  ) && $stable(
      upd_addr
  ) && $stable(
      upd_vis_we
  ) && $stable(
      upd_vis_val
  ) && $stable(
      upd_mask
  ) && $stable(
      upd_data
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("update request changed before upd_ready");
  end

  // Burst writer started only when idle, since a busy writer ignores the start
  a_writer_start_idle :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen)
      writer_start |-> writer_idle)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("burst writer started while busy");
  end

  // Read ops carry no visibility write and no data they do not use
  localparam int CNT_CLEAR_BIT = 0;

  logic                       read_op;
  logic [`DFC_UPD_DATA_W-1:0] read_data_used;

  always_comb begin
    read_op = 1'b0;
    read_data_used = '0;
    if (upd_target == `DFC_TGT_EXACT) begin
      read_op = (upd_op == `DFC_UOP_EX_SEARCH) || (upd_op == `DFC_UOP_EX_READ) ||
          (upd_op == `DFC_UOP_EX_STASH_RD);
      if (upd_op == `DFC_UOP_EX_SEARCH) read_data_used[`DFC_EX_KEY_W-1:0] = '1;
    end else if (upd_target == `DFC_TGT_CNTMTR) begin
      read_op = (upd_op == `DFC_UOP_CNT_READ) || (upd_op == `DFC_UOP_MTR_READ);
      if (upd_op == `DFC_UOP_CNT_READ) read_data_used[CNT_CLEAR_BIT] = 1'b1;
    end
  end

  a_read_no_vis :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen)
      upd_valid && read_op |-> upd_vis_we == 2'b00 && upd_vis_val == 2'b00)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("read op %0d of target %0d carries visibility fields", upd_op, upd_target);
  end

  a_read_no_data :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen)
      upd_valid && read_op |-> upd_mask == '0 && (upd_data & ~read_data_used) == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("read op %0d of target %0d carries a mask or data it does not use", upd_op, upd_target);
  end

  // Commands in arrival order, with a flag for a meter index past the last meter
  logic [24:0] order_q      [$];
  logic [24:0] pending_head;
  logic [24:0] beat_head;
  logic [ 7:0] beat_opcode;
  logic        cmd_start;
  logic        cpl_fire;
  logic        order_ok;
  logic        head_valid;
  logic [24:0] head_entry;

  assign cpl_fire = m_cpl_tvalid && m_cpl_tready;
  assign beat_opcode = s_cmd_tdata[`DFC_CMD_OPCODE+:8];
  assign beat_head = {
    ((beat_opcode == `DFC_OP_MTR_CONFIG) || (beat_opcode == `DFC_OP_MTR_READ)) &&
        (int'(s_cmd_tdata[`DFC_CMD_MTR_METER+:16]) >= METERS),
    s_cmd_tdata[`DFC_CMD_TAG+:16],
    beat_opcode
  };
  assign order_ok = head_valid && (m_cpl_tdata[`DFC_CPL_OPCODE+:8] == head_entry[7:0]) &&
      (m_cpl_tdata[`DFC_CPL_TAG+:16] == head_entry[23:8]);

  always @(posedge clk) begin
    if (rst) begin
      order_q.delete();
      cmd_start <= 1'b1;
    end else begin
      if (s_cmd_tvalid && s_cmd_tready) begin
        if (cmd_start) begin
          pending_head = beat_head;
        end
        if (s_cmd_tlast) begin
          order_q.push_back(cmd_start ? beat_head : pending_head);
        end
        cmd_start <= s_cmd_tlast;
      end
      if (cpl_fire && (order_q.size() != 0)) begin
        void'(order_q.pop_front());
      end
    end
    head_valid = (order_q.size() != 0);
    head_entry = head_valid ? order_q[0] : '0;
  end

  a_cpl_order :
  assert property (@(posedge clk) disable iff (rst) cpl_fire |-> order_ok)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion out of order or without a command");
  end

  // A meter command beyond the last meter is refused
  a_meter_index :
  assert property (@(posedge clk) disable iff (rst)
      cpl_fire && head_valid && head_entry[24] |->
      (m_cpl_tdata[`DFC_CPL_STATUS+:8] != `DFC_ST_OK))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("meter command with an index of %0d or more completed OK", METERS);
  end

  // Nothing but burst rows and actions between a commit's arm and its view copy
  logic commit_window;
  logic upd_fire;
  logic burst_op;

  assign upd_fire = upd_valid && upd_ready;
  assign burst_op = ((upd_target == `DFC_TGT_WCAM) && (upd_op == `DFC_UOP_WC_ROW) &&
                     (upd_vis_we == 2'b00)) ||
      ((upd_target == `DFC_TGT_RESOLVE) && (upd_op == `DFC_UOP_ACT_WRITE));

  always @(posedge clk) begin
    if (engine_rst) begin
      commit_window <= 1'b0;
    end else if (view_copy) begin
      commit_window <= 1'b0;
    end else if (commit_valid) begin
      commit_window <= 1'b1;
    end
  end

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen) commit_window && upd_fire |-> burst_op)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("update op other than a burst row or action while a commit is pending");
  end

  a_commit_single :
  assert property (@(posedge clk) disable iff (engine_rst || !reset_seen) commit_window |-> !commit_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("second commit armed before the view copy");
  end

  // Completion FIFO never overflows
  a_cpl_fifo_room :
  assert property (@(posedge clk) disable iff (rst) cpl_push |-> !cpl_full)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion pushed into a full FIFO");
  end

  // Completion FIFO against a reference queue
  logic [CPL_ENTRY_W-1:0] cpl_model_q     [$];
  logic [CPL_ENTRY_W-1:0] cpl_model_head;
  int                     cpl_model_count;

  always @(posedge clk) begin
    if (rst) begin
      cpl_model_q.delete();
    end else begin
      if (cpl_pop && (cpl_model_q.size() != 0)) begin
        void'(cpl_model_q.pop_front());
      end
      if (cpl_push && !cpl_full) begin
        cpl_model_q.push_back(cpl_entry);
      end
    end
    cpl_model_count = cpl_model_q.size();
    cpl_model_head  = (cpl_model_count != 0) ? cpl_model_q[0] : '0;
  end

  a_cpl_fifo_order :
  assert property (@(posedge clk) disable iff (rst)
      !cpl_pop || ((cpl_model_count != 0) && (cpl_head == cpl_model_head)))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion FIFO head differs from the oldest completion pushed");
  end

  a_cpl_fifo_flags :
  assert property (@(posedge clk) disable iff (rst)
      (cpl_full == (cpl_model_count == CPL_DEPTH)) && (cpl_empty == (cpl_model_count == 0)))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion FIFO flags wrong with %0d stored", cpl_model_count);
  end

  a_cpl_fifo_depth :
  assert property (@(posedge clk) disable iff (rst) cpl_count <= CPL_DEPTH)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion FIFO holds %0d entries", cpl_count);
  end

  a_cpl_fifo_count :
  assert property (@(posedge clk) disable iff (rst) cpl_count == cpl_model_count)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("completion FIFO count %0d, expected %0d", cpl_count, cpl_model_count);
  end

endmodule

bind dfc_update dfc_update_checker #(
    .CPL_DEPTH  (CPL_DEPTH),
    .CPL_ENTRY_W(CPL_ENTRY_W),
    .METERS     (METERS)
) u_update_checker (
    .clk           (clk),
    .rst           (rst),
    .engine_rst    (engine_rst),
    .engine_ignored(engine_ignored),
    .engine_push   (cpl_push),
    .s_cmd_tvalid  (s_cmd_tvalid),
    .s_cmd_tready  (s_cmd_tready),
    .s_cmd_tdata   (s_cmd_tdata),
    .s_cmd_tlast   (s_cmd_tlast),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .m_cpl_tready  (m_cpl_tready),
    .m_cpl_tdata   (m_cpl_tdata),
    .commit_valid  (commit_valid),
    .view_copy     (view_copy),
    .upd_valid     (upd_valid),
    .upd_ready     (upd_ready),
    .upd_target    (upd_target),
    .upd_stage     (upd_stage),
    .upd_op        (upd_op),
    .upd_addr      (upd_addr),
    .upd_vis_we    (upd_vis_we),
    .upd_vis_val   (upd_vis_val),
    .upd_mask      (upd_mask),
    .upd_data      (upd_data),
    .cpl_push      (u_cpl_fifo.push),
    .cpl_full      (u_cpl_fifo.full),
    .cpl_pop       (u_cpl_fifo.pop),
    .cpl_empty     (u_cpl_fifo.empty),
    .cpl_entry     (u_cpl_fifo.push_data),
    .cpl_head      (u_cpl_fifo.head_data),
    .cpl_count     (u_cpl_fifo.count_reg),
    .writer_start  (writer_start),
    .writer_idle   (writer_idle)
);
