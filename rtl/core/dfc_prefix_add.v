// Parallel prefix adder

module dfc_prefix_add #(
    parameter WIDTH = 64
) (
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum
);

  // The carry in enters as a generate below bit 0
  localparam SPAN_W = WIDTH + 1;

  reg     [SPAN_W-1:0] generate_bits;
  reg     [SPAN_W-1:0] propagate_bits;
  integer              span;
  integer              i;

  // Combine generate and propagate over doubling spans. Synthesis keeps this
  // tree, where a plus sign in a loop of the meter became a ripple chain.
  always @* begin
    generate_bits  = {a & b, carry_in};
    propagate_bits = {a ^ b, 1'b0};
    for (span = 1; span < SPAN_W; span = span * 2) begin
      for (i = SPAN_W - 1; i >= span; i = i - 1) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
  end

  assign sum = a ^ b ^ generate_bits[WIDTH-1:0];

  // The carry out is not used
  wire unused_bits = &{1'b0, generate_bits[WIDTH], propagate_bits};

endmodule
