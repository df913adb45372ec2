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

  // Units take only a request that the hop shows
  ready_with_request :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |-> m_upd_valid)
  else $error("%m: unit ready without a request at the hop");

  // The registered ready reaches the engine while it still holds the request
  ready_while_held :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |=> s_upd_valid && s_upd_ready)
  else $error("%m: accept returned after the engine dropped its request");

  // The units see no request in the three cycles after an accept, which are
  // the two cycles the engine still holds it and the cycle it drops valid
  accept_once :
  assert property (@(posedge clk) disable iff (rst) m_upd_ready |=> !m_upd_valid [* 3])
  else $error("%m: request shown again after an accept");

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
  else $error("%m: request or view copy not delayed by one cycle");

  reply_back :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> (s_upd_ready == $past(
      m_upd_ready
  )) && (s_upd_rsp_valid == $past(
      m_upd_rsp_valid
  )))
  else $error("%m: ready or response not delayed by one cycle");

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
