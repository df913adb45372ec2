// Two-port RAM wrapper

module dfc_ram_1r1w #(
    parameter DEPTH = 16,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_WORDS = 2048;
  localparam MACRO_ADDR_W = 11;
  localparam MACRO_W = 39;
  localparam COPIES = 2;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // A read of the word written in the same cycle returns the old value.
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

      wire [     MACRO_ADDR_W-1:0] read_word;
      wire [     MACRO_ADDR_W-1:0] write_word;
      wire [            ROW_W-1:0] read_row;
      wire [            ROW_W-1:0] write_row;
      wire [            PAD_W-1:0] wdata_pad;
      wire [COPIES*ROWS*PAD_W-1:0] read_bus;

      // Live copy of each word
      reg  [            DEPTH-1:0] live_reg;
      wire                         read_copy;
      wire                         write_copy;
      reg                          read_copy_reg;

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

      // Read the live copy. A write beside a read takes the other copy, and a
      // write alone takes copy 0.
      assign read_copy  = live_reg[raddr];
      assign write_copy = ren && !read_copy;

      // Move the word's live bit to the copy written. The reset points every
      // word at copy 0, so what was written before it is lost.
      always @(posedge clk) begin
        if (rst) begin
          live_reg <= {DEPTH{1'b0}};
        end else if (wen) begin
          live_reg[waddr] <= write_copy;
        end
      end

      // Macro array, one set of rows per copy
      genvar k, r, c;
      for (k = 0; k < COPIES; k = k + 1) begin : g_copy
        wire copy_ren = ren && (read_copy == k);
        wire copy_wen = wen && (write_copy == k);
        wire [MACRO_ADDR_W-1:0] copy_addr = copy_wen ? write_word : read_word;

        for (r = 0; r < ROWS; r = r + 1) begin : g_row
          wire row_ce = (copy_wen && (write_row == r)) || (copy_ren && (read_row == r));

          for (c = 0; c < COLS; c = c + 1) begin : g_col
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (copy_wen),
                .addr_in(copy_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (read_bus[((k*ROWS+r)*COLS+c)*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Steer read data from the copy and row that were read. The selects have
      // no reset, because read data is undefined until the first read.
      always @(posedge clk) begin
        if (ren) begin
          read_copy_reg <= read_copy;
        end
      end

      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (ren) begin
            read_row_reg <= read_row;
          end
        end

        assign rdata = read_bus[(read_copy_reg*ROWS+read_row_reg)*PAD_W+:WIDTH];
      end else begin : g_one_row
        assign rdata = read_bus[read_copy_reg*PAD_W+:WIDTH];
      end

    end
  endgenerate

endmodule
