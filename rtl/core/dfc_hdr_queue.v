// Per-port header queue

`include "dfc_defs.vh"

module dfc_hdr_queue (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   push,
    input  wire [ `DFC_WIN_W-1:0] push_data,
    input  wire [`DFC_META_W-1:0] push_meta,
    input  wire                   pop,
    input  wire [`DFC_TIME_W-1:0] commit_time,
    output wire                   refused,
    output wire                   empty,
    output wire [ `DFC_WIN_W-1:0] head_data,
    output wire [`DFC_META_W-1:0] head_meta,
    output wire                   head_before,
    output wire                   any_before
);

  localparam DEPTH = `DFC_HDR_QDEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg  [ `DFC_WIN_W-1:0] data_reg     [0:DEPTH-1];
  reg  [`DFC_META_W-1:0] meta_reg     [0:DEPTH-1];
  reg  [      PTR_W-1:0] head_reg;
  reg  [      PTR_W-1:0] tail_reg;
  reg  [    COUNT_W-1:0] count_reg;

  wire                   push_ok;
  wire [      DEPTH-1:0] entry_valid;
  wire [      DEPTH-1:0] entry_before;

  // Refuse when four headers wait next cycle
  assign refused = push && (count_reg == DEPTH) && !pop;
  assign push_ok = push && !refused;
  assign empty   = (count_reg == {COUNT_W{1'b0}});

  // Pointers and occupancy
  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push_ok) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push_ok && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push_ok) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Entry storage
  always @(posedge clk) begin
    if (push_ok) begin
      data_reg[tail_reg] <= push_data;
      meta_reg[tail_reg] <= push_meta;
    end
  end

  assign head_data = data_reg[head_reg];
  assign head_meta = meta_reg[head_reg];

  // Find waiting headers stamped before the commit time
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W-1:0] PLACE = entry;
      wire [PTR_W-1:0] age = PLACE - head_reg;

      assign entry_valid[entry] = ({1'b0, age} < count_reg);
      assign entry_before[entry] = entry_valid[entry] &&
          (meta_reg[entry][`DFC_META_TS+:`DFC_TIME_W] < commit_time);
    end
  endgenerate

  assign any_before  = |entry_before;
  assign head_before = entry_before[head_reg];

endmodule
