// Toeplitz hash network

module dfc_toeplitz #(
    parameter IN_W       = 288,
    parameter HASH_W     = 32,
    parameter GROUP_BITS = 32
) (
    input  wire                   clk,
    input  wire [       IN_W-1:0] in_bits,
    input  wire [IN_W+HASH_W-2:0] key_bits,
    output wire [     HASH_W-1:0] hash
);

  // Input and key bits are numbered from the top, so the first bit on the
  // wire is in_bits[IN_W-1] and the first key bit is key_bits[KEY_W-1].
  localparam KEY_W = IN_W + HASH_W - 1;
  localparam GROUPS = (IN_W + GROUP_BITS - 1) / GROUP_BITS;

  reg     [GROUPS*HASH_W-1:0] partial_next;
  reg     [GROUPS*HASH_W-1:0] partial_reg;
  reg     [       HASH_W-1:0] hash_next;
  reg     [       HASH_W-1:0] hash_reg;

  integer                     group;
  integer                     bit_index;
  integer                     position;

  // XOR the key window of every set bit, one sum per group of input bits
  always @(*) begin
    partial_next = {GROUPS * HASH_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (bit_index = 0; bit_index < GROUP_BITS; bit_index = bit_index + 1) begin
        position = group * GROUP_BITS + bit_index;
        if (position < IN_W) begin
          partial_next[group*HASH_W+:HASH_W] = partial_next[group*HASH_W+:HASH_W] ^
              (key_bits[KEY_W-1-position-:HASH_W] & {HASH_W{in_bits[IN_W-1-position]}});
        end
      end
    end
  end

  always @(posedge clk) begin
    partial_reg <= partial_next;
  end

  // Fold the group sums
  always @(*) begin
    hash_next = {HASH_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      hash_next = hash_next ^ partial_reg[group*HASH_W+:HASH_W];
    end
  end

  always @(posedge clk) begin
    hash_reg <= hash_next;
  end

  assign hash = hash_reg;

endmodule
