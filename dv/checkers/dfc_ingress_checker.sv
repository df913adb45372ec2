// Ingress checker

`include "dfc_defs.vh"

module dfc_ingress_checker #(
    parameter int COUNT_W = $clog2(`DFC_HDR_QDEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst,
    input logic [    `DFC_TIME_W-1:0] time_ns,
    input logic                       commit_valid,
    input logic [    `DFC_TIME_W-1:0] commit_time,
    input logic                       commit_switch,
    input logic                       active_epoch,
    input logic                       armed,
    input logic                       hdr_valid,
    input logic                       hdr_upd,
    input logic [     `DFC_WIN_W-1:0] hdr_data,
    input logic [    `DFC_META_W-1:0] hdr_meta,
    input logic [                1:0] ev_started,
    input logic [                1:0] ev_accepted,
    input logic [                1:0] ev_overflow,
    input logic [                1:0] ev_frame_err,
    input logic [                1:0] frame_start,
    input logic [                1:0] cap_done,
    input logic [     `DFC_WIN_W-1:0] cap_data0,
    input logic [     `DFC_WIN_W-1:0] cap_data1,
    input logic [    `DFC_META_W-1:0] cap_meta0,
    input logic [    `DFC_META_W-1:0] cap_meta1,
    input logic [                1:0] cap_busy,
    input logic [    `DFC_TIME_W-1:0] cap_busy_ts0,
    input logic [    `DFC_TIME_W-1:0] cap_busy_ts1,
    input logic [                1:0] queue_refused,
    input logic [                1:0] queue_empty,
    input logic [                1:0] issue,
    input logic [     `DFC_WIN_W-1:0] queue_data0,
    input logic [     `DFC_WIN_W-1:0] queue_data1,
    input logic [    `DFC_META_W-1:0] queue_meta0,
    input logic [    `DFC_META_W-1:0] queue_meta1,
    input logic [        COUNT_W-1:0] queue_count0,
    input logic [        COUNT_W-1:0] queue_count1,
    input logic [`DFC_SLOT_POS_W-1:0] slot_pos,
    input logic                       slot_upd,
    input logic                       slot_port,
    input logic                       por,
    input logic                       s_port0_tvalid,
    input logic [    `DFC_KEEP_W-1:0] s_port0_tkeep,
    input logic                       s_port0_tlast,
    input logic                       s_port0_tuser,
    input logic                       s_port1_tvalid,
    input logic [    `DFC_KEEP_W-1:0] s_port1_tkeep,
    input logic                       s_port1_tlast,
    input logic                       s_port1_tuser,
    input logic [                1:0] end_valid,
    input logic [     `DFC_LEN_W-1:0] end_len0,
    input logic [     `DFC_LEN_W-1:0] end_len1
);

  localparam int DEPTH = `DFC_HDR_QDEPTH;
  localparam int PACE = 3;
  localparam int WAIT_MAX = PACE * DEPTH;
  localparam int SHARE = (`DFC_SLOT_FRAME - 2) / 2;
  localparam logic [`DFC_SLOT_POS_W-1:0] FRAME_END = `DFC_SLOT_FRAME - 1;

  typedef struct {
    logic [`DFC_WIN_W-1:0]  data;
    logic [`DFC_META_W-1:0] meta;
  } header_t;

  header_t                               waiting         [2] [$];
  logic            [`DFC_SLOT_POS_W-1:0] slot_model;
  logic                                  slot_upd_model;
  logic                                  slot_port_model;
  logic                                  armed_model;
  logic            [    `DFC_TIME_W-1:0] time_model;
  logic                                  expect_valid;
  logic                                  switch_expected;
  logic                                  expect_epoch;
  header_t                               expect_header;

  // Reference queue state seen by the concurrent checks
  longint unsigned                       cycle_count = 0;
  longint unsigned                       entered         [2] [$];
  int                                    held_model      [2];
  int                                    wait_model      [2];
  logic            [     `DFC_WIN_W-1:0] head_data_model [2];
  logic            [    `DFC_META_W-1:0] head_meta_model [2];
  logic            [                1:0] head_match;
  logic            [                1:0] refuse_model;
  logic            [                1:0] lookup;
  int                                    share_count     [2];
  int                                    since_count     [2];
  logic                                  owner_prev;

  // Reset and the cycles after it in which the engine is ignored
  logic            [  `DFC_RST_TAIL-1:0] tail_model;
  logic                                  tail;

  always @(posedge clk) begin
    tail_model <= {tail_model[`DFC_RST_TAIL-2:0], rst};
  end

  assign tail = rst || (|tail_model);

  // Slot schedule from its own counter
  always @(posedge clk) begin
    if (rst) begin
      slot_model <= '0;
    end else begin
      slot_model <= slot_model + 1'b1;
    end
  end

  assign slot_upd_model  = (slot_model == `DFC_SLOT_UPD_A) || (slot_model == `DFC_SLOT_UPD_B);
  assign slot_port_model = (slot_model < 5'd15) ? slot_model[0] : !slot_model[0];

  // Reference queues, commit state and expected issue
  always @(posedge clk) begin
    logic    [1:0] pushed;
    logic          issued;
    logic          owner;
    logic          old_left;
    header_t       head;

    expect_valid <= 1'b0;
    switch_expected <= 1'b0;
    if (rst) begin
      waiting[0].delete();
      waiting[1].delete();
      entered[0].delete();
      entered[1].delete();
      armed_model <= 1'b0;
    end else begin
      owner  = slot_port_model;
      issued = !slot_upd_model && (waiting[owner].size() > 0);

      // Check the refusal against the waiting count
      for (int port = 0; port < 2; port++) begin
        logic full_next;
        full_next = (waiting[port].size() == DEPTH) && !(issued && owner == port);
        if (cap_done[port] && (queue_refused[port] != full_next)) begin
          dfc_check_pkg::count_failure();
          $error("%m: port %0d refusal %0b, expected %0b with %0d waiting", port,
                 queue_refused[port], full_next, waiting[port].size());
        end
        pushed[port] = cap_done[port] && !full_next;
      end

      // Check the issue against the oldest waiting header
      if (issue != (issued ? (2'b01 << owner) : 2'b00)) begin
        dfc_check_pkg::count_failure();
        $error("%m: issue %b at slot %0d, expected %0b for port %0d", issue, slot_model, issued,
               owner);
      end

      // Check that no older header is left at a switch
      old_left = 1'b0;
      for (int port = 0; port < 2; port++) begin
        for (int i = 0; i < waiting[port].size(); i++) begin
          if (waiting[port][i].meta[`DFC_META_TS+:`DFC_TIME_W] < time_model) old_left = 1'b1;
        end
      end
      if (cap_busy[0] && cap_busy_ts0 < time_model) old_left = 1'b1;
      if (cap_busy[1] && cap_busy_ts1 < time_model) old_left = 1'b1;

      if (issued) begin
        head = waiting[owner].pop_front();
        void'(entered[owner].pop_front());
        expect_valid <= 1'b1;
        expect_header <= head;
        expect_epoch <= (armed_model && head.meta[`DFC_META_TS+:`DFC_TIME_W] >= time_model) ?
            !active_epoch : active_epoch;
      end

      if (pushed[0]) waiting[0].push_back('{data: cap_data0, meta: cap_meta0});
      if (pushed[1]) waiting[1].push_back('{data: cap_data1, meta: cap_meta1});
      if (pushed[0]) entered[0].push_back(cycle_count);
      if (pushed[1]) entered[1].push_back(cycle_count);

      if (commit_valid && !tail) begin
        armed_model <= 1'b1;
        time_model  <= commit_time;
      end else if (armed_model && time_ns >= time_model && !old_left) begin
        armed_model <= 1'b0;
      end

      switch_expected <= armed_model && time_ns >= time_model && !old_left;
    end

    // Publish the queue state for the next cycle
    for (int port = 0; port < 2; port++) begin
      held_model[port] = waiting[port].size();
      wait_model[port] = (held_model[port] != 0) ? int'(cycle_count + 1 - entered[port][0]) : 0;
      head_data_model[port] = (held_model[port] != 0) ? waiting[port][0].data : '0;
      head_meta_model[port] = (held_model[port] != 0) ? waiting[port][0].meta : '0;
    end
    cycle_count++;
  end

  // Issue register contents
  always @(posedge clk) begin
    if (!rst && expect_valid) begin
      logic [`DFC_META_W-1:0] meta_expected;
      meta_expected = expect_header.meta;
      meta_expected[`DFC_META_EPOCH] = expect_epoch;
      if (!hdr_valid) begin
        dfc_check_pkg::count_failure();
        $error("%m: header seq %0d was issued but hdr_valid is low",
               expect_header.meta[`DFC_META_SEQ+:`DFC_SEQ_W]);
      end else if (hdr_meta !== meta_expected || hdr_data !== expect_header.data) begin
        dfc_check_pkg::count_failure();
        $error("%m: issued header differs, meta %h, expected %h", hdr_meta, meta_expected);
      end
    end
    if (!rst && !expect_valid && hdr_valid) begin
      dfc_check_pkg::count_failure();
      $error("%m: hdr_valid without an issue");
    end
    if (!rst && commit_switch != switch_expected) begin
      dfc_check_pkg::count_failure();
      $error("%m: commit_switch %0b, expected %0b", commit_switch, switch_expected);
    end
  end

  // Header queues against the reference queues
  assign head_match[0] = (held_model[0] != 0) && (queue_data0 == head_data_model[0]) &&
      (queue_meta0 == head_meta_model[0]);
  assign head_match[1] = (held_model[1] != 0) && (queue_data1 == head_data_model[1]) &&
      (queue_meta1 == head_meta_model[1]);
  assign refuse_model[0] = cap_done[0] && (held_model[0] == DEPTH) && !issue[0];
  assign refuse_model[1] = cap_done[1] && (held_model[1] == DEPTH) && !issue[1];

  queue_order :
  assert property (@(posedge clk) disable iff (rst) (issue & ~head_match) == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: issued header is not the oldest of its port");
  end

  queue_refused_when_full :
  assert property (@(posedge clk) disable iff (rst) queue_refused == refuse_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: refusal %b, expected %b", queue_refused, refuse_model);
  end

  queue_empty_flag :
  assert property (@(posedge clk) disable iff (rst)
      queue_empty == {held_model[1] == 0, held_model[0] == 0})
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: empty flags %b with %0d and %0d waiting", queue_empty, held_model[0],
           held_model[1]);
  end

  queue_occupancy :
  assert property (@(posedge clk) disable iff (rst) (queue_count0 <= DEPTH) && (queue_count1 <= DEPTH))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: queue holds %0d and %0d headers", queue_count0, queue_count1);
  end

  queue_held :
  assert property (@(posedge clk) disable iff (rst)
      (queue_count0 == held_model[0]) && (queue_count1 == held_model[1]))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: queue counts %0d and %0d, expected %0d and %0d", queue_count0, queue_count1,
           held_model[0], held_model[1]);
  end

  queue_wait_bound :
  assert property (@(posedge clk) disable iff (rst)
      (wait_model[0] <= WAIT_MAX) && (wait_model[1] <= WAIT_MAX))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: oldest headers waited %0d and %0d cycles", wait_model[0], wait_model[1]);
  end

  // Slot schedule against the reference position
  assign lookup[0] = !slot_upd && !slot_port;
  assign lookup[1] = !slot_upd && slot_port;

  always @(posedge clk) begin
    owner_prev <= slot_port_model;
    for (int port = 0; port < 2; port++) begin
      if (rst || (slot_model == FRAME_END)) begin
        share_count[port] <= 0;
      end else if (lookup[port]) begin
        share_count[port] <= share_count[port] + 1;
      end
      if (rst || lookup[port]) begin
        since_count[port] <= 1;
      end else begin
        since_count[port] <= since_count[port] + 1;
      end
    end
  end

  slot_position :
  assert property (@(posedge clk) disable iff (rst) slot_pos == slot_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: slot position %0d, expected %0d", slot_pos, slot_model);
  end

  slot_update_no_issue :
  assert property (@(posedge clk) disable iff (rst) !slot_upd_model || (issue == 2'b00))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: header issued in update slot %0d", slot_model);
  end

  slot_issue_owner :
  assert property (@(posedge clk) disable iff (rst) (issue & ~(2'b01 << slot_port_model)) == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: issue %b at slot %0d owned by port %0d", issue, slot_model, slot_port_model);
  end

  slot_port_share :
  assert property (@(posedge clk) disable iff (rst)
      (slot_model != FRAME_END) ||
      ((share_count[0] + lookup[0] == SHARE) && (share_count[1] + lookup[1] == SHARE)))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: frame gave %0d and %0d lookup slots", share_count[0] + lookup[0],
           share_count[1] + lookup[1]);
  end

  slot_port_gap :
  assert property (@(posedge clk) disable iff (rst)
      ((since_count[0] < PACE) || lookup[0]) && ((since_count[1] < PACE) || lookup[1]))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: %0d and %0d cycles since the last lookup slots", since_count[0], since_count[1]);
  end

  issued_port_owner :
  assert property (@(posedge clk) disable iff (rst)
      !hdr_valid || (hdr_meta[`DFC_META_PORT] == owner_prev))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: header of port %0d issued in a slot of port %0d", hdr_meta[`DFC_META_PORT],
           owner_prev);
  end

  // Markers
  valid_upd_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(hdr_valid && hdr_upd))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: hdr_valid and hdr_upd together");
  end

  upd_on_update_slot :
  assert property (@(posedge clk) disable iff (rst) ##1 hdr_upd == $past(slot_upd_model && !rst))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: hdr_upd off the update slots");
  end

  // Queue handshakes
  pop_needs_header :
  assert property (@(posedge clk) disable iff (rst) issue[0] |-> !queue_empty[0])
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: port 0 issued from an empty queue");
  end

  pop_needs_header1 :
  assert property (@(posedge clk) disable iff (rst) issue[1] |-> !queue_empty[1])
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: port 1 issued from an empty queue");
  end

  one_issue :
  assert property (@(posedge clk) disable iff (rst) !(issue[0] && issue[1]))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: both ports issued in one slot");
  end

  refuse_only_on_push :
  assert property (@(posedge clk) disable iff (rst) (queue_refused & ~cap_done) == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: refusal without a finished header");
  end

  no_capture_in_reset :
  assert property (@(posedge clk) rst |-> (frame_start == 2'b00) && (cap_done == 2'b00) && (issue == 2'b00))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: capture or issue during reset");
  end

  // Statistic pulses follow their events
  started_pulse :
  assert property (@(posedge clk) disable iff (rst) ##1 ev_started == $past(frame_start))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ev_started does not follow the frame starts");
  end

  accepted_pulse :
  assert property (@(posedge clk) disable iff (rst) ev_accepted == (hdr_valid ? (2'b01 << hdr_meta[`DFC_META_PORT]) : 2'b00))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ev_accepted does not match the issue register");
  end

  overflow_pulse :
  assert property (@(posedge clk) disable iff (rst) ##1 ev_overflow == $past(queue_refused))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ev_overflow does not follow the refusals");
  end

  frame_err_pulse :
  assert property (@(posedge clk) disable iff (rst)
      ev_frame_err == (ev_accepted & {2{hdr_meta[`DFC_META_FRAME_ERR]}}))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ev_frame_err does not match the issued header");
  end

  // Outputs idle after a reset cycle
  idle_after_reset :
  assert property (@(posedge clk) $past(
      rst
  ) |-> !hdr_valid && !hdr_upd && !commit_switch && !active_epoch && ev_started == 2'b00 &&
      ev_accepted == 2'b00 && ev_overflow == 2'b00 && ev_frame_err == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: outputs not idle after reset");
  end

  // Frame ends: the kept bytes of every beat, saturated, reported two cycles
  // after the tlast of each frame whose header was queued past the window
  localparam int LEN_MAX = (1 << `DFC_LEN_W) - 1;

  logic [1:0] tap_valid;
  logic [1:0] tap_last;
  logic [`DFC_KEEP_W-1:0] tap_keep[2];
  logic [1:0] in_frame_model;
  int length_model[2];
  logic [1:0] owed_model;
  logic [1:0] end_due_model;
  int end_len_due[2];
  logic [1:0] end_expected;
  int end_len_expected[2];
  logic tracking = 1'b0;

  assign tap_valid = {s_port1_tvalid, s_port0_tvalid};
  assign tap_last = {s_port1_tlast, s_port0_tlast};
  assign tap_keep[0] = s_port0_tkeep;
  assign tap_keep[1] = s_port1_tkeep;

  always @(posedge clk) begin
    if (por) tracking <= 1'b1;
    for (int port = 0; port < 2; port++) begin
      int length;
      length = (in_frame_model[port] ? length_model[port] : 0) + $countones(tap_keep[port]);
      if (length > LEN_MAX) length = LEN_MAX;
      if (tap_valid[port]) length_model[port] <= length;
      if (por) in_frame_model[port] <= 1'b0;
      else if (tap_valid[port]) in_frame_model[port] <= !tap_last[port];

      end_due_model[port] <= !rst && tap_valid[port] && tap_last[port] && owed_model[port];
      end_len_due[port] <= length;
      end_expected[port] <= !rst && end_due_model[port];
      end_len_expected[port] <= end_len_due[port];
      if (rst) begin
        owed_model[port] <= 1'b0;
      end else if (cap_done[port] && !queue_refused[port] &&
                   !(port == 0 ? cap_meta0[`DFC_META_ENDED] : cap_meta1[`DFC_META_ENDED])) begin
        owed_model[port] <= 1'b1;
      end else if (tap_valid[port] && tap_last[port]) begin
        owed_model[port] <= 1'b0;
      end
    end
  end

  end_reported :
  assert property (@(posedge clk) disable iff (rst || !tracking) end_valid == end_expected)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: frame ends %b, expected %b", end_valid, end_expected);
  end

  end_length :
  assert property (@(posedge clk) disable iff (rst)
      (!end_valid[0] || end_len0 == end_len_expected[0]) &&
      (!end_valid[1] || end_len1 == end_len_expected[1]))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: frame end lengths %0d and %0d, expected %0d and %0d", end_len0, end_len1,
           end_len_expected[0], end_len_expected[1]);
  end

  // Capture window: the header is done on the second beat or a first beat
  // with tlast, takes the time input of its first beat, and is flagged when
  // a window beat has tuser or is partly kept without being the last
  logic [1:0] tap_user;
  logic [1:0] beat_bad;
  logic [1:0] start_model;
  logic [1:0] second_model;
  logic [1:0] done_model;
  logic [1:0] capturing_model;
  logic [1:0] err_open;
  logic [`DFC_TIME_W-1:0] ts_open[2];
  logic [1:0] err_expected;
  logic [`DFC_TIME_W-1:0] ts_expected[2];
  logic [1:0] cap_err;
  logic [`DFC_TIME_W-1:0] cap_ts[2];

  assign tap_user  = {s_port1_tuser, s_port0_tuser};
  assign cap_err   = {cap_meta1[`DFC_META_FRAME_ERR], cap_meta0[`DFC_META_FRAME_ERR]};
  assign cap_ts[0] = cap_meta0[`DFC_META_TS+:`DFC_TIME_W];
  assign cap_ts[1] = cap_meta1[`DFC_META_TS+:`DFC_TIME_W];

  for (genvar port = 0; port < 2; port++) begin : g_window
    assign beat_bad[port] = tap_user[port] || (!tap_last[port] && !(&tap_keep[port]));
    assign start_model[port] = tap_valid[port] && !in_frame_model[port] && !rst;
    assign second_model[port] = tap_valid[port] && in_frame_model[port] && capturing_model[port] &&
        !rst;
    assign done_model[port] = (start_model[port] && tap_last[port]) || second_model[port];
    assign err_expected[port] = start_model[port] ? beat_bad[port] : (err_open[port] || beat_bad[port]);
    assign ts_expected[port] = start_model[port] ? time_ns : ts_open[port];

    always @(posedge clk) begin
      if (rst) begin
        capturing_model[port] <= 1'b0;
      end else if (start_model[port]) begin
        capturing_model[port] <= !tap_last[port];
      end else if (second_model[port]) begin
        capturing_model[port] <= 1'b0;
      end
      if (start_model[port]) begin
        err_open[port] <= beat_bad[port];
        ts_open[port]  <= time_ns;
      end
    end

    window_done :
    assert property (@(posedge clk) disable iff (rst || !tracking)
        cap_done[port] == done_model[port])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: port %0d header done %b, expected %b", port, cap_done[port], done_model[port]);
    end

    window_error :
    assert property (@(posedge clk) disable iff (rst || !tracking)
        done_model[port] |-> cap_err[port] == err_expected[port])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: port %0d header error flag %b, expected %b", port, cap_err[port],
             err_expected[port]);
    end

    window_timestamp :
    assert property (@(posedge clk) disable iff (rst || !tracking)
        done_model[port] |-> cap_ts[port] == ts_expected[port])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: port %0d timestamp %0d, expected %0d", port, cap_ts[port], ts_expected[port]);
    end
  end

  // Commit handshake
  commit_not_rearmed :
  assert property (@(posedge clk) disable iff (rst) commit_valid && !tail |-> !armed_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: commit armed twice");
  end

  epoch_changes_on_switch :
  assert property (@(posedge clk) disable iff (rst) ##1 (active_epoch != $past(
      active_epoch
  )) |-> commit_switch)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: active epoch changed without commit_switch");
  end

  switch_when_armed :
  assert property (@(posedge clk) disable iff (rst) commit_switch |-> $past(
      armed_model
  ) && !armed_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: commit_switch without an armed commit");
  end

  // Follow the latest commit from its arming to its switch, and keep its
  // state for the cycle in which a header is issued
  logic                   latest_armed;
  logic                   latest_new_epoch;
  logic [`DFC_TIME_W-1:0] latest_time;
  logic                   issued_armed;
  logic                   issued_new_epoch;
  logic                   issued_active;
  logic [`DFC_TIME_W-1:0] issued_time;

  always_ff @(posedge clk) begin
    if (rst) begin
      latest_armed     <= 1'b0;
      latest_new_epoch <= 1'b1;
    end else if (commit_valid && !tail) begin
      latest_armed     <= 1'b1;
      latest_new_epoch <= !active_epoch;
      latest_time      <= commit_time;
    end else if (commit_switch) begin
      latest_armed <= 1'b0;
    end
    issued_armed     <= !rst && latest_armed;
    issued_new_epoch <= latest_new_epoch;
    issued_active    <= active_epoch;
    issued_time      <= latest_time;
  end

  epoch_new_at_commit_time :
  assert property (@(posedge clk) disable iff (rst) hdr_valid && issued_armed |->
      (hdr_meta[`DFC_META_EPOCH] == issued_new_epoch) ==
      (hdr_meta[`DFC_META_TS+:`DFC_TIME_W] >= issued_time))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: header of time %0d has epoch %0b during the commit at %0d",
           hdr_meta[`DFC_META_TS+:`DFC_TIME_W], hdr_meta[`DFC_META_EPOCH], issued_time);
  end

  epoch_active_outside_commit :
  assert property (@(posedge clk) disable iff (rst) hdr_valid && !issued_armed |->
      hdr_meta[`DFC_META_EPOCH] == issued_active)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: header outside a commit has epoch %0b, active %0b", hdr_meta[`DFC_META_EPOCH],
           issued_active);
  end

  commit_ignored_in_tail :
  assert property (@(posedge clk) tail |=> !armed)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: commit armed during or right after reset");
  end

  switch_is_pulse :
  assert property (@(posedge clk) disable iff (rst) commit_switch |=> !commit_switch)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: commit_switch longer than one cycle");
  end

endmodule

bind dfc_ingress dfc_ingress_checker u_ingress_checker (
    .clk           (clk),
    .rst           (rst),
    .time_ns       (time_ns),
    .commit_valid  (commit_valid),
    .commit_time   (commit_time),
    .commit_switch (commit_switch),
    .active_epoch  (active_epoch),
    .armed         (armed_reg),
    .hdr_valid     (hdr_valid),
    .hdr_upd       (hdr_upd),
    .hdr_data      (hdr_data),
    .hdr_meta      (hdr_meta),
    .ev_started    (ev_started),
    .ev_accepted   (ev_accepted),
    .ev_overflow   (ev_overflow),
    .ev_frame_err  (ev_frame_err),
    .frame_start   (frame_start),
    .cap_done      (cap_done),
    .cap_data0     (cap_data[0]),
    .cap_data1     (cap_data[1]),
    .cap_meta0     (cap_meta[0]),
    .cap_meta1     (cap_meta[1]),
    .cap_busy      (cap_busy),
    .cap_busy_ts0  (cap_busy_ts[0]),
    .cap_busy_ts1  (cap_busy_ts[1]),
    .queue_refused (queue_refused),
    .queue_empty   (queue_empty),
    .issue         (issue),
    .queue_data0   (queue_data[0]),
    .queue_data1   (queue_data[1]),
    .queue_meta0   (queue_meta[0]),
    .queue_meta1   (queue_meta[1]),
    .queue_count0  (u_queue0.count_reg),
    .queue_count1  (u_queue1.count_reg),
    .slot_pos      (slot_pos_reg),
    .slot_upd      (slot_upd),
    .slot_port     (slot_port),
    .por           (por),
    .s_port0_tvalid(s_port0_tvalid),
    .s_port0_tkeep (s_port0_tkeep),
    .s_port0_tlast (s_port0_tlast),
    .s_port0_tuser (s_port0_tuser),
    .s_port1_tvalid(s_port1_tvalid),
    .s_port1_tkeep (s_port1_tkeep),
    .s_port1_tlast (s_port1_tlast),
    .s_port1_tuser (s_port1_tuser),
    .end_valid     (end_valid),
    .end_len0      (end_len0),
    .end_len1      (end_len1)
);
