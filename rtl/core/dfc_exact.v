// Exact-match cuckoo table

`include "dfc_defs.vh"

module dfc_exact #(
    parameter STAGE      = 0,
    parameter EX_BUCKETS = 1024
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               lookup,
    input  wire                               upd,
    input  wire                               epoch,
    input  wire [          `DFC_EX_KEY_W-1:0] key,
    output wire                               ex_hit,
    output wire [             `DFC_ACT_W-1:0] ex_action,
    input  wire                               upd_valid,
    input  wire [             `DFC_TGT_W-1:0] upd_target,
    input  wire [                        1:0] upd_stage,
    input  wire [          `DFC_UPD_OP_W-1:0] upd_op,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bus is shared by all units, and this one uses only the low bits
    input  wire [        `DFC_UPD_ADDR_W-1:0] upd_addr,
    input  wire [                        1:0] upd_vis_we,
    input  wire [                        1:0] upd_vis_val,
    input  wire [        `DFC_UPD_DATA_W-1:0] upd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               upd_ready,
    output wire                               upd_rsp_valid,
    output wire [         `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input  wire                               view_copy,
    input  wire                               view_copy_epoch,
    output wire [$clog2(`DFC_EX_STASH+1)-1:0] stash_count
);

  // Refuse unsupported table sizes. The unit runs from 4 buckets, which its proof uses.
  generate
    if (!`DFC_POWER_OF_TWO_IN(EX_BUCKETS, 4, 1024)) begin : g_bad_ex_buckets
      dfc_bad_size_EX_BUCKETS_not_power_of_two_from_4_to_1024 u_bad ();
    end
  endgenerate

  localparam INDEX_W = $clog2(EX_BUCKETS);
  localparam WAYS = `DFC_EX_WAYS;
  localparam WAY_W = $clog2(WAYS);
  localparam STASH = `DFC_EX_STASH;
  localparam STASH_INDEX_W = $clog2(STASH);
  localparam KEY_W = `DFC_EX_KEY_W;
  localparam ENTRY_W = `DFC_EXE_W;
  localparam ACT_W = `DFC_ACT_W;
  localparam WORD_W = WAYS * ENTRY_W;
  localparam TABLE_VIS_W = 2 * WAYS;
  localparam STASH_VIS_W = 2 * STASH;
  localparam CANDIDATES = 2 * WAYS + 1;
  localparam [1:0] STAGE_ID = STAGE[1:0];

  // Response layouts
  localparam BKT_W = `DFC_EXR_BKT1 - `DFC_EXR_BKT0;
  localparam SEARCH_W = `DFC_EXR_SEARCH_W;
  localparam AUX_W = `DFC_EXR_STASH_RD_W;

  localparam [31:0] CRC32_POLY = 32'hEDB88320;
  localparam [31:0] CRC32C_POLY = 32'h82F63B78;

  // Reset copies, the unit's own and one for each table's visibility
  wire       rst_unit;
  wire [1:0] rst_table;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  genvar t;
  generate
    for (t = 0; t < 2; t = t + 1) begin : g_rst_table
      dfc_reset_copy #(
          .DEPTH(1)
      ) u_rst_table (
          .clk    (clk),
          .rst_in (rst_unit),
          .rst_out(rst_table[t])
      );
    end
  endgenerate

  // Accept the request under the update marker
  wire op_accept = !rst_unit && upd && upd_valid && upd_target == `DFC_TGT_EXACT &&
      upd_stage == STAGE_ID;

  assign upd_ready = op_accept;

  // Hash the lookup key, or the search key in the update slot
  wire [  KEY_W-1:0] hash_key = upd ? upd_data[KEY_W-1:0] : key;
  wire [INDEX_W-1:0] hash_index0;
  wire [INDEX_W-1:0] hash_index1;

  dfc_crc #(
      .POLY   (CRC32_POLY),
      .INDEX_W(INDEX_W)
  ) u_crc32 (
      .key  (hash_key),
      .index(hash_index0)
  );

  dfc_crc #(
      .POLY   (CRC32C_POLY),
      .INDEX_W(INDEX_W)
  ) u_crc32c (
      .key  (hash_key),
      .index(hash_index1)
  );

  // Decode the op as it is taken
  localparam OP_SEARCH = 0;
  localparam OP_READ = 1;
  localparam OP_WRITE = 2;
  localparam OP_VIS = 3;
  localparam OP_STASH_WRITE = 4;
  localparam OP_STASH_VIS = 5;
  localparam OP_STASH_READ = 6;
  localparam OPS = 7;

  wire [OPS-1:0] op_taken;

  assign op_taken[OP_SEARCH] = op_accept && upd_op == `DFC_UOP_EX_SEARCH;
  assign op_taken[OP_READ] = op_accept && upd_op == `DFC_UOP_EX_READ;
  assign op_taken[OP_WRITE] = op_accept && upd_op == `DFC_UOP_EX_WRITE;
  assign op_taken[OP_VIS] = op_accept && upd_op == `DFC_UOP_EX_VIS;
  assign op_taken[OP_STASH_WRITE] = op_accept && upd_op == `DFC_UOP_EX_STASH_WR;
  assign op_taken[OP_STASH_VIS] = op_accept && upd_op == `DFC_UOP_EX_STASH_VIS;
  assign op_taken[OP_STASH_READ] = op_accept && upd_op == `DFC_UOP_EX_STASH_RD;

  // Bucket ops name their bucket, the others use the hashes
  wire bucket_op_taken = op_taken[OP_READ] || op_taken[OP_WRITE] || op_taken[OP_VIS];

  // Stage 3 registers
  reg s3_lookup_reg;
  reg [OPS-1:0] s3_op_reg;
  reg s3_epoch_reg;
  reg [KEY_W-1:0] s3_key_reg;
  reg [INDEX_W-1:0] s3_index0_reg;
  reg [INDEX_W-1:0] s3_index1_reg;
  reg s3_table_reg;
  reg [WAY_W-1:0] s3_way_reg;
  reg [STASH_INDEX_W-1:0] s3_stash_index_reg;
  reg [1:0] s3_vis_we_reg;
  reg [1:0] s3_vis_val_reg;
  reg [ENTRY_W-KEY_W-1:0] s3_entry_top_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      s3_lookup_reg <= 1'b0;
      s3_op_reg     <= {OPS{1'b0}};
    end else begin
      s3_lookup_reg <= lookup;
      s3_op_reg     <= op_taken;
    end
  end

  always @(posedge clk) begin
    s3_epoch_reg       <= epoch;
    s3_key_reg         <= hash_key;
    s3_index0_reg      <= bucket_op_taken ? upd_addr[`DFC_UPD_EX_BUCKET+:INDEX_W] : hash_index0;
    s3_index1_reg      <= bucket_op_taken ? upd_addr[`DFC_UPD_EX_BUCKET+:INDEX_W] : hash_index1;
    s3_table_reg       <= upd_addr[`DFC_UPD_EX_TABLE];
    s3_way_reg         <= upd_addr[`DFC_UPD_EX_WAY+:WAY_W];
    s3_stash_index_reg <= upd_addr[`DFC_UPD_EX_STASH+:STASH_INDEX_W];
    s3_vis_we_reg      <= upd_vis_we;
    s3_vis_val_reg     <= upd_vis_val;
    s3_entry_top_reg   <= upd_data[ENTRY_W-1:KEY_W];
  end

  wire                     op_search = s3_op_reg[OP_SEARCH];
  wire                     op_read = s3_op_reg[OP_READ];
  wire                     op_write = s3_op_reg[OP_WRITE];
  wire                     op_vis = s3_op_reg[OP_VIS];
  wire                     op_stash_write = s3_op_reg[OP_STASH_WRITE];
  wire                     op_stash_vis = s3_op_reg[OP_STASH_VIS];
  wire                     op_stash_read = s3_op_reg[OP_STASH_READ];

  wire [      ENTRY_W-1:0] op_entry = {s3_entry_top_reg, s3_key_reg};

  // Stage 4 registers
  reg                      s4_lookup_reg;
  reg                      s4_search_reg;
  reg                      s4_read_reg;
  reg                      s4_stash_read_reg;
  reg                      s4_epoch_reg;
  reg                      s4_table_reg;
  reg  [        KEY_W-1:0] s4_key_reg;
  reg  [      INDEX_W-1:0] s4_index0_reg;
  reg  [      INDEX_W-1:0] s4_index1_reg;
  reg  [STASH_INDEX_W-1:0] s4_stash_index_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      s4_lookup_reg     <= 1'b0;
      s4_search_reg     <= 1'b0;
      s4_read_reg       <= 1'b0;
      s4_stash_read_reg <= 1'b0;
    end else begin
      s4_lookup_reg     <= s3_lookup_reg;
      s4_search_reg     <= op_search;
      s4_read_reg       <= op_read;
      s4_stash_read_reg <= op_stash_read;
    end
  end

  always @(posedge clk) begin
    s4_epoch_reg       <= s3_epoch_reg;
    s4_table_reg       <= s3_table_reg;
    s4_key_reg         <= s3_key_reg;
    s4_index0_reg      <= s3_index0_reg;
    s4_index1_reg      <= s3_index1_reg;
    s4_stash_index_reg <= s3_stash_index_reg;
  end

  // Tables
  wire [       WAYS-1:0] table0_equal;
  wire [       WAYS-1:0] table1_equal;
  wire [TABLE_VIS_W-1:0] table0_vis;
  wire [TABLE_VIS_W-1:0] table1_vis;
  wire [     WORD_W-1:0] table0_word;
  wire [     WORD_W-1:0] table1_word;
  wire [     WORD_W-1:0] table0_latch;
  wire [     WORD_W-1:0] table1_latch;

  dfc_exact_table #(
      .BUCKETS(EX_BUCKETS)
  ) u_table0 (
      .clk            (clk),
      .rst            (rst_table[0]),
      .read_en        (s3_lookup_reg || op_search || (op_read && !s3_table_reg)),
      .write_en       (op_write && !s3_table_reg),
      .vis_write_en   ((op_write || op_vis) && !s3_table_reg),
      .index          (s3_index0_reg),
      .way            (s3_way_reg),
      .entry          (op_entry),
      .vis_we         (s3_vis_we_reg),
      .vis_val        (s3_vis_val_reg),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .latch_load     (s4_search_reg || (s4_read_reg && !s4_table_reg)),
      .key            (s4_key_reg),
      .way_equal      (table0_equal),
      .way_vis        (table0_vis),
      .word           (table0_word),
      .latch_word     (table0_latch)
  );

  dfc_exact_table #(
      .BUCKETS(EX_BUCKETS)
  ) u_table1 (
      .clk            (clk),
      .rst            (rst_table[1]),
      .read_en        (s3_lookup_reg || op_search || (op_read && s3_table_reg)),
      .write_en       (op_write && s3_table_reg),
      .vis_write_en   ((op_write || op_vis) && s3_table_reg),
      .index          (s3_index1_reg),
      .way            (s3_way_reg),
      .entry          (op_entry),
      .vis_we         (s3_vis_we_reg),
      .vis_val        (s3_vis_val_reg),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .latch_load     (s4_search_reg || (s4_read_reg && s4_table_reg)),
      .key            (s4_key_reg),
      .way_equal      (table1_equal),
      .way_vis        (table1_vis),
      .word           (table1_word),
      .latch_word     (table1_latch)
  );

  // Stash
  wire [        STASH-1:0] stash_equal;
  wire [  STASH_VIS_W-1:0] stash_vis;
  wire [STASH*ENTRY_W-1:0] stash_entries;

  dfc_exact_stash u_stash (
      .clk            (clk),
      .rst            (rst_unit),
      .key            (s3_key_reg),
      .write_en       (op_stash_write),
      .vis_write_en   (op_stash_write || op_stash_vis),
      .index          (s3_stash_index_reg),
      .entry          (op_entry),
      .vis_we         (s3_vis_we_reg),
      .vis_val        (s3_vis_val_reg),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .key_equal      (stash_equal),
      .vis            (stash_vis),
      .entries        (stash_entries),
      .count          (stash_count)
  );

  // Match ways and stash entries visible in the header epoch
  reg     [2*WAYS-1:0] way_match;
  reg     [ STASH-1:0] stash_match;
  reg     [ STASH-1:0] stash_first;
  reg     [ ACT_W-1:0] stash_action;
  integer              i;

  always @* begin
    for (i = 0; i < WAYS; i = i + 1) begin
      way_match[i] = s4_lookup_reg && table0_equal[i] && table0_vis[2*i+s4_epoch_reg];
      way_match[WAYS+i] = s4_lookup_reg && table1_equal[i] && table1_vis[2*i+s4_epoch_reg];
    end
    for (i = 0; i < STASH; i = i + 1) begin
      stash_match[i] = s4_lookup_reg && stash_equal[i] && stash_vis[2*i+s4_epoch_reg];
    end
  end

  // Pick the lowest matching stash entry
  always @* begin
    stash_first  = stash_match & (~stash_match + 1'b1);
    stash_action = {ACT_W{1'b0}};
    for (i = 0; i < STASH; i = i + 1) begin
      stash_action = stash_action |
          ({ACT_W{stash_first[i]}} & stash_entries[i*ENTRY_W+`DFC_EXE_ACT+:ACT_W]);
    end
  end

  // Stage 5 registers
  reg [      2*WAYS-1:0] s5_way_match_reg;
  reg [2*WAYS*ACT_W-1:0] s5_way_action_reg;
  reg                    s5_stash_hit_reg;
  reg [       ACT_W-1:0] s5_stash_action_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      s5_way_match_reg <= {2 * WAYS{1'b0}};
      s5_stash_hit_reg <= 1'b0;
    end else begin
      s5_way_match_reg <= way_match;
      s5_stash_hit_reg <= |stash_match;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      s5_way_action_reg[i*ACT_W+:ACT_W] <= table0_word[i*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
      s5_way_action_reg[(WAYS+i)*ACT_W+:ACT_W] <= table1_word[i*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
    end
    s5_stash_action_reg <= stash_action;
  end

  // Select table 0 ways, then table 1 ways, then the stash
  wire [      CANDIDATES-1:0] candidate = {s5_stash_hit_reg, s5_way_match_reg};
  wire [      CANDIDATES-1:0] candidate_first = candidate & (~candidate + 1'b1);
  wire [CANDIDATES*ACT_W-1:0] candidate_action = {s5_stash_action_reg, s5_way_action_reg};
  reg  [           ACT_W-1:0] select_action;

  always @* begin
    select_action = {ACT_W{1'b0}};
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      select_action = select_action |
          ({ACT_W{candidate_first[i]}} & candidate_action[i*ACT_W+:ACT_W]);
    end
  end

  // Stage 6 and output registers
  reg             s6_hit_reg;
  reg [ACT_W-1:0] s6_action_reg;
  reg             s7_hit_reg;
  reg [ACT_W-1:0] s7_action_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      s6_hit_reg    <= 1'b0;
      s6_action_reg <= {ACT_W{1'b0}};
      s7_hit_reg    <= 1'b0;
      s7_action_reg <= {ACT_W{1'b0}};
    end else begin
      s6_hit_reg    <= |candidate;
      s6_action_reg <= select_action;
      s7_hit_reg    <= s6_hit_reg;
      s7_action_reg <= s6_action_reg;
    end
  end

  assign ex_hit    = s7_hit_reg;
  assign ex_action = s7_action_reg;

  // Search response fields
  reg [SEARCH_W-1:0] search_fields;

  always @* begin
    search_fields = {SEARCH_W{1'b0}};
    search_fields[`DFC_EXR_HIT+:2*WAYS] = {table1_equal, table0_equal};
    search_fields[`DFC_EXR_HIT_VIS+:2*TABLE_VIS_W] = {table1_vis, table0_vis};
    for (i = 0; i < WAYS; i = i + 1) begin
      search_fields[`DFC_EXR_FREE+i] = ~|table0_vis[2*i+:2];
      search_fields[`DFC_EXR_FREE+WAYS+i] = ~|table1_vis[2*i+:2];
    end
    search_fields[`DFC_EXR_BKT0+:BKT_W] = {{(BKT_W - INDEX_W) {1'b0}}, s4_index0_reg};
    search_fields[`DFC_EXR_BKT1+:BKT_W] = {{(BKT_W - INDEX_W) {1'b0}}, s4_index1_reg};
    search_fields[`DFC_EXR_STASH_HIT+:STASH] = stash_equal;
    search_fields[`DFC_EXR_STASH_VIS+:STASH_VIS_W] = stash_vis;
    for (i = 0; i < STASH; i = i + 1) begin
      search_fields[`DFC_EXR_STASH_FREE+i] = ~|stash_vis[2*i+:2];
    end
  end

  // Hold the short part of a response until the marker leaves
  reg [AUX_W-1:0] rsp_aux_reg;

  always @(posedge clk) begin
    if (s4_search_reg) begin
      rsp_aux_reg <= {{(AUX_W - SEARCH_W) {1'b0}}, search_fields};
    end else if (s4_read_reg) begin
      rsp_aux_reg <= {{(AUX_W - TABLE_VIS_W) {1'b0}}, s4_table_reg ? table1_vis : table0_vis};
    end else if (s4_stash_read_reg) begin
      rsp_aux_reg[`DFC_EXR_ENTRY+:ENTRY_W] <= stash_entries[s4_stash_index_reg*ENTRY_W+:ENTRY_W];
      rsp_aux_reg[`DFC_EXR_ENTRY_VIS+:2]   <= stash_vis[2*s4_stash_index_reg+:2];
    end
  end

  // Response markers
  reg [2:0] s5_rsp_reg;
  reg [2:0] s6_rsp_reg;
  reg [2:0] s7_rsp_reg;
  reg       s5_table_reg;
  reg       s6_table_reg;
  reg       s7_table_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      s5_rsp_reg <= 3'b000;
      s6_rsp_reg <= 3'b000;
      s7_rsp_reg <= 3'b000;
    end else begin
      s5_rsp_reg <= {s4_stash_read_reg, s4_read_reg, s4_search_reg};
      s6_rsp_reg <= s5_rsp_reg;
      s7_rsp_reg <= s6_rsp_reg;
    end
  end

  always @(posedge clk) begin
    s5_table_reg <= s4_table_reg;
    s6_table_reg <= s5_table_reg;
    s7_table_reg <= s6_table_reg;
  end

  // Give the response, 0 when not addressed
  localparam RSP_SEARCH = 0;
  localparam RSP_READ = 1;
  localparam RSP_STASH = 2;

  wire [WORD_W-1:0] read_word = s7_table_reg ? table1_latch : table0_latch;
  reg [`DFC_UPD_RSP_W-1:0] read_rsp;

  // Place the bucket word and its visibility
  always @* begin
    read_rsp = {`DFC_UPD_RSP_W{1'b0}};
    read_rsp[`DFC_EXR_WORD+:`DFC_EXR_WORD_W] = read_word;
    read_rsp[`DFC_EXR_WORD_VIS+:TABLE_VIS_W] = rsp_aux_reg[TABLE_VIS_W-1:0];
  end

  assign upd_rsp_valid = |s7_rsp_reg;
  assign upd_rsp_data =
      ({`DFC_UPD_RSP_W{s7_rsp_reg[RSP_SEARCH]}} &
       {{(`DFC_UPD_RSP_W - SEARCH_W) {1'b0}}, rsp_aux_reg[SEARCH_W-1:0]}) |
      ({`DFC_UPD_RSP_W{s7_rsp_reg[RSP_READ]}} & read_rsp) |
      ({`DFC_UPD_RSP_W{s7_rsp_reg[RSP_STASH]}} &
       {{(`DFC_UPD_RSP_W - AUX_W) {1'b0}}, rsp_aux_reg});

endmodule
