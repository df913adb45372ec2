// Update bus hop checker

module dfc_update_hop_checker (
    input logic clk,
    input logic rst,
    input logic s_upd_valid,
    input logic s_upd_ready,
    input logic s_upd_rsp_valid,
    input logic s_view_copy,
    input logic m_upd_valid,
    input logic m_upd_ready,
    input logic m_upd_rsp_valid,
    input logic m_view_copy
);

  int failures = 0;

  // Units take only a request that the hop shows
  ready_with_request :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |-> m_upd_valid)
  else begin
    failures++;
    $error("%m: unit ready without a request at the hop");
  end

  // The registered ready reaches the engine while it still holds the request
  ready_while_held :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |=> s_upd_valid && s_upd_ready)
  else begin
    failures++;
    $error("%m: accept returned after the engine dropped its request");
  end

  // The units see no request in the three cycles after an accept, which are
  // the two cycles the engine still holds it and the cycle it drops valid
  accept_once :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |=> !m_upd_valid [* 3])
  else begin
    failures++;
    $error("%m: request shown again after an accept");
  end

  // A request is hidden only after a unit has taken it
  request_forward :
  assert property (@(posedge clk) disable iff (rst) !$past(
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
    $error("%m: request or view copy not delayed by one cycle");
  end

  reply_back :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (s_upd_ready == $past(
      m_upd_ready
  )) && (s_upd_rsp_valid == $past(
      m_upd_rsp_valid
  )))
  else begin
    failures++;
    $error("%m: ready or response not delayed by one cycle");
  end

  c_accept :
  cover property (@(posedge clk) disable iff (rst) m_upd_ready);

  c_response :
  cover property (@(posedge clk) disable iff (rst) m_upd_rsp_valid);

endmodule

bind dfc_update_hop dfc_update_hop_checker u_update_hop_checker (
    .clk            (clk),
    .rst            (rst),
    .s_upd_valid    (s_upd_valid),
    .s_upd_ready    (s_upd_ready),
    .s_upd_rsp_valid(s_upd_rsp_valid),
    .s_view_copy    (s_view_copy),
    .m_upd_valid    (m_upd_valid),
    .m_upd_ready    (m_upd_ready),
    .m_upd_rsp_valid(m_upd_rsp_valid),
    .m_view_copy    (m_view_copy)
);
