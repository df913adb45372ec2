// Cuckoo mover

`include "dfc_defs.vh"

module dfc_update_mover (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         start,
    input  wire [    `DFC_EX_ALT_W-1:0] bucket0,
    input  wire [    `DFC_EX_ALT_W-1:0] bucket1,
    input  wire [    `DFC_EX_KEY_W-1:0] key,
    input  wire [       `DFC_ACT_W-1:0] action,
    input  wire                         shadow_epoch,
    output wire                         done,
    output wire                         found,
    output wire                         place_table,
    output wire [`DFC_UPD_EX_WAY_W-1:0] place_way,
    output wire [    `DFC_EX_ALT_W-1:0] place_bucket,
    output wire                         req_valid,
    output reg  [    `DFC_UPD_OP_W-1:0] req_op,
    output reg  [  `DFC_UPD_ADDR_W-1:0] req_addr,
    output reg  [                  1:0] req_vis_we,
    output reg  [                  1:0] req_vis_val,
    output reg  [       `DFC_EXE_W-1:0] req_entry,
    input  wire                         req_done,
    input  wire                         rsp_valid,
    input  wire [  `DFC_EXR_READ_W-1:0] rsp_data
);

  localparam WAYS = `DFC_EX_WAYS;
  localparam ENTRY_W = `DFC_EXE_W;
  localparam BKT_W = `DFC_EX_ALT_W;
  localparam WORD_W = `DFC_EXR_WORD_W;
  localparam NODES = `DFC_MOVER_NODES;
  localparam NODE_W = $clog2(NODES);
  localparam COUNT_W = NODE_W + 1;
  localparam DEPTH_W = 4;
  localparam [DEPTH_W-1:0] MAX_MOVES = `DFC_MOVER_MOVES;
  localparam [COUNT_W-1:0] ROOTS = 7'd2;
  localparam [COUNT_W-1:0] NODE_LIMIT = NODES[COUNT_W-1:0];

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_READ = 4'd1;
  localparam [3:0] S_READ_WAIT = 4'd2;
  localparam [3:0] S_CHECK = 4'd3;
  localparam [3:0] S_LIST = 4'd4;
  localparam [3:0] S_ADVANCE = 4'd5;
  localparam [3:0] S_SOURCE = 4'd6;
  localparam [3:0] S_SOURCE_WAIT = 4'd7;
  localparam [3:0] S_MOVE = 4'd8;
  localparam [3:0] S_KEY = 4'd9;
  localparam [3:0] S_FOUND = 4'd10;
  localparam [3:0] S_FAIL = 4'd11;

  reg     [             3:0] state_reg;

  // Search list: buckets in the order they are read, each with the way of its parent that
  // leads to it
  reg     [       NODES-1:0] node_valid_reg;
  reg     [       NODES-1:0] node_table_reg;
  reg     [       BKT_W-1:0] node_bucket_reg [0:NODES-1];
  reg     [      NODE_W-1:0] node_parent_reg [0:NODES-1];
  reg     [             1:0] node_way_reg    [0:NODES-1];
  reg     [     DEPTH_W-1:0] node_depth_reg  [0:NODES-1];
  reg     [     COUNT_W-1:0] count_reg;
  reg     [      NODE_W-1:0] head_reg;
  reg     [      NODE_W-1:0] cur_reg;
  reg     [             1:0] list_way_reg;
  reg     [             1:0] dest_way_reg;

  // Last bucket read
  reg     [             3:0] read_free_reg;
  reg     [       BKT_W-1:0] read_alt_reg    [ 0:WAYS-1];

  // Entry on its way to the next bucket of the path
  reg     [`DFC_EXE_ALT-1:0] moved_entry_reg;
  reg     [             1:0] moved_vis_reg;

  integer                    i;

  // Lowest free way
  function [1:0] lowest4;
    input [3:0] bits;
    begin
      casez (bits)
        4'b???1: lowest4 = 2'd0;
        4'b??10: lowest4 = 2'd1;
        4'b?100: lowest4 = 2'd2;
        default: lowest4 = 2'd3;
      endcase
    end
  endfunction

  // Fields of the bucket word being returned
  wire [WORD_W-1:0] rsp_word = rsp_data[`DFC_EXR_WORD+:WORD_W];
  wire [2*WAYS-1:0] rsp_vis = rsp_data[`DFC_EXR_WORD_VIS+:2*WAYS];
  reg  [       3:0] rsp_free;
  always @* begin
    for (i = 0; i < WAYS; i = i + 1) begin
      rsp_free[i] = ~|rsp_vis[2*i+:2];
    end
  end

  // Head and path nodes
  wire               head_table = node_table_reg[head_reg];
  wire [  BKT_W-1:0] head_bucket = node_bucket_reg[head_reg];
  wire [DEPTH_W-1:0] head_depth = node_depth_reg[head_reg];
  wire               cur_table = node_table_reg[cur_reg];
  wire [  BKT_W-1:0] cur_bucket = node_bucket_reg[cur_reg];
  wire [ NODE_W-1:0] parent = node_parent_reg[cur_reg];
  wire               parent_table = node_table_reg[parent];
  wire [  BKT_W-1:0] parent_bucket = node_bucket_reg[parent];
  wire               parent_is_root = (parent < ROOTS[NODE_W-1:0]);

  // Candidate of the way being listed, compared with every listed bucket
  reg                candidate_table_reg;
  reg  [  BKT_W-1:0] candidate_bucket_reg;
  reg  [DEPTH_W-1:0] candidate_depth_reg;
  reg  [  NODES-1:0] candidate_equal;
  always @* begin
    for (i = 0; i < NODES; i = i + 1) begin
      candidate_equal[i] = node_valid_reg[i] && (node_table_reg[i] == candidate_table_reg) &&
          (node_bucket_reg[i] == candidate_bucket_reg);
    end
  end

  wire candidate_new = ~|candidate_equal && (count_reg < NODE_LIMIT);
  wire [NODE_W-1:0] append_index = count_reg[NODE_W-1:0];

  // Search, then execute the path from its free end
  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= S_IDLE;
      node_valid_reg <= {NODES{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      head_reg       <= {NODE_W{1'b0}};
      cur_reg        <= {NODE_W{1'b0}};
      list_way_reg   <= 2'd0;
      dest_way_reg   <= 2'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg      <= S_READ;
            node_valid_reg <= {{(NODES - 2) {1'b0}}, 2'b11};
            count_reg      <= ROOTS;
            head_reg       <= {NODE_W{1'b0}};
          end
        end
        S_READ: begin
          if (req_done) begin
            state_reg <= S_READ_WAIT;
          end
        end
        S_READ_WAIT: begin
          if (rsp_valid) begin
            state_reg <= S_CHECK;
          end
        end
        S_CHECK: begin
          list_way_reg <= 2'd0;
          // The bucket with room was the last one read in its table, so its word is already
          // latched for the first move
          if ((head_depth != {DEPTH_W{1'b0}}) && (|read_free_reg)) begin
            cur_reg      <= head_reg;
            dest_way_reg <= lowest4(read_free_reg);
            state_reg    <= S_SOURCE;
          end else if (head_depth == MAX_MOVES) begin
            state_reg <= S_ADVANCE;
          end else begin
            state_reg <= S_LIST;
          end
        end
        S_LIST: begin
          if (candidate_new) begin
            node_valid_reg[append_index] <= 1'b1;
            count_reg                    <= count_reg + 1'b1;
          end
          list_way_reg <= list_way_reg + 2'd1;
          if (list_way_reg == 2'd3) begin
            state_reg <= S_ADVANCE;
          end
        end
        S_ADVANCE: begin
          head_reg <= head_reg + 1'b1;
          if ({1'b0, head_reg} + 1'b1 == count_reg) begin
            state_reg <= S_FAIL;
          end else begin
            state_reg <= S_READ;
          end
        end
        S_SOURCE: begin
          if (req_done) begin
            state_reg <= S_SOURCE_WAIT;
          end
        end
        S_SOURCE_WAIT: begin
          if (rsp_valid) begin
            state_reg <= S_MOVE;
          end
        end
        S_MOVE: begin
          if (req_done) begin
            dest_way_reg <= node_way_reg[cur_reg];
            cur_reg      <= parent;
            state_reg    <= parent_is_root ? S_KEY : S_SOURCE;
          end
        end
        S_KEY: begin
          if (req_done) begin
            state_reg <= S_FOUND;
          end
        end
        S_FOUND, S_FAIL: begin
          state_reg <= S_IDLE;
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  // Node contents, guarded by the valid bits
  always @(posedge clk) begin
    if ((state_reg == S_IDLE) && start) begin
      node_table_reg[0]  <= 1'b0;
      node_bucket_reg[0] <= bucket0;
      node_depth_reg[0]  <= {DEPTH_W{1'b0}};
      node_table_reg[1]  <= 1'b1;
      node_bucket_reg[1] <= bucket1;
      node_depth_reg[1]  <= {DEPTH_W{1'b0}};
    end else if ((state_reg == S_LIST) && candidate_new) begin
      node_table_reg[append_index]  <= candidate_table_reg;
      node_bucket_reg[append_index] <= candidate_bucket_reg;
      node_parent_reg[append_index] <= head_reg;
      node_way_reg[append_index]    <= list_way_reg;
      node_depth_reg[append_index]  <= candidate_depth_reg;
    end
  end

  // Load each candidate one step ahead, to keep the head node's select off the path into the
  // list. The head node does not change between its check and the end of its listing.
  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      candidate_table_reg  <= ~head_table;
      candidate_bucket_reg <= read_alt_reg[0];
      candidate_depth_reg  <= head_depth + 1'b1;
    end else if (state_reg == S_LIST) begin
      candidate_bucket_reg <= read_alt_reg[list_way_reg+2'd1];
    end
  end

  // Capture the bucket read by the search, and the entry read at the source of a move
  always @(posedge clk) begin
    if ((state_reg == S_READ_WAIT) && rsp_valid) begin
      read_free_reg <= rsp_free;
      for (i = 0; i < WAYS; i = i + 1) begin
        read_alt_reg[i] <= rsp_word[i*ENTRY_W+`DFC_EXE_ALT+:BKT_W];
      end
    end
    if ((state_reg == S_SOURCE_WAIT) && rsp_valid) begin
      moved_entry_reg <= rsp_word[node_way_reg[cur_reg]*ENTRY_W+:`DFC_EXE_ALT];
      moved_vis_reg   <= rsp_vis[2*node_way_reg[cur_reg]+:2];
    end
  end

  // Requests
  wire [ENTRY_W-1:0] moved_entry = {
    {(ENTRY_W - `DFC_EXE_ALT - BKT_W) {1'b0}}, parent_bucket, moved_entry_reg
  };
  wire [BKT_W-1:0] key_alt = cur_table ? bucket0 : bucket1;
  wire [ENTRY_W-1:0] key_entry = {{(ENTRY_W - `DFC_EXE_ALT - BKT_W) {1'b0}}, key_alt, action, key};

  assign req_valid = (state_reg == S_READ) || (state_reg == S_SOURCE) ||
      (state_reg == S_MOVE) || (state_reg == S_KEY);

  always @* begin
    req_op      = `DFC_UOP_EX_READ;
    req_addr    = {`DFC_UPD_ADDR_W{1'b0}};
    req_vis_we  = 2'b00;
    req_vis_val = 2'b00;
    req_entry   = {ENTRY_W{1'b0}};
    case (state_reg)
      S_READ: begin
        req_addr[`DFC_UPD_EX_TABLE] = head_table;
        req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = head_bucket;
      end
      S_SOURCE: begin
        req_addr[`DFC_UPD_EX_TABLE] = parent_table;
        req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = parent_bucket;
      end
      S_MOVE: begin
        req_op                                             = `DFC_UOP_EX_WRITE;
        req_addr[`DFC_UPD_EX_TABLE]                        = cur_table;
        req_addr[`DFC_UPD_EX_WAY+:`DFC_UPD_EX_WAY_W]       = dest_way_reg;
        req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = cur_bucket;
        req_vis_we                                         = 2'b11;
        req_vis_val                                        = moved_vis_reg;
        req_entry                                          = moved_entry;
      end
      S_KEY: begin
        // The way still shows the entry just copied away, so both epochs' bits are written
        req_op                                             = `DFC_UOP_EX_WRITE;
        req_addr[`DFC_UPD_EX_TABLE]                        = cur_table;
        req_addr[`DFC_UPD_EX_WAY+:`DFC_UPD_EX_WAY_W]       = dest_way_reg;
        req_addr[`DFC_UPD_EX_BUCKET+:`DFC_UPD_EX_BUCKET_W] = cur_bucket;
        req_vis_we                                         = 2'b11;
        req_vis_val                                        = shadow_epoch ? 2'b10 : 2'b01;
        req_entry                                          = key_entry;
      end
      default: begin
      end
    endcase
  end

  assign done         = (state_reg == S_FOUND) || (state_reg == S_FAIL);
  assign found        = (state_reg == S_FOUND);
  assign place_table  = cur_table;
  assign place_way    = dest_way_reg;
  assign place_bucket = cur_bucket;

endmodule
