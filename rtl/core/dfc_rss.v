// Receive-side scaling

`include "dfc_defs.vh"

module dfc_rss #(
    parameter RSS_CONTEXTS = 64
) (
    input wire clk,
    input wire rst,

    input wire in_valid,
    input wire in_upd,
    // Only the tuple fields, the tunnel flag, the fate and the context are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DFC_META_W-1:0] in_meta,
    input wire [`DFC_HV_W-1:0] in_hv,
    input wire [`DFC_LS_W-1:0] in_ls,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire                        out_rss_valid,
    output wire [                31:0] out_rss_hash,
    output wire [`DFC_ACT_QUEUE_W-1:0] out_rss_queue,

    input  wire                       upd_valid,
    input  wire [     `DFC_TGT_W-1:0] upd_target,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                1:0] upd_stage,
    input  wire [  `DFC_UPD_OP_W-1:0] upd_op,
    input  wire [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input  wire [                1:0] upd_vis_we,
    input  wire [                1:0] upd_vis_val,
    input  wire [`DFC_UPD_MASK_W-1:0] upd_mask,
    input  wire [`DFC_UPD_DATA_W-1:0] upd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       upd_ready,
    output wire                       upd_rsp_valid,
    output wire [ `DFC_UPD_RSP_W-1:0] upd_rsp_data
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(RSS_CONTEXTS, 2, 64)) begin : g_bad_rss_contexts
      dfc_bad_size_RSS_CONTEXTS_not_power_of_two_from_2_to_64 u_bad ();
    end
  endgenerate

  // Pipeline cycles of the RAM reads and of the last register before the output
  localparam KEY_STAGE = 1;
  localparam TABLE_STAGE = 4;
  localparam LAST_STAGE = `DFC_POST_LAT - 1;

  // Contexts, keys and hash types
  localparam CONTEXTS = RSS_CONTEXTS;
  localparam CONTEXT_W = `DFC_UPD_RSS_CONTEXT_W;
  localparam CONTEXT_SEL_W = $clog2(CONTEXTS);
  localparam KEY_BYTES = 40;
  localparam KEY_W = 8 * KEY_BYTES;
  localparam TYPE_W = 4;
  localparam TYPE_IPV4 = 0;
  localparam TYPE_IPV6 = 1;
  localparam TYPE_L4 = 2;
  localparam TYPE_INNER = 3;

  // Indirection table, one RAM word per group of 16 entries
  localparam QUEUE_W = `DFC_ACT_QUEUE_W;
  localparam GROUP_ENTRIES = 16;
  localparam ENTRY_SEL_W = 4;
  localparam GROUP_SEL_W = `DFC_UPD_RSS_GROUP_W;
  localparam TABLE_W = GROUP_ENTRIES * QUEUE_W;
  localparam TABLE_ADDR_W = CONTEXT_SEL_W + GROUP_SEL_W;
  localparam TABLE_DEPTH = 1 << TABLE_ADDR_W;

  // Tuple and hash
  localparam HASH_W = 32;
  localparam HASH_GROUP_BITS = 32;
  localparam V4_ADDR_BYTES = 4;
  localparam V6_ADDR_BYTES = 16;
  localparam PORT_BYTES = 2;
  localparam V4_ADDR_W = 2 * 8 * V4_ADDR_BYTES;
  localparam V6_ADDR_W = 2 * 8 * V6_ADDR_BYTES;
  localparam PORTS_W = 2 * 8 * PORT_BYTES;
  localparam TUPLE_W = V6_ADDR_W + PORTS_W;
  localparam HASH_KEY_W = TUPLE_W + HASH_W - 1;
  localparam LAYER_BYTES = `DFC_HV_BLOCK_BYTES;
  localparam TUNNEL_BIT = `DFC_PF_HV_BIT(`DFC_PF_TUNNEL);

  // Reset copies
  wire                        rst_unit;
  wire                        rst_tables;

  // Update request
  wire    [    CONTEXT_W-1:0] upd_context;
  wire                        upd_context_exists;
  wire    [CONTEXT_SEL_W-1:0] upd_context_sel;
  reg                         key_write_reg;
  reg     [  TABLE_STAGE-1:0] table_write_pipe_reg;
  reg     [CONTEXT_SEL_W-1:0] req_context_reg;
  reg     [  GROUP_SEL_W-1:0] req_group_reg;
  reg     [        KEY_W-1:0] req_data_reg;
  wire                        key_write;
  wire                        table_write;
  wire    [ TABLE_ADDR_W-1:0] req_table_addr;

  // Hash types and written table words, both cleared by reset
  reg     [       TYPE_W-1:0] hash_type_reg         [0:CONTEXTS-1];
  reg     [  TABLE_DEPTH-1:0] table_written_reg;

  // Cycle 0: tuple selection
  wire                        lookup;
  wire    [    CONTEXT_W-1:0] lookup_context;
  wire                        lookup_context_exists;
  wire    [CONTEXT_SEL_W-1:0] lookup_context_sel;
  wire    [       TYPE_W-1:0] hash_type;
  wire                        use_inner;
  wire    [8*LAYER_BYTES-1:0] layer;
  wire                        l3_ipv4;
  wire                        l3_ipv6;
  wire    [              7:0] l4_type;
  wire                        take_v4;
  wire                        take_v6;
  wire                        take_ports;
  reg     [    V4_ADDR_W-1:0] v4_addresses;
  reg     [    V6_ADDR_W-1:0] v6_addresses;
  reg     [      PORTS_W-1:0] ports;
  wire    [      PORTS_W-1:0] ports_taken;
  wire    [      TUPLE_W-1:0] tuple;

  // Cycles 1 to 6
  reg     [     LAST_STAGE:1] lookup_reg;
  reg     [     LAST_STAGE:1] selected_reg;
  reg     [    CONTEXT_W-1:0] context_1_reg;
  reg     [    CONTEXT_W-1:0] context_2_reg;
  reg     [    CONTEXT_W-1:0] context_3_reg;
  reg     [    CONTEXT_W-1:0] context_4_reg;
  wire    [CONTEXT_SEL_W-1:0] context_1_sel;
  wire                        context_4_exists;
  wire    [CONTEXT_SEL_W-1:0] context_4_sel;
  reg     [      TUPLE_W-1:0] tuple_1_reg;
  reg     [      TUPLE_W-1:0] tuple_2_reg;
  wire    [        KEY_W-1:0] key_rdata;
  reg     [        KEY_W-1:0] key_stream;
  wire    [       HASH_W-1:0] hash_4;
  wire    [ TABLE_ADDR_W-1:0] lookup_table_addr;
  reg     [       HASH_W-1:0] hash_5_reg;
  reg                         written_5_reg;
  wire    [      TABLE_W-1:0] table_rdata;
  wire    [      QUEUE_W-1:0] table_entry;
  reg     [       HASH_W-1:0] hash_6_reg;
  reg     [      QUEUE_W-1:0] queue_6_reg;

  // Outputs
  reg                         out_valid_reg;
  reg     [       HASH_W-1:0] out_hash_reg;
  reg     [      QUEUE_W-1:0] out_queue_reg;

  integer                     index;

  // Copy the port reset for the pipeline, and again for the hash types and
  // written flags
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_GROUP_DEPTH - `DFC_RST_UNIT_DEPTH)
  ) u_rst_tables (
      .clk    (clk),
      .rst_in (rst_unit),
      .rst_out(rst_tables)
  );

  // Give contexts past the last one of a reduced unit no storage. Updates to
  // them are dropped, and lookups read them as never written.
  assign upd_context = upd_addr[`DFC_UPD_RSS_CONTEXT+:CONTEXT_W];

  if (CONTEXTS < (1 << CONTEXT_W)) begin : g_reduced
    assign upd_context_exists    = (upd_context < CONTEXTS[CONTEXT_W-1:0]);
    assign upd_context_sel       = upd_context[CONTEXT_SEL_W-1:0];
    assign lookup_context_exists = (lookup_context < CONTEXTS[CONTEXT_W-1:0]);
    assign lookup_context_sel    = lookup_context[CONTEXT_SEL_W-1:0];
    assign context_1_sel         = context_1_reg[CONTEXT_SEL_W-1:0];
    assign context_4_exists      = (context_4_reg < CONTEXTS[CONTEXT_W-1:0]);
    assign context_4_sel         = context_4_reg[CONTEXT_SEL_W-1:0];
  end else begin : g_full
    assign upd_context_exists    = 1'b1;
    assign upd_context_sel       = upd_context;
    assign lookup_context_exists = 1'b1;
    assign lookup_context_sel    = lookup_context;
    assign context_1_sel         = context_1_reg;
    assign context_4_exists      = 1'b1;
    assign context_4_sel         = context_4_reg;
  end

  // Accept a request while the marker is here
  assign upd_ready = !rst_unit && upd_valid && (upd_target == `DFC_TGT_RSS) && in_upd;
  assign upd_rsp_valid = 1'b0;
  assign upd_rsp_data = {`DFC_UPD_RSP_W{1'b0}};

  always @(posedge clk) begin
    if (rst_unit) begin
      key_write_reg        <= 1'b0;
      table_write_pipe_reg <= {TABLE_STAGE{1'b0}};
    end else begin
      key_write_reg <= upd_ready && (upd_op == `DFC_UOP_RSS_KEY) && upd_context_exists;
      table_write_pipe_reg <= {
        table_write_pipe_reg[TABLE_STAGE-2:0],
        upd_ready && (upd_op == `DFC_UOP_RSS_TABLE) && upd_context_exists
      };
    end
  end

  // The table write waits three cycles in these registers. The next update
  // slot is 16 cycles away, so nothing overwrites them in the meantime.
  always @(posedge clk) begin
    if (upd_ready) begin
      req_context_reg <= upd_context_sel;
      req_group_reg   <= upd_addr[`DFC_UPD_RSS_GROUP+:GROUP_SEL_W];
      req_data_reg    <= upd_data[`DFC_UPD_RSS_KEY+:KEY_W];
    end
  end

  // Write the key in cycle 1 and the table in cycle 4, where the slot has no header
  assign key_write = key_write_reg;
  assign table_write = table_write_pipe_reg[TABLE_STAGE-1];
  assign req_table_addr = {req_context_reg, req_group_reg};

  // Hash types change at the handshake, so the header behind the slot sees them
  always @(posedge clk) begin
    if (rst_tables) begin
      for (index = 0; index < CONTEXTS; index = index + 1) begin
        hash_type_reg[index] <= {TYPE_W{1'b0}};
      end
    end else if (upd_ready && (upd_op == `DFC_UOP_RSS_KEY) && upd_context_exists) begin
      hash_type_reg[upd_context_sel] <= upd_data[`DFC_UPD_RSS_TYPE+:TYPE_W];
    end
  end

  always @(posedge clk) begin
    if (rst_tables) begin
      table_written_reg <= {TABLE_DEPTH{1'b0}};
    end else if (table_write) begin
      table_written_reg[req_table_addr] <= 1'b1;
    end
  end

  // Pick the layer and the fields
  assign lookup = in_valid && (in_ls[`DFC_LS_FATE+:2] == `DFC_FATE_RSS);
  assign lookup_context = in_ls[`DFC_LS_QUEUE+:CONTEXT_W];
  assign hash_type = lookup_context_exists ? hash_type_reg[lookup_context_sel] : {TYPE_W{1'b0}};
  assign use_inner = hash_type[TYPE_INNER] && in_hv[TUNNEL_BIT];
  assign layer = use_inner ? in_hv[8*`DFC_HV_INNER+:8*LAYER_BYTES] :
      in_hv[8*`DFC_HV_OUTER+:8*LAYER_BYTES];
  assign l3_ipv4 = layer[8*`DFC_L_L3INFO+`DFC_L3I_IPV4];
  assign l3_ipv6 = layer[8*`DFC_L_L3INFO+`DFC_L3I_IPV6];
  assign l4_type = layer[8*`DFC_L_L4TYPE+:8];

  assign take_v4 = hash_type[TYPE_IPV4] && l3_ipv4;
  assign take_v6 = !take_v4 && hash_type[TYPE_IPV6] && l3_ipv6;
  assign take_ports = hash_type[TYPE_L4] && (take_v4 || take_v6) &&
      ((l4_type == `DFC_L4_TCP) || (l4_type == `DFC_L4_UDP) || (l4_type == `DFC_L4_SCTP));

  // Lay the fields out first byte on top, as they go through the hash
  always @(*) begin
    for (index = 0; index < V4_ADDR_BYTES; index = index + 1) begin
      v4_addresses[V4_ADDR_W-1-8*index-:8] =
          layer[8*(`DFC_L_SRC+V6_ADDR_BYTES-V4_ADDR_BYTES+index)+:8];
      v4_addresses[V4_ADDR_W/2-1-8*index-:8] =
          layer[8*(`DFC_L_DST+V6_ADDR_BYTES-V4_ADDR_BYTES+index)+:8];
    end
    for (index = 0; index < V6_ADDR_BYTES; index = index + 1) begin
      v6_addresses[V6_ADDR_W-1-8*index-:8]   = layer[8*(`DFC_L_SRC+index)+:8];
      v6_addresses[V6_ADDR_W/2-1-8*index-:8] = layer[8*(`DFC_L_DST+index)+:8];
    end
    for (index = 0; index < PORT_BYTES; index = index + 1) begin
      ports[PORTS_W-1-8*index-:8]   = layer[8*(`DFC_L_SPORT+index)+:8];
      ports[PORTS_W/2-1-8*index-:8] = layer[8*(`DFC_L_DPORT+index)+:8];
    end
  end

  assign ports_taken = take_ports ? ports : {PORTS_W{1'b0}};
  assign tuple = take_v4 ? {v4_addresses, ports_taken, {(TUPLE_W - V4_ADDR_W - PORTS_W) {1'b0}}} :
      (take_v6 ? {v6_addresses, ports_taken} : {TUPLE_W{1'b0}});

  // Header markers
  always @(posedge clk) begin
    if (rst_unit) begin
      lookup_reg   <= {LAST_STAGE{1'b0}};
      selected_reg <= {LAST_STAGE{1'b0}};
    end else begin
      lookup_reg   <= {lookup_reg[LAST_STAGE-1:1], lookup};
      selected_reg <= {selected_reg[LAST_STAGE-1:1], lookup && (take_v4 || take_v6)};
    end
  end

  always @(posedge clk) begin
    context_1_reg <= lookup_context;
    context_2_reg <= context_1_reg;
    context_3_reg <= context_2_reg;
    context_4_reg <= context_3_reg;
    tuple_1_reg   <= tuple;
    tuple_2_reg   <= tuple_1_reg;
  end

  // Key RAM, read in cycle 1
  dfc_ram_sp #(
      .DEPTH(CONTEXTS),
      .WIDTH(KEY_W)
  ) u_key_ram (
      .clk  (clk),
      .en   (lookup_reg[KEY_STAGE] || key_write),
      .we   (key_write),
      .addr (key_write ? req_context_reg : context_1_sel),
      .wdata(req_data_reg),
      .wmask({KEY_W{1'b1}}),
      .rdata(key_rdata)
  );

  // Turn key byte 0 to the top
  always @(*) begin
    for (index = 0; index < KEY_BYTES; index = index + 1) begin
      key_stream[KEY_W-1-8*index-:8] = key_rdata[8*index+:8];
    end
  end

  // Hash in cycles 2 and 3
  dfc_toeplitz #(
      .IN_W      (TUPLE_W),
      .HASH_W    (HASH_W),
      .GROUP_BITS(HASH_GROUP_BITS)
  ) u_toeplitz (
      .clk     (clk),
      .in_bits (tuple_2_reg),
      .key_bits(key_stream[KEY_W-1-:HASH_KEY_W]),
      .hash    (hash_4)
  );

  // Indirection RAM, read in cycle 4
  assign lookup_table_addr = {context_4_sel, hash_4[ENTRY_SEL_W+:GROUP_SEL_W]};

  dfc_ram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_W)
  ) u_table_ram (
      .clk  (clk),
      .en   (lookup_reg[TABLE_STAGE] || table_write),
      .we   (table_write),
      .addr (table_write ? req_table_addr : lookup_table_addr),
      .wdata(req_data_reg[`DFC_UPD_RSS_QUEUES+:TABLE_W]),
      .wmask({TABLE_W{1'b1}}),
      .rdata(table_rdata)
  );

  always @(posedge clk) begin
    hash_5_reg    <= hash_4;
    written_5_reg <= context_4_exists && table_written_reg[lookup_table_addr];
  end

  // Select the entry, 0 from a word never written
  assign table_entry = table_rdata[QUEUE_W*hash_5_reg[ENTRY_SEL_W-1:0]+:QUEUE_W];

  always @(posedge clk) begin
    hash_6_reg  <= hash_5_reg;
    queue_6_reg <= written_5_reg ? table_entry : {QUEUE_W{1'b0}};
  end

  // Output register
  always @(posedge clk) begin
    if (rst_unit) begin
      out_valid_reg <= 1'b0;
      out_hash_reg  <= {HASH_W{1'b0}};
      out_queue_reg <= {QUEUE_W{1'b0}};
    end else begin
      out_valid_reg <= lookup_reg[LAST_STAGE] && selected_reg[LAST_STAGE];
      out_hash_reg  <= lookup_reg[LAST_STAGE] ? hash_6_reg : {HASH_W{1'b0}};
      out_queue_reg <= lookup_reg[LAST_STAGE] ? queue_6_reg : {QUEUE_W{1'b0}};
    end
  end

  // The last key bit would only reach a 289th tuple bit
  wire unused_key_bit = key_stream[0];

  assign out_rss_valid = out_valid_reg;
  assign out_rss_hash  = out_hash_reg;
  assign out_rss_queue = out_queue_reg;

endmodule
