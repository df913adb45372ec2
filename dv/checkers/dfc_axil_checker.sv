// Register port handshake checks at dfc_top

`include "dfc_defs.vh"

module dfc_axil_checker (
    input logic                      clk,
    input logic                      rst,
    input logic                      awvalid,
    input logic                      awready,
    input logic [  `DFC_AXIL_AW-1:0] awaddr,
    input logic                      wvalid,
    input logic                      wready,
    input logic [  `DFC_AXIL_DW-1:0] wdata,
    input logic [`DFC_AXIL_DW/8-1:0] wstrb,
    input logic                      bvalid,
    input logic                      bready,
    input logic [               1:0] bresp,
    input logic                      arvalid,
    input logic                      arready,
    input logic [  `DFC_AXIL_AW-1:0] araddr,
    input logic                      rvalid,
    input logic                      rready,
    input logic [  `DFC_AXIL_DW-1:0] rdata,
    input logic [               1:0] rresp
);

  // Count requests and responses
  logic [7:0] aw_done;
  logic [7:0] w_done;
  logic [7:0] b_done;
  logic [7:0] ar_done;
  logic [7:0] r_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_done <= '0;
      w_done  <= '0;
      b_done  <= '0;
      ar_done <= '0;
      r_done  <= '0;
    end else begin
      aw_done <= aw_done + 8'(awvalid && awready);
      w_done  <= w_done + 8'(wvalid && wready);
      b_done  <= b_done + 8'(bvalid && bready);
      ar_done <= ar_done + 8'(arvalid && arready);
      r_done  <= r_done + 8'(rvalid && rready);
    end
  end

  // Hold stalled transfers
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: AW changed before awready");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: W changed before wready");
  end

  a_b_held :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(bresp))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: B changed before bready");
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: AR changed before arready");
  end

  a_r_held :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: R changed before rready");
  end

  // Known valids
  a_valid_known :
  assert property (@(posedge clk) !$isunknown({awvalid, wvalid, bvalid, arvalid, rvalid}))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: a valid is unknown");
  end

  // Responses only to requests, and always OKAY
  a_b_after_write :
  assert property (@(posedge clk) disable iff (rst)
      bvalid |-> aw_done != b_done && w_done != b_done)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: B without a write");
  end

  a_r_after_read :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> ar_done != r_done)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: R without a read");
  end

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (rst) bvalid |-> bresp == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: write response not OKAY");
  end

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> rresp == 2'b00)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: read response not OKAY");
  end

  // Not ready and nothing valid in reset
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: register port active in reset");
  end

endmodule

bind dfc_top dfc_axil_checker rx_axil_checker (
    .clk(clk),
    .rst(rx_rst),
    .awvalid(s_rx_axil_awvalid),
    .awready(s_rx_axil_awready),
    .awaddr(s_rx_axil_awaddr),
    .wvalid(s_rx_axil_wvalid),
    .wready(s_rx_axil_wready),
    .wdata(s_rx_axil_wdata),
    .wstrb(s_rx_axil_wstrb),
    .bvalid(s_rx_axil_bvalid),
    .bready(s_rx_axil_bready),
    .bresp(s_rx_axil_bresp),
    .arvalid(s_rx_axil_arvalid),
    .arready(s_rx_axil_arready),
    .araddr(s_rx_axil_araddr),
    .rvalid(s_rx_axil_rvalid),
    .rready(s_rx_axil_rready),
    .rdata(s_rx_axil_rdata),
    .rresp(s_rx_axil_rresp)
);

bind dfc_top dfc_axil_checker tx_axil_checker (
    .clk(clk),
    .rst(tx_rst),
    .awvalid(s_tx_axil_awvalid),
    .awready(s_tx_axil_awready),
    .awaddr(s_tx_axil_awaddr),
    .wvalid(s_tx_axil_wvalid),
    .wready(s_tx_axil_wready),
    .wdata(s_tx_axil_wdata),
    .wstrb(s_tx_axil_wstrb),
    .bvalid(s_tx_axil_bvalid),
    .bready(s_tx_axil_bready),
    .bresp(s_tx_axil_bresp),
    .arvalid(s_tx_axil_arvalid),
    .arready(s_tx_axil_arready),
    .araddr(s_tx_axil_araddr),
    .rvalid(s_tx_axil_rvalid),
    .rready(s_tx_axil_rready),
    .rdata(s_tx_axil_rdata),
    .rresp(s_tx_axil_rresp)
);
