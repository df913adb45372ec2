// Key build checker

module dfc_keybuild_checker (
    input logic clk,
    input logic rst,
    input logic lookup,
    input logic upd,
    input logic out_lookup,
    input logic out_upd
);

  int failures = 0;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Input history, cleared by reset as the markers are
  logic [1:0] lookup_history;
  logic [1:0] upd_history;

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_history <= '0;
      upd_history    <= '0;
    end else begin
      lookup_history <= {lookup_history[0], lookup};
      upd_history    <= {upd_history[0], upd};
    end
  end

  // Markers leave two cycles after they enter
  markers_follow_input :
  assert property ((out_lookup == lookup_history[1]) && (out_upd == upd_history[1]))
  else begin
    failures++;
    $error("%m: output markers lookup %0b upd %0b do not follow the inputs", out_lookup, out_upd);
  end

endmodule

bind dfc_keybuild dfc_keybuild_checker u_keybuild_checker (
    .clk       (clk),
    .rst       (rst),
    .lookup    (lookup),
    .upd       (upd),
    .out_lookup(out_lookup),
    .out_upd   (out_upd)
);
