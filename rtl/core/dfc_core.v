// Direction core

`include "dfc_defs.vh"

module dfc_core #(
    parameter DIRECTION    = 0,
    parameter NUM_STAGES   = 4,
    parameter WC_RULES     = 1024,
    parameter EX_BUCKETS   = 1024,
    // Smaller values than the defaults serve reduced layout runs only
    parameter WC_ROWS      = `DFC_WC_ROWS,
    parameter GROUPS       = `DFC_GROUPS,
    parameter LPM_ENTRIES  = `DFC_LPM_ENTRIES,
    parameter RNG_ENTRIES  = `DFC_RNG_ENTRIES,
    parameter COUNTERS     = 4096,
    parameter METERS       = 1024,
    parameter RSS_CONTEXTS = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      por,
    input  wire [   `DFC_TIME_W-1:0] time_ns,
    input  wire                      s_port0_tvalid,
    input  wire [    `DFC_TAP_W-1:0] s_port0_tdata,
    input  wire [   `DFC_KEEP_W-1:0] s_port0_tkeep,
    input  wire                      s_port0_tlast,
    input  wire                      s_port0_tuser,
    input  wire                      s_port1_tvalid,
    input  wire [    `DFC_TAP_W-1:0] s_port1_tdata,
    input  wire [   `DFC_KEEP_W-1:0] s_port1_tkeep,
    input  wire                      s_port1_tlast,
    input  wire                      s_port1_tuser,
    input  wire                      s_cmd_tvalid,
    output wire                      s_cmd_tready,
    input  wire [    `DFC_CMD_W-1:0] s_cmd_tdata,
    input  wire                      s_cmd_tlast,
    output wire                      m_cpl_tvalid,
    input  wire                      m_cpl_tready,
    output wire [    `DFC_CPL_W-1:0] m_cpl_tdata,
    output wire                      m_res_tvalid,
    output wire [    `DFC_RES_W-1:0] m_res_tdata,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `DFC_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    input  wire [  `DFC_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`DFC_AXIL_DW/8-1:0] s_axil_wstrb,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    output wire [               1:0] s_axil_bresp,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    input  wire [  `DFC_AXIL_AW-1:0] s_axil_araddr,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire [  `DFC_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      irq
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(EX_BUCKETS, 256, 1024)) begin : g_bad_ex_buckets
      dfc_bad_size_EX_BUCKETS_not_power_of_two_from_256_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(WC_ROWS, 2, `DFC_WC_ROWS)) begin : g_bad_wc_rows
      dfc_bad_size_WC_ROWS_not_power_of_two_from_2_to_16 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(GROUPS, 2, `DFC_GROUPS)) begin : g_bad_groups
      dfc_bad_size_GROUPS_not_power_of_two_from_2_to_16 u_bad ();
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

  localparam L = `DFC_L(NUM_STAGES);
  localparam PFLAGS_BYTE = `DFC_HV_PFLAGS;
  localparam POST_W = `DFC_META_W + `DFC_LS_W + 16;
  localparam STASH_COUNT_W = $clog2(`DFC_EX_STASH + 1);

  // Time bus, registered once for every user
  reg     [     `DFC_TIME_W-1:0] time_reg;

  // Ingress to parser
  wire                           ing_valid;
  wire                           ing_upd;
  wire    [      `DFC_WIN_W-1:0] ing_data;
  wire    [     `DFC_META_W-1:0] ing_meta;
  wire    [                 1:0] ev_started;
  wire    [                 1:0] ev_accepted;
  wire    [                 1:0] ev_overflow;
  wire    [                 1:0] ev_frame_err;
  wire    [                 1:0] end_valid;
  wire    [      `DFC_LEN_W-1:0] end_len0;
  wire    [      `DFC_LEN_W-1:0] end_len1;

  // Parser to compress
  wire                           parse_valid;
  wire                           parse_upd;
  wire    [       `DFC_HV_W-1:0] parse_hv;
  wire    [     `DFC_META_W-1:0] parse_meta;
  wire                           parse_err;
  wire    [                 1:0] ev_parse_err;

  // Compress to stage 0
  wire                           cmp_valid;
  wire                           cmp_upd;
  wire    [       `DFC_HV_W-1:0] cmp_hv;
  wire    [      `DFC_CLS_W-1:0] cmp_cls;
  wire    [     `DFC_META_W-1:0] cmp_meta;
  reg     [       `DFC_LS_W-1:0] init_ls;

  // Stage chain, entry s feeds stage s
  wire    [        NUM_STAGES:0] chain_valid;
  wire    [        NUM_STAGES:0] chain_upd;
  wire    [       `DFC_HV_W-1:0] chain_hv            [  0:NUM_STAGES];
  wire    [      `DFC_CLS_W-1:0] chain_cls           [  0:NUM_STAGES];
  wire    [     `DFC_META_W-1:0] chain_meta          [  0:NUM_STAGES];
  wire    [       `DFC_LS_W-1:0] chain_ls            [  0:NUM_STAGES];

  // Post section and result
  wire    [          POST_W-1:0] post_in;
  wire                           post_valid;
  // Read by the bound core checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           post_upd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [          POST_W-1:0] post_out;
  wire    [               127:0] dscp_color;
  wire                           rss_valid;
  wire    [                31:0] rss_hash;
  wire    [`DFC_ACT_QUEUE_W-1:0] rss_queue;
  wire    [                 1:0] meter_color;
  wire                           meter_drop;

  // Configuration
  wire    [                15:0] vxlan_port;
  wire    [                15:0] geneve_port;
  wire    [                15:0] gtpu_port;
  wire    [    `DFC_GROUP_W-1:0] start_group0;
  wire    [    `DFC_GROUP_W-1:0] start_group1;
  wire    [`DFC_ACT_QUEUE_W-1:0] default_queue0;
  wire    [`DFC_ACT_QUEUE_W-1:0] default_queue1;
  wire    [       `DFC_EV_W-1:0] stat_evt;
  reg     [    `DFC_AXIL_DW-1:0] stash_stage;

  // Commit handshake
  wire                           commit_valid;
  wire    [     `DFC_TIME_W-1:0] commit_time;
  wire                           commit_switch;
  wire                           active_epoch;
  wire                           view_copy;
  wire                           view_copy_epoch;

  // Update bus
  wire                           upd_valid;
  wire    [      `DFC_TGT_W-1:0] upd_target;
  wire    [                 1:0] upd_stage;
  wire    [   `DFC_UPD_OP_W-1:0] upd_op;
  wire    [ `DFC_UPD_ADDR_W-1:0] upd_addr;
  wire    [                 1:0] upd_vis_we;
  wire    [                 1:0] upd_vis_val;
  wire    [ `DFC_UPD_MASK_W-1:0] upd_mask;
  wire    [ `DFC_UPD_DATA_W-1:0] upd_data;
  wire                           upd_ready;
  wire                           upd_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] upd_rsp_data;
  wire                           cmp_upd_ready;
  wire                           cmp_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] cmp_rsp_data;
  wire    [      NUM_STAGES-1:0] stage_upd_ready;
  wire    [      NUM_STAGES-1:0] stage_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] stage_rsp_data      [0:NUM_STAGES-1];
  wire                           rss_upd_ready;
  wire                           rss_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] rss_rsp_data;
  wire                           cntmtr_upd_ready;
  wire                           cntmtr_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] cntmtr_rsp_data;
  reg     [  `DFC_UPD_RSP_W-1:0] rsp_data_any;

  // Update bus behind the compress and post section hops
  wire                           cmp_bus_valid;
  wire    [      `DFC_TGT_W-1:0] cmp_bus_target;
  wire    [                 1:0] cmp_bus_stage;
  wire    [   `DFC_UPD_OP_W-1:0] cmp_bus_op;
  wire    [ `DFC_UPD_ADDR_W-1:0] cmp_bus_addr;
  wire    [                 1:0] cmp_bus_vis_we;
  wire    [                 1:0] cmp_bus_vis_val;
  wire    [ `DFC_UPD_MASK_W-1:0] cmp_bus_mask;
  wire    [ `DFC_UPD_DATA_W-1:0] cmp_bus_data;
  wire                           cmp_bus_copy;
  wire                           cmp_bus_copy_epoch;
  wire                           cmp_hop_ready;
  wire                           cmp_hop_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] cmp_hop_rsp_data;
  wire                           post_bus_valid;
  wire    [      `DFC_TGT_W-1:0] post_bus_target;
  wire    [                 1:0] post_bus_stage;
  wire    [   `DFC_UPD_OP_W-1:0] post_bus_op;
  wire    [ `DFC_UPD_ADDR_W-1:0] post_bus_addr;
  wire    [                 1:0] post_bus_vis_we;
  wire    [                 1:0] post_bus_vis_val;
  wire    [ `DFC_UPD_MASK_W-1:0] post_bus_mask;
  wire    [ `DFC_UPD_DATA_W-1:0] post_bus_data;
  // The post section units keep no epoch views
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           post_bus_copy;
  wire                           post_bus_copy_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           post_hop_ready;
  wire                           post_hop_rsp_valid;
  wire    [  `DFC_UPD_RSP_W-1:0] post_hop_rsp_data;

  // Update engine statistics
  wire                           ev_cmd_done;
  wire    [                 6:0] ev_cmd_err;
  wire                           ev_commit;
  wire                           ev_ex_refused;

  // Visibility query
  wire    [      `DFC_TGT_W-1:0] vq_target;
  wire    [                 1:0] vq_stage;
  wire    [ `DFC_UPD_ADDR_W-1:0] vq_addr;
  wire    [               127:0] vq_vis;
  wire    [               127:0] cmp_vq_vis;
  wire    [               127:0] stage_vq_vis        [0:NUM_STAGES-1];
  reg     [               127:0] stage_vq_sel;
  reg                            vq_compress_reg;
  reg     [                 1:0] vq_stage_reg;

  wire    [   STASH_COUNT_W-1:0] stash_count         [0:NUM_STAGES-1];

  integer                        stage_index;

  // Register the time bus
  always @(posedge clk) begin
    time_reg <= time_ns;
  end

  // Capture and slot issue
  dfc_ingress u_ingress (
      .clk           (clk),
      .rst           (rst),
      .por           (por),
      .time_ns       (time_reg),
      .s_port0_tvalid(s_port0_tvalid),
      .s_port0_tdata (s_port0_tdata),
      .s_port0_tkeep (s_port0_tkeep),
      .s_port0_tlast (s_port0_tlast),
      .s_port0_tuser (s_port0_tuser),
      .s_port1_tvalid(s_port1_tvalid),
      .s_port1_tdata (s_port1_tdata),
      .s_port1_tkeep (s_port1_tkeep),
      .s_port1_tlast (s_port1_tlast),
      .s_port1_tuser (s_port1_tuser),
      .commit_valid  (commit_valid),
      .commit_time   (commit_time),
      .commit_switch (commit_switch),
      .active_epoch  (active_epoch),
      .hdr_valid     (ing_valid),
      .hdr_upd       (ing_upd),
      .hdr_data      (ing_data),
      .hdr_meta      (ing_meta),
      .ev_started    (ev_started),
      .ev_accepted   (ev_accepted),
      .ev_overflow   (ev_overflow),
      .ev_frame_err  (ev_frame_err),
      .end_valid     (end_valid),
      .end_len0      (end_len0),
      .end_len1      (end_len1)
  );

  // Header vector
  dfc_parser u_parser (
      .clk        (clk),
      .rst        (rst),
      .in_valid   (ing_valid),
      .in_upd     (ing_upd),
      .in_data    (ing_data),
      .in_meta    (ing_meta),
      .vxlan_port (vxlan_port),
      .geneve_port(geneve_port),
      .gtpu_port  (gtpu_port),
      .out_valid  (parse_valid),
      .out_upd    (parse_upd),
      .out_hv     (parse_hv),
      .out_meta   (parse_meta)
  );

  // Flag bits 7:0 sit in the second byte of the field, which is in network order
  assign parse_err = parse_hv[8*(PFLAGS_BYTE+1)+`DFC_PF_PARSE_ERR];
  assign ev_parse_err[0] = parse_valid && parse_err && !parse_meta[`DFC_META_PORT];
  assign ev_parse_err[1] = parse_valid && parse_err && parse_meta[`DFC_META_PORT];

  // Register the update bus beside compress
  dfc_update_hop u_cmp_hop (
      .clk              (clk),
      .rst              (rst),
      .s_upd_valid      (upd_valid),
      .s_upd_target     (upd_target),
      .s_upd_stage      (upd_stage),
      .s_upd_op         (upd_op),
      .s_upd_addr       (upd_addr),
      .s_upd_vis_we     (upd_vis_we),
      .s_upd_vis_val    (upd_vis_val),
      .s_upd_mask       (upd_mask),
      .s_upd_data       (upd_data),
      .s_view_copy      (view_copy),
      .s_view_copy_epoch(view_copy_epoch),
      .s_upd_ready      (cmp_hop_ready),
      .s_upd_rsp_valid  (cmp_hop_rsp_valid),
      .s_upd_rsp_data   (cmp_hop_rsp_data),
      .m_upd_valid      (cmp_bus_valid),
      .m_upd_target     (cmp_bus_target),
      .m_upd_stage      (cmp_bus_stage),
      .m_upd_op         (cmp_bus_op),
      .m_upd_addr       (cmp_bus_addr),
      .m_upd_vis_we     (cmp_bus_vis_we),
      .m_upd_vis_val    (cmp_bus_vis_val),
      .m_upd_mask       (cmp_bus_mask),
      .m_upd_data       (cmp_bus_data),
      .m_view_copy      (cmp_bus_copy),
      .m_view_copy_epoch(cmp_bus_copy_epoch),
      .m_upd_ready      (cmp_upd_ready),
      .m_upd_rsp_valid  (cmp_rsp_valid),
      .m_upd_rsp_data   (cmp_rsp_data)
  );

  // Class codes
  dfc_compress #(
      .LPM_ENTRIES(LPM_ENTRIES),
      .RNG_ENTRIES(RNG_ENTRIES)
  ) u_compress (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (parse_valid),
      .in_upd         (parse_upd),
      .in_hv          (parse_hv),
      .in_meta        (parse_meta),
      .out_valid      (cmp_valid),
      .out_upd        (cmp_upd),
      .out_hv         (cmp_hv),
      .out_cls        (cmp_cls),
      .out_meta       (cmp_meta),
      .upd_valid      (cmp_bus_valid),
      .upd_target     (cmp_bus_target),
      .upd_stage      (cmp_bus_stage),
      .upd_op         (cmp_bus_op),
      .upd_addr       (cmp_bus_addr),
      .upd_vis_we     (cmp_bus_vis_we),
      .upd_vis_val    (cmp_bus_vis_val),
      .upd_mask       (cmp_bus_mask),
      .upd_data       (cmp_bus_data),
      .view_copy      (cmp_bus_copy),
      .view_copy_epoch(cmp_bus_copy_epoch),
      .upd_ready      (cmp_upd_ready),
      .upd_rsp_valid  (cmp_rsp_valid),
      .upd_rsp_data   (cmp_rsp_data),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr[`DFC_UPD_VQ_W-1:0]),
      .vq_vis         (cmp_vq_vis)
  );

  // Start the lookup state
  always @(*) begin
    init_ls = {`DFC_LS_W{1'b0}};
    init_ls[`DFC_LS_ACTIVE] = !cmp_meta[`DFC_META_FRAME_ERR];
    init_ls[`DFC_LS_GROUP+:`DFC_GROUP_W] = cmp_meta[`DFC_META_PORT] ? start_group1 : start_group0;
  end

  assign chain_valid[0] = cmp_valid;
  assign chain_upd[0]   = cmp_upd;
  assign chain_hv[0]    = cmp_hv;
  assign chain_cls[0]   = cmp_cls;
  assign chain_meta[0]  = cmp_meta;
  assign chain_ls[0]    = init_ls;

  // Lookup stages
  genvar stage;
  generate
    for (stage = 0; stage < NUM_STAGES; stage = stage + 1) begin : g_stage
      dfc_stage #(
          .STAGE     (stage),
          .NUM_STAGES(NUM_STAGES),
          .WC_RULES  (WC_RULES),
          .EX_BUCKETS(EX_BUCKETS),
          .WC_ROWS   (WC_ROWS),
          .GROUPS    (GROUPS)
      ) u_stage (
          .clk            (clk),
          .rst            (rst),
          .in_valid       (chain_valid[stage]),
          .in_upd         (chain_upd[stage]),
          .in_meta        (chain_meta[stage]),
          .in_hv          (chain_hv[stage]),
          .in_cls         (chain_cls[stage]),
          .in_ls          (chain_ls[stage]),
          .out_valid      (chain_valid[stage+1]),
          .out_upd        (chain_upd[stage+1]),
          .out_meta       (chain_meta[stage+1]),
          .out_hv         (chain_hv[stage+1]),
          .out_cls        (chain_cls[stage+1]),
          .out_ls         (chain_ls[stage+1]),
          .upd_valid      (upd_valid),
          .upd_target     (upd_target),
          .upd_stage      (upd_stage),
          .upd_op         (upd_op),
          .upd_addr       (upd_addr),
          .upd_vis_we     (upd_vis_we),
          .upd_vis_val    (upd_vis_val),
          .upd_mask       (upd_mask),
          .upd_data       (upd_data),
          .view_copy      (view_copy),
          .view_copy_epoch(view_copy_epoch),
          .upd_ready      (stage_upd_ready[stage]),
          .upd_rsp_valid  (stage_rsp_valid[stage]),
          .upd_rsp_data   (stage_rsp_data[stage]),
          .vq_target      (vq_target),
          .vq_stage       (vq_stage),
          .vq_addr        (vq_addr),
          .vq_vis         (stage_vq_vis[stage]),
          .stash_count    (stash_count[stage])
      );
    end
  endgenerate

  // Header state beside RSS and the counters and meters
  assign post_in = {
    chain_hv[NUM_STAGES][8*PFLAGS_BYTE+:8],
    chain_hv[NUM_STAGES][8*(PFLAGS_BYTE+1)+:8],
    chain_ls[NUM_STAGES],
    chain_meta[NUM_STAGES]
  };

  dfc_pipe #(
      .DEPTH (`DFC_POST_LAT),
      .DATA_W(POST_W)
  ) u_post (
      .clk      (clk),
      .rst      (rst),
      .in_valid (chain_valid[NUM_STAGES]),
      .in_upd   (chain_upd[NUM_STAGES]),
      .in_data  (post_in),
      .out_valid(post_valid),
      .out_upd  (post_upd),
      .out_data (post_out)
  );

  // Register the update bus beside RSS and the counters and meters
  dfc_update_hop u_post_hop (
      .clk              (clk),
      .rst              (rst),
      .s_upd_valid      (upd_valid),
      .s_upd_target     (upd_target),
      .s_upd_stage      (upd_stage),
      .s_upd_op         (upd_op),
      .s_upd_addr       (upd_addr),
      .s_upd_vis_we     (upd_vis_we),
      .s_upd_vis_val    (upd_vis_val),
      .s_upd_mask       (upd_mask),
      .s_upd_data       (upd_data),
      .s_view_copy      (view_copy),
      .s_view_copy_epoch(view_copy_epoch),
      .s_upd_ready      (post_hop_ready),
      .s_upd_rsp_valid  (post_hop_rsp_valid),
      .s_upd_rsp_data   (post_hop_rsp_data),
      .m_upd_valid      (post_bus_valid),
      .m_upd_target     (post_bus_target),
      .m_upd_stage      (post_bus_stage),
      .m_upd_op         (post_bus_op),
      .m_upd_addr       (post_bus_addr),
      .m_upd_vis_we     (post_bus_vis_we),
      .m_upd_vis_val    (post_bus_vis_val),
      .m_upd_mask       (post_bus_mask),
      .m_upd_data       (post_bus_data),
      .m_view_copy      (post_bus_copy),
      .m_view_copy_epoch(post_bus_copy_epoch),
      .m_upd_ready      (rss_upd_ready || cntmtr_upd_ready),
      .m_upd_rsp_valid  (rss_rsp_valid || cntmtr_rsp_valid),
      .m_upd_rsp_data   (rss_rsp_data | cntmtr_rsp_data)
  );

  // RSS hash and indirection
  dfc_rss #(
      .RSS_CONTEXTS(RSS_CONTEXTS)
  ) u_rss (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (chain_valid[NUM_STAGES]),
      .in_upd       (chain_upd[NUM_STAGES]),
      .in_meta      (chain_meta[NUM_STAGES]),
      .in_hv        (chain_hv[NUM_STAGES]),
      .in_ls        (chain_ls[NUM_STAGES]),
      .out_rss_valid(rss_valid),
      .out_rss_hash (rss_hash),
      .out_rss_queue(rss_queue),
      .upd_valid    (post_bus_valid),
      .upd_target   (post_bus_target),
      .upd_stage    (post_bus_stage),
      .upd_op       (post_bus_op),
      .upd_addr     (post_bus_addr),
      .upd_vis_we   (post_bus_vis_we),
      .upd_vis_val  (post_bus_vis_val),
      .upd_mask     (post_bus_mask),
      .upd_data     (post_bus_data),
      .upd_ready    (rss_upd_ready),
      .upd_rsp_valid(rss_rsp_valid),
      .upd_rsp_data (rss_rsp_data)
  );

  // Counters and meters
  dfc_cntmtr #(
      .DIRECTION(DIRECTION),
      .COUNTERS (COUNTERS),
      .METERS   (METERS),
      .L        (L)
  ) u_cntmtr (
      .clk           (clk),
      .rst           (rst),
      .time_ns       (time_reg),
      .in_valid      (chain_valid[NUM_STAGES]),
      .in_upd        (chain_upd[NUM_STAGES]),
      .in_meta       (chain_meta[NUM_STAGES]),
      .in_ls         (chain_ls[NUM_STAGES]),
      .in_hv         (chain_hv[NUM_STAGES]),
      .dscp_color    (dscp_color),
      .end_valid     (end_valid),
      .end_len0      (end_len0),
      .end_len1      (end_len1),
      .out_color     (meter_color),
      .out_meter_drop(meter_drop),
      .upd_valid     (post_bus_valid),
      .upd_target    (post_bus_target),
      .upd_stage     (post_bus_stage),
      .upd_op        (post_bus_op),
      .upd_addr      (post_bus_addr),
      .upd_vis_we    (post_bus_vis_we),
      .upd_vis_val   (post_bus_vis_val),
      .upd_mask      (post_bus_mask),
      .upd_data      (post_bus_data),
      .upd_ready     (cntmtr_upd_ready),
      .upd_rsp_valid (cntmtr_rsp_valid),
      .upd_rsp_data  (cntmtr_rsp_data)
  );

  // Result record
  dfc_result u_result (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (post_valid),
      .in_meta       (post_out[0+:`DFC_META_W]),
      .in_ls         (post_out[`DFC_META_W+:`DFC_LS_W]),
      .in_pflags     (post_out[`DFC_META_W+`DFC_LS_W+:16]),
      .in_rss_hash   (rss_hash),
      .in_rss_valid  (rss_valid),
      .in_rss_queue  (rss_queue),
      .in_color      (meter_color),
      .in_meter_drop (meter_drop),
      .default_queue0(default_queue0),
      .default_queue1(default_queue1),
      .m_res_valid   (m_res_tvalid),
      .m_res_data    (m_res_tdata)
  );

  // Command decoder and update engine
  dfc_update #(
      .DIRECTION   (DIRECTION),
      .NUM_STAGES  (NUM_STAGES),
      .WC_RULES    (WC_RULES),
      .EX_BUCKETS  (EX_BUCKETS),
      .L           (L),
      .LPM_ENTRIES (LPM_ENTRIES),
      .RNG_ENTRIES (RNG_ENTRIES),
      .COUNTERS    (COUNTERS),
      .METERS      (METERS),
      .RSS_CONTEXTS(RSS_CONTEXTS)
  ) u_update (
      .clk            (clk),
      .rst            (rst),
      .s_cmd_tvalid   (s_cmd_tvalid),
      .s_cmd_tready   (s_cmd_tready),
      .s_cmd_tdata    (s_cmd_tdata),
      .s_cmd_tlast    (s_cmd_tlast),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .commit_valid   (commit_valid),
      .commit_time    (commit_time),
      .commit_switch  (commit_switch),
      .active_epoch   (active_epoch),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .upd_valid      (upd_valid),
      .upd_target     (upd_target),
      .upd_stage      (upd_stage),
      .upd_op         (upd_op),
      .upd_addr       (upd_addr),
      .upd_vis_we     (upd_vis_we),
      .upd_vis_val    (upd_vis_val),
      .upd_mask       (upd_mask),
      .upd_data       (upd_data),
      .upd_ready      (upd_ready),
      .upd_rsp_valid  (upd_rsp_valid),
      .upd_rsp_data   (upd_rsp_data),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (vq_vis),
      .ev_cmd_done    (ev_cmd_done),
      .ev_cmd_err     (ev_cmd_err),
      .ev_commit      (ev_commit),
      .ev_ex_refused  (ev_ex_refused)
  );

  // Combine the registered update replies
  always @(*) begin
    rsp_data_any = cmp_hop_rsp_data | post_hop_rsp_data;
    for (stage_index = 0; stage_index < NUM_STAGES; stage_index = stage_index + 1) begin
      rsp_data_any = rsp_data_any | stage_rsp_data[stage_index];
    end
  end

  assign upd_ready = cmp_hop_ready || (|stage_upd_ready) || post_hop_ready;
  assign upd_rsp_valid = cmp_hop_rsp_valid || (|stage_rsp_valid) || post_hop_rsp_valid;
  assign upd_rsp_data = rsp_data_any;

  // Steer the visibility reply, which comes a cycle after the query
  always @(posedge clk) begin
    if (rst) begin
      vq_compress_reg <= 1'b0;
      vq_stage_reg    <= 2'd0;
    end else begin
      vq_compress_reg <= (vq_target == `DFC_TGT_COMPRESS);
      vq_stage_reg    <= vq_stage;
    end
  end

  always @(*) begin
    stage_vq_sel = 128'd0;
    for (stage_index = 0; stage_index < NUM_STAGES; stage_index = stage_index + 1) begin
      if (vq_stage_reg == stage_index[1:0]) begin
        stage_vq_sel = stage_vq_vis[stage_index];
      end
    end
  end

  assign vq_vis = vq_compress_reg ? cmp_vq_vis : stage_vq_sel;

  // Place each stage's stash occupancy in its byte
  always @(*) begin
    stash_stage = {`DFC_AXIL_DW{1'b0}};
    for (stage_index = 0; stage_index < NUM_STAGES; stage_index = stage_index + 1) begin
      stash_stage[8*stage_index+:STASH_COUNT_W] = stash_count[stage_index];
    end
  end

  // Statistic events
  assign stat_evt[`DFC_EV_P0_STARTED]   = ev_started[0];
  assign stat_evt[`DFC_EV_P0_ACCEPTED]  = ev_accepted[0];
  assign stat_evt[`DFC_EV_P0_OVERFLOW]  = ev_overflow[0];
  assign stat_evt[`DFC_EV_P0_FRAME_ERR] = ev_frame_err[0];
  assign stat_evt[`DFC_EV_P0_PARSE_ERR] = ev_parse_err[0];
  assign stat_evt[`DFC_EV_P1_STARTED]   = ev_started[1];
  assign stat_evt[`DFC_EV_P1_ACCEPTED]  = ev_accepted[1];
  assign stat_evt[`DFC_EV_P1_OVERFLOW]  = ev_overflow[1];
  assign stat_evt[`DFC_EV_P1_FRAME_ERR] = ev_frame_err[1];
  assign stat_evt[`DFC_EV_P1_PARSE_ERR] = ev_parse_err[1];
  assign stat_evt[`DFC_EV_CMD_DONE]     = ev_cmd_done;
  assign stat_evt[`DFC_EV_CMD_ERR+:7]   = ev_cmd_err;
  assign stat_evt[`DFC_EV_COMMIT]       = ev_commit;
  assign stat_evt[`DFC_EV_EX_REFUSED]   = ev_ex_refused;

  // Registers
  dfc_regs #(
      .DIRECTION (DIRECTION),
      .NUM_STAGES(NUM_STAGES),
      .WC_RULES  (WC_RULES),
      .EX_BUCKETS(EX_BUCKETS),
      .LATENCY   (L)
  ) u_regs (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .stat_evt      (stat_evt),
      .stash_stage   (stash_stage),
      .vxlan_port    (vxlan_port),
      .geneve_port   (geneve_port),
      .gtpu_port     (gtpu_port),
      .start_group0  (start_group0),
      .start_group1  (start_group1),
      .default_queue0(default_queue0),
      .default_queue1(default_queue1),
      .dscp_color    (dscp_color),
      .irq           (irq)
  );

endmodule
