// Two-rate three-color meters

`include "dfc_defs.vh"

module dfc_meter #(
    parameter METERS = 1024
) (
    input wire clk,
    input wire rst,

    input wire [`DFC_TIME_W-1:0] time_ns,

    input wire                      in_valid,
    input wire [$clog2(METERS)-1:0] in_meter,
    input wire [   `DFC_TIME_W-1:0] in_ts,
    input wire [    `DFC_LEN_W-1:0] in_len,
    input wire [               1:0] in_pre_color,

    input wire                      fix_valid,
    input wire [$clog2(METERS)-1:0] fix_meter,
    input wire [               1:0] fix_color,
    input wire [      `DFC_LEN_W:0] fix_delta,

    input wire                        cfg_valid,
    input wire [  $clog2(METERS)-1:0] cfg_meter,
    input wire [ `DFC_MTR_RATE_W-1:0] cfg_cir,
    input wire [ `DFC_MTR_RATE_W-1:0] cfg_pir,
    input wire [`DFC_MTR_BURST_W-1:0] cfg_cbs,
    input wire [`DFC_MTR_BURST_W-1:0] cfg_pbs,
    input wire                        cfg_aware,
    input wire                        cfg_drop_red,
    input wire                        cfg_enable,
    input wire                        read_valid,

    output wire [1:0] out_color,
    output wire       out_drop,

    output wire                        read_answer,
    output wire                        read_enable,
    output wire [ `DFC_MTR_RATE_W-1:0] read_cir,
    output wire [ `DFC_MTR_RATE_W-1:0] read_pir,
    output wire [`DFC_MTR_BURST_W-1:0] read_cbs,
    output wire [`DFC_MTR_BURST_W-1:0] read_pbs,
    output wire                        read_aware,
    output wire                        read_drop_red,
    output wire [`DFC_MTR_TOKEN_W-1:0] read_tc,
    output wire [`DFC_MTR_TOKEN_W-1:0] read_tp,
    output wire [     `DFC_TIME_W-1:0] read_time
);

  localparam METER_W = $clog2(METERS);
  localparam TIME_W = `DFC_TIME_W;
  localparam LEN_W = `DFC_LEN_W;
  localparam RATE_W = `DFC_MTR_RATE_W;
  localparam BURST_W = `DFC_MTR_BURST_W;
  localparam FRAC_W = `DFC_MTR_FRAC_W;
  localparam TOK_W = `DFC_MTR_TOKEN_W;
  localparam ELAPSED_W = `DFC_MTR_ELAPSED_W;
  localparam REFILL_W = TOK_W + 1;
  localparam SKEW_NS = `DFC_MTR_SKEW_NS;

  // Time differences of -SKEW_NS and above, in TIME_W + 1 bits
  localparam [TIME_W:0] SKEW_FLOOR = {(TIME_W + 1) {1'b1}} - (SKEW_NS - 1);

  // Time differences are taken in pieces, each with and without a borrow
  // in. SKEW_NS must stay below 2 ** PIECE_W, so that the skew window lies
  // in the lowest piece.
  localparam PIECE_W = 16;
  localparam PIECES = TIME_W / PIECE_W;
  localparam DIFF_W = PIECES * (PIECE_W + 1);

  // Configuration word
  localparam CFG_CIR = 0;
  localparam CFG_PIR = RATE_W;
  localparam CFG_CBS = 2 * RATE_W;
  localparam CFG_PBS = 2 * RATE_W + BURST_W;
  localparam CFG_AWARE = 2 * RATE_W + 2 * BURST_W;
  localparam CFG_DROP = CFG_AWARE + 1;
  localparam CFG_W = CFG_DROP + 1;

  // State word
  localparam ST_TC = 0;
  localparam ST_TP = TOK_W;
  localparam ST_LAST = 2 * TOK_W;
  localparam ST_W = 2 * TOK_W + TIME_W;

  // Pre-colors from the DSCP table
  localparam [1:0] PRE_YELLOW = 2'd1;
  localparam [1:0] PRE_RED = 2'd2;

  // Stage numbers. A read at stage 0 misses the writes of the seven meter
  // updates ahead of it, so their results are kept up to stage 12.
  localparam WRITE_STAGE = 7;
  localparam TIME_STAGE = 2;
  localparam TOKEN_STAGE = 6;
  localparam LAST_STAGE = TOKEN_STAGE + WRITE_STAGE - 1;
  localparam TIME_FWD_LAST = TIME_STAGE + WRITE_STAGE - 1;

  // Reset copies
  wire                       rst_unit;
  wire                       rst_flags;

  // Per-stage marks and fields
  reg     [    LAST_STAGE:1] charge_reg;
  reg     [    LAST_STAGE:1] init_reg;
  reg     [    LAST_STAGE:1] fix_reg;
  reg     [   TOKEN_STAGE:1] read_reg;
  reg     [   TOKEN_STAGE:1] read_enable_reg;
  wire    [    LAST_STAGE:1] active;
  reg     [     METER_W-1:0] meter_reg              [              1:LAST_STAGE];
  reg     [      TIME_W-1:0] ts_reg                 [              1:TIME_STAGE];
  reg     [      TIME_W-1:0] last_reg               [TIME_STAGE+1:TIME_FWD_LAST];
  reg     [       LEN_W-1:0] len_c_reg              [             1:TOKEN_STAGE];
  reg     [       LEN_W-1:0] len_p_reg              [             1:TOKEN_STAGE];
  reg     [       LEN_W-1:0] refund_c_reg           [           1:TOKEN_STAGE-1];
  reg     [       LEN_W-1:0] refund_p_reg           [           1:TOKEN_STAGE-1];
  reg     [             1:0] pre_reg                [             1:TOKEN_STAGE];
  reg     [       CFG_W-1:0] cfg_reg                [             2:TOKEN_STAGE];
  reg     [       TOK_W-1:0] tc_ram_reg             [           2:TOKEN_STAGE-1];
  reg     [       TOK_W-1:0] tp_ram_reg             [           2:TOKEN_STAGE-1];
  reg     [       TOK_W-1:0] tc_reg                 [    WRITE_STAGE:LAST_STAGE];
  reg     [       TOK_W-1:0] tp_reg                 [    WRITE_STAGE:LAST_STAGE];
  reg     [       TOK_W-1:0] tc_loop_reg;
  reg     [       TOK_W-1:0] tp_loop_reg;

  // Charge of a frame's length difference
  wire                       slot_op;
  wire    [     METER_W-1:0] op_meter;
  wire                       fix_green;
  wire                       fix_more;
  wire    [       LEN_W-1:0] fix_amount;

  // Configuration and state RAMs
  reg     [      METERS-1:0] enabled_reg;
  reg     [       CFG_W-1:0] init_cfg_1_reg;
  wire                       cfg_ram_en;
  wire    [     METER_W-1:0] cfg_ram_addr;
  wire    [       CFG_W-1:0] cfg_ram_wdata;
  wire    [       CFG_W-1:0] cfg_ram_rdata;
  wire                       state_ren;
  wire    [        ST_W-1:0] state_rdata;
  wire    [        ST_W-1:0] state_wdata;

  // Stage 1
  wire    [       CFG_W-1:0] cfg_1;
  reg     [      TIME_W-1:0] base_last_1;
  wire                       prev_time_match_1;

  // Stage 2
  reg     [      TIME_W-1:0] base_last_2_reg;
  reg                        prev_time_match_2_reg;
  reg                        prev_keep_2_reg;
  wire    [      DIFF_W-1:0] kept_diff_1;
  wire    [      DIFF_W-1:0] kept_less_1;
  wire    [      DIFF_W-1:0] moved_diff_1;
  wire    [      DIFF_W-1:0] moved_less_1;
  wire    [      DIFF_W-1:0] base_diff_1;
  wire    [      DIFF_W-1:0] base_less_1;
  wire    [TIME_W-PIECE_W:0] ts_next_1;
  wire                       kept_window_1;
  wire                       moved_window_1;
  wire                       base_equal_1;
  wire                       base_next_1;
  reg     [      DIFF_W-1:0] base_diff_2_reg;
  reg     [      DIFF_W-1:0] base_less_2_reg;
  reg     [      DIFF_W-1:0] kept_diff_2_reg;
  reg     [      DIFF_W-1:0] kept_less_2_reg;
  reg     [      DIFF_W-1:0] moved_diff_2_reg;
  reg     [      DIFF_W-1:0] moved_less_2_reg;
  reg                        kept_window_2_reg;
  reg                        moved_window_2_reg;
  reg                        base_equal_2_reg;
  reg                        base_next_2_reg;
  wire                       base_window_2;
  wire                       window_2;
  wire    [      DIFF_W-1:0] since_diff_2;
  wire    [      DIFF_W-1:0] since_less_2;
  reg     [        PIECES:0] since_borrow_2;
  wire    [      TIME_W-1:0] last_old_2;
  reg     [        TIME_W:0] since_last_2;
  wire                       behind_2;
  wire                       keep_last_2;
  wire    [   ELAPSED_W-1:0] elapsed_2;

  // Stages 5 and 6
  wire    [       TOK_W-1:0] tc_old_6;
  wire    [       TOK_W-1:0] tp_old_6;
  wire    [    REFILL_W-1:0] refill_c_5;
  wire    [    REFILL_W-1:0] refill_p_5;
  wire    [    REFILL_W-1:0] add_c_5;
  wire    [    REFILL_W-1:0] add_p_5;
  reg     [       TOK_W-1:0] base_tc_5;
  reg     [       TOK_W-1:0] base_tp_5;
  reg                        token_same_reg         [    TOKEN_STAGE:LAST_STAGE];
  wire                       prev_token_match_5;
  reg     [       TOK_W-1:0] base_tc_6_reg;
  reg     [       TOK_W-1:0] base_tp_6_reg;
  reg                        prev_token_match_6_reg;
  wire    [       TOK_W-1:0] tc_filled_6;
  wire    [       TOK_W-1:0] tp_filled_6;
  wire    [       TOK_W-1:0] tc_charged_6;
  wire    [       TOK_W-1:0] tp_charged_6;
  wire    [       TOK_W-1:0] tc_full_6;
  wire    [       TOK_W-1:0] tp_full_6;
  wire                       tc_enough_6;
  wire                       tp_enough_6;
  wire    [             1:0] pre_6;
  reg     [             1:0] color_6;
  reg     [       TOK_W-1:0] tc_new_6;
  reg     [       TOK_W-1:0] tp_new_6;

  // Stage 7 outputs
  reg     [             1:0] color_7_reg;
  reg                        drop_7_reg;

  integer                    k;
  integer                    join_index;

  // Tell whether a time difference lies in the skew window, from its lowest
  // piece and whether the meter time's upper bits equal those of the
  // timestamp or of the timestamp plus one piece. A borrow out of the lowest
  // piece asks for the first, else for the second.
  function window_of;
    input [PIECE_W:0] low_diff;
    input upper_equal;
    input upper_next;
    begin
      window_of = (low_diff[PIECE_W-1:0] >= SKEW_FLOOR[PIECE_W-1:0]) &&
          (low_diff[PIECE_W] ? upper_equal : upper_next);
    end
  endfunction

  // Copy the port reset for the pipeline, and again for the meter flags
  dfc_reset_copy #(
      .DEPTH(`DFC_RST_UNIT_DEPTH)
  ) u_rst_unit (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_unit)
  );

  dfc_reset_copy #(
      .DEPTH(`DFC_RST_GROUP_DEPTH - `DFC_RST_UNIT_DEPTH)
  ) u_rst_flags (
      .clk    (clk),
      .rst_in (rst_unit),
      .rst_out(rst_flags)
  );

  // Mark charges, configuration writes and length fixes. A read is no
  // meter update, so it never counts as active and nothing forwards from it.
  assign active = charge_reg | init_reg | fix_reg;

  always @(posedge clk) begin
    if (rst_unit) begin
      charge_reg <= {LAST_STAGE{1'b0}};
      init_reg   <= {LAST_STAGE{1'b0}};
      fix_reg    <= {LAST_STAGE{1'b0}};
      read_reg   <= {TOKEN_STAGE{1'b0}};
    end else begin
      charge_reg <= {charge_reg[LAST_STAGE-1:1], in_valid && enabled_reg[in_meter]};
      init_reg   <= {init_reg[LAST_STAGE-1:1], cfg_valid};
      fix_reg    <= {fix_reg[LAST_STAGE-1:1], fix_valid && enabled_reg[fix_meter]};
      read_reg   <= {read_reg[TOKEN_STAGE-1:1], read_valid};
    end
  end

  // Carry the flags of a read
  always @(posedge clk) begin
    read_enable_reg <= {read_enable_reg[TOKEN_STAGE-1:1], enabled_reg[cfg_meter]};
  end

  // Split the difference into a charge or a refund per bucket. Green took
  // from both buckets and yellow from the peak bucket alone.
  assign slot_op    = cfg_valid || read_valid;
  assign op_meter   = slot_op ? cfg_meter : in_valid ? in_meter : fix_meter;
  assign fix_green  = (fix_color == `DFC_COLOR_GREEN);
  assign fix_more   = !fix_delta[LEN_W];
  assign fix_amount = fix_more ? fix_delta[LEN_W-1:0] : (~fix_delta[LEN_W-1:0] + 1'b1);

  // Shift the fields
  always @(posedge clk) begin
    meter_reg[1]    <= op_meter;
    ts_reg[1]       <= cfg_valid ? time_ns : in_ts;
    len_c_reg[1]    <= !fix_valid ? in_len : (fix_more && fix_green) ? fix_amount : {LEN_W{1'b0}};
    len_p_reg[1]    <= !fix_valid ? in_len : fix_more ? fix_amount : {LEN_W{1'b0}};
    refund_c_reg[1] <= (!fix_more && fix_green) ? fix_amount : {LEN_W{1'b0}};
    refund_p_reg[1] <= !fix_more ? fix_amount : {LEN_W{1'b0}};
    pre_reg[1]      <= in_pre_color;
    for (k = 2; k <= LAST_STAGE; k = k + 1) begin
      meter_reg[k] <= meter_reg[k-1];
    end
    for (k = 2; k <= TIME_STAGE; k = k + 1) begin
      ts_reg[k] <= ts_reg[k-1];
    end
    for (k = 2; k <= TOKEN_STAGE; k = k + 1) begin
      len_c_reg[k] <= len_c_reg[k-1];
      len_p_reg[k] <= len_p_reg[k-1];
      pre_reg[k]   <= pre_reg[k-1];
    end
    for (k = 2; k < TOKEN_STAGE; k = k + 1) begin
      refund_c_reg[k] <= refund_c_reg[k-1];
      refund_p_reg[k] <= refund_p_reg[k-1];
    end
    cfg_reg[2] <= cfg_1;
    for (k = 3; k <= TOKEN_STAGE; k = k + 1) begin
      cfg_reg[k] <= cfg_reg[k-1];
    end
    tc_ram_reg[2] <= state_rdata[ST_TC+:TOK_W];
    tp_ram_reg[2] <= state_rdata[ST_TP+:TOK_W];
    for (k = 3; k < TOKEN_STAGE; k = k + 1) begin
      tc_ram_reg[k] <= tc_ram_reg[k-1];
      tp_ram_reg[k] <= tp_ram_reg[k-1];
    end
    last_reg[TIME_STAGE+1] <= keep_last_2 ? last_old_2 : ts_reg[TIME_STAGE];
    for (k = TIME_STAGE + 2; k <= TIME_FWD_LAST; k = k + 1) begin
      last_reg[k] <= last_reg[k-1];
    end
    if (active[TOKEN_STAGE]) begin
      tc_reg[WRITE_STAGE] <= tc_new_6;
      tp_reg[WRITE_STAGE] <= tp_new_6;
    end
    for (k = WRITE_STAGE + 1; k <= LAST_STAGE; k = k + 1) begin
      tc_reg[k] <= tc_reg[k-1];
      tp_reg[k] <= tp_reg[k-1];
    end
  end

  // Copy the new tokens for the token loop alone. The copy at the write stage
  // loads only for an active meter, so synthesis keeps the two apart.
  always @(posedge clk) begin
    tc_loop_reg <= tc_new_6;
    tp_loop_reg <= tp_new_6;
  end

  // Update the enable flags
  always @(posedge clk) begin
    if (rst_flags) begin
      enabled_reg <= {METERS{1'b0}};
    end else if (cfg_valid) begin
      enabled_reg[cfg_meter] <= cfg_enable;
    end
  end

  // Configuration RAM
  assign cfg_ram_en = in_valid || fix_valid || slot_op;
  assign cfg_ram_addr = op_meter;
  assign cfg_ram_wdata = {cfg_drop_red, cfg_aware, cfg_pbs, cfg_cbs, cfg_pir, cfg_cir};

  dfc_ram_sp #(
      .DEPTH(METERS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .en   (cfg_ram_en),
      .we   (cfg_valid),
      .addr (cfg_ram_addr),
      .wdata(cfg_ram_wdata),
      .wmask({CFG_W{1'b1}}),
      .rdata(cfg_ram_rdata)
  );

  always @(posedge clk) begin
    if (cfg_valid) begin
      init_cfg_1_reg <= cfg_ram_wdata;
    end
  end

  // Skip the state read when stage 7 writes the same meter, because the RAM
  // would return the state before that write. The forwarding below covers it.
  assign state_ren = (in_valid && !(active[WRITE_STAGE] && (meter_reg[WRITE_STAGE] == in_meter))) ||
      (fix_valid && !(active[WRITE_STAGE] && (meter_reg[WRITE_STAGE] == fix_meter))) ||
      (read_valid && !(active[WRITE_STAGE] && (meter_reg[WRITE_STAGE] == cfg_meter)));
  assign state_wdata = {last_reg[WRITE_STAGE], tp_reg[WRITE_STAGE], tc_reg[WRITE_STAGE]};

  dfc_ram_1r1w #(
      .DEPTH(METERS),
      .WIDTH(ST_W)
  ) u_state_ram (
      .clk  (clk),
      .rst  (rst_flags),
      .ren  (state_ren),
      .raddr(op_meter),
      .rdata(state_rdata),
      .wen  (active[WRITE_STAGE]),
      .waddr(meter_reg[WRITE_STAGE]),
      .wdata(state_wdata)
  );

  // Pick the newest meter time in flight
  assign cfg_1 = init_reg[1] ? init_cfg_1_reg : cfg_ram_rdata;
  assign prev_time_match_1 = active[TIME_STAGE] && (meter_reg[TIME_STAGE] == meter_reg[1]);

  always @* begin
    base_last_1 = state_rdata[ST_LAST+:TIME_W];
    for (k = TIME_FWD_LAST; k > TIME_STAGE; k = k - 1) begin
      if (active[k] && (meter_reg[k] == meter_reg[1])) begin
        base_last_1 = last_reg[k];
      end
    end
  end

  // Subtract a cycle early, in pieces, the time from the RAM or a later
  // update and both times that the meter update right ahead can leave: the
  // time that it found and its own timestamp. The step picks by its choice.
  genvar piece;
  generate
    for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_ahead_piece
      assign kept_diff_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, last_old_2[piece*PIECE_W+:PIECE_W]};
      assign kept_less_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, last_old_2[piece*PIECE_W+:PIECE_W]} - 1'b1;
      assign moved_diff_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, ts_reg[TIME_STAGE][piece*PIECE_W+:PIECE_W]};
      assign moved_less_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, ts_reg[TIME_STAGE][piece*PIECE_W+:PIECE_W]} - 1'b1;
      assign base_diff_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, base_last_1[piece*PIECE_W+:PIECE_W]};
      assign base_less_1[piece*(PIECE_W+1)+:PIECE_W+1] =
          {1'b0, ts_reg[TIME_STAGE-1][piece*PIECE_W+:PIECE_W]} -
          {1'b0, base_last_1[piece*PIECE_W+:PIECE_W]} - 1'b1;
    end
  endgenerate

  // Test the skew window a cycle early too. The upper bits are compared
  // whole, beside the subtraction, so the base time gains no depth.
  assign ts_next_1 = {1'b0, ts_reg[TIME_STAGE-1][TIME_W-1:PIECE_W]} + 1'b1;
  assign kept_window_1 = window_of(
      kept_diff_1[PIECE_W:0],
      last_old_2[TIME_W-1:PIECE_W] == ts_reg[TIME_STAGE-1][TIME_W-1:PIECE_W],
      {1'b0, last_old_2[TIME_W-1:PIECE_W]} == ts_next_1
  );
  assign moved_window_1 = window_of(
      moved_diff_1[PIECE_W:0],
      ts_reg[TIME_STAGE][TIME_W-1:PIECE_W] == ts_reg[TIME_STAGE-1][TIME_W-1:PIECE_W],
      {1'b0, ts_reg[TIME_STAGE][TIME_W-1:PIECE_W]} == ts_next_1
  );
  assign base_equal_1 = base_last_1[TIME_W-1:PIECE_W] == ts_reg[TIME_STAGE-1][TIME_W-1:PIECE_W];
  assign base_next_1 = {1'b0, base_last_1[TIME_W-1:PIECE_W]} == ts_next_1;

  always @(posedge clk) begin
    base_last_2_reg       <= base_last_1;
    prev_time_match_2_reg <= prev_time_match_1;
    prev_keep_2_reg       <= keep_last_2;
    base_diff_2_reg       <= base_diff_1;
    base_less_2_reg       <= base_less_1;
    kept_diff_2_reg       <= kept_diff_1;
    kept_less_2_reg       <= kept_less_1;
    moved_diff_2_reg      <= moved_diff_1;
    moved_less_2_reg      <= moved_less_1;
    kept_window_2_reg     <= kept_window_1;
    moved_window_2_reg    <= moved_window_1;
    base_equal_2_reg      <= base_equal_1;
    base_next_2_reg       <= base_next_1;
  end

  // Join the pieces by their borrows. Every piece is a short subtraction,
  // and the borrows pass through one select per piece.
  assign since_diff_2 = !prev_time_match_2_reg ? base_diff_2_reg :
      prev_keep_2_reg ? kept_diff_2_reg : moved_diff_2_reg;
  assign since_less_2 = !prev_time_match_2_reg ? base_less_2_reg :
      prev_keep_2_reg ? kept_less_2_reg : moved_less_2_reg;

  always @* begin
    since_borrow_2[0] = 1'b0;
    for (join_index = 0; join_index < PIECES; join_index = join_index + 1) begin
      since_borrow_2[join_index+1] = since_borrow_2[join_index] ?
          since_less_2[join_index*(PIECE_W+1)+PIECE_W] :
          since_diff_2[join_index*(PIECE_W+1)+PIECE_W];
      since_last_2[join_index*PIECE_W+:PIECE_W] = since_borrow_2[join_index] ?
          since_less_2[join_index*(PIECE_W+1)+:PIECE_W] :
          since_diff_2[join_index*(PIECE_W+1)+:PIECE_W];
    end
    since_last_2[TIME_W] = since_borrow_2[PIECES];
  end

  // Step the meter time. A timestamp behind by at most SKEW_NS keeps the
  // meter's time, and so do a length fix and a read.
  assign last_old_2 = prev_time_match_2_reg ? last_reg[TIME_STAGE+1] : base_last_2_reg;
  assign behind_2 = since_last_2[TIME_W];
  assign base_window_2 = window_of(base_diff_2_reg[PIECE_W:0], base_equal_2_reg, base_next_2_reg);
  assign window_2 = !prev_time_match_2_reg ? base_window_2 :
      prev_keep_2_reg ? kept_window_2_reg : moved_window_2_reg;
  assign keep_last_2 = fix_reg[TIME_STAGE] || read_reg[TIME_STAGE] ||
      (window_2 && !init_reg[TIME_STAGE]);
  assign elapsed_2 = behind_2 ? {ELAPSED_W{1'b0}} :
      (|since_last_2[TIME_W-1:ELAPSED_W]) ? {ELAPSED_W{1'b1}} : since_last_2[ELAPSED_W-1:0];

  // Multiply the refills
  dfc_meter_refill #(
      .RATE_W   (RATE_W),
      .ELAPSED_W(ELAPSED_W),
      .REFILL_W (REFILL_W)
  ) u_refill_c (
      .clk    (clk),
      .rate   (cfg_reg[TIME_STAGE][CFG_CIR+:RATE_W]),
      .elapsed(elapsed_2),
      .refill (refill_c_5)
  );

  dfc_meter_refill #(
      .RATE_W   (RATE_W),
      .ELAPSED_W(ELAPSED_W),
      .REFILL_W (REFILL_W)
  ) u_refill_p (
      .clk    (clk),
      .rate   (cfg_reg[TIME_STAGE][CFG_PIR+:RATE_W]),
      .elapsed(elapsed_2),
      .refill (refill_p_5)
  );

  // Give a length fix its refund in place of the refill
  assign add_c_5 = fix_reg[TOKEN_STAGE-1] ?
      {{(REFILL_W - LEN_W - FRAC_W) {1'b0}}, refund_c_reg[TOKEN_STAGE-1], {FRAC_W{1'b0}}} :
      refill_c_5;
  assign add_p_5 = fix_reg[TOKEN_STAGE-1] ?
      {{(REFILL_W - LEN_W - FRAC_W) {1'b0}}, refund_p_reg[TOKEN_STAGE-1], {FRAC_W{1'b0}}} :
      refill_p_5;

  // Compare the meters a stage early, so the token pick at stage 5 starts
  // from registers
  always @(posedge clk) begin
    for (k = TOKEN_STAGE; k <= LAST_STAGE; k = k + 1) begin
      token_same_reg[k] <= (meter_reg[k-1] == meter_reg[TOKEN_STAGE-2]);
    end
  end

  // Pick the newest tokens in flight
  assign prev_token_match_5 = active[TOKEN_STAGE] && token_same_reg[TOKEN_STAGE];

  always @* begin
    base_tc_5 = tc_ram_reg[TOKEN_STAGE-1];
    base_tp_5 = tp_ram_reg[TOKEN_STAGE-1];
    for (k = LAST_STAGE; k > TOKEN_STAGE; k = k - 1) begin
      if (active[k] && token_same_reg[k]) begin
        base_tc_5 = tc_reg[k];
        base_tp_5 = tp_reg[k];
      end
    end
  end

  always @(posedge clk) begin
    base_tc_6_reg          <= base_tc_5;
    base_tp_6_reg          <= base_tp_5;
    prev_token_match_6_reg <= prev_token_match_5;
  end

  // Tokens before the step, as the buckets pick them
  assign tc_old_6 = prev_token_match_6_reg ? tc_loop_reg : base_tc_6_reg;
  assign tp_old_6 = prev_token_match_6_reg ? tp_loop_reg : base_tp_6_reg;

  // Step both buckets
  dfc_meter_bucket #(
      .BURST_W (BURST_W),
      .LEN_W   (LEN_W),
      .FRAC_W  (FRAC_W),
      .REFILL_W(REFILL_W)
  ) u_committed (
      .clk          (clk),
      .refill       (add_c_5),
      .burst        (cfg_reg[TOKEN_STAGE-1][CFG_CBS+:BURST_W]),
      .len          (len_c_reg[TOKEN_STAGE-1]),
      .base_fraction(base_tc_5[FRAC_W-1:0]),
      .use_loop     (prev_token_match_6_reg),
      .tokens_loop  (tc_loop_reg),
      .tokens_base  (base_tc_6_reg),
      .filled       (tc_filled_6),
      .charged      (tc_charged_6),
      .enough       (tc_enough_6),
      .full         (tc_full_6)
  );

  dfc_meter_bucket #(
      .BURST_W (BURST_W),
      .LEN_W   (LEN_W),
      .FRAC_W  (FRAC_W),
      .REFILL_W(REFILL_W)
  ) u_peak (
      .clk          (clk),
      .refill       (add_p_5),
      .burst        (cfg_reg[TOKEN_STAGE-1][CFG_PBS+:BURST_W]),
      .len          (len_p_reg[TOKEN_STAGE-1]),
      .base_fraction(base_tp_5[FRAC_W-1:0]),
      .use_loop     (prev_token_match_6_reg),
      .tokens_loop  (tp_loop_reg),
      .tokens_base  (base_tp_6_reg),
      .filled       (tp_filled_6),
      .charged      (tp_charged_6),
      .enough       (tp_enough_6),
      .full         (tp_full_6)
  );

  // Choose the color and the new tokens
  assign pre_6 = cfg_reg[TOKEN_STAGE][CFG_AWARE] ? pre_reg[TOKEN_STAGE] : 2'd0;

  always @* begin
    if (init_reg[TOKEN_STAGE]) begin
      color_6  = `DFC_COLOR_NONE;
      tc_new_6 = tc_full_6;
      tp_new_6 = tp_full_6;
    end else if (fix_reg[TOKEN_STAGE]) begin
      // Empty a bucket that has less than the charge
      color_6  = `DFC_COLOR_NONE;
      tc_new_6 = tc_enough_6 ? tc_charged_6 : {TOK_W{1'b0}};
      tp_new_6 = tp_enough_6 ? tp_charged_6 : {TOK_W{1'b0}};
    end else if ((pre_6 == PRE_RED) || !tp_enough_6) begin
      color_6  = `DFC_COLOR_RED;
      tc_new_6 = tc_filled_6;
      tp_new_6 = tp_filled_6;
    end else if ((pre_6 == PRE_YELLOW) || !tc_enough_6) begin
      color_6  = `DFC_COLOR_YELLOW;
      tc_new_6 = tc_filled_6;
      tp_new_6 = tp_charged_6;
    end else begin
      color_6  = `DFC_COLOR_GREEN;
      tc_new_6 = tc_charged_6;
      tp_new_6 = tp_charged_6;
    end
  end

  always @(posedge clk) begin
    if (rst_unit) begin
      color_7_reg <= `DFC_COLOR_NONE;
      drop_7_reg  <= 1'b0;
    end else begin
      color_7_reg <= charge_reg[TOKEN_STAGE] ? color_6 : `DFC_COLOR_NONE;
      drop_7_reg  <= charge_reg[TOKEN_STAGE] && (color_6 == `DFC_COLOR_RED) &&
          cfg_reg[TOKEN_STAGE][CFG_DROP];
    end
  end

  assign out_color     = color_7_reg;
  assign out_drop      = drop_7_reg;

  // Give a read the meter as the operations ahead of it left it
  assign read_answer   = read_reg[TOKEN_STAGE];
  assign read_enable   = read_enable_reg[TOKEN_STAGE];
  assign read_cir      = cfg_reg[TOKEN_STAGE][CFG_CIR+:RATE_W];
  assign read_pir      = cfg_reg[TOKEN_STAGE][CFG_PIR+:RATE_W];
  assign read_cbs      = cfg_reg[TOKEN_STAGE][CFG_CBS+:BURST_W];
  assign read_pbs      = cfg_reg[TOKEN_STAGE][CFG_PBS+:BURST_W];
  assign read_aware    = cfg_reg[TOKEN_STAGE][CFG_AWARE];
  assign read_drop_red = cfg_reg[TOKEN_STAGE][CFG_DROP];
  assign read_tc       = tc_old_6;
  assign read_tp       = tp_old_6;
  assign read_time     = last_reg[TOKEN_STAGE];

endmodule
