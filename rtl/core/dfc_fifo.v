// Small FIFO

module dfc_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,
    input  wire             pop,
    output wire             empty,
    output wire [WIDTH-1:0] head_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam STEP_INDEX = 1;
  localparam [PTR_W-1:0] STEP = STEP_INDEX[PTR_W-1:0];
  localparam [PTR_W:0] FULL_COUNT = DEPTH[PTR_W:0];

  reg [WIDTH-1:0] entry_mem [0:DEPTH-1];
  reg [PTR_W-1:0] rd_reg;
  reg [PTR_W-1:0] wr_reg;
  reg [  PTR_W:0] count_reg;

  // Wrap the pointers at the last entry
  function [PTR_W-1:0] next_place;
    input [PTR_W-1:0] place;
    next_place = (place == LAST) ? {PTR_W{1'b0}} : place + STEP;
  endfunction

  // Store entries
  always @(posedge clk) begin
    if (push && !full) begin
      entry_mem[wr_reg] <= push_data;
    end
  end

  // Move the pointers
  always @(posedge clk) begin
    if (rst) begin
      rd_reg    <= {PTR_W{1'b0}};
      wr_reg    <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push && !full) begin
        wr_reg <= next_place(wr_reg);
      end
      if (pop && !empty) begin
        rd_reg <= next_place(rd_reg);
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, push && !full} - {{PTR_W{1'b0}}, pop && !empty};
    end
  end

  assign full = (count_reg == FULL_COUNT);
  assign empty = (count_reg == {(PTR_W + 1) {1'b0}});
  assign head_data = entry_mem[rd_reg];

endmodule
