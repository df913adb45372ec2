// Wildcard segment checker

`include "dfc_defs.vh"

module dfc_wcam_segment_checker (
    input logic                                 clk,
    input logic [        `DFC_WC_SEG_RULES-1:0] match,
    input logic                                 seg_hit,
    input logic [$clog2(`DFC_WC_SEG_RULES)-1:0] seg_rule
);

  localparam RULES = `DFC_WC_SEG_RULES;
  localparam RULE_W = $clog2(`DFC_WC_SEG_RULES);

  int failures = 0;

  // Check that a result is the lowest set bit of its match vector
  function automatic bit lowest_bit_ok(input logic [RULES-1:0] bits, input logic hit,
                                       input logic [RULE_W-1:0] rule);
    return (hit == |bits) && (!hit || (bits[rule] && ((bits & ((RULES'(1) << rule) - 1'b1)) == '0)));
  endfunction

  // The result registers have no reset, so the rule holds in every cycle
  a_segment_lowest :
  assert property (@(posedge clk) 1'b1 |=> lowest_bit_ok($past(match), seg_hit, seg_rule))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("wcam: segment hit %0b rule %0d is not the lowest match", seg_hit, seg_rule);
  end

endmodule

bind dfc_wcam_segment dfc_wcam_segment_checker u_dfc_wcam_segment_checker (
    .clk     (clk),
    .match   (match),
    .seg_hit (seg_hit_reg),
    .seg_rule(seg_rule_reg)
);
