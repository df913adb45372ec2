// Delay line for valid, upd and data

`include "dfc_defs.vh"

module dfc_pipe #(
    parameter DEPTH  = 7,
    parameter DATA_W = 8
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              in_valid,
    input  wire              in_upd,
    input  wire [DATA_W-1:0] in_data,
    output wire              out_valid,
    output wire              out_upd,
    output wire [DATA_W-1:0] out_data
);

  wire rst_unit;
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] upd_reg;
  reg [DATA_W-1:0] data_reg[0:DEPTH-1];

  integer stage;

  // Copy the port reset
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Shift the markers
  always @(posedge clk) begin
    if (rst_unit) begin
      valid_reg <= {DEPTH{1'b0}};
      upd_reg   <= {DEPTH{1'b0}};
    end else begin
      valid_reg[0] <= in_valid;
      upd_reg[0]   <= in_upd;
      for (stage = 1; stage < DEPTH; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
        upd_reg[stage]   <= upd_reg[stage-1];
      end
    end
  end

  // Shift the data
  always @(posedge clk) begin
    data_reg[0] <= in_data;
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      data_reg[stage] <= data_reg[stage-1];
    end
  end

  assign out_valid = valid_reg[DEPTH-1];
  assign out_upd   = upd_reg[DEPTH-1];
  assign out_data  = data_reg[DEPTH-1];

endmodule
