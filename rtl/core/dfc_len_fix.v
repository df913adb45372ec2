// Frame length correction

`include "dfc_defs.vh"

module dfc_len_fix #(
    parameter BANKS    = 4,
    parameter COUNTERS = 4096,
    parameter METERS   = 1024,
    parameter DEPTH    = 20
) (
    input wire clk,
    input wire rst,

    input wire                              in_valid,
    input wire                              in_upd,
    input wire                              in_port,
    input wire                              in_ended,
    input wire [            `DFC_LEN_W-1:0] in_len,
    input wire [                 BANKS-1:0] in_count,
    input wire [BANKS*$clog2(COUNTERS)-1:0] in_index,
    input wire                              in_meter_v,
    input wire [        $clog2(METERS)-1:0] in_meter,
    input wire [                       1:0] in_color,

    input wire [           1:0] end_valid,
    input wire [`DFC_LEN_W-1:0] end_len0,
    input wire [`DFC_LEN_W-1:0] end_len1,

    output wire [`DFC_LEN_W-1:0] hdr_len,
    output wire                  hdr_hold,

    output wire                              fix_valid,
    output wire [                 BANKS-1:0] fix_count,
    output wire [BANKS*$clog2(COUNTERS)-1:0] fix_index,
    output wire [            `DFC_LEN_W-1:0] fix_len,
    output wire                              fix_meter_v,
    output wire [        $clog2(METERS)-1:0] fix_meter,
    output wire [                       1:0] fix_color,
    output wire [              `DFC_LEN_W:0] fix_delta
);

  // Refuse unsupported table sizes
  generate
    if (!`DFC_POWER_OF_TWO_IN(COUNTERS, 2, 4096)) begin : g_bad_counters
      dfc_bad_size_COUNTERS_not_power_of_two_from_2_to_4096 u_bad ();
    end
    if (!`DFC_POWER_OF_TWO_IN(METERS, 2, 1024)) begin : g_bad_meters
      dfc_bad_size_METERS_not_power_of_two_from_2_to_1024 u_bad ();
    end
  endgenerate

  localparam LEN_W = `DFC_LEN_W;
  localparam INDEX_W = $clog2(COUNTERS);
  localparam METER_W = $clog2(METERS);

  // A port holds at most DEPTH ends, which the checker asserts, and a queue
  // of DEPTH ends can take a push in the cycle of a pop. Size the FIFO to the
  // next power of two above DEPTH, so that it is never full and no pointer
  // value passes its storage.
  localparam QUEUE_DEPTH = 1 << $clog2(DEPTH + 1);

  // The meter gives a header's color this many cycles after it enters
  localparam COLOR_LAT = `DFC_POST_LAT;

  wire                     rst_unit;

  // Frame ends, one register on the way from the ingress
  reg  [              1:0] end_valid_reg;
  reg  [        LEN_W-1:0] end_len_reg   [0:1];

  // Per-port end queues and held updates
  wire [              1:0] mine;
  wire [              1:0] queue_empty;
  wire [        LEN_W-1:0] queue_head    [0:1];
  wire [              1:0] create;
  wire [              1:0] ready;
  wire [              1:0] release_port;

  wire [        LEN_W-1:0] held_len      [0:1];
  wire [        LEN_W-1:0] held_est      [0:1];
  wire [        BANKS-1:0] held_count    [0:1];
  wire [BANKS*INDEX_W-1:0] held_index    [0:1];
  wire [              1:0] held_meter_v;
  wire [      METER_W-1:0] held_meter    [0:1];
  wire [              1:0] held_color    [0:1];

  wire                     free;
  wire                     pick;

  // Copy the port reset
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  // Register the frame ends
  always @(posedge clk) begin
    if (rst_unit) begin
      end_valid_reg <= 2'b00;
    end else begin
      end_valid_reg <= end_valid;
    end
  end

  always @(posedge clk) begin
    end_len_reg[0] <= end_len0;
    end_len_reg[1] <= end_len1;
  end

  // Match ends to headers per port, in order
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      wire                     queue_full;
      wire                     pop;
      wire                     push;
      wire                     end_to_held;

      reg                      held_reg;
      reg                      ended_reg;
      reg                      colored_reg;
      reg  [        LEN_W-1:0] len_reg;
      reg  [        LEN_W-1:0] est_reg;
      reg  [        BANKS-1:0] count_reg;
      reg  [BANKS*INDEX_W-1:0] index_reg;
      reg                      meter_v_reg;
      reg  [      METER_W-1:0] meter_reg;
      reg  [              1:0] color_reg;
      reg  [      COLOR_LAT:1] mark_reg;

      // Take the oldest end for a header, or hold the header for its end
      assign mine[port] = in_valid && (in_port == port) && !in_ended;
      assign pop = mine[port] && !queue_empty[port];
      assign create[port] = mine[port] && queue_empty[port];
      assign end_to_held = end_valid_reg[port] && (create[port] || (held_reg && !ended_reg));
      assign push = end_valid_reg[port] && !end_to_held;

      // End queue
      dfc_fifo #(
          .DEPTH(QUEUE_DEPTH),
          .WIDTH(LEN_W)
      ) u_queue (
          .clk      (clk),
          .rst      (rst_unit),
          .push     (push),
          .push_data(end_len_reg[port]),
          .full     (queue_full),
          .pop      (pop),
          .empty    (queue_empty[port]),
          .head_data(queue_head[port])
      );

      // Held update state
      always @(posedge clk) begin
        if (rst_unit) begin
          held_reg    <= 1'b0;
          ended_reg   <= 1'b0;
          colored_reg <= 1'b0;
          mark_reg    <= {COLOR_LAT{1'b0}};
        end else begin
          mark_reg <= {mark_reg[COLOR_LAT-1:1], create[port]};
          if (create[port]) begin
            held_reg    <= 1'b1;
            ended_reg   <= end_to_held;
            colored_reg <= 1'b0;
          end else begin
            if (release_port[port]) begin
              held_reg <= 1'b0;
            end
            if (end_to_held) begin
              ended_reg <= 1'b1;
            end
            if (mark_reg[COLOR_LAT]) begin
              colored_reg <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (create[port]) begin
          est_reg     <= in_len;
          count_reg   <= in_count;
          index_reg   <= in_index;
          meter_v_reg <= in_meter_v;
          meter_reg   <= in_meter;
        end
        if (end_to_held) begin
          len_reg <= end_len_reg[port];
        end
        if (mark_reg[COLOR_LAT]) begin
          color_reg <= in_color;
        end
      end

      assign ready[port] = held_reg && ended_reg && colored_reg;

      assign held_len[port] = len_reg;
      assign held_est[port] = est_reg;
      assign held_count[port] = count_reg;
      assign held_index[port] = index_reg;
      assign held_meter_v[port] = meter_v_reg;
      assign held_meter[port] = meter_reg;
      assign held_color[port] = color_reg;
    end
  endgenerate

  // Length for the header at the input, the estimate when it is held
  assign hdr_hold = |create;
  assign hdr_len = (in_ended || hdr_hold) ? in_len : queue_head[in_port];

  // Make a held update in a cycle that carries no header and no update slot,
  // port 0 first
  assign free = !in_valid && !in_upd;
  assign release_port[0] = free && ready[0];
  assign release_port[1] = free && ready[1] && !ready[0];
  assign pick = !ready[0];

  assign fix_valid = |release_port;
  assign fix_count = held_count[pick];
  assign fix_index = held_index[pick];
  assign fix_len = held_len[pick];
  assign fix_meter_v = held_meter_v[pick] &&
      ((held_color[pick] == `DFC_COLOR_GREEN) || (held_color[pick] == `DFC_COLOR_YELLOW));
  assign fix_meter = held_meter[pick];
  assign fix_color = held_color[pick];
  assign fix_delta = {1'b0, held_len[pick]} - {1'b0, held_est[pick]};

endmodule
