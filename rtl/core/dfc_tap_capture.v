// Tap header capture

`include "dfc_defs.vh"

module dfc_tap_capture #(
    parameter PORT = 0
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   por,
    input  wire [`DFC_TIME_W-1:0] time_ns,
    input  wire                   s_tvalid,
    input  wire [ `DFC_TAP_W-1:0] s_tdata,
    input  wire [`DFC_KEEP_W-1:0] s_tkeep,
    input  wire                   s_tlast,
    input  wire                   s_tuser,
    input  wire                   hdr_refused,
    output wire                   frame_start,
    output wire                   hdr_done,
    output wire [ `DFC_WIN_W-1:0] hdr_data,
    output wire [`DFC_META_W-1:0] hdr_meta,
    output wire                   busy,
    output wire [`DFC_TIME_W-1:0] busy_ts,
    output wire                   frame_end,
    output wire [ `DFC_LEN_W-1:0] frame_len
);

  localparam COUNT_W = $clog2(`DFC_KEEP_W + 1);
  localparam LEN_W = `DFC_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};

  // Frame tracker, cleared by por only
  reg                        in_frame_reg;

  // Capture state
  reg                        capture_reg;
  reg  [     `DFC_SEQ_W-1:0] seq_count_reg;

  // First beat held for the second
  reg  [     `DFC_TAP_W-1:0] beat0_reg;
  reg  [    `DFC_TIME_W-1:0] ts_reg;
  reg  [     `DFC_SEQ_W-1:0] seq_reg;
  reg                        err_reg;
  reg  [        COUNT_W-1:0] count0_reg;

  // True length of the frame so far, one beat behind the tap
  reg                        beat_reg;
  reg                        start_reg;
  reg  [        COUNT_W-1:0] count_reg;
  reg  [          LEN_W-1:0] len_reg;
  reg                        owed_reg;
  reg                        end_due_reg;
  wire [            LEN_W:0] len_sum;
  wire [          LEN_W-1:0] len_next;

  wire                       first_beat;
  wire                       second_beat;
  wire [     `DFC_TAP_W-1:0] beat_data;
  wire [        COUNT_W-1:0] beat_count;
  wire [`DFC_META_WIN_W-1:0] win;
  wire                       beat_partial;
  wire                       beat_err;
  wire                       frame_err;

  // Clear bytes that are not kept
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `DFC_KEEP_W; byte_index = byte_index + 1) begin : g_keep
      assign beat_data[8*byte_index+:8] = s_tkeep[byte_index] ? s_tdata[8*byte_index+:8] : 8'd0;
    end
  endgenerate

  // Count kept bytes
  function [COUNT_W-1:0] popcount;
    input [`DFC_KEEP_W-1:0] keep;
    integer i;
    begin
      popcount = {COUNT_W{1'b0}};
      for (i = 0; i < `DFC_KEEP_W; i = i + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, keep[i]};
      end
    end
  endfunction

  assign beat_count = popcount(s_tkeep);

  // Classify the beat
  assign first_beat = s_tvalid && !in_frame_reg;
  assign frame_start = first_beat && !rst;
  assign second_beat = s_tvalid && in_frame_reg && capture_reg && !rst;
  assign hdr_done = (frame_start && s_tlast) || second_beat;

  // Track frames through reset
  always @(posedge clk) begin
    if (por) begin
      in_frame_reg <= 1'b0;
    end else if (s_tvalid) begin
      in_frame_reg <= !s_tlast;
    end
  end

  // Wait for the second beat
  always @(posedge clk) begin
    if (rst) begin
      capture_reg   <= 1'b0;
      seq_count_reg <= {`DFC_SEQ_W{1'b0}};
    end else if (frame_start) begin
      capture_reg   <= !s_tlast;
      seq_count_reg <= seq_count_reg + 1'b1;
    end else if (second_beat) begin
      capture_reg <= 1'b0;
    end
  end

  // Flag a window beat that is partly kept but not the last, as tuser does
  assign beat_partial = !s_tlast && !(&s_tkeep);
  assign beat_err = s_tuser || beat_partial;

  // Hold the first beat
  always @(posedge clk) begin
    if (frame_start) begin
      beat0_reg  <= beat_data;
      ts_reg     <= time_ns;
      seq_reg    <= seq_count_reg;
      err_reg    <= beat_err;
      count0_reg <= beat_count;
    end
  end

  // Assemble the finished header
  assign hdr_data = frame_start ? {{`DFC_TAP_W{1'b0}}, beat_data} : {beat_data, beat0_reg};
  assign win = frame_start ? {1'b0, beat_count} : {1'b0, count0_reg} + {1'b0, beat_count};
  assign frame_err = frame_start ? beat_err : (err_reg || beat_err);

  assign hdr_meta[`DFC_META_PORT] = PORT;
  assign hdr_meta[`DFC_META_EPOCH] = 1'b0;
  assign hdr_meta[`DFC_META_SEQ+:`DFC_SEQ_W] = frame_start ? seq_count_reg : seq_reg;
  assign hdr_meta[`DFC_META_TS+:`DFC_TIME_W] = frame_start ? time_ns : ts_reg;
  assign hdr_meta[`DFC_META_FRAME_ERR] = frame_err;
  assign hdr_meta[`DFC_META_ENDED] = s_tlast;
  assign hdr_meta[`DFC_META_WIN+:`DFC_META_WIN_W] = win;
  assign hdr_meta[`DFC_META_LEN+:`DFC_LEN_W] = s_tlast ? {{(`DFC_LEN_W - `DFC_META_WIN_W) {1'b0}}, win} : {`DFC_LEN_W{1'b0}};
  assign hdr_meta[`DFC_META_LEN_EST] = 1'b0;

  // Register each beat's count and add it up in the next cycle. The tap
  // arrives late in the cycle and left too little time for the add.
  always @(posedge clk) begin
    beat_reg  <= s_tvalid;
    start_reg <= first_beat;
    count_reg <= beat_count;
  end

  assign len_sum = {1'b0, len_reg} + {{(LEN_W + 1 - COUNT_W) {1'b0}}, count_reg};
  assign len_next = start_reg ? {{(LEN_W - COUNT_W) {1'b0}}, count_reg} :
      len_sum[LEN_W] ? LEN_MAX : len_sum[LEN_W-1:0];

  always @(posedge clk) begin
    if (beat_reg) begin
      len_reg <= len_next;
    end
  end

  // Owe an end report for a queued header whose frame goes past the window
  always @(posedge clk) begin
    if (rst) begin
      owed_reg <= 1'b0;
    end else if (second_beat && !s_tlast) begin
      owed_reg <= !hdr_refused;
    end else if (s_tvalid && s_tlast) begin
      owed_reg <= 1'b0;
    end
  end

  // Report the end once the last beat is added, a cycle after its tlast
  always @(posedge clk) begin
    if (rst) begin
      end_due_reg <= 1'b0;
    end else begin
      end_due_reg <= s_tvalid && s_tlast && owed_reg;
    end
  end

  assign frame_end = end_due_reg && !rst;
  assign frame_len = len_next;

  // Header still open for the commit check
  assign busy = capture_reg;
  assign busy_ts = ts_reg;

endmodule
