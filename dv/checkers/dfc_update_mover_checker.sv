// Cuckoo mover checker

`include "dfc_defs.vh"

module dfc_update_mover_checker #(
    parameter int NODES = 64
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       start,
    input logic                       done,
    input logic                       found,
    input logic [                3:0] state,
    input logic                       req_valid,
    input logic [  `DFC_UPD_OP_W-1:0] req_op,
    input logic [`DFC_UPD_ADDR_W-1:0] req_addr,
    input logic [                1:0] req_vis_we,
    input logic [                1:0] req_vis_val,
    input logic [     `DFC_EXE_W-1:0] req_entry,
    input logic                       req_done,
    input logic                       rsp_valid,
    input logic [          NODES-1:0] node_valid,
    input logic [          NODES-1:0] node_table,
    input logic [  `DFC_EX_ALT_W-1:0] node_bucket[NODES],
    input logic [                3:0] node_depth [NODES],
    input logic [                6:0] count,
    input logic [                5:0] head
);

  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_READ = 4'd1;
  localparam logic [3:0] S_READ_WAIT = 4'd2;
  localparam logic [3:0] S_ADVANCE = 4'd5;
  localparam logic [3:0] S_SOURCE_WAIT = 4'd7;

  int   failures = 0;

  // Check nothing until the engine's reset copy has been high once, because
  // it starts from any state
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // A bucket listed twice could put one bucket on a path twice
  logic duplicate;
  logic too_deep;
  always_comb begin
    duplicate = 1'b0;
    too_deep  = 1'b0;
    for (int i = 0; i < NODES; i++) begin
      if (node_valid[i] && (node_depth[i] > 4'd8)) too_deep = 1'b1;
      for (int j = i + 1; j < NODES; j++) begin
        if (node_valid[i] && node_valid[j] && (node_table[i] == node_table[j]) &&
            (node_bucket[i] == node_bucket[j])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_no_revisit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state != S_IDLE |-> !duplicate)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover lists one bucket twice");
  end

  a_depth :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state != S_IDLE |-> !too_deep)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover path longer than eight moves");
  end

  a_budget :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      state inside {[S_READ : S_ADVANCE]} |-> count <= NODES && {1'b0, head} < count)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover read past its list of %0d buckets", NODES);
  end

  // One search at a time, and responses only where they are awaited
  a_start_idle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) start |-> state == S_IDLE)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover started while busy");
  end

  a_rsp_awaited :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rsp_valid |-> state == S_READ_WAIT || state == S_SOURCE_WAIT)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("exact response reached the mover in state %0d", state);
  end

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state == S_IDLE |-> !req_valid && !done)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("idle mover requests or finishes");
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) done |=> !done)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover done held for two cycles");
  end

  a_found_done :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) found |-> done)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover found outside done");
  end

  // Every mover write sets both epochs' bits of the way, so a move never changes a view
  a_write_both :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      req_valid && req_op == `DFC_UOP_EX_WRITE |-> req_vis_we == 2'b11)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover write without both visibility bits");
  end

  // A request stays up, unchanged, until the engine has put it on the bus
  a_req_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) req_valid && !req_done |=> req_valid && $stable(
      {req_op, req_addr, req_vis_we, req_vis_val, req_entry}
  ))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover request dropped or changed before it was taken");
  end

  a_ops :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      req_valid |-> req_op == `DFC_UOP_EX_READ || req_op == `DFC_UOP_EX_WRITE)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover op %0d", req_op);
  end

  // Each search ends within its reads, list steps and moves
  localparam int PROGRESS_CYCLES = 4000;
  int busy_cycles;
  always_ff @(posedge clk) begin
    if (rst || (state == S_IDLE)) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) busy_cycles < PROGRESS_CYCLES)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("mover search still running after %0d cycles", PROGRESS_CYCLES);
  end

  c_found :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) done && found);

  c_not_found :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) done && !found);

endmodule

bind dfc_update_mover dfc_update_mover_checker u_mover_checker (
    .clk        (clk),
    .rst        (rst),
    .start      (start),
    .done       (done),
    .found      (found),
    .state      (state_reg),
    .req_valid  (req_valid),
    .req_op     (req_op),
    .req_addr   (req_addr),
    .req_vis_we (req_vis_we),
    .req_vis_val(req_vis_val),
    .req_entry  (req_entry),
    .req_done   (req_done),
    .rsp_valid  (rsp_valid),
    .node_valid (node_valid_reg),
    .node_table (node_table_reg),
    .node_bucket(node_bucket_reg),
    .node_depth (node_depth_reg),
    .count      (count_reg),
    .head       (head_reg)
);
