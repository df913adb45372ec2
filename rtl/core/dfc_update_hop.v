// Update bus register hop

`include "dfc_defs.vh"

module dfc_update_hop (
    input wire clk,
    input wire rst,

    input  wire                       s_upd_valid,
    input  wire [     `DFC_TGT_W-1:0] s_upd_target,
    input  wire [                1:0] s_upd_stage,
    input  wire [  `DFC_UPD_OP_W-1:0] s_upd_op,
    input  wire [`DFC_UPD_ADDR_W-1:0] s_upd_addr,
    input  wire [                1:0] s_upd_vis_we,
    input  wire [                1:0] s_upd_vis_val,
    input  wire [`DFC_UPD_MASK_W-1:0] s_upd_mask,
    input  wire [`DFC_UPD_DATA_W-1:0] s_upd_data,
    input  wire                       s_view_copy,
    input  wire                       s_view_copy_epoch,
    output wire                       s_upd_ready,
    output wire                       s_upd_rsp_valid,
    output wire [ `DFC_UPD_RSP_W-1:0] s_upd_rsp_data,

    output wire                       m_upd_valid,
    output wire [     `DFC_TGT_W-1:0] m_upd_target,
    output wire [                1:0] m_upd_stage,
    output wire [  `DFC_UPD_OP_W-1:0] m_upd_op,
    output wire [`DFC_UPD_ADDR_W-1:0] m_upd_addr,
    output wire [                1:0] m_upd_vis_we,
    output wire [                1:0] m_upd_vis_val,
    output wire [`DFC_UPD_MASK_W-1:0] m_upd_mask,
    output wire [`DFC_UPD_DATA_W-1:0] m_upd_data,
    output wire                       m_view_copy,
    output wire                       m_view_copy_epoch,
    input  wire                       m_upd_ready,
    input  wire                       m_upd_rsp_valid,
    input  wire [ `DFC_UPD_RSP_W-1:0] m_upd_rsp_data
);

  // Reset copy of this hop
  wire rst_copy;

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_reset_copy (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_copy)
  );

  // Request registers
  reg                       valid_reg;
  reg [     `DFC_TGT_W-1:0] target_reg;
  reg [                1:0] stage_reg;
  reg [  `DFC_UPD_OP_W-1:0] op_reg;
  reg [`DFC_UPD_ADDR_W-1:0] addr_reg;
  reg [                1:0] vis_we_reg;
  reg [                1:0] vis_val_reg;
  reg [`DFC_UPD_MASK_W-1:0] mask_reg;
  reg [`DFC_UPD_DATA_W-1:0] data_reg;
  reg                       copy_reg;
  reg                       copy_epoch_reg;
  reg                       taken_reg;

  // Reply registers
  reg                       ready_reg;
  reg                       rsp_valid_reg;
  reg [ `DFC_UPD_RSP_W-1:0] rsp_data_reg;

  // Register the request and the view copy forward
  always @(posedge clk) begin
    if (rst_copy) begin
      valid_reg      <= 1'b0;
      vis_we_reg     <= 2'b00;
      copy_reg       <= 1'b0;
      copy_epoch_reg <= 1'b0;
    end else begin
      valid_reg      <= s_upd_valid;
      vis_we_reg     <= s_upd_vis_we;
      copy_reg       <= s_view_copy;
      copy_epoch_reg <= s_view_copy_epoch;
    end
  end

  always @(posedge clk) begin
    target_reg  <= s_upd_target;
    stage_reg   <= s_upd_stage;
    op_reg      <= s_upd_op;
    addr_reg    <= s_upd_addr;
    vis_val_reg <= s_upd_vis_val;
    mask_reg    <= s_upd_mask;
    data_reg    <= s_upd_data;
  end

  // Hide a request from the units once one of them has taken it. The engine
  // sees the ready a cycle later and drops its valid a cycle after that, so
  // the register would otherwise show the request for two more cycles.
  always @(posedge clk) begin
    if (rst_copy) begin
      taken_reg <= 1'b0;
    end else begin
      taken_reg <= m_upd_ready || (taken_reg && s_upd_valid);
    end
  end

  // Register the reply back
  always @(posedge clk) begin
    if (rst_copy) begin
      ready_reg     <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      ready_reg     <= m_upd_ready;
      rsp_valid_reg <= m_upd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_data_reg <= m_upd_rsp_data;
  end

  // Show nothing while the copy is high, because the registers still hold
  // what the engine sent in the first cycle of the port reset
  assign m_upd_valid       = valid_reg && !taken_reg && !rst_copy;
  assign m_upd_target      = target_reg;
  assign m_upd_stage       = stage_reg;
  assign m_upd_op          = op_reg;
  assign m_upd_addr        = addr_reg;
  assign m_upd_vis_we      = vis_we_reg;
  assign m_upd_vis_val     = vis_val_reg;
  assign m_upd_mask        = mask_reg;
  assign m_upd_data        = data_reg;
  assign m_view_copy       = copy_reg && !rst_copy;
  assign m_view_copy_epoch = copy_epoch_reg;

  assign s_upd_ready       = ready_reg;
  assign s_upd_rsp_valid   = rsp_valid_reg;
  assign s_upd_rsp_data    = rsp_data_reg;

endmodule
