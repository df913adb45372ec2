// Counter bank checker

`include "dfc_defs.vh"

module dfc_counter_bank_checker #(
    parameter int COUNTERS      = 4096,
    parameter int RESET_DEPTH   = `DFC_RST_UNIT_DEPTH,
    parameter int GROUP_DEPTH   = `DFC_RST_GROUP_DEPTH,
    // Registers from acceptance at the ingress to the post section in the
    // transmit instance, which has the fewest
    parameter int LOOKUP_OFFSET = `DFC_L(1) - `DFC_POST_LAT - `DFC_RESULT_LAT,
    // Registers from the command slice: the decoder's order queue, the
    // sequencer state, the engine's bus request and the post hop
    parameter int UPDATE_OFFSET = 4
) (
    input logic                        clk,
    input logic                        rst_port,
    input logic                        rst,
    input logic                        rst_written,
    input logic                        in_count,
    input logic                        in_read,
    input logic                        in_clear,
    input logic [$clog2(COUNTERS)-1:0] in_index,
    input logic [      `DFC_LEN_W-1:0] in_len,
    input logic                        rsp_valid,
    input logic [                63:0] rsp_packets,
    input logic [                63:0] rsp_bytes,
    input logic                        step_op,
    input logic                        step_read,
    input logic                        step_clear,
    input logic [      `DFC_LEN_W-1:0] step_len,
    input logic [                63:0] step_old_packets,
    input logic [                63:0] step_old_bytes,
    input logic [               127:0] step_new,
    input logic                        ram_read,
    input logic [$clog2(COUNTERS)-1:0] ram_read_index,
    input logic                        ram_write,
    input logic [$clog2(COUNTERS)-1:0] ram_write_index
);

  localparam int LAT = 4;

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

  // Bound the copies by the offsets
  if (RESET_DEPTH > LOOKUP_OFFSET || RESET_DEPTH > UPDATE_OFFSET) begin : g_unit_too_deep
    $error(
        "%m: reset copy depth %0d above the lookup offset %0d or the update offset %0d",
        RESET_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  if (GROUP_DEPTH > LOOKUP_OFFSET || GROUP_DEPTH > UPDATE_OFFSET) begin : g_group_too_deep
    $error(
        "%m: written flag copy depth %0d above the lookup offset %0d or the update offset %0d",
        GROUP_DEPTH,
        LOOKUP_OFFSET,
        UPDATE_OFFSET
    );
  end

  // Reset copies
  logic [GROUP_DEPTH:1] port_history;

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

  written_copy_delay :
  assert property (@(posedge clk) disable iff (1'b0)
                   cycles_run > GROUP_DEPTH |-> rst_written == port_history[GROUP_DEPTH])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: written flag reset copy %0b is not the port reset of %0d cycles before",
           rst_written, GROUP_DEPTH);
  end

  // Sequential model of every counter, updated as each operation is taken
  logic [ 63:0] packets_model [COUNTERS];
  logic [ 63:0] bytes_model   [COUNTERS];
  logic [LAT:1] expect_valid;
  logic [ 63:0] expect_packets[   1:LAT];
  logic [ 63:0] expect_bytes  [   1:LAT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < COUNTERS; index++) begin
        packets_model[index] <= '0;
        bytes_model[index]   <= '0;
      end
      expect_valid <= '0;
    end else begin
      if (in_read && in_clear) begin
        packets_model[in_index] <= '0;
        bytes_model[in_index]   <= '0;
      end else if (in_count && !in_read) begin
        packets_model[in_index] <= packets_model[in_index] + 64'd1;
        bytes_model[in_index]   <= bytes_model[in_index] + 64'(in_len);
      end
      expect_valid <= {expect_valid[LAT-1:1], in_read};
    end
    expect_packets[1] <= packets_model[in_index];
    expect_bytes[1]   <= bytes_model[in_index];
    for (int stage = 2; stage <= LAT; stage++) begin
      expect_packets[stage] <= expect_packets[stage-1];
      expect_bytes[stage]   <= expect_bytes[stage-1];
    end
  end

  count_read_exclusive :
  assert property (!(in_count && in_read))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: count and read in the same cycle");
  end

  response_when_read :
  assert property (rsp_valid == expect_valid[LAT])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: response valid %0b, expected %0b", rsp_valid, expect_valid[LAT]);
  end

  read_gives_model_value :
  assert property (rsp_valid |-> rsp_packets == expect_packets[LAT] &&
      rsp_bytes == expect_bytes[LAT])
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: read gives %0d packets %0d bytes, the model %0d and %0d", rsp_packets, rsp_bytes,
           expect_packets[LAT], expect_bytes[LAT]);
  end

  count_step :
  assert property (step_op && !step_read && !step_clear |->
      step_new == {step_old_bytes + 64'(step_len), step_old_packets + 64'd1})
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: count of %0d bytes onto %0d/%0d gives %h", step_len, step_old_packets,
           step_old_bytes, step_new);
  end

  // The RAM read skips a word that stage 4 writes
  ram_read_skips_write :
  assert property (!(ram_read && ram_write && ram_read_index == ram_write_index))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: counter %0d read and written in one cycle", ram_read_index);
  end

endmodule

bind dfc_counter_bank dfc_counter_bank_checker #(
    .COUNTERS(COUNTERS)
) u_counter_bank_checker (
    .clk             (clk),
    .rst_port        (rst),
    .rst             (rst_unit),
    .rst_written     (rst_written),
    .in_count        (in_count),
    .in_read         (in_read),
    .in_clear        (in_clear),
    .in_index        (in_index),
    .in_len          (in_len),
    .rsp_valid       (rsp_valid),
    .rsp_packets     (rsp_packets),
    .rsp_bytes       (rsp_bytes),
    .step_op         (op_3_reg),
    .step_read       (read_3_reg),
    .step_clear      (clear_3_reg),
    .step_len        (len_3_reg),
    .step_old_packets(old_packets_3),
    .step_old_bytes  (old_bytes_3),
    .step_new        (new_3),
    .ram_read        (read_enable),
    .ram_read_index  (index_1_reg),
    .ram_write       (op_4_reg),
    .ram_write_index (index_4_reg)
);
