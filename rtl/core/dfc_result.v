// Result record assembly

`include "dfc_defs.vh"

module dfc_result (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        in_valid,
    // The record takes a few fields of the whole header state
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DFC_META_W-1:0] in_meta,
    input  wire [       `DFC_LS_W-1:0] in_ls,
    input  wire [                15:0] in_pflags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                31:0] in_rss_hash,
    input  wire                        in_rss_valid,
    input  wire [`DFC_ACT_QUEUE_W-1:0] in_rss_queue,
    input  wire [                 1:0] in_color,
    input  wire                        in_meter_drop,
    input  wire [`DFC_ACT_QUEUE_W-1:0] default_queue0,
    input  wire [`DFC_ACT_QUEUE_W-1:0] default_queue1,
    output wire                        m_res_valid,
    output wire [      `DFC_RES_W-1:0] m_res_data
);

  localparam QUEUE_W = `DFC_ACT_QUEUE_W;

  wire                  rst_tail;
  reg                   res_valid_reg;
  reg  [`DFC_RES_W-1:0] res_data_reg;
  reg  [`DFC_RES_W-1:0] record;
  reg  [           1:0] fate;
  reg  [   QUEUE_W-1:0] queue;
  reg                   rss_valid;
  reg  [           1:0] color;

  wire                  port = in_meta[`DFC_META_PORT];
  wire                  frame_err = in_meta[`DFC_META_FRAME_ERR];
  wire [           1:0] ls_fate = in_ls[`DFC_LS_FATE+:2];
  wire [   QUEUE_W-1:0] ls_queue = in_ls[`DFC_LS_QUEUE+:QUEUE_W];

  // Map the merged fate
  always @(*) begin
    fate      = `DFC_RFATE_DROP;
    queue     = {QUEUE_W{1'b0}};
    rss_valid = 1'b0;
    if (!frame_err) begin
      case (ls_fate)
        `DFC_FATE_NONE: begin
          fate  = `DFC_RFATE_PASS;
          queue = port ? default_queue1 : default_queue0;
        end
        `DFC_FATE_QUEUE: begin
          fate  = `DFC_RFATE_QUEUE;
          queue = ls_queue;
        end
        `DFC_FATE_RSS: begin
          fate      = `DFC_RFATE_RSS;
          rss_valid = in_rss_valid;
          queue     = in_rss_queue;
        end
        default: begin
          fate = `DFC_RFATE_DROP;
        end
      endcase

      // Drop a red packet when its meter says so
      if (in_meter_drop) begin
        fate      = `DFC_RFATE_DROP;
        queue     = {QUEUE_W{1'b0}};
        rss_valid = 1'b0;
      end
    end
  end

  // Frame-error headers are never metered
  always @(*) begin
    color = frame_err ? `DFC_COLOR_NONE : in_color;
  end

  // Pack the record
  always @(*) begin
    record = {`DFC_RES_W{1'b0}};
    record[`DFC_RES_RSS_HASH+:32] = rss_valid ? in_rss_hash : 32'd0;
    record[`DFC_RES_MARK+:32] = in_ls[`DFC_LS_MARK_V] ? in_ls[`DFC_LS_MARK+:32] : 32'd0;
    record[`DFC_RES_SEQ+:`DFC_SEQ_W] = in_meta[`DFC_META_SEQ+:`DFC_SEQ_W];
    record[`DFC_RES_QUEUE+:QUEUE_W] = queue;
    record[`DFC_RES_FATE+:2] = fate;
    record[`DFC_RES_COLOR+:2] = color;
    record[`DFC_RES_EDIT+:`DFC_ACT_EDIT_W] = in_ls[`DFC_LS_EDIT+:`DFC_ACT_EDIT_W];
    record[`DFC_RES_EDIT_V] = in_ls[`DFC_LS_EDIT_V];
    record[`DFC_RES_MARK_V] = in_ls[`DFC_LS_MARK_V];
    record[`DFC_RES_RSS_V] = rss_valid;
    record[`DFC_RES_PORT] = port;
    record[`DFC_RES_FLAGS+`DFC_RF_FRAME_ERR] = frame_err;
    record[`DFC_RES_FLAGS+`DFC_RF_PARSE_ERR] = in_pflags[`DFC_PF_PARSE_ERR];
    record[`DFC_RES_FLAGS+`DFC_RF_LEN_EST] = in_meta[`DFC_META_LEN_EST];
    record[`DFC_RES_FLAGS+`DFC_RF_TUNNEL] = in_pflags[`DFC_PF_TUNNEL];
    record[`DFC_RES_EPOCH] = in_meta[`DFC_META_EPOCH];
  end

  // Drop what the post section sends until its own reset copy has cleared
  // it. A header taken before a short reset can still leave the post delay
  // line in the cycle after the reset.
  dfc_reset_tail #(
      .TAIL(`DFC_RST_TAIL)
  ) u_tail (
      .clk     (clk),
      .rst     (rst),
      .rst_tail(rst_tail)
  );

  // Result register
  always @(posedge clk) begin
    if (rst) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= in_valid && !rst_tail;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      res_data_reg <= record;
    end
  end

  // Hold the port idle for the whole reset
  assign m_res_valid = res_valid_reg && !rst;
  assign m_res_data  = res_data_reg;

endmodule
