// Two-port RAM wrapper

module dfc_ram_1r1w #(
    parameter DEPTH = 16,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_WORDS = 128;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_W = 64;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) begin
          mem_reg[waddr] <= wdata;
        end
        if (ren) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_W;

      wire [MACRO_ADDR_W-1:0] read_word;
      wire [MACRO_ADDR_W-1:0] write_word;
      wire [       ROW_W-1:0] read_row;
      wire [       ROW_W-1:0] write_row;
      wire [       PAD_W-1:0] wdata_pad;
      wire [  ROWS*PAD_W-1:0] read_bus;

      // Split both addresses into macro row and word
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign read_word  = raddr[MACRO_ADDR_W-1:0];
        assign write_word = waddr[MACRO_ADDR_W-1:0];
        assign read_row   = raddr[ADDR_W-1:MACRO_ADDR_W];
        assign write_row  = waddr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_full_row
        assign read_word  = raddr;
        assign write_word = waddr;
        assign read_row   = 1'b0;
        assign write_row  = 1'b0;
      end else begin : g_short_row
        assign read_word  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
        assign write_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign read_row   = 1'b0;
        assign write_row  = 1'b0;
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
        wire row_ren = ren && (read_row == r);
        wire row_wen = wen && (write_row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (read_word),
              .rdata_out(read_bus[(r*COLS+c)*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (write_word),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      // Select the row that was read
      if (ROWS > 1) begin : g_row_mux
        // No reset: the select only steers read data, which is undefined
        // until the first read anyway.
        reg [ROW_W-1:0] row_sel_reg;

        always @(posedge clk) begin
          if (ren) begin
            row_sel_reg <= read_row;
          end
        end

        assign rdata = read_bus[row_sel_reg*PAD_W+:WIDTH];
      end else begin : g_one_row
        assign rdata = read_bus[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
