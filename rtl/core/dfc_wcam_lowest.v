// Lowest set bit encoder

module dfc_wcam_lowest #(
    parameter INDEX_W = 6
) (
    input  wire [(1<<INDEX_W)-1:0] bits,
    output wire                    found,
    output wire [     INDEX_W-1:0] index
);

  localparam WIDTH = 1 << INDEX_W;
  localparam NODES = 2 * WIDTH - 1;

  // Tree nodes, leaves first, root last
  wire [        NODES-1:0] node_found;
  wire [NODES*INDEX_W-1:0] node_index;

  genvar level;
  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      assign node_found[node] = bits[node];
      assign node_index[node*INDEX_W+:INDEX_W] = {INDEX_W{1'b0}};
    end

    // Merge pairs, the lower half winning
    for (level = 1; level <= INDEX_W; level = level + 1) begin : g_level
      localparam BASE = 2 * WIDTH - 2 * (WIDTH >> level);
      localparam CHILD_BASE = 2 * WIDTH - 2 * (WIDTH >> (level - 1));
      localparam [INDEX_W-1:0] HIGH_BIT = 1 << (level - 1);
      for (node = 0; node < (WIDTH >> level); node = node + 1) begin : g_node
        localparam LOW = CHILD_BASE + 2 * node;
        localparam HIGH = LOW + 1;
        assign node_found[BASE+node] = node_found[LOW] | node_found[HIGH];
        assign node_index[(BASE+node)*INDEX_W+:INDEX_W] =
            node_found[LOW] ? node_index[LOW*INDEX_W+:INDEX_W]
                            : (node_index[HIGH*INDEX_W+:INDEX_W] | HIGH_BIT);
      end
    end
  endgenerate

  assign found = node_found[NODES-1];
  assign index = node_index[(NODES-1)*INDEX_W+:INDEX_W];

endmodule
