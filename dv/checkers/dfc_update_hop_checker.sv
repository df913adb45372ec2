// Update bus hop checker

`include "dfc_defs.vh"

module dfc_update_hop_checker #(
    parameter int REQUEST_W = `DFC_TGT_W + 2 + `DFC_UPD_OP_W + `DFC_UPD_ADDR_W + 2 + 2 +
        `DFC_UPD_MASK_W +
    `DFC_UPD_DATA_W,
    parameter int RESET_DEPTH = `DFC_RST_UNIT_DEPTH,
    // Registers from the command slice to the hop inputs: the decoder's order
    // queue, the sequencer state and the engine's bus request
    parameter int BUS_OFFSET = 3
) (
    input logic                      clk,
    input logic                      port_rst,
    input logic                      rst,
    input logic                      s_upd_valid,
    input logic                      s_upd_ready,
    input logic                      s_upd_rsp_valid,
    input logic [`DFC_UPD_RSP_W-1:0] s_upd_rsp_data,
    input logic                      s_view_copy,
    input logic [     REQUEST_W-1:0] s_request,
    input logic                      m_upd_valid,
    input logic                      m_upd_ready,
    input logic                      m_upd_rsp_valid,
    input logic [`DFC_UPD_RSP_W-1:0] m_upd_rsp_data,
    input logic                      m_view_copy,
    input logic [     REQUEST_W-1:0] m_request
);

  int failures = 0;

  // Reset copy no deeper than the bus offset
  if (RESET_DEPTH > BUS_OFFSET) begin : g_depth_check
    $error(
        "hop reset copy of depth %0d is deeper than its bus offset %0d", RESET_DEPTH, BUS_OFFSET
    );
  end

  // Check nothing until the copy has been high once, because the copy and
  // the hop start from any state
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Reset copy follows the port reset
  int unsigned cycles_seen = 0;

  always @(posedge clk) begin
    if (cycles_seen <= RESET_DEPTH) cycles_seen <= cycles_seen + 1;
  end

  reset_copy :
  assert property (@(posedge clk) cycles_seen > RESET_DEPTH |-> rst == $past(port_rst, RESET_DEPTH))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: reset copy differs from the port reset %0d cycles before", RESET_DEPTH);
  end

  // Units take only a request that the hop shows
  ready_with_request :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_ready |-> m_upd_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: unit ready without a request at the hop");
  end

  // The registered ready reaches the engine while it still holds the request
  ready_while_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_ready |=> s_upd_valid && s_upd_ready)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: accept returned after the engine dropped its request");
  end

  // The units see no request in the three cycles after an accept, which are
  // the two cycles the engine still holds it and the cycle it drops valid
  accept_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_ready |=> !m_upd_valid [* 3])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: request shown again after an accept");
  end

  // A request is hidden only after a unit has taken it
  request_forward :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) |-> (m_upd_valid == ($past(
      s_upd_valid
  ) && !$past(
      m_upd_ready
  ) && !$past(
      m_upd_ready, 2
  ))) && (m_view_copy == $past(
      s_view_copy
  )))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: request or view copy not delayed by one cycle");
  end

  reply_back :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) |-> (s_upd_ready == $past(
      m_upd_ready
  )) && (s_upd_rsp_valid == $past(
      m_upd_rsp_valid
  )))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: ready or response not delayed by one cycle");
  end

  // The engine drops its request for a cycle after every transfer, which
  // clears the hop's taken flag before the next request arrives
  engine_gap :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_upd_valid && s_upd_ready |=> !s_upd_valid)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: engine request valid right after a transfer");
  end

  reply_data_back :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) |-> s_upd_rsp_data == $past(
      m_upd_rsp_data
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response data not delayed by one cycle");
  end

  // The engine completes the request that the unit took, with its contents
  transfer_contents :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_ready |=> s_request == $past(m_request))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: engine transfer differs from the request the unit took");
  end

  // Number the engine's requests, each of which follows a cycle without one,
  // and check that the units behind this hop take a request at most once
  logic        valid_prev;
  int unsigned request_count;
  int unsigned shown_request;
  int unsigned taken_request;
  logic        taken_any;

  always @(posedge clk) begin
    if (rst) begin
      valid_prev    <= 1'b0;
      request_count <= 0;
      shown_request <= 0;
      taken_any     <= 1'b0;
    end else begin
      valid_prev    <= s_upd_valid;
      request_count <= request_count + 32'(s_upd_valid && !valid_prev);
      shown_request <= request_count + 32'(s_upd_valid && !valid_prev);
      if (m_upd_ready) begin
        taken_any     <= 1'b1;
        taken_request <= shown_request;
      end
    end
  end

  accept_once_per_request :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_upd_ready |-> !(taken_any && (taken_request == shown_request)))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: request %0d taken twice", shown_request);
  end

  c_accept :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_ready);

  c_response :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) m_upd_rsp_valid);

endmodule

bind dfc_update_hop dfc_update_hop_checker u_update_hop_checker (
    .clk(clk),
    .port_rst(rst),
    .rst(rst_copy),
    .s_upd_valid(s_upd_valid),
    .s_upd_ready(s_upd_ready),
    .s_upd_rsp_valid(s_upd_rsp_valid),
    .s_upd_rsp_data(s_upd_rsp_data),
    .s_view_copy(s_view_copy),
    .s_request({
      s_upd_target,
      s_upd_stage,
      s_upd_op,
      s_upd_addr,
      s_upd_vis_we,
      s_upd_vis_val,
      s_upd_mask,
      s_upd_data
    }),
    .m_upd_valid(m_upd_valid),
    .m_upd_ready(m_upd_ready),
    .m_upd_rsp_valid(m_upd_rsp_valid),
    .m_upd_rsp_data(m_upd_rsp_data),
    .m_view_copy(m_view_copy),
    .m_request({
      m_upd_target,
      m_upd_stage,
      m_upd_op,
      m_upd_addr,
      m_upd_vis_we,
      m_upd_vis_val,
      m_upd_mask,
      m_upd_data
    })
);
