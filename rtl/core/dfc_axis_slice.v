// Stream register slice

module dfc_axis_slice #(
    parameter WIDTH = 256
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_tvalid,
    output wire             s_tready,
    input  wire [WIDTH-1:0] s_tdata,
    input  wire             s_tlast,
    output wire             m_tvalid,
    input  wire             m_tready,
    output wire [WIDTH-1:0] m_tdata,
    output wire             m_tlast
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              out_last_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              skid_last_reg;

  wire             out_free;
  wire             take;

  // Ready comes from flops only, so the sender sees no path from its own data
  assign s_tready = !rst && !skid_valid_reg;
  assign take = s_tvalid && s_tready;
  assign out_free = !out_valid_reg || m_tready;

  assign m_tvalid = out_valid_reg;
  assign m_tdata = out_data_reg;
  assign m_tlast = out_last_reg;

  // Track the output and skid stages
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg  <= skid_valid_reg || take;
      skid_valid_reg <= 1'b0;
    end else if (take) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // Move the beats
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_reg) begin
        out_data_reg <= skid_data_reg;
        out_last_reg <= skid_last_reg;
      end else begin
        out_data_reg <= s_tdata;
        out_last_reg <= s_tlast;
      end
    end else if (take) begin
      skid_data_reg <= s_tdata;
      skid_last_reg <= s_tlast;
    end
  end

endmodule
