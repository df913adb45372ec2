// RAM wrapper checker

`include "dfc_defs.vh"

module dfc_ram_checker #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64
) (
    input logic                     clk,
    input logic                     read_en,
    input logic [$clog2(DEPTH)-1:0] read_addr,
    input logic                     write_en,
    input logic [$clog2(DEPTH)-1:0] write_addr,
    input logic [        WIDTH-1:0] write_mask
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACRO_MAPPED = (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam int START_EDGES = `DFC_RST_GROUP_DEPTH + 1;

  int   failures = 0;

  // Users' enables are arbitrary until their reset copy has cleared them. The
  // deepest copy does so at edge DFC_RST_GROUP_DEPTH + 1 of a power-up reset,
  // so the checks start at the edge after it.
  int   edges = 0;
  logic started;

  always @(posedge clk) begin
    if (edges < START_EDGES) edges <= edges + 1;
  end

  assign started = edges >= START_EDGES;

  // Addresses
  read_addr_known :
  assert property (@(posedge clk) started && read_en |-> !$isunknown(read_addr))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: read address is X");
  end

  write_addr_known :
  assert property (@(posedge clk) started && write_en |-> !$isunknown(write_addr))
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: write address is X");
  end

  read_addr_in_range :
  assert property (@(posedge clk) started && read_en && !$isunknown(read_addr) |-> read_addr < DEPTH)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: read address %0d past depth %0d at %0t", read_addr, DEPTH, $time);
  end

  write_addr_in_range :
  assert property (@(posedge clk) started && write_en && !$isunknown(write_addr) |-> write_addr < DEPTH)
  else begin
    failures++;
    dfc_check_pkg::count_failure();
    $error("%m: write address %0d past depth %0d", write_addr, DEPTH);
  end

  // Macros have no write mask
  if (MACRO_MAPPED) begin : g_macro_rules
    full_write_mask :
    assert property (@(posedge clk) started && write_en |-> &write_mask)
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: partial write mask on a macro-mapped RAM");
    end
  end

endmodule

bind dfc_ram_sp dfc_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_checker (
    .clk       (clk),
    .read_en   (en && !we),
    .read_addr (addr),
    .write_en  (en && we),
    .write_addr(addr),
    .write_mask(wmask)
);

bind dfc_ram_1r1w dfc_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_checker (
    .clk       (clk),
    .read_en   (ren),
    .read_addr (raddr),
    .write_en  (wen),
    .write_addr(waddr),
    .write_mask({WIDTH{1'b1}})
);
