// Configuration and statistics registers

`include "dfc_defs.vh"

module dfc_regs #(
    parameter DIRECTION  = 0,
    parameter NUM_STAGES = 4,
    parameter WC_RULES   = 1024,
    parameter EX_BUCKETS = 1024,
    parameter LATENCY    = `DFC_L(4)
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    // Every register is a whole word, so the byte offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DFC_AXIL_AW-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [    `DFC_AXIL_DW-1:0] s_axil_wdata,
    input  wire [  `DFC_AXIL_DW/8-1:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DFC_AXIL_AW-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [    `DFC_AXIL_DW-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    input  wire [       `DFC_EV_W-1:0] stat_evt,
    // A stage's count fills the low bits of its byte
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DFC_AXIL_DW-1:0] stash_stage,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                15:0] vxlan_port,
    output wire [                15:0] geneve_port,
    output wire [                15:0] gtpu_port,
    output wire [    `DFC_GROUP_W-1:0] start_group0,
    output wire [    `DFC_GROUP_W-1:0] start_group1,
    output wire [`DFC_ACT_QUEUE_W-1:0] default_queue0,
    output wire [`DFC_ACT_QUEUE_W-1:0] default_queue1,
    output wire [               127:0] dscp_color,
    output wire                        irq
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_MULTIPLE_IN(WC_RULES, `DFC_WC_SEG_RULES, 1024)) begin : g_bad_wc_rules
      dfc_bad_size_WC_RULES_not_multiple_of_64_from_64_to_1024 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(EX_BUCKETS, 256, 1024)) begin : g_bad_ex_buckets
      dfc_bad_size_EX_BUCKETS_not_power_of_two_from_256_to_1024 u_bad ();
    end
  endgenerate

  localparam DW = `DFC_AXIL_DW;
  localparam WORD_W = `DFC_AXIL_AW - 2;
  localparam [DW-1:0] BLOCK_ID = 32'h44464310;
  localparam RESP_OKAY = 2'b00;

  // Word addresses
  localparam [WORD_W-1:0] ADDR_ID = 10'h000;
  localparam [WORD_W-1:0] ADDR_BUILD = 10'h001;
  localparam [WORD_W-1:0] ADDR_SIZES = 10'h002;
  localparam [WORD_W-1:0] ADDR_IRQ_STATUS = 10'h004;
  localparam [WORD_W-1:0] ADDR_IRQ_ENABLE = 10'h005;
  localparam [WORD_W-1:0] ADDR_VXLAN_PORT = 10'h008;
  localparam [WORD_W-1:0] ADDR_GENEVE_PORT = 10'h009;
  localparam [WORD_W-1:0] ADDR_GTPU_PORT = 10'h00A;
  localparam [WORD_W-1:0] ADDR_PORT0_CFG = 10'h00C;
  localparam [WORD_W-1:0] ADDR_PORT1_CFG = 10'h00D;
  localparam [WORD_W-1:0] ADDR_DSCP_COLOR = 10'h010;
  localparam [WORD_W-1:0] ADDR_P0_STATS = 10'h040;
  localparam [WORD_W-1:0] ADDR_P1_STATS = 10'h048;
  localparam [WORD_W-1:0] ADDR_CMD_STATS = 10'h050;
  localparam [WORD_W-1:0] ADDR_STASH_USED = 10'h05A;
  localparam [WORD_W-1:0] ADDR_STASH_HIGH = 10'h05B;
  localparam [WORD_W-1:0] ADDR_STASH_STAGE = 10'h05C;

  // Statistic groups
  localparam PORT_EVENTS = `DFC_EV_P1_STARTED - `DFC_EV_P0_STARTED;
  localparam CMD_BASE = `DFC_EV_CMD_DONE;

  // Events raised by the parser and the update engine, behind the ports
  localparam [`DFC_EV_W-1:0] EVENT_ONE = 1;
  localparam [`DFC_EV_W-1:0] BEHIND_EVENTS = ({`DFC_EV_W{1'b1}} << `DFC_EV_CMD_DONE) |
      (EVENT_ONE << `DFC_EV_P0_PARSE_ERR) | (EVENT_ONE << `DFC_EV_P1_PARSE_ERR);

  // Stash occupancy, one byte per stage
  localparam STAGE_SLOTS = DW / 8;
  localparam STASH_COUNT_W = $clog2(`DFC_EX_STASH + 1);
  localparam STASH_SUM_W = 7;

  localparam [DW-1:0] BUILD_WORD = {16'd0, LATENCY[7:0], DIRECTION[3:0], NUM_STAGES[3:0]};
  localparam CFG_GROUP = 0;
  localparam CFG_QUEUE = 16;

  localparam [DW-1:0] SIZES_WORD = {EX_BUCKETS[15:0], WC_RULES[15:0]};

  // Write channel
  reg                            aw_full_reg;
  reg     [          WORD_W-1:0] aw_word_reg;
  reg                            w_full_reg;
  reg     [              DW-1:0] w_data_reg;
  reg     [            DW/8-1:0] w_strb_reg;
  reg                            bvalid_reg;
  wire                           write_go;
  wire    [              DW-1:0] write_mask;

  // Read channel
  reg                            rvalid_reg;
  reg     [              DW-1:0] rdata_reg;
  reg     [              DW-1:0] read_word;
  wire                           read_go;
  wire    [          WORD_W-1:0] read_addr;

  // Configuration
  reg     [      `DFC_IRQ_W-1:0] irq_status_reg;
  reg     [      `DFC_IRQ_W-1:0] irq_enable_reg;
  reg     [                15:0] vxlan_port_reg;
  reg     [                15:0] geneve_port_reg;
  reg     [                15:0] gtpu_port_reg;
  reg     [    `DFC_GROUP_W-1:0] start_group_reg  [          0:1];
  reg     [`DFC_ACT_QUEUE_W-1:0] default_queue_reg[          0:1];
  reg     [              DW-1:0] dscp_color_reg   [          0:3];

  // Statistics
  reg     [              DW-1:0] stat_count_reg   [0:`DFC_EV_W-1];
  wire                           rst_tail;
  wire    [       `DFC_EV_W-1:0] stat_take;
  reg     [              DW-1:0] stash_stage_word;
  reg     [     STASH_SUM_W-1:0] stash_sum;
  reg     [              DW-1:0] stash_stage_reg;
  reg     [     STASH_SUM_W-1:0] stash_used_reg;
  reg     [     STASH_SUM_W-1:0] stash_high_reg;
  wire    [      `DFC_IRQ_W-1:0] irq_set;

  wire    [              DW-1:0] port_cfg_read    [          0:1];

  // Register contents after the pending write
  wire    [      `DFC_IRQ_W-1:0] new_irq_enable;
  wire    [                15:0] new_vxlan_port;
  wire    [                15:0] new_geneve_port;
  wire    [                15:0] new_gtpu_port;
  wire                           cfg_port;
  wire    [    `DFC_GROUP_W-1:0] new_group;
  wire    [`DFC_ACT_QUEUE_W-1:0] new_queue;
  wire    [              DW-1:0] new_dscp_color;

  integer                        index;

  // Port configuration as read
  assign port_cfg_read[0] = {
    {(DW - CFG_QUEUE - `DFC_ACT_QUEUE_W) {1'b0}},
    default_queue_reg[0],
    {(CFG_QUEUE - `DFC_GROUP_W) {1'b0}},
    start_group_reg[0]
  };
  assign port_cfg_read[1] = {
    {(DW - CFG_QUEUE - `DFC_ACT_QUEUE_W) {1'b0}},
    default_queue_reg[1],
    {(CFG_QUEUE - `DFC_GROUP_W) {1'b0}},
    start_group_reg[1]
  };

  // Accept one write at a time
  assign s_axil_awready = !rst && !aw_full_reg && !bvalid_reg;
  assign s_axil_wready = !rst && !w_full_reg && !bvalid_reg;
  assign write_go = aw_full_reg && w_full_reg && !bvalid_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end
      if (write_go) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_reg <= s_axil_awaddr[`DFC_AXIL_AW-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp  = RESP_OKAY;

  // Expand byte strobes
  genvar lane;
  generate
    for (lane = 0; lane < DW / 8; lane = lane + 1) begin : g_lane
      assign write_mask[8*lane+:8] = {8{w_strb_reg[lane]}};
    end
  endgenerate

  // Strobed fields of the pending write
  assign new_irq_enable = (irq_enable_reg & ~write_mask[`DFC_IRQ_W-1:0]) | (w_data_reg[`DFC_IRQ_W-1:0] & write_mask[`DFC_IRQ_W-1:0]);
  assign new_vxlan_port = (vxlan_port_reg & ~write_mask[15:0]) | (w_data_reg[15:0] & write_mask[15:0]);
  assign new_geneve_port = (geneve_port_reg & ~write_mask[15:0]) | (w_data_reg[15:0] & write_mask[15:0]);
  assign new_gtpu_port = (gtpu_port_reg & ~write_mask[15:0]) | (w_data_reg[15:0] & write_mask[15:0]);
  assign cfg_port = aw_word_reg[0];
  assign new_group = (start_group_reg[cfg_port] & ~write_mask[CFG_GROUP+:`DFC_GROUP_W]) |
      (w_data_reg[CFG_GROUP+:`DFC_GROUP_W] & write_mask[CFG_GROUP+:`DFC_GROUP_W]);
  assign new_queue = (default_queue_reg[cfg_port] & ~write_mask[CFG_QUEUE+:`DFC_ACT_QUEUE_W]) |
      (w_data_reg[CFG_QUEUE+:`DFC_ACT_QUEUE_W] & write_mask[CFG_QUEUE+:`DFC_ACT_QUEUE_W]);
  assign new_dscp_color = (dscp_color_reg[aw_word_reg[1:0]] & ~write_mask) | (w_data_reg & write_mask);

  // Ignore the units behind the ports until their reset copies have cleared
  // them. The ingress events are taken from the first cycle after the reset.
  dfc_reset_tail #(
      .TAIL(`DFC_RST_TAIL)
  ) u_tail (
      .clk     (clk),
      .rst     (rst),
      .rst_tail(rst_tail)
  );

  assign stat_take = stat_evt & ~({`DFC_EV_W{rst_tail}} & BEHIND_EVENTS);

  // Interrupt sources
  assign irq_set[`DFC_IRQ_P0_OVERFLOW] = stat_take[`DFC_EV_P0_OVERFLOW];
  assign irq_set[`DFC_IRQ_P1_OVERFLOW] = stat_take[`DFC_EV_P1_OVERFLOW];
  assign irq_set[`DFC_IRQ_CMD_ERR] = |stat_take[`DFC_EV_COMMIT-1:`DFC_EV_CMD_ERR];
  assign irq_set[`DFC_IRQ_EX_REFUSED] = stat_take[`DFC_EV_EX_REFUSED];
  assign irq_set[`DFC_IRQ_P0_FRAME_ERR] = stat_take[`DFC_EV_P0_FRAME_ERR];
  assign irq_set[`DFC_IRQ_P1_FRAME_ERR] = stat_take[`DFC_EV_P1_FRAME_ERR];
  assign irq_set[`DFC_IRQ_P0_PARSE_ERR] = stat_take[`DFC_EV_P0_PARSE_ERR];
  assign irq_set[`DFC_IRQ_P1_PARSE_ERR] = stat_take[`DFC_EV_P1_PARSE_ERR];

  // Split the stash counts by stage and add them up
  always @(*) begin
    stash_stage_word = {DW{1'b0}};
    stash_sum = {STASH_SUM_W{1'b0}};
    for (index = 0; index < STAGE_SLOTS; index = index + 1) begin
      stash_stage_word[8*index+:STASH_COUNT_W] = stash_stage[8*index+:STASH_COUNT_W];
      stash_sum = stash_sum + {{(STASH_SUM_W - STASH_COUNT_W) {1'b0}}, stash_stage[8*index+:STASH_COUNT_W]};
    end
  end

  // Register writes
  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg       <= {`DFC_IRQ_W{1'b0}};
      irq_enable_reg       <= {`DFC_IRQ_W{1'b0}};
      vxlan_port_reg       <= `DFC_VXLAN_PORT;
      geneve_port_reg      <= `DFC_GENEVE_PORT;
      gtpu_port_reg        <= `DFC_GTPU_PORT;
      start_group_reg[0]   <= {`DFC_GROUP_W{1'b0}};
      start_group_reg[1]   <= {`DFC_GROUP_W{1'b0}};
      default_queue_reg[0] <= {`DFC_ACT_QUEUE_W{1'b0}};
      default_queue_reg[1] <= {`DFC_ACT_QUEUE_W{1'b0}};
      for (index = 0; index < 4; index = index + 1) begin
        dscp_color_reg[index] <= {DW{1'b0}};
      end
    end else begin
      // A hardware set wins over a clear in the same cycle
      if (write_go && (aw_word_reg == ADDR_IRQ_STATUS)) begin
        irq_status_reg <= (irq_status_reg & ~(w_data_reg[`DFC_IRQ_W-1:0] & write_mask[`DFC_IRQ_W-1:0])) | irq_set;
      end else begin
        irq_status_reg <= irq_status_reg | irq_set;
      end

      if (write_go) begin
        case (aw_word_reg)
          ADDR_IRQ_ENABLE: begin
            irq_enable_reg <= new_irq_enable;
          end
          ADDR_VXLAN_PORT: begin
            vxlan_port_reg <= new_vxlan_port;
          end
          ADDR_GENEVE_PORT: begin
            geneve_port_reg <= new_geneve_port;
          end
          ADDR_GTPU_PORT: begin
            gtpu_port_reg <= new_gtpu_port;
          end
          ADDR_PORT0_CFG, ADDR_PORT1_CFG: begin
            start_group_reg[cfg_port]   <= new_group;
            default_queue_reg[cfg_port] <= new_queue;
          end
          ADDR_DSCP_COLOR, ADDR_DSCP_COLOR + 1, ADDR_DSCP_COLOR + 2, ADDR_DSCP_COLOR + 3: begin
            dscp_color_reg[aw_word_reg[1:0]] <= new_dscp_color;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Count statistic events
  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < `DFC_EV_W; index = index + 1) begin
        stat_count_reg[index] <= {DW{1'b0}};
      end
      stash_stage_reg <= {DW{1'b0}};
      stash_used_reg  <= {STASH_SUM_W{1'b0}};
      stash_high_reg  <= {STASH_SUM_W{1'b0}};
    end else begin
      for (index = 0; index < `DFC_EV_W; index = index + 1) begin
        if (stat_take[index]) begin
          stat_count_reg[index] <= stat_count_reg[index] + 1'b1;
        end
      end

      // Read the stash levels as after reset while the stages still clear
      if (rst_tail) begin
        stash_stage_reg <= {DW{1'b0}};
        stash_used_reg  <= {STASH_SUM_W{1'b0}};
      end else begin
        stash_stage_reg <= stash_stage_word;
        stash_used_reg  <= stash_sum;
        if (stash_sum > stash_high_reg) begin
          stash_high_reg <= stash_sum;
        end
      end
    end
  end

  // Word address of a statistic counter
  function [WORD_W-1:0] stat_addr;
    input integer event_index;
    begin
      if (event_index < `DFC_EV_P1_STARTED) begin
        stat_addr = ADDR_P0_STATS + event_index[WORD_W-1:0];
      end else if (event_index < `DFC_EV_CMD_DONE) begin
        stat_addr = ADDR_P1_STATS + event_index[WORD_W-1:0] - PORT_EVENTS[WORD_W-1:0];
      end else begin
        stat_addr = ADDR_CMD_STATS + event_index[WORD_W-1:0] - CMD_BASE[WORD_W-1:0];
      end
    end
  endfunction

  // Read one word at a time
  assign s_axil_arready = !rst && !rvalid_reg;
  assign read_go = s_axil_arvalid && s_axil_arready;
  assign read_addr = s_axil_araddr[`DFC_AXIL_AW-1:2];

  always @(*) begin
    read_word = {DW{1'b0}};
    case (read_addr)
      ADDR_ID: read_word = BLOCK_ID;
      ADDR_BUILD: read_word = BUILD_WORD;
      ADDR_SIZES: read_word = SIZES_WORD;
      ADDR_IRQ_STATUS: read_word[`DFC_IRQ_W-1:0] = irq_status_reg;
      ADDR_IRQ_ENABLE: read_word[`DFC_IRQ_W-1:0] = irq_enable_reg;
      ADDR_VXLAN_PORT: read_word[15:0] = vxlan_port_reg;
      ADDR_GENEVE_PORT: read_word[15:0] = geneve_port_reg;
      ADDR_GTPU_PORT: read_word[15:0] = gtpu_port_reg;
      ADDR_PORT0_CFG: read_word = port_cfg_read[0];
      ADDR_PORT1_CFG: read_word = port_cfg_read[1];
      ADDR_DSCP_COLOR, ADDR_DSCP_COLOR + 1, ADDR_DSCP_COLOR + 2, ADDR_DSCP_COLOR + 3: begin
        read_word = dscp_color_reg[read_addr[1:0]];
      end
      ADDR_STASH_USED: read_word[STASH_SUM_W-1:0] = stash_used_reg;
      ADDR_STASH_HIGH: read_word[STASH_SUM_W-1:0] = stash_high_reg;
      ADDR_STASH_STAGE: read_word = stash_stage_reg;
      default: begin
        for (index = 0; index < `DFC_EV_W; index = index + 1) begin
          if (read_addr == stat_addr(index)) begin
            read_word = stat_count_reg[index];
          end
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
    end else if (read_go) begin
      rvalid_reg <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      rdata_reg <= read_word;
    end
  end

  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = RESP_OKAY;

  // Configuration outputs
  assign vxlan_port = vxlan_port_reg;
  assign geneve_port = geneve_port_reg;
  assign gtpu_port = gtpu_port_reg;
  assign start_group0 = start_group_reg[0];
  assign start_group1 = start_group_reg[1];
  assign default_queue0 = default_queue_reg[0];
  assign default_queue1 = default_queue_reg[1];
  assign dscp_color = {dscp_color_reg[3], dscp_color_reg[2], dscp_color_reg[1], dscp_color_reg[0]};
  assign irq = !rst && |(irq_status_reg & irq_enable_reg);

endmodule
