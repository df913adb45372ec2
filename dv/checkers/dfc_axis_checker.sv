// Stream handshake checks at dfc_top

`include "dfc_defs.vh"

module dfc_axis_checker #(
    parameter int WIDTH = 256,
    parameter bit DUT_DRIVES_VALID = 1'b0,
    parameter bit DUT_DRIVES_READY = 1'b0
) (
    input logic             clk,
    input logic             rst,
    input logic             tvalid,
    input logic             tready,
    input logic [WIDTH-1:0] tdata,
    input logic             tlast
);

  // Hold a stalled beat
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: tvalid dropped before tready");
  end

  a_data_stable :
  assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: beat changed while stalled");
  end

  // Known handshake signals
  a_valid_known :
  assert property (@(posedge clk) !$isunknown(tvalid))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: tvalid is unknown");
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(tready))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: tready is unknown");
  end

  // Idle in reset
  if (DUT_DRIVES_VALID) begin : g_valid_reset
    a_no_valid_in_reset :
    assert property (@(posedge clk) rst |-> !tvalid)
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: tvalid high in reset");
    end
  end

  if (DUT_DRIVES_READY) begin : g_ready_reset
    a_no_ready_in_reset :
    assert property (@(posedge clk) rst |-> !tready)
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: tready high in reset");
    end
  end

endmodule

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_CMD_W),
    .DUT_DRIVES_READY(1'b1)
) rx_cmd_checker (
    .clk(clk),
    .rst(rx_rst),
    .tvalid(s_rx_cmd_tvalid),
    .tready(s_rx_cmd_tready),
    .tdata(s_rx_cmd_tdata),
    .tlast(s_rx_cmd_tlast)
);

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_CPL_W),
    .DUT_DRIVES_VALID(1'b1)
) rx_cpl_checker (
    .clk(clk),
    .rst(rx_rst),
    .tvalid(m_rx_cpl_tvalid),
    .tready(m_rx_cpl_tready),
    .tdata(m_rx_cpl_tdata),
    .tlast(1'b1)
);

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_RES_W),
    .DUT_DRIVES_VALID(1'b1)
) rx_res_checker (
    .clk(clk),
    .rst(rx_rst),
    .tvalid(m_rx_res_tvalid),
    .tready(1'b1),
    .tdata(m_rx_res_tdata),
    .tlast(1'b1)
);

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_CMD_W),
    .DUT_DRIVES_READY(1'b1)
) tx_cmd_checker (
    .clk(clk),
    .rst(tx_rst),
    .tvalid(s_tx_cmd_tvalid),
    .tready(s_tx_cmd_tready),
    .tdata(s_tx_cmd_tdata),
    .tlast(s_tx_cmd_tlast)
);

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_CPL_W),
    .DUT_DRIVES_VALID(1'b1)
) tx_cpl_checker (
    .clk(clk),
    .rst(tx_rst),
    .tvalid(m_tx_cpl_tvalid),
    .tready(m_tx_cpl_tready),
    .tdata(m_tx_cpl_tdata),
    .tlast(1'b1)
);

bind dfc_top dfc_axis_checker #(
    .WIDTH(`DFC_RES_W),
    .DUT_DRIVES_VALID(1'b1)
) tx_res_checker (
    .clk(clk),
    .rst(tx_rst),
    .tvalid(m_tx_res_tvalid),
    .tready(1'b1),
    .tdata(m_tx_res_tdata),
    .tlast(1'b1)
);
