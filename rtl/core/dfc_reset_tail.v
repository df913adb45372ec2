// Reset tail

module dfc_reset_tail #(
    parameter TAIL = 2
) (
    input  wire clk,
    input  wire rst,
    output wire rst_tail
);

  reg [TAIL-1:0] tail_reg;

  // Remember the last TAIL cycles of the reset
  generate
    if (TAIL == 1) begin : g_one
      always @(posedge clk) begin
        tail_reg <= rst;
      end
    end else begin : g_chain
      always @(posedge clk) begin
        tail_reg <= {tail_reg[TAIL-2:0], rst};
      end
    end
  endgenerate

  assign rst_tail = rst || (|tail_reg);

endmodule
