// Single-port RAM wrapper

module dfc_ram_sp #(
    parameter DEPTH = 16,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire [        WIDTH-1:0] wmask,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_WORDS = 256;
  localparam MACRO_ADDR_W = 8;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write under mask, read when not writing
      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= (mem_reg[addr] & ~wmask) | (wdata & wmask);
        end
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      localparam MACRO_W = (WIDTH > 64) ? 256 : 32;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_W;

      wire [MACRO_ADDR_W-1:0] word_addr;
      wire [       ROW_W-1:0] row;
      wire [       PAD_W-1:0] wdata_pad;
      wire [  ROWS*PAD_W-1:0] read_bus;

      // Split the address into macro row and word
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign word_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_full_row
        assign word_addr = addr;
        assign row = 1'b0;
      end else begin : g_short_row
        assign word_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end

      // Tie off bits past WIDTH in the last column
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // Macro array
      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = en && (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_W == 256) begin : g_wide
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (read_bus[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end else begin : g_narrow
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(word_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (read_bus[(r*COLS+c)*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Select the row that was read
      if (ROWS > 1) begin : g_row_mux
        // No reset: the select only steers read data, which is undefined
        // until the first read anyway.
        reg [ROW_W-1:0] row_sel_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            row_sel_reg <= row;
          end
        end

        assign rdata = read_bus[row_sel_reg*PAD_W+:WIDTH];
      end else begin : g_one_row
        assign rdata = read_bus[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
