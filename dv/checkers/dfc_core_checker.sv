// Core checker

`include "dfc_defs.vh"

module dfc_core_checker #(
    parameter int LATENCY    = `DFC_L(4),
    parameter int NUM_STAGES = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic [`DFC_TIME_W-1:0] time_ns,
    input logic [`DFC_TIME_W-1:0] time_reg,
    input logic                   s_cmd_tready,
    input logic                   m_cpl_tvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_arready,
    input logic                   s_axil_rvalid,
    input logic                   ing_valid,
    input logic                   ing_upd,
    input logic [`DFC_META_W-1:0] ing_meta,
    input logic                   parse_valid,
    input logic                   parse_upd,
    input logic                   cmp_valid,
    input logic                   cmp_upd,
    input logic [   NUM_STAGES:0] chain_valid,
    input logic [   NUM_STAGES:0] chain_upd,
    input logic                   post_valid,
    input logic                   post_upd,
    input logic                   m_res_tvalid,
    input logic [ `DFC_RES_W-1:0] m_res_tdata,
    input logic                   upd_valid,
    input logic                   upd_ready,
    input logic                   cmp_upd_ready,
    input logic                   rss_upd_ready,
    input logic                   cntmtr_upd_ready,
    input logic                   cmp_rsp_valid,
    input logic                   rss_rsp_valid,
    input logic                   cntmtr_rsp_valid,
    input logic                   cmp_hop_ready,
    input logic [ NUM_STAGES-1:0] stage_upd_ready,
    input logic                   post_hop_ready,
    input logic                   cmp_hop_rsp_valid,
    input logic [ NUM_STAGES-1:0] stage_rsp_valid,
    input logic                   post_hop_rsp_valid,
    input logic [            1:0] held_ready,
    input logic [            1:0] held_release
);

  // The issue register holds a header one cycle after acceptance
  localparam int DELAY = LATENCY - `DFC_ING_LAT;

  typedef struct packed {
    logic                  valid;
    logic                  port;
    logic                  epoch;
    logic                  frame_err;
    logic [`DFC_SEQ_W-1:0] seq;
  } accepted_t;

  accepted_t line[DELAY];
  accepted_t due;

  // Delay every accepted header by the pipeline latency
  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < DELAY; i++) line[i] <= '0;
    end else begin
      line[0] <= '{
          valid: ing_valid,
          port: ing_meta[`DFC_META_PORT],
          epoch: ing_meta[`DFC_META_EPOCH],
          frame_err: ing_meta[`DFC_META_FRAME_ERR],
          seq: ing_meta[`DFC_META_SEQ+:`DFC_SEQ_W]
      };
      for (int i = 1; i < DELAY; i++) line[i] <= line[i-1];
    end
  end

  assign due = line[DELAY-1];

  // Units behind the ports keep what they held before a reset until their
  // own copies clear them, so their checks wait for the reset tail to end
  logic [`DFC_RST_TAIL-1:0] tail_model;
  logic                     tail;

  always @(posedge clk) begin
    tail_model <= {tail_model[`DFC_RST_TAIL-2:0], rst};
  end

  assign tail = rst || (|tail_model);

  // One result per accepted header, L cycles on, in order. The line is
  // emptied by every reset, so a result of a header taken before a reset,
  // however short, is caught as a result without a header.
  always @(posedge clk) begin
    if (!rst) begin
      if (m_res_tvalid && !due.valid) begin
        dfc_check_pkg::count_failure();
        $error("%m: result seq %0d port %0d without a header accepted since the last reset",
               m_res_tdata[`DFC_RES_SEQ+:`DFC_SEQ_W], m_res_tdata[`DFC_RES_PORT]);
      end else if (m_res_tvalid !== due.valid) begin
        dfc_check_pkg::count_failure();
        $error("%m: result valid %b, expected %b", m_res_tvalid, due.valid);
      end else if (due.valid) begin
        if (m_res_tdata[`DFC_RES_PORT] !== due.port ||
            m_res_tdata[`DFC_RES_SEQ+:`DFC_SEQ_W] !== due.seq ||
            m_res_tdata[`DFC_RES_EPOCH] !== due.epoch) begin
          dfc_check_pkg::count_failure();
          $error("%m: result port %0d seq %0d epoch %0d, expected port %0d seq %0d epoch %0d",
                 m_res_tdata[`DFC_RES_PORT], m_res_tdata[`DFC_RES_SEQ+:`DFC_SEQ_W],
                 m_res_tdata[`DFC_RES_EPOCH], due.port, due.seq, due.epoch);
        end
        if (due.frame_err && (m_res_tdata[`DFC_RES_FATE+:2] !== `DFC_RFATE_DROP ||
                              !m_res_tdata[`DFC_RES_FLAGS+`DFC_RF_FRAME_ERR])) begin
          dfc_check_pkg::count_failure();
          $error("%m: frame error result seq %0d is not a drop", due.seq);
        end
      end
    end
  end

  // Ports idle while the port reset is high
  ports_idle_in_reset :
  assert property (@(posedge clk) rst |-> !(s_cmd_tready || m_cpl_tvalid || m_res_tvalid ||
      s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ready or valid at the ports during reset");
  end

  // Every user takes the time bus of the previous cycle
  time_registered :
  assert property (@(posedge clk) ##1 time_reg == $past(time_ns))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: time register %0d, time bus was %0d", time_reg, $past(time_ns));
  end

  // A held counter update finds a cycle free of headers within five cycles.
  // Port p's own lookup slots carry nothing while its frame is open, and port
  // 0 goes first.
  for (genvar port = 0; port < 2; port++) begin : g_held
    held_update_made :
    assert property (@(posedge clk) disable iff (tail) held_ready[port] && !$past(
        held_ready[port]
    ) |-> ##[0:5] held_release[port])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: port %0d held update not made within five cycles", port);
    end
  end

  // Reserved result bits
  reserved_zero :
  assert property (@(posedge clk) disable iff (rst)
      m_res_tvalid |-> m_res_tdata[`DFC_RES_W-1:`DFC_RES_EPOCH+1] == '0 &&
      m_res_tdata[`DFC_RES_EPOCH-1:`DFC_RES_FLAGS+4] == '0)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: reserved result bits set");
  end

  // Pipeline markers never overlap
  ingress_markers :
  assert property (@(posedge clk) disable iff (rst) !(ing_valid && ing_upd))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: ingress valid and upd together");
  end

  parser_markers :
  assert property (@(posedge clk) disable iff (tail) !(parse_valid && parse_upd))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: parser valid and upd together");
  end

  compress_markers :
  assert property (@(posedge clk) disable iff (tail) !(cmp_valid && cmp_upd))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: compress valid and upd together");
  end

  stage_markers :
  assert property (@(posedge clk) disable iff (tail) (chain_valid & chain_upd) == '0)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: stage valid and upd together");
  end

  post_markers :
  assert property (@(posedge clk) disable iff (tail) !(post_valid && post_upd))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: post section valid and upd together");
  end

  // The update marker keeps its place in the pipeline
  upd_to_parser :
  assert property (@(posedge clk) disable iff (tail) ing_upd |-> ##`DFC_PARSE_LAT parse_upd)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: update slot lost in the parser");
  end

  upd_to_stages :
  assert property (@(posedge clk) disable iff (tail)
      cmp_upd |-> ##(`DFC_STAGE_LAT * NUM_STAGES) chain_upd[NUM_STAGES])
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: update slot lost in the stages");
  end

  // Update bus replies come from one unit at a time
  one_ready :
  assert property (@(posedge clk) disable iff (tail) $onehot0(
      {cmp_hop_ready, stage_upd_ready, post_hop_ready}
  ) && $onehot0(
      {cmp_upd_ready, rss_upd_ready, cntmtr_upd_ready}
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: several units ready for one update");
  end

  // A unit's accept comes back registered while the engine still holds the
  // request, so every transfer completes exactly one cycle after the accept
  ready_needs_request :
  assert property (@(posedge clk) disable iff (tail) upd_ready |-> upd_valid)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: update ready without a request");
  end

  // The hops show the transferred request for two more cycles, and no unit
  // may take that copy
  accept_once :
  assert property (@(posedge clk) disable iff (tail) upd_valid && upd_ready |=> !upd_ready [* 2])
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: update ready again right after a transfer");
  end

  // Once every unit sees its markers, a request is taken within 17 cycles,
  // one to reach the units, up to 15 more for the marker and one for the
  // ready to come back. The markers reach every unit within one frame and
  // the pipeline latency after reset.
  localparam int MARKERS_RUNNING = LATENCY + 32;
  localparam int WAIT_MAX = 17;

  int unsigned since_reset;

  always @(posedge clk) begin
    if (rst) begin
      since_reset <= 0;
    end else if (since_reset < MARKERS_RUNNING) begin
      since_reset <= since_reset + 1;
    end
  end

  update_wait_bound :
  assert property (@(posedge clk) disable iff (tail)
      (since_reset >= MARKERS_RUNNING) && upd_valid && !$past(
      upd_valid
  ) |-> ##[0:WAIT_MAX] upd_ready)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: update request not taken within %0d cycles", WAIT_MAX);
  end

  one_response :
  assert property (@(posedge clk) disable iff (tail) $onehot0(
      {cmp_hop_rsp_valid, stage_rsp_valid, post_hop_rsp_valid}
  ) && $onehot0(
      {cmp_rsp_valid, rss_rsp_valid, cntmtr_rsp_valid}
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: several units answered one update");
  end

endmodule

bind dfc_core dfc_core_checker #(
    .LATENCY   (L),
    .NUM_STAGES(NUM_STAGES)
) u_core_checker (
    .clk               (clk),
    .rst               (rst),
    .time_ns           (time_ns),
    .time_reg          (time_reg),
    .s_cmd_tready      (s_cmd_tready),
    .m_cpl_tvalid      (m_cpl_tvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rvalid     (s_axil_rvalid),
    .ing_valid         (ing_valid),
    .ing_upd           (ing_upd),
    .ing_meta          (ing_meta),
    .parse_valid       (parse_valid),
    .parse_upd         (parse_upd),
    .cmp_valid         (cmp_valid),
    .cmp_upd           (cmp_upd),
    .chain_valid       (chain_valid),
    .chain_upd         (chain_upd),
    .post_valid        (post_valid),
    .post_upd          (post_upd),
    .m_res_tvalid      (m_res_tvalid),
    .m_res_tdata       (m_res_tdata),
    .upd_valid         (upd_valid),
    .upd_ready         (upd_ready),
    .cmp_upd_ready     (cmp_upd_ready),
    .rss_upd_ready     (rss_upd_ready),
    .cntmtr_upd_ready  (cntmtr_upd_ready),
    .cmp_rsp_valid     (cmp_rsp_valid),
    .rss_rsp_valid     (rss_rsp_valid),
    .cntmtr_rsp_valid  (cntmtr_rsp_valid),
    .cmp_hop_ready     (cmp_hop_ready),
    .stage_upd_ready   (stage_upd_ready),
    .post_hop_ready    (post_hop_ready),
    .cmp_hop_rsp_valid (cmp_hop_rsp_valid),
    .stage_rsp_valid   (stage_rsp_valid),
    .post_hop_rsp_valid(post_hop_rsp_valid),
    .held_ready        (u_cntmtr.u_len_fix.ready),
    .held_release      (u_cntmtr.u_len_fix.release_port)
);
