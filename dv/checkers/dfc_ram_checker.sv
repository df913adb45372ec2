// RAM wrapper checker

`include "dfc_defs.vh"

module dfc_ram_checker #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64,
    parameter bit TWO_PORT = 1'b0
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     read_en,
    input logic [$clog2(DEPTH)-1:0] read_addr,
    input logic [        WIDTH-1:0] read_data,
    input logic                     write_en,
    input logic [$clog2(DEPTH)-1:0] write_addr,
    input logic [        WIDTH-1:0] write_data,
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

  // Read data against an ideal memory, as the formal proof of dfc_ram_1r1w
  // checks it. Reset of the macro form leaves every word undefined.
  if (TWO_PORT) begin : g_read_model
    logic [WIDTH-1:0] model_value [DEPTH];
    bit               model_known [DEPTH];
    bit               expect_valid = 1'b0;
    bit               expect_fresh = 1'b0;
    logic [WIDTH-1:0] expect_data;

    always @(posedge clk) begin
      expect_fresh <= read_en;
      if (!started || (rst && MACRO_MAPPED)) begin
        model_known  <= '{default: 1'b0};
        expect_valid <= 1'b0;
      end else begin
        if (read_en) begin
          expect_valid <= model_known[read_addr];
          expect_data  <= model_value[read_addr];
        end
        if (write_en) begin
          model_known[write_addr] <= 1'b1;
          model_value[write_addr] <= write_data;
        end
      end
    end

    read_value :
    assert property (@(posedge clk) expect_valid && expect_fresh |-> read_data == expect_data)
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: read data %h, the last write %h", $sampled(read_data), $sampled(expect_data));
    end

    read_holds :
    assert property (@(posedge clk) expect_valid && !expect_fresh |-> read_data == expect_data)
    else begin
      failures++;
      dfc_check_pkg::count_failure();
      $error("%m: read data %h changed without a read from %h", $sampled(read_data),
             $sampled(expect_data));
    end
  end

endmodule

bind dfc_ram_sp dfc_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_checker (
    .clk       (clk),
    .rst       (1'b0),
    .read_en   (en && !we),
    .read_addr (addr),
    .read_data (rdata),
    .write_en  (en && we),
    .write_addr(addr),
    .write_data(wdata),
    .write_mask(wmask)
);

bind dfc_ram_1r1w dfc_ram_checker #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .TWO_PORT(1'b1)
) u_ram_checker (
    .clk       (clk),
    .rst       (rst),
    .read_en   (ren),
    .read_addr (raddr),
    .read_data (rdata),
    .write_en  (wen),
    .write_addr(waddr),
    .write_data(wdata),
    .write_mask({WIDTH{1'b1}})
);
