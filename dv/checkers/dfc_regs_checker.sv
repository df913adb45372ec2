// Register block checker

`include "dfc_defs.vh"

module dfc_regs_checker (
    input logic                    clk,
    input logic                    rst,
    input logic [   `DFC_EV_W-1:0] stat_evt,
    input logic [`DFC_AXIL_DW-1:0] stat_count     [`DFC_EV_W],
    input logic [  `DFC_IRQ_W-1:0] irq_status,
    input logic                    write_go,
    input logic [`DFC_AXIL_AW-3:0] aw_word,
    input logic [`DFC_AXIL_DW-1:0] w_data,
    input logic [`DFC_AXIL_DW-1:0] write_mask,
    input logic [`DFC_AXIL_DW-1:0] stash_stage,
    input logic [`DFC_AXIL_DW-1:0] stash_stage_reg,
    input logic [             6:0] stash_used_reg,
    input logic [             6:0] stash_high_reg,
    input logic                    awready,
    input logic                    wready,
    input logic                    bvalid,
    input logic                    arready,
    input logic                    rvalid,
    input logic                    irq
);

  localparam logic [`DFC_AXIL_AW-3:0] IRQ_STATUS_WORD = 'h004;
  localparam int STASH_COUNT_W = $clog2(`DFC_EX_STASH + 1);

  // Events of the parser and of the update engine
  function automatic logic from_behind(int index);
    return (index == `DFC_EV_P0_PARSE_ERR) || (index == `DFC_EV_P1_PARSE_ERR) ||
        (index >= `DFC_EV_CMD_DONE);
  endfunction

  logic [    `DFC_EV_W-1:0] behind;
  logic [   `DFC_IRQ_W-1:0] behind_status;
  logic [`DFC_RST_TAIL-1:0] tail_model;
  logic                     tail;
  logic [    `DFC_EV_W-1:0] taken;
  logic [   `DFC_IRQ_W-1:0] set_model;
  logic [   `DFC_IRQ_W-1:0] clear_model;
  logic [ `DFC_AXIL_DW-1:0] count_model    [`DFC_EV_W];
  logic [   `DFC_IRQ_W-1:0] status_model;
  logic [ `DFC_AXIL_DW-1:0] stage_expected;
  logic [              6:0] used_expected;
  logic [              6:0] high_model;
  logic                     started = 1'b0;

  always_comb begin
    for (int index = 0; index < `DFC_EV_W; index++) behind[index] = from_behind(index);
  end

  assign behind_status = (`DFC_IRQ_W'(1) << `DFC_IRQ_CMD_ERR) |
      (`DFC_IRQ_W'(1) << `DFC_IRQ_EX_REFUSED) | (`DFC_IRQ_W'(1) << `DFC_IRQ_P0_PARSE_ERR) |
      (`DFC_IRQ_W'(1) << `DFC_IRQ_P1_PARSE_ERR);

  // Reset and the cycles after it in which units behind are ignored
  always @(posedge clk) begin
    tail_model <= {tail_model[`DFC_RST_TAIL-2:0], rst};
    if (rst) started <= 1'b1;
  end

  assign tail = rst || (|tail_model);
  assign taken = stat_evt & ~(behind &{`DFC_EV_W{tail}});

  // Status bits the events set, and bits a W1C write clears
  assign set_model[`DFC_IRQ_P0_OVERFLOW] = taken[`DFC_EV_P0_OVERFLOW];
  assign set_model[`DFC_IRQ_P1_OVERFLOW] = taken[`DFC_EV_P1_OVERFLOW];
  assign set_model[`DFC_IRQ_CMD_ERR] = |taken[`DFC_EV_CMD_ERR+:7];
  assign set_model[`DFC_IRQ_EX_REFUSED] = taken[`DFC_EV_EX_REFUSED];
  assign set_model[`DFC_IRQ_P0_FRAME_ERR] = taken[`DFC_EV_P0_FRAME_ERR];
  assign set_model[`DFC_IRQ_P1_FRAME_ERR] = taken[`DFC_EV_P1_FRAME_ERR];
  assign set_model[`DFC_IRQ_P0_PARSE_ERR] = taken[`DFC_EV_P0_PARSE_ERR];
  assign set_model[`DFC_IRQ_P1_PARSE_ERR] = taken[`DFC_EV_P1_PARSE_ERR];
  assign clear_model = (write_go && aw_word == IRQ_STATUS_WORD) ?
      (w_data[`DFC_IRQ_W-1:0] & write_mask[`DFC_IRQ_W-1:0]) : '0;

  // Stash levels as the stages give them
  always_comb begin
    stage_expected = '0;
    used_expected  = '0;
    for (int stage = 0; stage < 4; stage++) begin
      stage_expected[8*stage+:STASH_COUNT_W] = stash_stage[8*stage+:STASH_COUNT_W];
      used_expected += 7'(stash_stage[8*stage+:STASH_COUNT_W]);
    end
  end

  // Reference counters and status
  always @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < `DFC_EV_W; index++) count_model[index] <= '0;
      status_model <= '0;
      high_model   <= '0;
    end else begin
      for (int index = 0; index < `DFC_EV_W; index++) begin
        count_model[index] <= count_model[index] + `DFC_AXIL_DW'(taken[index]);
      end
      status_model <= (status_model & ~clear_model) | set_model;
      if (!tail && used_expected > high_model) high_model <= used_expected;
    end
  end

  // A W1C clear in the cycle of a hardware set leaves the bit set
  for (genvar bit_index = 0; bit_index < `DFC_IRQ_W; bit_index++) begin : g_status
    w1c_set_wins :
    assert property (@(posedge clk) disable iff (rst)
        clear_model[bit_index] && set_model[bit_index] |=> irq_status[bit_index])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: status bit %0d cleared in the cycle it was set", bit_index);
    end

    w1c_clears :
    assert property (@(posedge clk) disable iff (rst)
        clear_model[bit_index] && !set_model[bit_index] |=> !irq_status[bit_index])
    else begin
      dfc_check_pkg::count_failure();
      $error("%m: status bit %0d not cleared by its W1C write", bit_index);
    end
  end

  status_follows_events :
  assert property (@(posedge clk) disable iff (rst || !started) irq_status == status_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: IRQ_STATUS %h, expected %h", irq_status, status_model);
  end

  // Units behind the ports set nothing during the reset tail
  behind_status_quiet :
  assert property (@(posedge clk) tail |=> (irq_status & behind_status) == '0)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: status %h set by a unit behind the ports during the reset tail", irq_status);
  end

  // Statistics count every event taken, the ingress ones from the first
  // cycle after the reset and the others after the tail
  always @(posedge clk) begin
    if (!rst && started) begin
      for (int index = 0; index < `DFC_EV_W; index++) begin
        if (stat_count[index] !== count_model[index]) begin
          dfc_check_pkg::count_failure();
          $error("%m: statistic %0d reads %0d, expected %0d", index, stat_count[index],
                 count_model[index]);
        end
      end
    end
  end

  // Stash levels read as after reset during the tail, and follow the
  // stages one cycle later after it
  stash_reset_in_tail :
  assert property (@(posedge clk) tail |=> stash_stage_reg == '0 && stash_used_reg == '0)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: stash levels %h and %0d during the reset tail", stash_stage_reg, stash_used_reg);
  end

  stash_follows :
  assert property (@(posedge clk) disable iff (rst) !tail |=> stash_stage_reg == $past(
      stage_expected
  ) && stash_used_reg == $past(
      used_expected
  ))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: stash levels %h and %0d, expected %h and %0d", stash_stage_reg, stash_used_reg,
           $past(stage_expected), $past(used_expected));
  end

  stash_high_mark :
  assert property (@(posedge clk) disable iff (rst || !started) stash_high_reg == high_model)
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: STASH_HIGH %0d, expected %0d", stash_high_reg, high_model);
  end

  // Port idle in reset
  idle_in_reset :
  assert property (@(posedge clk) rst |-> !(awready || wready || bvalid || arready || rvalid || irq))
  else begin
    dfc_check_pkg::count_failure();
    $error("%m: register port or interrupt active in reset");
  end

endmodule

bind dfc_regs dfc_regs_checker u_regs_checker (
    .clk            (clk),
    .rst            (rst),
    .stat_evt       (stat_evt),
    .stat_count     (stat_count_reg),
    .irq_status     (irq_status_reg),
    .write_go       (write_go),
    .aw_word        (aw_word_reg),
    .w_data         (w_data_reg),
    .write_mask     (write_mask),
    .stash_stage    (stash_stage),
    .stash_stage_reg(stash_stage_reg),
    .stash_used_reg (stash_used_reg),
    .stash_high_reg (stash_high_reg),
    .awready        (s_axil_awready),
    .wready         (s_axil_wready),
    .bvalid         (s_axil_bvalid),
    .arready        (s_axil_arready),
    .rvalid         (s_axil_rvalid),
    .irq            (irq)
);
