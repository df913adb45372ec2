// Daphnite-FC top level

`include "dfc_defs.vh"

module dfc_top #(
    parameter RX_WC_RULES   = 1024,
    parameter TX_WC_RULES   = 512,
    parameter RX_EX_BUCKETS = 1024,
    parameter TX_EX_BUCKETS = 512,
    // Smaller values than the defaults serve reduced layout runs only
    parameter GROUPS        = `DFC_GROUPS,
    parameter WC_ROWS       = `DFC_WC_ROWS,
    parameter LPM_ENTRIES   = `DFC_LPM_ENTRIES,
    parameter RNG_ENTRIES   = `DFC_RNG_ENTRIES,
    parameter COUNTERS      = 4096,
    parameter METERS        = 1024,
    parameter RSS_CONTEXTS  = 64
) (
    input wire clk,
    input wire por,
    input wire rx_rst,
    input wire tx_rst,
    input wire [`DFC_TIME_W-1:0] time_ns,
    input wire s_rx_port0_tvalid,
    input wire [`DFC_TAP_W-1:0] s_rx_port0_tdata,
    input wire [`DFC_KEEP_W-1:0] s_rx_port0_tkeep,
    input wire s_rx_port0_tlast,
    input wire s_rx_port0_tuser,
    input wire s_rx_port1_tvalid,
    input wire [`DFC_TAP_W-1:0] s_rx_port1_tdata,
    input wire [`DFC_KEEP_W-1:0] s_rx_port1_tkeep,
    input wire s_rx_port1_tlast,
    input wire s_rx_port1_tuser,
    input wire s_rx_cmd_tvalid,
    output wire s_rx_cmd_tready,
    input wire [`DFC_CMD_W-1:0] s_rx_cmd_tdata,
    input wire s_rx_cmd_tlast,
    output wire m_rx_cpl_tvalid,
    input wire m_rx_cpl_tready,
    output wire [`DFC_CPL_W-1:0] m_rx_cpl_tdata,
    output wire m_rx_res_tvalid,
    output wire [`DFC_RES_W-1:0] m_rx_res_tdata,
    input wire s_rx_axil_awvalid,
    output wire s_rx_axil_awready,
    input wire [`DFC_AXIL_AW-1:0] s_rx_axil_awaddr,
    input wire s_rx_axil_wvalid,
    output wire s_rx_axil_wready,
    input wire [`DFC_AXIL_DW-1:0] s_rx_axil_wdata,
    input wire [`DFC_AXIL_DW/8-1:0] s_rx_axil_wstrb,
    output wire s_rx_axil_bvalid,
    input wire s_rx_axil_bready,
    output wire [1:0] s_rx_axil_bresp,
    input wire s_rx_axil_arvalid,
    output wire s_rx_axil_arready,
    input wire [`DFC_AXIL_AW-1:0] s_rx_axil_araddr,
    output wire s_rx_axil_rvalid,
    input wire s_rx_axil_rready,
    output wire [`DFC_AXIL_DW-1:0] s_rx_axil_rdata,
    output wire [1:0] s_rx_axil_rresp,
    output wire rx_irq,
    input wire s_tx_port0_tvalid,
    input wire [`DFC_TAP_W-1:0] s_tx_port0_tdata,
    input wire [`DFC_KEEP_W-1:0] s_tx_port0_tkeep,
    input wire s_tx_port0_tlast,
    input wire s_tx_port0_tuser,
    input wire s_tx_port1_tvalid,
    input wire [`DFC_TAP_W-1:0] s_tx_port1_tdata,
    input wire [`DFC_KEEP_W-1:0] s_tx_port1_tkeep,
    input wire s_tx_port1_tlast,
    input wire s_tx_port1_tuser,
    input wire s_tx_cmd_tvalid,
    output wire s_tx_cmd_tready,
    input wire [`DFC_CMD_W-1:0] s_tx_cmd_tdata,
    input wire s_tx_cmd_tlast,
    output wire m_tx_cpl_tvalid,
    input wire m_tx_cpl_tready,
    output wire [`DFC_CPL_W-1:0] m_tx_cpl_tdata,
    output wire m_tx_res_tvalid,
    output wire [`DFC_RES_W-1:0] m_tx_res_tdata,
    input wire s_tx_axil_awvalid,
    output wire s_tx_axil_awready,
    input wire [`DFC_AXIL_AW-1:0] s_tx_axil_awaddr,
    input wire s_tx_axil_wvalid,
    output wire s_tx_axil_wready,
    input wire [`DFC_AXIL_DW-1:0] s_tx_axil_wdata,
    input wire [`DFC_AXIL_DW/8-1:0] s_tx_axil_wstrb,
    output wire s_tx_axil_bvalid,
    input wire s_tx_axil_bready,
    output wire [1:0] s_tx_axil_bresp,
    input wire s_tx_axil_arvalid,
    output wire s_tx_axil_arready,
    input wire [`DFC_AXIL_AW-1:0] s_tx_axil_araddr,
    output wire s_tx_axil_rvalid,
    input wire s_tx_axil_rready,
    output wire [`DFC_AXIL_DW-1:0] s_tx_axil_rdata,
    output wire [1:0] s_tx_axil_rresp,
    output wire tx_irq
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(RX_WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_rx_wc_rules
      dfc_bad_size_RX_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_MULTIPLE_IN(TX_WC_RULES, `DFC_WC_SEG_RULES, 512)) begin : g_bad_tx_wc_rules
      dfc_bad_size_TX_WC_RULES_not_multiple_of_64_from_64_to_512 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(RX_EX_BUCKETS, 256, 1024)) begin : g_bad_rx_ex_buckets
      dfc_bad_size_RX_EX_BUCKETS_not_power_of_two_from_256_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(TX_EX_BUCKETS, 256, 512)) begin : g_bad_tx_ex_buckets
      dfc_bad_size_TX_EX_BUCKETS_not_power_of_two_from_256_to_512 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(GROUPS, 2, `DFC_GROUPS)) begin : g_bad_groups
      dfc_bad_size_GROUPS_not_power_of_two_from_2_to_16 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(WC_ROWS, 2, `DFC_WC_ROWS)) begin : g_bad_wc_rows
      dfc_bad_size_WC_ROWS_not_power_of_two_from_2_to_16 u_bad ();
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

  // Receive instance
  dfc_core #(
      .DIRECTION   (0),
      .NUM_STAGES  (4),
      .WC_RULES    (RX_WC_RULES),
      .EX_BUCKETS  (RX_EX_BUCKETS),
      .WC_ROWS     (WC_ROWS),
      .GROUPS      (GROUPS),
      .LPM_ENTRIES (LPM_ENTRIES),
      .RNG_ENTRIES (RNG_ENTRIES),
      .COUNTERS    (COUNTERS),
      .METERS      (METERS),
      .RSS_CONTEXTS(RSS_CONTEXTS)
  ) u_rx_core (
      .clk(clk),
      .rst(rx_rst),
      .por(por),
      .time_ns(time_ns),
      .s_port0_tvalid(s_rx_port0_tvalid),
      .s_port0_tdata(s_rx_port0_tdata),
      .s_port0_tkeep(s_rx_port0_tkeep),
      .s_port0_tlast(s_rx_port0_tlast),
      .s_port0_tuser(s_rx_port0_tuser),
      .s_port1_tvalid(s_rx_port1_tvalid),
      .s_port1_tdata(s_rx_port1_tdata),
      .s_port1_tkeep(s_rx_port1_tkeep),
      .s_port1_tlast(s_rx_port1_tlast),
      .s_port1_tuser(s_rx_port1_tuser),
      .s_cmd_tvalid(s_rx_cmd_tvalid),
      .s_cmd_tready(s_rx_cmd_tready),
      .s_cmd_tdata(s_rx_cmd_tdata),
      .s_cmd_tlast(s_rx_cmd_tlast),
      .m_cpl_tvalid(m_rx_cpl_tvalid),
      .m_cpl_tready(m_rx_cpl_tready),
      .m_cpl_tdata(m_rx_cpl_tdata),
      .m_res_tvalid(m_rx_res_tvalid),
      .m_res_tdata(m_rx_res_tdata),
      .s_axil_awvalid(s_rx_axil_awvalid),
      .s_axil_awready(s_rx_axil_awready),
      .s_axil_awaddr(s_rx_axil_awaddr),
      .s_axil_wvalid(s_rx_axil_wvalid),
      .s_axil_wready(s_rx_axil_wready),
      .s_axil_wdata(s_rx_axil_wdata),
      .s_axil_wstrb(s_rx_axil_wstrb),
      .s_axil_bvalid(s_rx_axil_bvalid),
      .s_axil_bready(s_rx_axil_bready),
      .s_axil_bresp(s_rx_axil_bresp),
      .s_axil_arvalid(s_rx_axil_arvalid),
      .s_axil_arready(s_rx_axil_arready),
      .s_axil_araddr(s_rx_axil_araddr),
      .s_axil_rvalid(s_rx_axil_rvalid),
      .s_axil_rready(s_rx_axil_rready),
      .s_axil_rdata(s_rx_axil_rdata),
      .s_axil_rresp(s_rx_axil_rresp),
      .irq(rx_irq)
  );

  // Transmit instance
  dfc_core #(
      .DIRECTION   (1),
      .NUM_STAGES  (1),
      .WC_RULES    (TX_WC_RULES),
      .EX_BUCKETS  (TX_EX_BUCKETS),
      .WC_ROWS     (WC_ROWS),
      .GROUPS      (GROUPS),
      .LPM_ENTRIES (LPM_ENTRIES),
      .RNG_ENTRIES (RNG_ENTRIES),
      .COUNTERS    (COUNTERS),
      .METERS      (METERS),
      .RSS_CONTEXTS(RSS_CONTEXTS)
  ) u_tx_core (
      .clk(clk),
      .rst(tx_rst),
      .por(por),
      .time_ns(time_ns),
      .s_port0_tvalid(s_tx_port0_tvalid),
      .s_port0_tdata(s_tx_port0_tdata),
      .s_port0_tkeep(s_tx_port0_tkeep),
      .s_port0_tlast(s_tx_port0_tlast),
      .s_port0_tuser(s_tx_port0_tuser),
      .s_port1_tvalid(s_tx_port1_tvalid),
      .s_port1_tdata(s_tx_port1_tdata),
      .s_port1_tkeep(s_tx_port1_tkeep),
      .s_port1_tlast(s_tx_port1_tlast),
      .s_port1_tuser(s_tx_port1_tuser),
      .s_cmd_tvalid(s_tx_cmd_tvalid),
      .s_cmd_tready(s_tx_cmd_tready),
      .s_cmd_tdata(s_tx_cmd_tdata),
      .s_cmd_tlast(s_tx_cmd_tlast),
      .m_cpl_tvalid(m_tx_cpl_tvalid),
      .m_cpl_tready(m_tx_cpl_tready),
      .m_cpl_tdata(m_tx_cpl_tdata),
      .m_res_tvalid(m_tx_res_tvalid),
      .m_res_tdata(m_tx_res_tdata),
      .s_axil_awvalid(s_tx_axil_awvalid),
      .s_axil_awready(s_tx_axil_awready),
      .s_axil_awaddr(s_tx_axil_awaddr),
      .s_axil_wvalid(s_tx_axil_wvalid),
      .s_axil_wready(s_tx_axil_wready),
      .s_axil_wdata(s_tx_axil_wdata),
      .s_axil_wstrb(s_tx_axil_wstrb),
      .s_axil_bvalid(s_tx_axil_bvalid),
      .s_axil_bready(s_tx_axil_bready),
      .s_axil_bresp(s_tx_axil_bresp),
      .s_axil_arvalid(s_tx_axil_arvalid),
      .s_axil_arready(s_tx_axil_arready),
      .s_axil_araddr(s_tx_axil_araddr),
      .s_axil_rvalid(s_tx_axil_rvalid),
      .s_axil_rready(s_tx_axil_rready),
      .s_axil_rdata(s_tx_axil_rdata),
      .s_axil_rresp(s_tx_axil_rresp),
      .irq(tx_irq)
  );

endmodule
