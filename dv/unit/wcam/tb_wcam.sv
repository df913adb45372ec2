// Wildcard memory testbench

`include "dfc_defs.vh"

module tb_wcam;

  // Two instances run side by side on one update bus, told apart by stage
  localparam DUTS = 2;
  localparam BIG_RULES = 1024;
  localparam SMALL_RULES = 512;
  localparam BIG_STAGE = 3;
  localparam SMALL_STAGE = 1;

  localparam SEG_RULES = `DFC_WC_SEG_RULES;
  localparam STRIDES = `DFC_WC_STRIDES;
  localparam ROWS = `DFC_WC_ROWS;
  localparam KEY_W = `DFC_WC_KEY_W;
  localparam NIBBLE_W = `DFC_WC_KEY_W / `DFC_WC_STRIDES;
  localparam MAX_SEGMENTS = BIG_RULES / SEG_RULES + `DFC_WC_SPARE_SEGS;
  localparam MAX_RULES = MAX_SEGMENTS * SEG_RULES;
  localparam INDEX_W = 11;
  localparam SLOT_PERIOD = `DFC_SLOT_FRAME / 2;
  localparam WATCHDOG_CYCLES = 200000;
  localparam DRAIN_CYCLES = 4000;

  // Lookup patterns
  localparam LOOKUP_ALTERNATE = 0;
  localparam LOOKUP_DENSE = 1;
  localparam LOOKUP_RANDOM = 2;

  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Shared inputs
  logic                       lookup;
  logic                       upd;
  logic                       upd_early;
  logic                       epoch;
  logic [          KEY_W-1:0] key;
  logic                       upd_valid;
  logic [     `DFC_TGT_W-1:0] upd_target;
  logic [                1:0] upd_stage;
  logic [  `DFC_UPD_OP_W-1:0] upd_op;
  logic [`DFC_UPD_ADDR_W-1:0] upd_addr;
  logic [                1:0] upd_vis_we;
  logic [                1:0] upd_vis_val;
  logic [`DFC_UPD_MASK_W-1:0] upd_mask;
  logic [`DFC_UPD_DATA_W-1:0] upd_data;
  logic [     `DFC_TGT_W-1:0] vq_target;
  logic [                1:0] vq_stage;
  logic [`DFC_UPD_ADDR_W-1:0] vq_addr;
  logic                       view_copy;
  logic                       view_copy_epoch;

  // Outputs by instance
  logic                       wc_hit          [DUTS];
  logic [        INDEX_W-1:0] wc_index        [DUTS];
  logic                       upd_ready       [DUTS];
  logic                       upd_rsp_valid   [DUTS];
  logic [ `DFC_UPD_RSP_W-1:0] upd_rsp_data    [DUTS];
  logic [    2*SEG_RULES-1:0] vq_vis          [DUTS];

  dfc_wcam #(
      .STAGE   (BIG_STAGE),
      .WC_RULES(BIG_RULES)
  ) u_big (
      .clk            (clk),
      .rst            (rst),
      .lookup         (lookup),
      .upd            (upd),
      .upd_early      (upd_early),
      .epoch          (epoch),
      .key            (key),
      .wc_hit         (wc_hit[0]),
      .wc_index       (wc_index[0]),
      .upd_valid      (upd_valid),
      .upd_target     (upd_target),
      .upd_stage      (upd_stage),
      .upd_op         (upd_op),
      .upd_addr       (upd_addr),
      .upd_vis_we     (upd_vis_we),
      .upd_vis_val    (upd_vis_val),
      .upd_mask       (upd_mask),
      .upd_data       (upd_data),
      .upd_ready      (upd_ready[0]),
      .upd_rsp_valid  (upd_rsp_valid[0]),
      .upd_rsp_data   (upd_rsp_data[0]),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (vq_vis[0]),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch)
  );

  dfc_wcam #(
      .STAGE   (SMALL_STAGE),
      .WC_RULES(SMALL_RULES)
  ) u_small (
      .clk            (clk),
      .rst            (rst),
      .lookup         (lookup),
      .upd            (upd),
      .upd_early      (upd_early),
      .epoch          (epoch),
      .key            (key),
      .wc_hit         (wc_hit[1]),
      .wc_index       (wc_index[1]),
      .upd_valid      (upd_valid),
      .upd_target     (upd_target),
      .upd_stage      (upd_stage),
      .upd_op         (upd_op),
      .upd_addr       (upd_addr),
      .upd_vis_we     (upd_vis_we),
      .upd_vis_val    (upd_vis_val),
      .upd_mask       (upd_mask),
      .upd_data       (upd_data),
      .upd_ready      (upd_ready[1]),
      .upd_rsp_valid  (upd_rsp_valid[1]),
      .upd_rsp_data   (upd_rsp_data[1]),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (vq_vis[1]),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch)
  );

  // Update requests as the engine issues them
  typedef struct {
    int                         dut;
    logic [`DFC_TGT_W-1:0]      target;
    logic [1:0]                 stage;
    logic [`DFC_UPD_OP_W-1:0]   op;
    logic [`DFC_UPD_ADDR_W-1:0] addr;
    logic [1:0]                 vis_we;
    logic [1:0]                 vis_val;
    logic [`DFC_UPD_MASK_W-1:0] mask;
    logic [`DFC_UPD_DATA_W-1:0] data;
  } request_t;

  request_t                   requests        [   $];

  // Request taken with the early marker, applied in the update slot after it
  request_t                   taken;
  bit                         taken_valid;

  // Reference model, written from the stride-bitmap rules
  int                         segments        [DUTS];
  int                         positions       [DUTS];
  int                         stage_of        [DUTS];
  logic     [  MAX_RULES-1:0] model_rows      [DUTS] [  STRIDES] [        ROWS];
  logic     [  MAX_RULES-1:0] model_known     [DUTS] [  STRIDES] [        ROWS];
  logic     [  MAX_RULES-1:0] model_vis       [DUTS] [        2];
  int                         model_map       [DUTS] [        2] [MAX_SEGMENTS];

  // Rules as the generator wrote them
  logic     [      KEY_W-1:0] rule_value      [DUTS] [MAX_RULES];
  logic     [      KEY_W-1:0] rule_care       [DUTS] [MAX_RULES];
  logic     [  MAX_RULES-1:0] rule_written    [DUTS];
  logic     [  MAX_RULES-1:0] rule_pending    [DUTS];
  logic     [      KEY_W-1:0] base_value      [   8];

  // Expected results by cycle
  logic                       expect_valid    [DUTS] [        8];
  logic                       expect_hit      [DUTS] [        8];
  logic     [    INDEX_W-1:0] expect_index    [DUTS] [        8];
  logic     [2*SEG_RULES-1:0] expect_vq       [DUTS];

  // Run state
  int                         cycle;
  int                         errors;
  int                         lookup_mode;
  int                         active_epoch;
  bit                         copy_pending;
  bit                         copy_epoch;
  bit                         copy_at_slot;
  int                         focus_dut;
  int                         focus_segment;
  logic     [   NIBBLE_W-1:0] last_row;
  string                      phase;

  // Statistics
  int                         lookups         [DUTS];
  int                         hits            [DUTS];
  int                         multi_hits      [DUTS];
  int                         transfers       [DUTS];
  int                         swaps           [DUTS];
  int                         copies;
  int                         adjacent_checks;

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: no end after %0d cycles in phase %s", WATCHDOG_CYCLES, phase);
    end
  end

  // Loops carry unroll_disable because the open simulator inlines every task
  // call, and unrolled row and stride loops made its build run for an hour
  function automatic logic [KEY_W-1:0] random_key();
    logic [KEY_W-1:0] value;
    /* verilator unroll_disable */
    for (int word = 0; word < KEY_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [`DFC_UPD_DATA_W-1:0] random_data();
    logic [`DFC_UPD_DATA_W-1:0] value;
    /* verilator unroll_disable */
    for (int word = 0; word < `DFC_UPD_DATA_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [63:0] random_mask64();
    return {$urandom, $urandom};
  endfunction

  // Row bit of a rule: compared bits of the row number equal the value
  function automatic bit row_bit(input logic [KEY_W-1:0] value, input logic [KEY_W-1:0] care,
                                 input int stride, input int row);
    logic [NIBBLE_W-1:0] row_nibble;
    row_nibble = row[NIBBLE_W-1:0];
    return ((row_nibble ^ value[stride*NIBBLE_W+:NIBBLE_W]) & care[stride*NIBBLE_W+:NIBBLE_W]) == 0;
  endfunction

  // Rule semantics straight from the value and mask
  function automatic bit rule_matches(input logic [KEY_W-1:0] value, input logic [KEY_W-1:0] care,
                                      input logic [KEY_W-1:0] probe);
    return ((probe ^ value) & care) == '0;
  endfunction

  // Draw a rule from a few base values so that many rules overlap
  task automatic new_rule(input int dut, input int rule);
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] care;
    int               pick;
    value = base_value[$urandom_range(0, 7)];
    /* verilator unroll_disable */
    for (int stride = 0; stride < STRIDES; stride++) begin
      pick = $urandom_range(0, 99);
      if (pick < 35) care[stride*NIBBLE_W+:NIBBLE_W] = 4'h0;
      else if (pick < 70) care[stride*NIBBLE_W+:NIBBLE_W] = 4'hf;
      else if (pick < 80) care[stride*NIBBLE_W+:NIBBLE_W] = 4'hc;
      else if (pick < 88) care[stride*NIBBLE_W+:NIBBLE_W] = 4'h8;
      else care[stride*NIBBLE_W+:NIBBLE_W] = $urandom_range(0, 15);
      if ($urandom_range(0, 9) == 0) value[stride*NIBBLE_W+:NIBBLE_W] = $urandom_range(0, 15);
    end
    if ($urandom_range(0, 199) == 0) care = '0;

    // Narrow rules with their own values overlap little with the rest
    if ($urandom_range(0, 3) == 0) begin
      value = random_key();
      care  = '1;
      /* verilator unroll_disable */
      for (int stride = 0; stride < STRIDES; stride++) begin
        if ($urandom_range(0, 9) == 0) care[stride*NIBBLE_W+:NIBBLE_W] = 4'h0;
      end
    end
    rule_value[dut][rule] = value & care | (random_key() & ~care);
    rule_care[dut][rule] = care;
    rule_written[dut][rule] = 1'b1;
  endtask

  function automatic logic [63:0] written_rules(input int dut, input int segment);
    return rule_written[dut][segment*SEG_RULES+:SEG_RULES];
  endfunction

  // Build a key that hits a written rule, misses narrowly, or is random
  function automatic logic [KEY_W-1:0] make_key();
    logic [KEY_W-1:0] fill;
    logic [KEY_W-1:0] probe;
    int               dut;
    int               rule;
    int               pick;
    int               bit_index;
    int               segment;
    dut  = $urandom_range(0, DUTS - 1);
    pick = $urandom_range(0, 99);
    if (pick < 10 || rule_written[dut] == '0) return random_key();

    // Aim half the keys at the segment being written, if any
    if (focus_dut >= 0 && $urandom_range(
            0, 1
        ) == 0 && written_rules(
            focus_dut, focus_segment
        ) != '0) begin
      dut = focus_dut;
      do begin
        rule = focus_segment * SEG_RULES + $urandom_range(0, SEG_RULES - 1);
      end while (!rule_written[dut][rule]);
      fill = ($urandom_range(0, 1) == 0) ? {STRIDES{last_row}} : '1;
      return (rule_value[dut][rule] & rule_care[dut][rule]) | (fill & ~rule_care[dut][rule]);
    end

    // Aim a third of the rest at the segments behind the spare positions
    if ($urandom_range(0, 2) == 0) begin
      segment = model_map[dut][$urandom_range(0, 1)][positions[dut]+$urandom_range(0, 1)];
      if (written_rules(dut, segment) != '0) begin
        do begin
          rule = segment * SEG_RULES + $urandom_range(0, SEG_RULES - 1);
        end while (!rule_written[dut][rule]);
      end else begin
        rule = -1;
      end
    end else begin
      rule = -1;
    end
    while (rule < 0 || !rule_written[dut][rule]) begin
      rule = $urandom_range(0, segments[dut] * SEG_RULES - 1);
    end
    fill  = ($urandom_range(0, 2) == 0) ? '1 : random_key();
    probe = (rule_value[dut][rule] & rule_care[dut][rule]) | (fill & ~rule_care[dut][rule]);
    if (pick < 25 && rule_care[dut][rule] != '0) begin
      do begin
        bit_index = $urandom_range(0, KEY_W - 1);
      end while (!rule_care[dut][rule][bit_index]);
      probe[bit_index] = ~probe[bit_index];
    end
    return probe;
  endfunction

  // Apply one accepted request to the model
  task automatic model_apply(input int dut, input request_t request);
    int segment;
    int row;
    int position_a;
    int position_b;
    int held;
    segment = request.addr[4+:5];
    row = request.addr[3:0];
    if (request.op == `DFC_UOP_WC_ROW) begin
      last_row = row[NIBBLE_W-1:0];
      /* verilator unroll_disable */
      for (int stride = 0; stride < STRIDES; stride++) begin
        /* verilator unroll_disable */
        for (int rule = 0; rule < SEG_RULES; rule++) begin
          if (request.mask[rule]) begin
            model_rows[dut][stride][row][segment*SEG_RULES+rule] = request.data[stride*SEG_RULES+rule];
            model_known[dut][stride][row][segment*SEG_RULES+rule] = 1'b1;
          end
        end
      end
      if (row == ROWS - 1) begin
        /* verilator unroll_disable */
        for (int rule = 0; rule < SEG_RULES; rule++) begin
          if (request.mask[rule]) rule_pending[dut][segment*SEG_RULES+rule] = 1'b0;
        end
      end
    end
    if (request.op == `DFC_UOP_WC_ROW || request.op == `DFC_UOP_WC_VIS) begin
      /* verilator unroll_disable */
      for (int view = 0; view < 2; view++) begin
        if (request.vis_we[view]) begin
          /* verilator unroll_disable */
          for (int rule = 0; rule < SEG_RULES; rule++) begin
            if (request.mask[rule])
              model_vis[dut][view][segment*SEG_RULES+rule] = request.vis_val[view];
          end
        end
      end
    end
    if (request.op == `DFC_UOP_WC_SEGSWAP) begin
      position_a = request.addr[4:0];
      position_b = request.addr[9:5];
      /* verilator unroll_disable */
      for (int view = 0; view < 2; view++) begin
        if (request.vis_we[view]) begin
          held = model_map[dut][view][position_a];
          model_map[dut][view][position_a] = model_map[dut][view][position_b];
          model_map[dut][view][position_b] = held;
        end
      end
      swaps[dut]++;
    end
  endtask

  task automatic model_copy(input bit source);
    /* verilator unroll_disable */
    for (int dut = 0; dut < DUTS; dut++) begin
      model_vis[dut][!source] = model_vis[dut][source];
      /* verilator unroll_disable */
      for (int position = 0; position < MAX_SEGMENTS; position++) begin
        model_map[dut][!source][position] = model_map[dut][source][position];
      end
    end
    copies++;
  endtask

  // Expected lookup result: first searched position with a match, lowest rule in it
  task automatic model_lookup(input int dut, input bit view, input logic [KEY_W-1:0] probe,
                              output bit hit, output logic [INDEX_W-1:0] index);
    logic [MAX_RULES-1:0] match;
    logic [MAX_RULES-1:0] unknown;
    logic [SEG_RULES-1:0] segment_match;
    int                   nibble;
    int                   segment;
    int                   matching;
    match   = model_vis[dut][view];
    unknown = '0;
    /* verilator unroll_disable */
    for (int stride = 0; stride < STRIDES; stride++) begin
      nibble = probe[stride*NIBBLE_W+:NIBBLE_W];
      match &= model_rows[dut][stride][nibble];
      unknown |= ~model_known[dut][stride][nibble];
    end
    hit = 1'b0;
    index = '0;
    matching = 0;
    /* verilator unroll_disable */
    for (int position = 0; position < positions[dut]; position++) begin
      segment = model_map[dut][view][position];
      if ((model_vis[dut][view][segment*SEG_RULES+:SEG_RULES] & unknown[segment*SEG_RULES+:SEG_RULES]) != '0) begin
        $error("model: visible rule with unwritten rows in segment %0d of instance %0d", segment,
               dut);
        errors++;
      end
      segment_match = match[segment*SEG_RULES+:SEG_RULES];
      /* verilator unroll_disable */
      for (int rule = 0; rule < SEG_RULES; rule++) begin
        if (segment_match[rule]) begin
          matching++;
          if (!hit) begin
            hit   = 1'b1;
            index = segment * SEG_RULES + rule;
          end
        end
      end
    end
    // Cross-check the winner against its value and mask
    if (hit && rule_written[dut][index] && !rule_pending[dut][index] && !rule_matches(
            rule_value[dut][index], rule_care[dut][index], probe
        )) begin
      $error("model: rows of rule %0d disagree with its value and mask", index);
      errors++;
    end
    if (hit) hits[dut]++;
    if (matching > 1) multi_hits[dut]++;
    lookups[dut]++;
  endtask

  // Visibility query as the model answers it
  function automatic logic [2*SEG_RULES-1:0] model_query(input int dut);
    logic [2*SEG_RULES-1:0] pairs;
    pairs = '0;
    if (vq_target == `DFC_TGT_WCAM && vq_stage == stage_of[dut][1:0] && vq_addr < segments[dut]) begin
      /* verilator unroll_disable */
      for (int rule = 0; rule < SEG_RULES; rule++) begin
        pairs[2*rule]   = model_vis[dut][0][vq_addr*SEG_RULES+rule];
        pairs[2*rule+1] = model_vis[dut][1][vq_addr*SEG_RULES+rule];
      end
    end
    return pairs;
  endfunction

  // Compare the outputs of the cycle that just began
  task automatic check_outputs();
    int slot;
    slot = cycle % 8;
    /* verilator unroll_disable */
    for (int dut = 0; dut < DUTS; dut++) begin
      if (expect_valid[dut][slot]) begin
        if (wc_hit[dut] !== expect_hit[dut][slot] ||
            (expect_hit[dut][slot] && wc_index[dut] !== expect_index[dut][slot])) begin
          $error("cycle %0d instance %0d: hit %b index %0d, expected hit %b index %0d", cycle, dut,
                 wc_hit[dut], wc_index[dut], expect_hit[dut][slot], expect_index[dut][slot]);
          errors++;
        end
      end else if (wc_hit[dut] !== 1'b0) begin
        $error("cycle %0d instance %0d: hit without a lookup", cycle, dut);
        errors++;
      end
      expect_valid[dut][slot] = 1'b0;
      if (vq_vis[dut] !== expect_vq[dut]) begin
        $error("cycle %0d instance %0d: vq_vis %h, expected %h", cycle, dut, vq_vis[dut],
               expect_vq[dut]);
        errors++;
      end
      if (upd_rsp_valid[dut] !== 1'b0 || upd_rsp_data[dut] !== '0) begin
        $error("cycle %0d instance %0d: update response driven", cycle, dut);
        errors++;
      end
    end
  endtask

  // Drive one cycle and advance the model
  task automatic drive_cycle();
    request_t               request;
    bit                     ready_expected;
    bit                     view_change;
    bit                     result_hit;
    logic     [INDEX_W-1:0] result_index;
    int                     slot;

    upd = (cycle % SLOT_PERIOD) == SLOT_PERIOD - 1;
    upd_early = (cycle % SLOT_PERIOD) == SLOT_PERIOD - 2;
    case (lookup_mode)
      LOOKUP_ALTERNATE: lookup = !upd && (cycle % 2 == 0);
      LOOKUP_DENSE: lookup = !upd;
      default: lookup = !upd && ($urandom_range(0, 1) == 1);
    endcase
    epoch = $urandom_range(0, 1);
    key   = make_key();

    // Present the head request, or noise with valid low
    if (requests.size() > 0) begin
      request = requests[0];
      upd_valid = 1'b1;
      upd_target = request.target;
      upd_stage = request.stage;
      upd_op = request.op;
      upd_addr = request.addr;
      upd_vis_we = request.vis_we;
      upd_vis_val = request.vis_val;
      upd_mask = request.mask;
      upd_data = request.data;
    end else begin
      request.dut = -1;
      upd_valid = 1'b0;
      upd_target = `DFC_TGT_WCAM;
      upd_stage = $urandom_range(0, 3);
      upd_op = $urandom_range(0, 2);
      upd_addr = $urandom;
      upd_vis_we = $urandom_range(0, 3);
      upd_vis_val = $urandom_range(0, 3);
      upd_mask = random_mask64();
      upd_data = random_data();
    end

    // A copy may share a cycle with a row write that leaves visibility alone
    view_change = upd && taken_valid && (taken.op == `DFC_UOP_WC_SEGSWAP || taken.vis_we != 2'b00);
    view_copy = copy_pending && !view_change && (upd || !copy_at_slot);
    view_copy_epoch = copy_pending ? copy_epoch : $urandom_range(0, 1);

    vq_target = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 6) : `DFC_TGT_WCAM;
    vq_stage = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : stage_of[$urandom_range(0, 1)];
    vq_addr = ($urandom_range(0, 15) == 0) ? $urandom : $urandom_range(0, MAX_SEGMENTS + 1);

    #1;

    // Ready only for the addressed instance with the early marker present
    /* verilator unroll_disable */
    for (int dut = 0; dut < DUTS; dut++) begin
      ready_expected = upd_valid && upd_early && upd_target == `DFC_TGT_WCAM &&
          upd_stage == stage_of[dut][1:0];
      if (upd_ready[dut] !== ready_expected) begin
        $error("cycle %0d instance %0d: upd_ready %b, expected %b", cycle, dut, upd_ready[dut],
               ready_expected);
        errors++;
      end
      expect_vq[dut] = model_query(dut);
    end

    // Apply the request taken in the cycle before the slot
    if (upd && taken_valid) begin
      model_apply(taken.dut, taken);
      transfers[taken.dut]++;
    end
    if (upd) taken_valid = 1'b0;

    // Take the request where it was accepted, drop a foreign one at the early marker
    if (upd_early && upd_valid) begin
      if (request.dut >= 0) begin
        taken = request;
        taken_valid = 1'b1;
      end
      void'(requests.pop_front());
    end
    if (view_copy) begin
      model_copy(view_copy_epoch);
      copy_pending = 1'b0;
    end

    if (lookup) begin
      slot = (cycle + `DFC_WC_LAT) % 8;
      if (cycle % SLOT_PERIOD == 0 || cycle % SLOT_PERIOD == SLOT_PERIOD - 2) adjacent_checks++;
      /* verilator unroll_disable */
      for (int dut = 0; dut < DUTS; dut++) begin
        model_lookup(dut, epoch, key, result_hit, result_index);
        expect_valid[dut][slot] = 1'b1;
        expect_hit[dut][slot]   = result_hit;
        expect_index[dut][slot] = result_index;
      end
    end
  endtask

  // One process drives and checks every cycle, so the model runs in one place
  bit running;

  initial begin
    running = 1'b0;
    wait (running);
    forever begin
      drive_cycle();
      @(posedge clk);
      #1;
      cycle++;
      check_outputs();
    end
  end

  task automatic run_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (requests.size() > 0 || taken_valid || copy_pending) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_CYCLES) begin
        $error("requests not accepted after %0d cycles in phase %s", DRAIN_CYCLES, phase);
        errors++;
        requests.delete();
        taken_valid  = 1'b0;
        copy_pending = 1'b0;
      end
    end
  endtask

  task automatic push(input int dut, input logic [`DFC_UPD_OP_W-1:0] op,
                      input logic [`DFC_UPD_ADDR_W-1:0] addr, input logic [1:0] vis_we,
                      input logic [1:0] vis_val, input logic [63:0] mask,
                      input logic [`DFC_UPD_DATA_W-1:0] data);
    request_t request;
    request.dut = dut;
    request.target = `DFC_TGT_WCAM;
    request.stage = stage_of[dut][1:0];
    request.op = op;
    request.addr = addr;
    request.vis_we = vis_we;
    request.vis_val = vis_val;
    request.mask = mask;
    request.data = data;
    requests.push_back(request);
  endtask

  // Request that no instance may take (other target or other stage)
  task automatic push_foreign();
    request_t request;
    request.dut = -1;
    if ($urandom_range(0, 1) == 0) begin
      request.target = `DFC_TGT_EXACT;
      request.stage  = stage_of[$urandom_range(0, 1)][1:0];
    end else begin
      request.target = `DFC_TGT_WCAM;
      request.stage  = ($urandom_range(0, 1) == 0) ? 2'd0 : 2'd2;
    end
    request.op = $urandom_range(0, 2);
    request.addr = $urandom_range(0, 511);
    request.vis_we = 2'b11;
    request.vis_val = 2'b11;
    request.mask = '1;
    request.data = random_data();
    requests.push_back(request);
  endtask

  // Sixteen row slots for the masked rules, visibility with the last row
  task automatic push_burst(input int dut, input int segment, input logic [63:0] mask,
                            input logic [1:0] vis_we, input logic [1:0] vis_val);
    logic [`DFC_UPD_DATA_W-1:0] data;
    int                         rule;
    /* verilator unroll_disable */
    for (int offset = 0; offset < SEG_RULES; offset++) begin
      if (mask[offset]) begin
        new_rule(dut, segment * SEG_RULES + offset);
        rule_pending[dut][segment*SEG_RULES+offset] = 1'b1;
      end
    end
    /* verilator unroll_disable */
    for (int row = 0; row < ROWS; row++) begin
      data = random_data();
      /* verilator unroll_disable */
      for (int stride = 0; stride < STRIDES; stride++) begin
        /* verilator unroll_disable */
        for (int offset = 0; offset < SEG_RULES; offset++) begin
          rule = segment * SEG_RULES + offset;
          if (mask[offset]) begin
            data[stride*SEG_RULES+offset] =
                row_bit(rule_value[dut][rule], rule_care[dut][rule], stride, row);
          end
        end
      end
      push(dut, `DFC_UOP_WC_ROW, {segment[4:0], row[3:0]}, (row == ROWS - 1) ? vis_we : 2'b00,
           vis_val, mask, data);
    end
  endtask

  task automatic request_copy(input bit source);
    copy_pending = 1'b1;
    copy_epoch   = source;
    copy_at_slot = $urandom_range(0, 1);
  endtask

  // Rules of a segment invisible in both epochs
  function automatic logic [63:0] free_rules(input int dut, input int segment);
    return ~(model_vis[dut][0][segment*SEG_RULES+:SEG_RULES] |
             model_vis[dut][1][segment*SEG_RULES+:SEG_RULES]);
  endfunction


  // Replace a searched segment through a spare, as the engine does it
  task automatic replace_segment(input int dut);
    int shadow;
    int spare_position;
    int target_position;
    int physical;
    shadow = 1 - active_epoch;
    spare_position = positions[dut] + $urandom_range(0, 1);
    target_position = $urandom_range(0, positions[dut] - 1);
    physical = model_map[dut][shadow][spare_position];
    push(dut, `DFC_UOP_WC_VIS, {physical[4:0], 4'd0}, 2'b11, 2'b00, '1, random_data());
    push_burst(dut, physical, '1, 2'b01 << shadow, 2'b11);
    focus_dut = dut;
    focus_segment = physical;
    push(dut, `DFC_UOP_WC_SEGSWAP, {target_position[4:0], spare_position[4:0]}, 2'b01 << shadow,
         2'b00, '0, '0);
    drain();
    active_epoch = shadow;
    request_copy(active_epoch[0]);
    drain();
    focus_dut = -1;
  endtask

  task automatic report_progress();
    $display("[%0d] %s: lookups %0d/%0d, hits %0d/%0d, transfers %0d/%0d, errors %0d", cycle,
             phase, lookups[0], lookups[1], hits[0], hits[1], transfers[0], transfers[1], errors);
  endtask

  // Row builder against the direct rule formula
  task automatic check_row_builder();
    logic [KEY_W-1:0] probe;
    bit               by_rows;
    phase = "row builder";
    /* verilator unroll_disable */
    for (int trial = 0; trial < 2000; trial++) begin
      new_rule(0, 0);
      probe = random_key();
      if (trial % 2 == 0) probe = (rule_value[0][0] & rule_care[0][0]) | (probe & ~rule_care[0][0]);
      by_rows = 1'b1;
      /* verilator unroll_disable */
      for (int stride = 0; stride < STRIDES; stride++) begin
        by_rows &=
            row_bit(rule_value[0][0], rule_care[0][0], stride, probe[stride*NIBBLE_W+:NIBBLE_W]);
      end
      if (by_rows != rule_matches(rule_value[0][0], rule_care[0][0], probe)) begin
        $error("row builder disagrees with the rule formula");
        errors++;
      end
    end
    rule_written[0] = '0;
  endtask

  initial begin
    int segment;
    int dut;
    int offset;
    int count;
    int pick;
    int position_a;
    int position_b;
    logic [63:0] mask;
    logic [1:0] vis_we;

    errors = 0;
    cycle = 0;
    copies = 0;
    adjacent_checks = 0;
    copy_pending = 1'b0;
    copy_epoch = 1'b0;
    copy_at_slot = 1'b0;
    focus_dut = -1;
    focus_segment = 0;
    last_row = '0;
    active_epoch = 0;
    lookup_mode = LOOKUP_ALTERNATE;
    phase = "reset";
    segments[0] = BIG_RULES / SEG_RULES + `DFC_WC_SPARE_SEGS;
    segments[1] = SMALL_RULES / SEG_RULES + `DFC_WC_SPARE_SEGS;
    positions[0] = BIG_RULES / SEG_RULES;
    positions[1] = SMALL_RULES / SEG_RULES;
    stage_of[0] = BIG_STAGE;
    stage_of[1] = SMALL_STAGE;
    /* verilator unroll_disable */
    for (int index = 0; index < 8; index++) base_value[index] = random_key();
    for (dut = 0; dut < DUTS; dut++) begin
      lookups[dut] = 0;
      hits[dut] = 0;
      multi_hits[dut] = 0;
      transfers[dut] = 0;
      swaps[dut] = 0;
      rule_written[dut] = '0;
      rule_pending[dut] = '0;
      model_vis[dut][0] = '0;
      model_vis[dut][1] = '0;
      expect_vq[dut] = '0;
      /* verilator unroll_disable */
      for (int stride = 0; stride < STRIDES; stride++) begin
        /* verilator unroll_disable */
        for (int row = 0; row < ROWS; row++) begin
          model_rows[dut][stride][row]  = '0;
          model_known[dut][stride][row] = '0;
        end
      end
      /* verilator unroll_disable */
      for (int view = 0; view < 2; view++) begin
        /* verilator unroll_disable */
        for (int position = 0; position < MAX_SEGMENTS; position++) begin
          model_map[dut][view][position] = position;
        end
      end
      /* verilator unroll_disable */
      for (int slot = 0; slot < 8; slot++) expect_valid[dut][slot] = 1'b0;
    end

    check_row_builder();
    $display("[%0d] row builder checked, errors %0d", cycle, errors);

    // Apply reset with idle inputs
    rst = 1'b1;
    lookup = 1'b0;
    upd = 1'b0;
    upd_early = 1'b0;
    taken_valid = 1'b0;
    epoch = 1'b0;
    key = '0;
    upd_valid = 1'b0;
    upd_target = '0;
    upd_stage = '0;
    upd_op = '0;
    upd_addr = '0;
    upd_vis_we = '0;
    upd_vis_val = '0;
    upd_mask = '0;
    upd_data = '0;
    vq_target = '0;
    vq_stage = '0;
    vq_addr = '0;
    view_copy = 1'b0;
    view_copy_epoch = 1'b0;
    repeat (8) @(posedge clk);
    #1;
    rst = 1'b0;

    // Keep the inputs idle while the unit's reset copies still clear it
    repeat (`DFC_RST_GROUP_DEPTH) @(posedge clk);
    #1;
    running = 1'b1;
    $display("[%0d] reset released", cycle);

    // Empty tables miss everywhere
    phase = "empty";
    lookup_mode = LOOKUP_DENSE;
    run_cycles(200);
    report_progress();

    // Fill every physical segment of both instances, spares included
    phase = "fill";
    lookup_mode = LOOKUP_ALTERNATE;
    for (segment = 0; segment < MAX_SEGMENTS; segment++) begin
      for (dut = 0; dut < DUTS; dut++) begin
        if (segment < segments[dut]) begin
          pick = $urandom_range(0, 7);
          if (pick == 0) begin
            offset = $urandom_range(0, 48);
            count  = $urandom_range(1, 64 - offset);
            mask   = ((64'd1 << count) - 1) << offset;
            if (count == 64) mask = '1;
          end else begin
            mask = '1;
          end
          vis_we = (pick == 1) ? 2'b11 : (pick == 2) ? 2'b00 : 2'b10;
          push_burst(dut, segment, mask, vis_we, 2'b11);
          if (segment % 2 == dut || segment >= segments[1-dut]) begin
            focus_dut = dut;
            focus_segment = segment;
          end
          if (vis_we == 2'b00) begin
            push(dut, `DFC_UOP_WC_VIS, {segment[4:0], 4'd0}, 2'b10, 2'b10, mask, random_data());
          end
        end
      end
      drain();
      report_progress();
    end

    // Visibility changes by epoch
    focus_dut = -1;
    phase = "visibility";
    lookup_mode = LOOKUP_DENSE;
    /* verilator unroll_disable */
    for (int trial = 0; trial < 60; trial++) begin
      dut = $urandom_range(0, DUTS - 1);
      segment = $urandom_range(0, segments[dut] - 1);
      vis_we = $urandom_range(1, 3);
      mask = random_mask64() & written_rules(dut, segment);
      push(dut, `DFC_UOP_WC_VIS, {segment[4:0], 4'd0}, vis_we, $urandom_range(0, 3), mask,
           random_data());
      if (trial % 4 == 0) drain();
    end
    drain();
    report_progress();

    // Segment swaps in one or both maps, spares included
    phase = "swap";
    /* verilator unroll_disable */
    for (int trial = 0; trial < 60; trial++) begin
      dut = $urandom_range(0, DUTS - 1);
      position_a = $urandom_range(0, segments[dut] - 1);
      position_b = $urandom_range(0, segments[dut] - 1);
      push(dut, `DFC_UOP_WC_SEGSWAP, {position_b[4:0], position_a[4:0]}, $urandom_range(0, 3),
           $urandom_range(0, 3), random_mask64(), random_data());
      if (trial % 3 == 0) drain();
    end
    drain();
    report_progress();

    // View copies in both directions
    phase = "view copy";
    /* verilator unroll_disable */
    for (int trial = 0; trial < 8; trial++) begin
      dut = $urandom_range(0, DUTS - 1);
      segment = $urandom_range(0, segments[dut] - 1);
      push(dut, `DFC_UOP_WC_VIS, {segment[4:0], 4'd0}, 2'b01 << (trial % 2), 2'b11, written_rules(
           dut, segment), random_data());
      position_a = $urandom_range(0, segments[dut] - 1);
      position_b = $urandom_range(0, segments[dut] - 1);
      push(dut, `DFC_UOP_WC_SEGSWAP, {position_b[4:0], position_a[4:0]}, 2'b01 << (trial % 2),
           2'b00, '0, '0);
      drain();
      run_cycles($urandom_range(1, 40));
      request_copy(trial % 2 == 0);
      drain();
      run_cycles(20);
    end
    report_progress();

    // Rewrite rows of visible rules, so that each slot shows its write timing
    phase = "rewrite";
    lookup_mode = LOOKUP_DENSE;
    /* verilator unroll_disable */
    for (int trial = 0; trial < 8; trial++) begin
      dut = trial % DUTS;
      segment = model_map[dut][$urandom_range(0, 1)][$urandom_range(0, positions[dut]-1)];
      focus_dut = dut;
      focus_segment = segment;
      push_burst(dut, segment, written_rules(dut, segment), 2'b00, 2'b00);
      drain();
    end
    focus_dut = -1;
    report_progress();

    // Replacement of searched segments through the spares
    phase = "replace";
    lookup_mode = LOOKUP_ALTERNATE;
    /* verilator unroll_disable */
    for (int trial = 0; trial < 4; trial++) begin
      replace_segment(trial % DUTS);
      report_progress();
    end

    // Random mix, bursts and copies beside each other
    phase = "mix";
    lookup_mode = LOOKUP_RANDOM;
    /* verilator unroll_disable */
    for (int trial = 0; trial < 80; trial++) begin
      dut = $urandom_range(0, DUTS - 1);
      segment = $urandom_range(0, segments[dut] - 1);
      pick = $urandom_range(0, 99);
      if (pick < 15) begin
        mask = free_rules(dut, segment);
        if (mask != '0) begin
          push_burst(dut, segment, mask, 2'b01 << (1 - active_epoch), 2'b11);
          if ($urandom_range(0, 1) == 0) request_copy(active_epoch[0]);
        end
      end else if (pick < 20) begin
        push_burst(dut, segment, random_mask64() & written_rules(dut, segment), 2'b00, 2'b00);
      end else if (pick < 45) begin
        mask = random_mask64() & written_rules(dut, segment);
        push(dut, `DFC_UOP_WC_VIS, {segment[4:0], 4'd0}, $urandom_range(0, 3), $urandom_range(0, 3),
             mask, random_data());
      end else if (pick < 65) begin
        position_a = $urandom_range(0, segments[dut] - 1);
        position_b = $urandom_range(0, segments[dut] - 1);
        push(dut, `DFC_UOP_WC_SEGSWAP, {position_b[4:0], position_a[4:0]}, $urandom_range(0, 3),
             2'b00, '0, '0);
      end else if (pick < 75) begin
        request_copy($urandom_range(0, 1));
      end else if (pick < 85) begin
        push_foreign();
        push(dut, `DFC_UOP_WC_VIS, {segment[4:0], 4'd0}, 2'b11, 2'b00,
             random_mask64() & written_rules(dut, segment), random_data());
      end else if (pick < 90) begin
        replace_segment(dut);
      end else begin
        run_cycles($urandom_range(1, 64));
      end
      drain();
      if (trial % 10 == 9) report_progress();
    end

    // Tail so that every result in flight is checked
    lookup_mode = LOOKUP_DENSE;
    run_cycles(64);
    phase = "done";
    report_progress();

    // The stimulus must have reached hits, overlaps and both views
    for (dut = 0; dut < DUTS; dut++) begin
      $display("instance %0d: %0d lookups, %0d hits, %0d with several matching rules, %0d swaps",
               dut, lookups[dut], hits[dut], multi_hits[dut], swaps[dut]);
      if (hits[dut] < lookups[dut] / 10 || hits[dut] == lookups[dut] || multi_hits[dut] == 0 ||
          swaps[dut] == 0) begin
        $error("instance %0d: stimulus too weak to judge the result", dut);
        errors++;
      end
    end
    $display("%0d view copies, %0d lookups beside an update slot", copies, adjacent_checks);
    if (copies == 0 || adjacent_checks == 0) begin
      $error("no view copy or no lookup beside an update slot");
      errors++;
    end

    $display("%0d errors, %0d assertion failures in the checkers", errors, dfc_check_pkg::failures);
    if (errors == 0 && dfc_check_pkg::failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_wcam: %0d errors, %0d assertion failures", errors, dfc_check_pkg::failures);
    end
  end

endmodule
