// Exact table checker

`include "dfc_defs.vh"

module dfc_exact_checker #(
    parameter int STAGE = 0,
    parameter int EX_BUCKETS = 1024,
    // Registers from the port reset to the exact input (stage cycle 2): the ingress issue
    // register, the parser, compress and the stages ahead on the lookup path, and the decode
    // queue, sequencer state, bus register and stage hop on the update bus
    parameter int LOOKUP_OFFSET = `DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT +
        `DFC_STAGE_LAT * STAGE + `DFC_KB_LAT,
    parameter int UPDATE_OFFSET = 4
) (
    input logic                                 clk,
    input logic                                 rst_port,
    input logic                                 rst,
    input logic [                          1:0] rst_table,
    input logic                                 lookup,
    input logic                                 upd,
    input logic                                 ex_hit,
    input logic [               `DFC_ACT_W-1:0] ex_action,
    input logic                                 upd_valid,
    input logic [               `DFC_TGT_W-1:0] upd_target,
    input logic [                          1:0] upd_stage,
    input logic [            `DFC_UPD_OP_W-1:0] upd_op,
    input logic [          `DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic [                          1:0] upd_vis_we,
    input logic [                          1:0] upd_vis_val,
    input logic [          `DFC_UPD_DATA_W-1:0] upd_data,
    input logic                                 upd_ready,
    input logic                                 upd_rsp_valid,
    input logic [           `DFC_UPD_RSP_W-1:0] upd_rsp_data,
    input logic [  $clog2(`DFC_EX_STASH+1)-1:0] stash_count,
    input logic                                 search_taken,
    input logic                                 read_taken,
    input logic                                 op_table,
    input logic [       $clog2(EX_BUCKETS)-1:0] op_bucket,
    input logic [       $clog2(EX_BUCKETS)-1:0] search_bucket0,
    input logic [       $clog2(EX_BUCKETS)-1:0] search_bucket1,
    input logic [           2*`DFC_EX_WAYS-1:0] way_match,
    input logic [2*`DFC_EX_WAYS*`DFC_ACT_W-1:0] way_action,
    input logic                                 stash_hit,
    input logic [               `DFC_ACT_W-1:0] stash_action,
    input logic [            `DFC_EX_STASH-1:0] stash_match,
    input logic [ `DFC_EX_STASH*`DFC_EXE_W-1:0] stash_entries,
    input logic [                          7:0] s3_markers,
    input logic [                          3:0] s4_markers,
    input logic [                          8:0] rsp_markers,
    input logic [                          2:0] hit_markers,
    input logic                                 epoch,
    input logic [            `DFC_EX_KEY_W-1:0] key,
    input logic [  `DFC_EX_WAYS*`DFC_EXE_W-1:0] table0_word,
    input logic [           2*`DFC_EX_WAYS-1:0] table0_vis,
    input logic [  `DFC_EX_WAYS*`DFC_EXE_W-1:0] table1_word,
    input logic [           2*`DFC_EX_WAYS-1:0] table1_vis,
    input logic [          2*`DFC_EX_STASH-1:0] stash_vis
);

  localparam int INDEX_W = $clog2(EX_BUCKETS);
  localparam int WAYS = `DFC_EX_WAYS;
  localparam int STASH = `DFC_EX_STASH;
  localparam int ACT_W = `DFC_ACT_W;
  localparam int ENTRY_W = `DFC_EXE_W;
  localparam int ADDR_TABLE = `DFC_UPD_EX_TABLE;
  localparam int ADDR_BUCKET = `DFC_UPD_EX_BUCKET;
  localparam int BUCKET_FIELD_W = `DFC_UPD_EX_BUCKET_W;
  localparam int LAT = `DFC_EX_LAT;
  localparam int UNIT_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;

  int unsigned failures = 0;

  // A unit is in reset while the port reset or its own copy is high, and the
  // copy holds no known value before the first edge. Hold the checks off one
  // cycle longer, because disable iff reads the current value, and at the
  // edge that samples the unit's last reset cycle the copy has already fallen.
  logic in_reset;
  logic in_reset_reg = 1'b1;

  always_ff @(posedge clk) begin
    in_reset_reg <= rst_port || rst;
  end

  assign in_reset = rst_port || rst || in_reset_reg;

  // Count a failure here and in the shared package
  function automatic void fail();
    failures++;
    dfc_check_pkg::count_failure();
  endfunction

  // Reset copies
  if (UNIT_DEPTH > LOOKUP_OFFSET || UNIT_DEPTH > UPDATE_OFFSET) begin : g_unit_depth
    $error(
        "exact: reset copy depth %0d exceeds the offset %0d or %0d",
        UNIT_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_depth
    $error(
        "exact: table reset depth %0d exceeds the offset %0d or %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    if (cycles <= GROUP_DEPTH) cycles <= cycles + 1;
  end

  unit_reset_copy :
  assert property (@(posedge clk) (cycles >= UNIT_DEPTH) |-> rst == $past(rst_port, UNIT_DEPTH))
  else begin
    fail();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, UNIT_DEPTH);
  end

  table_reset_copies :
  assert property (@(posedge clk) (cycles >= GROUP_DEPTH) |-> rst_table == {2{$past(
      rst_port, GROUP_DEPTH
  )}})
  else begin
    fail();
    $error("%m: table reset copies %b are not the port reset of %0d cycles before", rst_table,
           GROUP_DEPTH);
  end

  logic addressed;
  logic transfer;
  logic reads;

  assign addressed = upd_valid && upd_target == `DFC_TGT_EXACT && upd_stage == STAGE;
  assign transfer = upd_valid && upd_ready;
  assign reads = upd_op == `DFC_UOP_EX_SEARCH || upd_op == `DFC_UOP_EX_READ ||
      upd_op == `DFC_UOP_EX_STASH_RD;

  // Pipeline markers
  marker_exclusive :
  assert property (@(posedge clk) disable iff (in_reset) !(lookup && upd))
  else begin
    fail();
    $error("%m: lookup and update marker together");
  end

  // Two update slots of the frame are half a frame apart, and the unit
  // relies on a gap of at least its latency for its latches.
  marker_spacing :
  assert property (@(posedge clk) disable iff (in_reset) upd |=> !upd [* (LAT - 1)])
  else begin
    fail();
    $error("%m: update markers closer than %0d cycles", LAT);
  end

  // Update handshake
  ready_rule :
  assert property (@(posedge clk) upd_ready == (!rst && upd && addressed))
  else begin
    fail();
    $error("%m: upd_ready %b with upd %b and request %b", upd_ready, upd, addressed);
  end

  request_held :
  assert property (@(posedge clk) disable iff (in_reset) addressed && !upd_ready |=>
      upd_valid && $stable(
      {upd_target, upd_stage, upd_op, upd_addr, upd_vis_we, upd_vis_val, upd_data}
  ))
  else begin
    fail();
    $error("%m: request changed before its transfer");
  end

  ready_in_reset :
  assert property (@(posedge clk) rst |-> !upd_ready)
  else begin
    fail();
    $error("%m: upd_ready during reset");
  end

  // Reset empties the pipeline. The registers start random, so the checks
  // begin once reset has been held for the unit's latency.
  int   reset_cycles = 0;
  logic reset_settled;
  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst) reset_cycles <= 0;
    else if (reset_cycles < LAT) reset_cycles <= reset_cycles + 1;
  end

  assign reset_settled = rst && (reset_cycles == LAT);
  assign in_flight = (|s3_markers) || (|s4_markers) || (|rsp_markers) || (|hit_markers) ||
      (|way_match);

  response_in_reset :
  assert property (@(posedge clk) reset_settled |-> !upd_rsp_valid && !ex_hit)
  else begin
    fail();
    $error("%m: response or hit during reset");
  end

  pipeline_empty_in_reset :
  assert property (@(posedge clk) reset_settled |-> !in_flight)
  else begin
    fail();
    $error("%m: lookup or op in flight during reset, stage 3 %b, stage 4 %b, responses %b",
           s3_markers, s4_markers, rsp_markers);
  end

  // Responses
  response_due :
  assert property (@(posedge clk) disable iff (in_reset) transfer && reads |-> ##LAT upd_rsp_valid)
  else begin
    fail();
    $error("%m: read op without a response %0d cycles later", LAT);
  end

  response_asked :
  assert property (@(posedge clk) disable iff (in_reset) upd_rsp_valid |-> $past(
      transfer && reads, LAT
  ))
  else begin
    fail();
    $error("%m: response without a read op %0d cycles earlier", LAT);
  end

  response_quiet :
  assert property (@(posedge clk) !upd_rsp_valid |-> upd_rsp_data == '0)
  else begin
    fail();
    $error("%m: response data while no response is given");
  end

  // Places named by the engine
  bucket_in_range :
  assert property (@(posedge clk) disable iff (in_reset) transfer && (upd_op == `DFC_UOP_EX_READ ||
      upd_op == `DFC_UOP_EX_WRITE || upd_op == `DFC_UOP_EX_VIS) |->
      upd_addr[ADDR_BUCKET+:BUCKET_FIELD_W] < EX_BUCKETS)
  else begin
    fail();
    $error("%m: bucket %0d past %0d", upd_addr[ADDR_BUCKET+:BUCKET_FIELD_W], EX_BUCKETS);
  end

  // Track the bucket word latched last in each table
  logic [        1:0] latched;
  logic [INDEX_W-1:0] latched_bucket[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      latched <= 2'b00;
    end else if (search_taken) begin
      latched           <= 2'b11;
      latched_bucket[0] <= search_bucket0;
      latched_bucket[1] <= search_bucket1;
    end else if (read_taken) begin
      latched[op_table]        <= 1'b1;
      latched_bucket[op_table] <= op_bucket;
    end
  end

  write_names_latched_bucket :
  assert property (@(posedge clk) disable iff (in_reset) transfer && upd_op == `DFC_UOP_EX_WRITE |->
      latched[upd_addr[ADDR_TABLE]] &&
      latched_bucket[upd_addr[ADDR_TABLE]] == upd_addr[ADDR_BUCKET+:INDEX_W])
  else begin
    fail();
    $error("%m: write of table %0d bucket %0d, which is not the latched bucket",
           upd_addr[ADDR_TABLE], upd_addr[ADDR_BUCKET+:INDEX_W]);
  end

  // Several hits are allowed only while a moved entry sits in two places
  logic way_conflict;
  logic stash_conflict;

  always_comb begin
    logic             found;
    logic [ACT_W-1:0] first;
    found = stash_hit;
    first = stash_action;
    way_conflict = 1'b0;
    for (int i = 2 * WAYS - 1; i >= 0; i--) begin
      if (way_match[i]) begin
        if (found && way_action[i*ACT_W+:ACT_W] != first) way_conflict = 1'b1;
        found = 1'b1;
        first = way_action[i*ACT_W+:ACT_W];
      end
    end
  end

  always_comb begin
    logic             found;
    logic [ACT_W-1:0] first;
    found = 1'b0;
    first = '0;
    stash_conflict = 1'b0;
    for (int i = 0; i < STASH; i++) begin
      if (stash_match[i]) begin
        if (found && stash_entries[i*ENTRY_W+`DFC_EXE_ACT+:ACT_W] != first) stash_conflict = 1'b1;
        found = 1'b1;
        first = stash_entries[i*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
      end
    end
  end

  one_hit_or_equal_ways :
  assert property (@(posedge clk) disable iff (in_reset) !way_conflict)
  else begin
    fail();
    $error("%m: hits with different actions, ways %b stash %b", way_match, stash_hit);
  end

  one_hit_or_equal_stash :
  assert property (@(posedge clk) disable iff (in_reset) !stash_conflict)
  else begin
    fail();
    $error("%m: stash hits with different actions %b", stash_match);
  end

  // Carry each header's key and epoch to the compare cycle, and the entries
  // that hold the key and are visible in its epoch on to the result
  localparam int KEY_W = `DFC_EX_KEY_W;
  localparam int CANDIDATES = 2 * WAYS + STASH;

  logic [                 2:1] header_lookup;
  logic [           KEY_W-1:0] header_key        [1:2];
  logic [                 2:1] header_epoch;
  logic [      CANDIDATES-1:0] visible_match;
  logic [      CANDIDATES-1:0] visible_match_reg [3:5];
  logic [CANDIDATES*ACT_W-1:0] visible_action;
  logic [CANDIDATES*ACT_W-1:0] visible_action_reg[3:5];
  logic                        actions_equal;
  logic [           ACT_W-1:0] first_action;

  always_ff @(posedge clk) begin
    if (rst) begin
      header_lookup <= '0;
      for (int s = 3; s <= 5; s++) visible_match_reg[s] <= '0;
    end else begin
      header_lookup <= {header_lookup[1], lookup};
      visible_match_reg[3] <= visible_match;
      visible_match_reg[4] <= visible_match_reg[3];
      visible_match_reg[5] <= visible_match_reg[4];
    end
    header_key[1] <= key;
    header_key[2] <= header_key[1];
    header_epoch <= {header_epoch[1], epoch};
    visible_action_reg[3] <= visible_action;
    visible_action_reg[4] <= visible_action_reg[3];
    visible_action_reg[5] <= visible_action_reg[4];
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      visible_match[way] = header_lookup[2] &&
          (table0_word[way*ENTRY_W+`DFC_EXE_KEY+:KEY_W] == header_key[2]) &&
          table0_vis[2*way+header_epoch[2]];
      visible_match[WAYS+way] = header_lookup[2] &&
          (table1_word[way*ENTRY_W+`DFC_EXE_KEY+:KEY_W] == header_key[2]) &&
          table1_vis[2*way+header_epoch[2]];
      visible_action[way*ACT_W+:ACT_W] = table0_word[way*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
      visible_action[(WAYS+way)*ACT_W+:ACT_W] = table1_word[way*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
    end
    for (int entry = 0; entry < STASH; entry++) begin
      visible_match[2*WAYS+entry] = header_lookup[2] &&
          (stash_entries[entry*ENTRY_W+`DFC_EXE_KEY+:KEY_W] == header_key[2]) &&
          stash_vis[2*entry+header_epoch[2]];
      visible_action[(2*WAYS+entry)*ACT_W+:ACT_W] =
          stash_entries[entry*ENTRY_W+`DFC_EXE_ACT+:ACT_W];
    end
  end

  always_comb begin
    actions_equal = 1'b1;
    first_action  = '0;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (visible_match_reg[5][c]) first_action = visible_action_reg[5][c*ACT_W+:ACT_W];
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (visible_match_reg[5][c]) begin
        actions_equal = actions_equal && (visible_action_reg[5][c*ACT_W+:ACT_W] == first_action);
      end
    end
  end

  // Hit select
  hit_is_visible_match :
  assert property (@(posedge clk) disable iff (in_reset) ex_hit == (|visible_match_reg[5]))
  else begin
    fail();
    $error("%m: hit %b, but visible matches %b", ex_hit, visible_match_reg[5]);
  end

  action_of_first_visible_match :
  assert property (@(posedge clk) disable iff (in_reset) ex_hit |-> ex_action == first_action)
  else begin
    fail();
    $error("%m: action %h is not the action %h of the first visible match", ex_action,
           first_action);
  end

  duplicate_gives_its_action :
  assert property (@(posedge clk) disable iff (in_reset)
      (|visible_match_reg[5]) && actions_equal |-> ex_action == first_action)
  else begin
    fail();
    $error("%m: visible matches with one action %h give %h", first_action, ex_action);
  end

  // Outputs
  hit_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      ex_hit
  ) && !$isunknown(
      upd_ready
  ) && !$isunknown(
      upd_rsp_valid
  ))
  else begin
    fail();
    $error("%m: unknown hit or handshake");
  end

  action_known :
  assert property (@(posedge clk) disable iff (in_reset) ex_hit |-> !$isunknown(ex_action))
  else begin
    fail();
    $error("%m: unknown action on a hit");
  end

  stash_count_range :
  assert property (@(posedge clk) disable iff (in_reset) stash_count <= STASH)
  else begin
    fail();
    $error("%m: stash count %0d", stash_count);
  end

endmodule

bind dfc_exact dfc_exact_checker #(
    .STAGE     (STAGE),
    .EX_BUCKETS(EX_BUCKETS)
) u_checker (
    .clk           (clk),
    .rst_port      (rst),
    .rst           (rst_unit),
    .rst_table     (rst_table),
    .lookup        (lookup),
    .upd           (upd),
    .ex_hit        (ex_hit),
    .ex_action     (ex_action),
    .upd_valid     (upd_valid),
    .upd_target    (upd_target),
    .upd_stage     (upd_stage),
    .upd_op        (upd_op),
    .upd_addr      (upd_addr),
    .upd_vis_we    (upd_vis_we),
    .upd_vis_val   (upd_vis_val),
    .upd_data      (upd_data),
    .upd_ready     (upd_ready),
    .upd_rsp_valid (upd_rsp_valid),
    .upd_rsp_data  (upd_rsp_data),
    .stash_count   (stash_count),
    .search_taken  (s3_op_reg[OP_SEARCH]),
    .read_taken    (s3_op_reg[OP_READ]),
    .op_table      (s3_table_reg),
    .op_bucket     (s3_table_reg ? s3_index1_reg : s3_index0_reg),
    .search_bucket0(s3_index0_reg),
    .search_bucket1(s3_index1_reg),
    .way_match     (s5_way_match_reg),
    .way_action    (s5_way_action_reg),
    .stash_hit     (s5_stash_hit_reg),
    .stash_action  (s5_stash_action_reg),
    .stash_match   (stash_match),
    .stash_entries (stash_entries),
    .s3_markers    ({s3_lookup_reg, s3_op_reg}),
    .s4_markers    ({s4_lookup_reg, s4_search_reg, s4_read_reg, s4_stash_read_reg}),
    .rsp_markers   ({s5_rsp_reg, s6_rsp_reg, s7_rsp_reg}),
    .hit_markers   ({s5_stash_hit_reg, s6_hit_reg, s7_hit_reg}),
    .epoch         (epoch),
    .key           (key),
    .table0_word   (table0_word),
    .table0_vis    (table0_vis),
    .table1_word   (table1_word),
    .table1_vis    (table1_vis),
    .stash_vis     (stash_vis)
);
