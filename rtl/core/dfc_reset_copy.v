// Registered reset copy

module dfc_reset_copy #(
    parameter DEPTH = 1
) (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  // Keep each copy apart, so that synthesis merges no two copies into one net
  (* keep = "true" *) reg [DEPTH-1:0] copy_reg;

  // Delay the reset by DEPTH cycles
  generate
    if (DEPTH == 1) begin : g_one
      always @(posedge clk) begin
        copy_reg <= rst_in;
      end
    end else begin : g_chain
      always @(posedge clk) begin
        copy_reg <= {copy_reg[DEPTH-2:0], rst_in};
      end
    end
  endgenerate

  assign rst_out = copy_reg[DEPTH-1];

endmodule
