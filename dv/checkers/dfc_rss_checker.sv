// RSS checker

`include "dfc_defs.vh"

module dfc_rss_checker #(
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    parameter int GROUP_DEPTH   = `DFC_RST_GROUP_DEPTH,
    // Registers from acceptance at the ingress to the post section in the
    // transmit instance, which has the fewest
    parameter int LOOKUP_OFFSET = `DFC_L(1) - `DFC_POST_LAT - `DFC_RESULT_LAT,
    // Registers from the command slice: the decoder's order queue, the
    // sequencer state, the engine's bus request and the post hop
    parameter int UPDATE_OFFSET = 4,
    parameter int CONTEXTS      = 64
) (
    input logic clk,
    input logic rst_port,
    input logic rst,
    input logic rst_tables,

    input logic        in_valid,
    input logic        in_upd,
    input logic        out_rss_valid,
    input logic [31:0] out_rss_hash,
    input logic [11:0] out_rss_queue,

    input logic                      upd_valid,
    input logic [    `DFC_TGT_W-1:0] upd_target,
    input logic [ `DFC_UPD_OP_W-1:0] upd_op,
    input logic [`DFC_UPD_ADDR_W-1:0] upd_addr,
    input logic                      upd_ready,
    input logic                      upd_rsp_valid,
    input logic [`DFC_UPD_RSP_W-1:0] upd_rsp_data,

    input logic                  lookup,
    input logic [           5:0] lookup_context,
    input logic [           6:1] lookup_stages,
    input logic                  key_write,
    input logic                  table_write,
    input logic [           3:0] hash_types   [CONTEXTS],
    input logic [8*CONTEXTS-1:0] table_written
);

  localparam int LAT = `DFC_POST_LAT;
  localparam int KEY_STAGE = 1;
  localparam int TABLE_STAGE = 4;

  int failures = 0;

  default clocking @(posedge clk);
  endclocking

  // Hold the checks off until the reset copies have seen the port reset,
  // because the registers start from random values
  int unsigned cycles_run = 0;

  // Also hold them off at the edge where the copy falls, because disable
  // iff reads the copy after that edge while the checks sample the last
  // reset cycle
  logic rst_last_reg = 1'b1;

  always_ff @(posedge clk) rst_last_reg <= rst;

  default disable iff (rst || rst_last_reg || cycles_run <= GROUP_DEPTH);

  // Bound the copies by the offsets. The hash types take the group copy and
  // are written at the unit input.
  if (RESET_DEPTH > LOOKUP_OFFSET || RESET_DEPTH > UPDATE_OFFSET) begin : g_unit_too_deep
    $error("%m: reset copy depth %0d above the lookup offset %0d or the update offset %0d",
           RESET_DEPTH, LOOKUP_OFFSET, UPDATE_OFFSET);
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_too_deep
    $error("%m: table copy depth %0d above the lookup offset %0d or the update offset %0d",
           GROUP_DEPTH, LOOKUP_OFFSET, UPDATE_OFFSET);
  end

  // Reset copies
  logic        [GROUP_DEPTH:1] port_history;

  always_ff @(posedge clk) begin
    if (cycles_run <= GROUP_DEPTH) cycles_run <= cycles_run + 1;
    port_history <= (port_history << 1) | GROUP_DEPTH'(rst_port);
  end

  reset_copy_delay :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > RESET_DEPTH |-> rst == port_history[RESET_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: reset copy %0b is not the port reset of %0d cycles before", rst, RESET_DEPTH);
  end

  table_copy_delay :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH |-> rst_tables == port_history[GROUP_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: table reset copy %0b is not the port reset of %0d cycles before", rst_tables,
           GROUP_DEPTH);
  end

  // The table copy still clears the hash types for a cycle after the unit
  // copy. A header then would read a stale type, and a key write would lose
  // its type.
  idle_under_table_copy :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH && !rst && (|port_history) |-> !in_valid && !in_upd)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: header %0b or marker %0b while the table reset copy is high", in_valid, in_upd);
  end

  // Lookup and handshake history
  logic [LAT-1:0] lookup_history;
  logic [LAT-1:0] missing_history;
  logic [TABLE_STAGE-2:0] ready_history;
  logic upd_missing;

  assign upd_missing = upd_ready && (upd_addr[5:0] >= CONTEXTS);

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history  <= '0;
      missing_history <= '0;
      ready_history   <= '0;
    end else begin
      lookup_history  <= {lookup_history[LAT-2:0], lookup};
      missing_history <= {missing_history[LAT-2:0], lookup && (lookup_context >= CONTEXTS)};
      ready_history   <= {ready_history[TABLE_STAGE-3:0], upd_ready};
    end
  end

  // Slot markers
  lookup_upd_exclusive :
  assert property (!(in_valid && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: valid and upd set together at the input");
  end

  // Update handshake
  ready_only_at_marker :
  assert property (upd_ready == (upd_valid && upd_target == `DFC_TGT_RSS && in_upd))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: upd_ready %0b with valid %0b target %0d marker %0b", upd_ready, upd_valid,
           upd_target, in_upd);
  end

  no_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !upd_ready)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: update taken during reset");
  end

  known_op :
  assert property (upd_ready |-> upd_op inside {4'd0, 4'd1})
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: unknown RSS op %0d", upd_op);
  end

  // A table write waits in the request registers until cycle 4
  markers_spaced :
  assert property (upd_ready |-> ready_history == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: update taken within %0d cycles of the previous one", TABLE_STAGE - 1);
  end

  no_response :
  assert property (!upd_rsp_valid && upd_rsp_data == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response driven by a unit without read ops");
  end

  // RAM ports are free in the update slot
  key_write_in_free_slot :
  assert property (key_write |-> !lookup_stages[KEY_STAGE])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: key write met a lookup at the key RAM");
  end

  table_write_in_free_slot :
  assert property (table_write |-> !lookup_stages[TABLE_STAGE])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: table write met a lookup at the indirection RAM");
  end

  // Fixed latency, and zero outputs for headers that are not hashed
  valid_after_lookup :
  assert property (out_rss_valid |-> lookup_history[LAT-1])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: rss_valid without an RSS header %0d cycles earlier", LAT);
  end

  zero_without_lookup :
  assert property (!lookup_history[LAT-1] |-> out_rss_hash == '0 && out_rss_queue == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: hash %08h queue %0d without an RSS header", out_rss_hash, out_rss_queue);
  end

  zero_hash_without_fields :
  assert property (!out_rss_valid |-> out_rss_hash == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: hash %08h with rss_valid low", out_rss_hash);
  end

  // Hash types as one vector
  logic [4*CONTEXTS-1:0] types_packed;
  logic types_zero;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) types_packed[4*c+:4] = hash_types[c];
    types_zero = (types_packed == '0);
  end

  // Contexts past the last one of a reduced unit take no update and read
  // as never written
  missing_context_empty :
  assert property (missing_history[LAT-1] |->
      !out_rss_valid && out_rss_hash == '0 && out_rss_queue == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: hash %08h queue %0d valid %0b from a missing context", out_rss_hash,
           out_rss_queue, out_rss_valid);
  end

  missing_context_untouched :
  assert property (upd_missing |=> $stable(types_packed))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: update of missing context %0d changed a hash type", $past(upd_addr[5:0]));
  end

  missing_context_no_write :
  assert property (upd_missing |=> !key_write ##3 !table_write)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: update of a missing context reached a RAM");
  end

  // The table copy clears the hash types and the written flags
  empty_after_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH && $fell(rst_tables) |->
      types_zero && table_written == '0)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: hash types or written flags not clear right after reset");
  end

endmodule

bind dfc_rss dfc_rss_checker #(
    .CONTEXTS(RSS_CONTEXTS)
) u_rss_checker (
    .clk          (clk),
    .rst_port     (rst),
    .rst          (rst_unit),
    .rst_tables   (rst_tables),
    .in_valid     (in_valid),
    .in_upd       (in_upd),
    .out_rss_valid(out_rss_valid),
    .out_rss_hash (out_rss_hash),
    .out_rss_queue(out_rss_queue),
    .upd_valid    (upd_valid),
    .upd_target   (upd_target),
    .upd_op       (upd_op),
    .upd_addr     (upd_addr),
    .upd_ready    (upd_ready),
    .upd_rsp_valid(upd_rsp_valid),
    .upd_rsp_data (upd_rsp_data),
    .lookup       (lookup),
    .lookup_context(lookup_context),
    .lookup_stages(lookup_reg),
    .key_write    (key_write),
    .table_write  (table_write),
    .hash_types   (hash_type_reg),
    .table_written(table_written_reg)
);
