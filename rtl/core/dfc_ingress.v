// Ingress and slot issue

`include "dfc_defs.vh"

module dfc_ingress (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   por,
    input  wire [`DFC_TIME_W-1:0] time_ns,
    input  wire                   s_port0_tvalid,
    input  wire [ `DFC_TAP_W-1:0] s_port0_tdata,
    input  wire [`DFC_KEEP_W-1:0] s_port0_tkeep,
    input  wire                   s_port0_tlast,
    input  wire                   s_port0_tuser,
    input  wire                   s_port1_tvalid,
    input  wire [ `DFC_TAP_W-1:0] s_port1_tdata,
    input  wire [`DFC_KEEP_W-1:0] s_port1_tkeep,
    input  wire                   s_port1_tlast,
    input  wire                   s_port1_tuser,
    input  wire                   commit_valid,
    input  wire [`DFC_TIME_W-1:0] commit_time,
    output wire                   commit_switch,
    output wire                   active_epoch,
    output wire                   hdr_valid,
    output wire                   hdr_upd,
    output wire [ `DFC_WIN_W-1:0] hdr_data,
    output wire [`DFC_META_W-1:0] hdr_meta,
    output wire [            1:0] ev_started,
    output wire [            1:0] ev_accepted,
    output wire [            1:0] ev_overflow,
    output wire [            1:0] ev_frame_err,
    output wire [            1:0] end_valid,
    output wire [ `DFC_LEN_W-1:0] end_len0,
    output wire [ `DFC_LEN_W-1:0] end_len1
);

  // Capture outputs
  wire [                1:0] frame_start;
  wire [                1:0] cap_done;
  wire [     `DFC_WIN_W-1:0] cap_data          [0:1];
  wire [    `DFC_META_W-1:0] cap_meta          [0:1];
  wire [                1:0] cap_busy;
  wire [    `DFC_TIME_W-1:0] cap_busy_ts       [0:1];
  wire [                1:0] cap_end;
  wire [     `DFC_LEN_W-1:0] cap_end_len       [0:1];

  // Queue outputs
  wire [                1:0] queue_refused;
  wire [                1:0] queue_empty;
  wire [     `DFC_WIN_W-1:0] queue_data        [0:1];
  wire [    `DFC_META_W-1:0] queue_meta        [0:1];
  wire [                1:0] queue_head_before;
  wire [                1:0] queue_any_before;

  // Slot schedule
  reg  [`DFC_SLOT_POS_W-1:0] slot_pos_reg;
  wire                       slot_upd;
  wire                       slot_port;
  wire [                1:0] issue;
  wire                       issue_any;

  // Commit and epoch
  wire                       rst_tail;
  wire                       commit_take;
  reg                        active_reg;
  reg                        armed_reg;
  reg  [    `DFC_TIME_W-1:0] commit_time_reg;
  reg                        commit_switch_reg;
  wire                       time_reached;
  wire                       old_pending;
  wire                       flip;
  wire                       issue_epoch;

  // Issue register
  reg                        hdr_valid_reg;
  reg                        hdr_upd_reg;
  reg  [     `DFC_WIN_W-1:0] hdr_data_reg;
  reg  [    `DFC_META_W-1:0] hdr_meta_reg;
  wire [     `DFC_WIN_W-1:0] issue_data;
  reg  [    `DFC_META_W-1:0] issue_meta;

  // Statistic pulses
  reg  [                1:0] ev_started_reg;
  reg  [                1:0] ev_accepted_reg;
  reg  [                1:0] ev_overflow_reg;
  reg  [                1:0] ev_frame_err_reg;

  // Frame end reports
  reg  [                1:0] end_valid_reg;
  reg  [     `DFC_LEN_W-1:0] end_len_reg       [0:1];

  // Port 0 capture and queue
  dfc_tap_capture #(
      .PORT(0)
  ) u_capture0 (
      .clk        (clk),
      .rst        (rst),
      .por        (por),
      .time_ns    (time_ns),
      .s_tvalid   (s_port0_tvalid),
      .s_tdata    (s_port0_tdata),
      .s_tkeep    (s_port0_tkeep),
      .s_tlast    (s_port0_tlast),
      .s_tuser    (s_port0_tuser),
      .hdr_refused(queue_refused[0]),
      .frame_start(frame_start[0]),
      .hdr_done   (cap_done[0]),
      .hdr_data   (cap_data[0]),
      .hdr_meta   (cap_meta[0]),
      .busy       (cap_busy[0]),
      .busy_ts    (cap_busy_ts[0]),
      .frame_end  (cap_end[0]),
      .frame_len  (cap_end_len[0])
  );

  dfc_hdr_queue u_queue0 (
      .clk        (clk),
      .rst        (rst),
      .push       (cap_done[0]),
      .push_data  (cap_data[0]),
      .push_meta  (cap_meta[0]),
      .pop        (issue[0]),
      .commit_time(commit_time_reg),
      .refused    (queue_refused[0]),
      .empty      (queue_empty[0]),
      .head_data  (queue_data[0]),
      .head_meta  (queue_meta[0]),
      .head_before(queue_head_before[0]),
      .any_before (queue_any_before[0])
  );

  // Port 1 capture and queue
  dfc_tap_capture #(
      .PORT(1)
  ) u_capture1 (
      .clk        (clk),
      .rst        (rst),
      .por        (por),
      .time_ns    (time_ns),
      .s_tvalid   (s_port1_tvalid),
      .s_tdata    (s_port1_tdata),
      .s_tkeep    (s_port1_tkeep),
      .s_tlast    (s_port1_tlast),
      .s_tuser    (s_port1_tuser),
      .hdr_refused(queue_refused[1]),
      .frame_start(frame_start[1]),
      .hdr_done   (cap_done[1]),
      .hdr_data   (cap_data[1]),
      .hdr_meta   (cap_meta[1]),
      .busy       (cap_busy[1]),
      .busy_ts    (cap_busy_ts[1]),
      .frame_end  (cap_end[1]),
      .frame_len  (cap_end_len[1])
  );

  dfc_hdr_queue u_queue1 (
      .clk        (clk),
      .rst        (rst),
      .push       (cap_done[1]),
      .push_data  (cap_data[1]),
      .push_meta  (cap_meta[1]),
      .pop        (issue[1]),
      .commit_time(commit_time_reg),
      .refused    (queue_refused[1]),
      .empty      (queue_empty[1]),
      .head_data  (queue_data[1]),
      .head_meta  (queue_meta[1]),
      .head_before(queue_head_before[1]),
      .any_before (queue_any_before[1])
  );

  // Advance the slot position
  always @(posedge clk) begin
    if (rst) begin
      slot_pos_reg <= {`DFC_SLOT_POS_W{1'b0}};
    end else begin
      slot_pos_reg <= slot_pos_reg + 1'b1;
    end
  end

  assign slot_upd = (slot_pos_reg == `DFC_SLOT_UPD_A) || (slot_pos_reg == `DFC_SLOT_UPD_B);
  assign slot_port = `DFC_SLOT_PORT(slot_pos_reg);

  // Pick the owner's oldest header
  assign issue[0] = !rst && !slot_upd && !slot_port && !queue_empty[0];
  assign issue[1] = !rst && !slot_upd && slot_port && !queue_empty[1];
  assign issue_any = |issue;

  // Epoch of the issued header
  assign issue_epoch = (armed_reg && !queue_head_before[slot_port]) ? !active_reg : active_reg;

  assign issue_data = queue_data[slot_port];

  always @(*) begin
    issue_meta = queue_meta[slot_port];
    issue_meta[`DFC_META_EPOCH] = issue_epoch;
  end

  // Ignore the engine until its own reset copy has cleared it
  dfc_reset_tail #(
      .TAIL(`DFC_RST_TAIL)
  ) u_tail (
      .clk     (clk),
      .rst     (rst),
      .rst_tail(rst_tail)
  );

  assign commit_take = commit_valid && !rst_tail;

  // Switch once no older header is left
  assign time_reached = (time_ns >= commit_time_reg);
  assign old_pending = (|queue_any_before) ||
      (cap_busy[0] && (cap_busy_ts[0] < commit_time_reg)) ||
      (cap_busy[1] && (cap_busy_ts[1] < commit_time_reg));
  assign flip = !rst && armed_reg && time_reached && !old_pending;

  always @(posedge clk) begin
    if (rst) begin
      active_reg        <= 1'b0;
      armed_reg         <= 1'b0;
      commit_time_reg   <= {`DFC_TIME_W{1'b0}};
      commit_switch_reg <= 1'b0;
    end else begin
      commit_switch_reg <= flip;
      if (flip) begin
        active_reg <= !active_reg;
      end
      if (commit_take) begin
        armed_reg       <= 1'b1;
        commit_time_reg <= commit_time;
      end else if (flip) begin
        armed_reg <= 1'b0;
      end
    end
  end

  // Issue register
  always @(posedge clk) begin
    if (rst) begin
      hdr_valid_reg <= 1'b0;
      hdr_upd_reg   <= 1'b0;
    end else begin
      hdr_valid_reg <= issue_any;
      hdr_upd_reg   <= slot_upd;
    end
  end

  always @(posedge clk) begin
    if (issue_any) begin
      hdr_data_reg <= issue_data;
      hdr_meta_reg <= issue_meta;
    end
  end

  // Statistic pulses
  always @(posedge clk) begin
    if (rst) begin
      ev_started_reg   <= 2'b00;
      ev_accepted_reg  <= 2'b00;
      ev_overflow_reg  <= 2'b00;
      ev_frame_err_reg <= 2'b00;
    end else begin
      ev_started_reg   <= frame_start;
      ev_accepted_reg  <= issue;
      ev_overflow_reg  <= queue_refused;
      ev_frame_err_reg <= issue & {2{issue_meta[`DFC_META_FRAME_ERR]}};
    end
  end

  // Report the end of each frame that owes one
  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 2'b00;
    end else begin
      end_valid_reg <= cap_end;
    end
  end

  always @(posedge clk) begin
    if (cap_end[0]) begin
      end_len_reg[0] <= cap_end_len[0];
    end
    if (cap_end[1]) begin
      end_len_reg[1] <= cap_end_len[1];
    end
  end

  assign commit_switch = commit_switch_reg;
  assign active_epoch  = active_reg;
  assign hdr_valid     = hdr_valid_reg;
  assign hdr_upd       = hdr_upd_reg;
  assign hdr_data      = hdr_data_reg;
  assign hdr_meta      = hdr_meta_reg;
  assign ev_started    = ev_started_reg;
  assign ev_accepted   = ev_accepted_reg;
  assign ev_overflow   = ev_overflow_reg;
  assign ev_frame_err  = ev_frame_err_reg;
  assign end_valid     = end_valid_reg;
  assign end_len0      = end_len_reg[0];
  assign end_len1      = end_len_reg[1];

endmodule
