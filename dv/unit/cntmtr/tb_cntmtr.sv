// Counter and meter unit testbench

`include "dfc_defs.vh"

module tb_cntmtr;

  localparam int BANKS = 4;
  localparam int COUNTERS = 4096;
  localparam int METERS = 1024;
  localparam int COLOR_LAT = `DFC_POST_LAT;
  localparam int SLOT_PERIOD = 16;
  localparam int RSP_TIMEOUT = 40;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int FRAC_W = 24;
  localparam longint unsigned SKEW_NS = 1000;
  localparam logic [127:0] ELAPSED_MAX = (128'd1 << 40) - 1;
  localparam int TOK_W = `DFC_MTR_TOKEN_W;
  localparam int RESET_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_CNT_READ = `DFC_UOP_CNT_READ;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_MTR_WRITE = `DFC_UOP_MTR_WRITE;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_MTR_READ = `DFC_UOP_MTR_READ;
  localparam logic [`DFC_UPD_OP_W-1:0] UOP_UNUSED = 4'd7;

  // Fixed meters of the directed cases
  localparam int M_SAME = 3;
  localparam int M_A = 7;
  localparam int M_B = 9;
  localparam int M_AWARE = 30;
  localparam int M_SLOW = 40;
  localparam int M_STEP = 41;
  localparam int M_SKEW = 42;
  localparam int M_SAT = 43;
  localparam int M_THIN = 50;
  localparam int M_FAST = 51;
  localparam int RANDOM_METERS = 16;

  typedef logic [`DFC_META_W-1:0] meta_t;
  typedef logic [`DFC_LS_W-1:0] ls_t;
  typedef logic [`DFC_HV_W-1:0] hv_t;

  typedef enum {
    PH_SETUP,
    PH_SAME,
    PH_ABA,
    PH_RANDOM,
    PH_AWARE,
    PH_SLOW,
    PH_STEP,
    PH_SKEW,
    PH_SAT,
    PH_LONG,
    PH_LONG_SAME,
    PH_SWEEP
  } phase_t;

  // DUT
  logic                        clk = 1'b0;
  logic                        rst;
  logic  [               63:0] time_ns;
  logic                        in_valid;
  logic                        in_upd;
  meta_t                       in_meta;
  ls_t                         in_ls;
  hv_t                         in_hv;
  logic  [              127:0] dscp_color;
  logic  [                1:0] end_valid;
  logic  [     `DFC_LEN_W-1:0] end_len        [2];
  logic  [                1:0] out_color;
  logic                        out_meter_drop;
  logic                        upd_valid;
  logic  [     `DFC_TGT_W-1:0] upd_target;
  logic  [                1:0] upd_stage;
  logic  [  `DFC_UPD_OP_W-1:0] upd_op;
  logic  [`DFC_UPD_ADDR_W-1:0] upd_addr;
  logic  [                1:0] upd_vis_we;
  logic  [                1:0] upd_vis_val;
  logic  [`DFC_UPD_MASK_W-1:0] upd_mask;
  logic  [`DFC_UPD_DATA_W-1:0] upd_data;
  logic                        upd_ready;
  logic                        upd_rsp_valid;
  logic  [ `DFC_UPD_RSP_W-1:0] upd_rsp_data;

  dfc_cntmtr #(
      .DIRECTION(0),
      .BANKS    (BANKS),
      .COUNTERS (COUNTERS),
      .METERS   (METERS)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .time_ns       (time_ns),
      .in_valid      (in_valid),
      .in_upd        (in_upd),
      .in_meta       (in_meta),
      .in_ls         (in_ls),
      .in_hv         (in_hv),
      .dscp_color    (dscp_color),
      .end_valid     (end_valid),
      .end_len0      (end_len[0]),
      .end_len1      (end_len[1]),
      .out_color     (out_color),
      .out_meter_drop(out_meter_drop),
      .upd_valid     (upd_valid),
      .upd_target    (upd_target),
      .upd_stage     (upd_stage),
      .upd_op        (upd_op),
      .upd_addr      (upd_addr),
      .upd_vis_we    (upd_vis_we),
      .upd_vis_val   (upd_vis_val),
      .upd_mask      (upd_mask),
      .upd_data      (upd_data),
      .upd_ready     (upd_ready),
      .upd_rsp_valid (upd_rsp_valid),
      .upd_rsp_data  (upd_rsp_data)
  );

  always #5 clk = ~clk;

  // Reference counters
  longint unsigned model_packets[BANKS] [COUNTERS];
  longint unsigned model_bytes  [BANKS] [COUNTERS];
  bit              touched      [BANKS] [COUNTERS];
  int              touched_list [    $];

  // Reference meters, tokens in bytes with FRAC_W fraction bits
  typedef struct {
    bit           configured;
    bit           enabled;
    bit           aware;
    bit           drop_red;
    logic [31:0]  cir;
    logic [31:0]  pir;
    logic [31:0]  cbs;
    logic [31:0]  pbs;
    logic [127:0] tc;
    logic [127:0] tp;
    logic [63:0]  last;
  } meter_t;

  meter_t model_meter[METERS];

  // Header fields as the test draws them
  typedef struct {
    bit          valid;
    bit          port;
    bit          ended;
    bit          frame_err;
    logic [13:0] len;
    logic [13:0] true_len;
    logic [63:0] ts;
    bit          mtr_v;
    logic [9:0]  mtr;
    logic [3:0]  cnt_v;
    logic [11:0] cnt[BANKS];
    logic [5:0]  dscp;
  } header_t;

  // Engine requests
  typedef struct {
    logic [`DFC_TGT_W-1:0]    target;
    logic [`DFC_UPD_OP_W-1:0] op;
    logic [15:0]              addr;
    logic [255:0]             data;
  } request_t;

  typedef struct {
    logic [1:0] color;
    bit         drop;
    int         meter;
  } expect_t;

  request_t                      requests          [$];
  request_t                      current;
  bit                            presenting = 1'b0;
  bit                            waiting = 1'b0;
  logic     [`DFC_UPD_RSP_W-1:0] rsp_expect;
  bit                            rsp_meter;
  int                            rsp_deadline;
  expect_t                       expected          [int];

  // Frames longer than the window: ends given and not yet matched, and the
  // update held for each port, in the order the unit matches them
  typedef struct {
    int          cycle;
    logic [13:0] len;
  } end_t;

  typedef struct {
    bit          valid;
    bit          ended;
    int          header_cycle;
    int          end_cycle;
    logic [13:0] true_len;
    logic [1:0]  color;
    header_t     h;
  } held_t;

  end_t          ends_model              [2] [$];
  held_t         held_model              [2];
  end_t          owed                    [2] [$];
  int            late_cycle              [2];
  logic   [13:0] late_len                [2];
  int            long_direct = 0;
  int            long_held = 0;
  int            charges_more = 0;
  int            charges_less = 0;
  int            floors = 0;
  int            caps = 0;
  int            held_discarded = 0;

  phase_t        phase;
  int            cycle = 0;
  int            slot_pos = 0;
  int            first_pos = 0;
  int            errors = 0;
  int            headers = 0;
  int            colors_checked = 0;
  int            color_count             [4];
  int            drops = 0;
  int            reads_done = 0;
  int            meter_reads = 0;
  int            unconfigured_reads = 0;
  int            disabled_reads = 0;
  int            junk_headers = 0;
  int            since_reset = 0;
  int            clears_done = 0;
  int            configs_done = 0;
  int            foreign_seen = 0;
  int            resets = 0;
  int            first_cycle_updates = 0;
  int            phase_headers = 0;
  int            slow_packets = 0;
  int            slow_green = 0;
  int            step_packets = 0;
  int            step_green = 0;
  int            sat_packets = 0;
  int            skew_kept = 0;
  int            aware_checked = 0;
  bit            after_reset = 1'b0;
  logic   [63:0] now_ns;
  logic   [63:0] slow_ts;
  logic   [63:0] step_ts;
  logic   [63:0] sat_ts;
  bit            step_done = 1'b0;
  bit            dscp_change = 1'b0;

  function automatic logic [31:0] rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Fixed-point rate from bytes per ns times 1000
  function automatic logic [31:0] rate_milli(longint unsigned milli);
    return 32'((milli * (64'd1 << FRAC_W) + 500) / 1000);
  endfunction

  // Engine requests
  function automatic void push_config(int m, logic [31:0] cir, logic [31:0] pir, logic [31:0] cbs,
                                      logic [31:0] pbs, bit aware, bit drop_red, bit enable);
    request_t r;
    r.target = `DFC_TGT_CNTMTR;
    r.op = UOP_MTR_WRITE;
    r.addr = 16'(m);
    r.data = '0;
    r.data[31:0] = cir;
    r.data[63:32] = pir;
    r.data[95:64] = cbs;
    r.data[127:96] = pbs;
    r.data[128] = aware;
    r.data[129] = drop_red;
    r.data[130] = enable;
    r.data[255:131] = {$urandom, $urandom, $urandom, $urandom};
    requests.push_back(r);
  endfunction

  function automatic void push_read(int bank, int index, bit clear);
    request_t r;
    r.target = `DFC_TGT_CNTMTR;
    r.op = UOP_CNT_READ;
    r.addr = {2'($urandom), 2'(bank), 12'(index)};
    r.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r.data[0] = clear;
    requests.push_back(r);
  endfunction

  function automatic void push_meter_read(int m);
    request_t r;
    r.target = `DFC_TGT_CNTMTR;
    r.op = UOP_MTR_READ;
    r.addr = {6'($urandom), 10'(m)};
    r.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    requests.push_back(r);
  endfunction

  function automatic void push_random_config(int m);
    logic [31:0] cir = rate_milli(rand_range(2000, 16000));
    logic [31:0] pir = cir + rate_milli(rand_range(0, 16000));
    logic [31:0] cbs = rand_range(1500, 20000);
    logic [31:0] pbs = cbs + rand_range(0, 20000);
    push_config(m, cir, pir, cbs, pbs, $urandom % 2, $urandom % 2, ($urandom % 8) != 0);
  endfunction

  // New rates and sizes for the meter of the full-rate phase, written
  // between two of its headers
  function automatic void push_same_config();
    logic [31:0] cir = rate_milli(rand_range(20_000, 150_000));
    logic [31:0] pir = cir + rate_milli(rand_range(0, 150_000));
    logic [31:0] cbs = rand_range(1500, 20000);
    logic [31:0] pbs = cbs + rand_range(0, 20000);
    push_config(M_SAME, cir, pir, cbs, pbs, $urandom % 2, 1, ($urandom % 6) != 0);
  endfunction

  function automatic void push_touched_read();
    int key;
    if (touched_list.size() == 0) return;
    key = touched_list[$urandom%touched_list.size()];
    push_read(key / COUNTERS, key % COUNTERS, $urandom % 2);
  endfunction

  // Reference behaviour
  function automatic void model_reset();
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < COUNTERS; i++) begin
        model_packets[b][i] = 0;
        model_bytes[b][i]   = 0;
      end
    end
    for (int m = 0; m < METERS; m++) begin
      model_meter[m].configured = 1'b0;
      model_meter[m].enabled = 1'b0;
    end
  endfunction

  function automatic void model_config(request_t r, logic [63:0] at_ns);
    int m = r.addr[9:0];
    model_meter[m].configured = 1'b1;
    model_meter[m].enabled = r.data[130];
    model_meter[m].aware = r.data[128];
    model_meter[m].drop_red = r.data[129];
    model_meter[m].cir = r.data[31:0];
    model_meter[m].pir = r.data[63:32];
    model_meter[m].cbs = r.data[95:64];
    model_meter[m].pbs = r.data[127:96];
    model_meter[m].tc = 128'(r.data[95:64]) << FRAC_W;
    model_meter[m].tp = 128'(r.data[127:96]) << FRAC_W;
    model_meter[m].last = at_ns;
  endfunction

  // Whole meter as the headers and charges ahead of the read left it, or
  // zeros for a meter that is not enabled
  function automatic logic [`DFC_UPD_RSP_W-1:0] model_meter_read(request_t r);
    meter_t s = model_meter[r.addr[9:0]];
    logic [`DFC_UPD_RSP_W-1:0] value = '0;
    if (!s.configured) begin
      unconfigured_reads++;
      return value;
    end
    if (!s.enabled) begin
      disabled_reads++;
      return value;
    end
    value[`DFC_MTR_RSP_CIR+:32] = s.cir;
    value[`DFC_MTR_RSP_PIR+:32] = s.pir;
    value[`DFC_MTR_RSP_CBS+:32] = s.cbs;
    value[`DFC_MTR_RSP_PBS+:32] = s.pbs;
    value[`DFC_MTR_RSP_AWARE] = s.aware;
    value[`DFC_MTR_RSP_DROP] = s.drop_red;
    value[`DFC_MTR_RSP_ENABLE] = s.enabled;
    value[`DFC_MTR_RSP_TC+:TOK_W] = TOK_W'(s.tc);
    value[`DFC_MTR_RSP_TP+:TOK_W] = TOK_W'(s.tp);
    value[`DFC_MTR_RSP_TIME+:64] = s.last;
    return value;
  endfunction

  function automatic logic [127:0] model_read(request_t r);
    int bank = r.addr[13:12];
    int index = r.addr[11:0];
    logic [127:0] value = {model_bytes[bank][index], model_packets[bank][index]};
    if (r.data[0]) begin
      model_packets[bank][index] = 0;
      model_bytes[bank][index]   = 0;
    end
    return value;
  endfunction

  function automatic void model_count(header_t h);
    for (int b = 0; b < BANKS; b++) begin
      if (h.cnt_v[b]) begin
        model_packets[b][h.cnt[b]] += 1;
        model_bytes[b][h.cnt[b]] += h.len;
        if (!touched[b][h.cnt[b]]) begin
          touched[b][h.cnt[b]] = 1'b1;
          touched_list.push_back(b * COUNTERS + h.cnt[b]);
        end
      end
    end
  endfunction

  function automatic logic [1:0] model_color(header_t h, logic [1:0] pre, output bit drop);
    meter_t         s = model_meter[h.mtr];
    logic   [127:0] elapsed;
    logic   [127:0] charge = 128'(h.len) << FRAC_W;
    logic   [127:0] cap_c = 128'(s.cbs) << FRAC_W;
    logic   [127:0] cap_p = 128'(s.pbs) << FRAC_W;
    logic   [  1:0] color;
    drop = 1'b0;
    if (!h.mtr_v || !s.enabled) return `DFC_COLOR_NONE;

    // Refill up to each bucket's own size
    if (h.ts >= s.last) begin
      elapsed = 128'(h.ts - s.last);
      if (elapsed > ELAPSED_MAX) elapsed = ELAPSED_MAX;
      s.tc = s.tc + 128'(s.cir) * elapsed;
      s.tp = s.tp + 128'(s.pir) * elapsed;
      if (s.tc > cap_c) s.tc = cap_c;
      if (s.tp > cap_p) s.tp = cap_p;
      s.last = h.ts;
    end else if (s.last - h.ts > SKEW_NS) begin
      s.last = h.ts;
    end else begin
      skew_kept++;
    end

    // Color blind, or aware of the DSCP pre-color (3 counts as green)
    if (s.aware && pre == 2'd2) begin
      color = `DFC_COLOR_RED;
    end else if (s.tp < charge) begin
      color = `DFC_COLOR_RED;
    end else if ((s.aware && pre == 2'd1) || s.tc < charge) begin
      color = `DFC_COLOR_YELLOW;
      s.tp -= charge;
    end else begin
      color = `DFC_COLOR_GREEN;
      s.tc -= charge;
      s.tp -= charge;
    end
    if (s.aware) aware_checked++;
    drop = (color == `DFC_COLOR_RED) && s.drop_red;
    model_meter[h.mtr] = s;
    return color;
  endfunction

  // Charge a frame's length difference to the buckets its packet took from
  function automatic void model_charge(int m, logic [1:0] color, int difference);
    meter_t         s = model_meter[m];
    logic   [127:0] amount = 128'(difference < 0 ? -difference : difference) << FRAC_W;
    logic   [127:0] cap_c = 128'(s.cbs) << FRAC_W;
    logic   [127:0] cap_p = 128'(s.pbs) << FRAC_W;
    if (!s.enabled) return;
    if (difference >= 0) begin
      charges_more++;
      if (color == `DFC_COLOR_GREEN) begin
        if (s.tc < amount) floors++;
        s.tc = (s.tc < amount) ? 128'd0 : s.tc - amount;
      end
      if (s.tp < amount) floors++;
      s.tp = (s.tp < amount) ? 128'd0 : s.tp - amount;
    end else begin
      charges_less++;
      if (color == `DFC_COLOR_GREEN) begin
        if (s.tc + amount > cap_c) caps++;
        s.tc = (s.tc + amount > cap_c) ? cap_c : s.tc + amount;
      end
      if (s.tp + amount > cap_p) caps++;
      s.tp = (s.tp + amount > cap_p) ? cap_p : s.tp + amount;
    end
    model_meter[m] = s;
  endfunction

  // A frame end given to the unit in this cycle
  function automatic void model_end(int port, logic [13:0] len);
    if (held_model[port].valid && !held_model[port].ended) begin
      held_model[port].ended = 1'b1;
      held_model[port].end_cycle = cycle;
      held_model[port].true_len = len;
    end else begin
      ends_model[port].push_back('{cycle: cycle, len: len});
    end
  endfunction

  // Make a held update in a cycle free of headers and update slots, port 0
  // first, once its end and its color are known
  function automatic void model_release();
    for (int port = 0; port < 2; port++) begin
      held_t held = held_model[port];
      if (held.valid && held.ended && cycle >= held.end_cycle + 2 &&
          cycle >= held.header_cycle + COLOR_LAT + 1) begin
        header_t h = held.h;
        h.len = held.true_len;
        if (!h.frame_err) model_count(h);
        if (h.mtr_v && (held.color == `DFC_COLOR_GREEN || held.color == `DFC_COLOR_YELLOW)) begin
          model_charge(h.mtr, held.color, int'(held.true_len) - int'(held.h.len));
        end
        held_model[port].valid = 1'b0;
        return;
      end
    end
  endfunction

  function automatic void long_reset();
    for (int port = 0; port < 2; port++) begin
      if (held_model[port].valid) held_discarded++;
      held_model[port].valid = 1'b0;
      ends_model[port].delete();
      owed[port].delete();
      late_cycle[port] = -1;
    end
  endfunction

  // Lengths of long frames: estimates from a short or a 128-byte guess, and
  // true lengths both above and below them
  function automatic logic [13:0] long_estimate();
    case ($urandom % 6)
      0: return 14'd128;
      1, 2: return 14'(rand_range(9000, 12000));
      default: return 14'(rand_range(46, 1518));
    endcase
  endfunction

  function automatic logic [13:0] long_true();
    case ($urandom % 6)
      0: return 14'd16383;
      1, 2: return 14'(rand_range(129, 400));
      default: return 14'(rand_range(129, 9600));
    endcase
  endfunction

  // Give frame ends: a held frame's end when due, or ends ahead of headers
  task automatic drive_ends();
    bit long_phase = (phase == PH_LONG) || (phase == PH_LONG_SAME);
    for (int port = 0; port < 2; port++) begin
      bit give = 1'b0;
      logic [13:0] len = long_true();
      if (late_cycle[port] == cycle) begin
        give = 1'b1;
        len = late_len[port];
        late_cycle[port] = -1;
      end else if (long_phase && late_cycle[port] < 0 && !held_model[port].valid &&
                   ends_model[port].size() == 0 && owed[port].size() == 0 &&
                   ($urandom % 100) < 4) begin
        // The first header may come one cycle after its end, and is held then
        give = 1'b1;
        owed[port].push_back('{cycle: cycle + int'(rand_range(1, 12)), len: len});
      end else if (long_phase && owed[port].size() > 0 && owed[port].size() < 3 &&
                   ($urandom % 100) < 5) begin
        give = 1'b1;
        owed[port].push_back('{cycle: cycle + int'(rand_range(2, 12)), len: len});
      end
      end_valid[port] = give;
      end_len[port]   = give ? len : 14'($urandom);
      if (give) model_end(port, len);
    end
  endtask

  // Turn a drawn header into the header of a long frame
  function automatic header_t make_long(header_t h);
    int port = h.port;
    bit long_phase = (phase == PH_LONG) || (phase == PH_LONG_SAME);
    if (!h.valid) return h;
    if (owed[port].size() > 0) begin
      if (cycle >= owed[port][0].cycle) begin
        end_t next = owed[port].pop_front();
        h.ended = 1'b0;
        h.true_len = next.len;
        h.len = long_estimate();
      end
      return h;
    end
    if (long_phase && late_cycle[port] < 0 && !held_model[port].valid &&
        ends_model[port].size() == 0 && ($urandom % 100) < 20) begin
      h.ended = 1'b0;
      h.true_len = long_true();
      h.len = long_estimate();
      late_cycle[port] = cycle + int'(rand_range(0, 40));
      late_len[port] = h.true_len;
    end
    return h;
  endfunction

  // Header drawing
  function automatic logic [63:0] port_ts(int port);
    logic [63:0] ts = now_ns - 64'd100;
    if (port != 0) ts = ts - 64'(rand_range(0, 12));
    return ts;
  endfunction

  function automatic header_t plain_header();
    header_t h;
    h.valid = 1'b1;
    h.port = 1'(cycle % 2);
    h.ended = 1'b1;
    h.frame_err = 1'b0;
    h.len = 14'(rand_range(60, 1518));
    h.true_len = h.len;
    h.ts = port_ts(cycle % 2);
    h.mtr_v = 1'b0;
    h.mtr = 10'($urandom);
    h.cnt_v = 4'b0;
    for (int b = 0; b < BANKS; b++) h.cnt[b] = 12'($urandom);
    h.dscp = 6'($urandom);
    return h;
  endfunction

  function automatic header_t random_header();
    header_t h = plain_header();
    int      pick = $urandom % 100;
    if (pick < 4) h.valid = 1'b0;
    h.frame_err = ($urandom % 100) < 3;
    h.mtr_v = ($urandom % 100) < 85;
    h.mtr = (($urandom % 20) == 0) ? 10'(rand_range(64, METERS - 1)) :
        10'($urandom % RANDOM_METERS);
    for (int b = 0; b < BANKS; b++) begin
      h.cnt_v[b] = ($urandom % 100) < 70;
      h.cnt[b]   = (($urandom % 50) == 0) ? 12'($urandom) : 12'(200 + $urandom % 8);
    end
    return h;
  endfunction

  function automatic header_t draw_header();
    header_t h = plain_header();
    case (phase)
      PH_SETUP:  h = random_header();
      PH_SAME: begin
        h.frame_err = ($urandom % 100) < 5;
        h.mtr_v = 1'b1;
        h.mtr = M_SAME;
        h.cnt_v = 4'hf;
        for (int b = 0; b < BANKS; b++) h.cnt[b] = 12'd5;
      end
      PH_ABA: begin
        bit second = (phase_headers % 4000) >= 2000;
        bit is_a = second ? (phase_headers % 2 == 0) : (phase_headers % 3 != 1);
        h.mtr_v = 1'b1;
        h.mtr   = is_a ? M_A : M_B;
        h.cnt_v = 4'hf;
        for (int b = 0; b < BANKS; b++) h.cnt[b] = is_a ? 12'd100 : 12'd101;
      end
      PH_RANDOM: h = random_header();
      PH_AWARE: begin
        h = random_header();
        h.mtr = 10'(M_AWARE + $urandom % 4);
      end
      PH_SLOW: begin
        h = random_header();
        if (phase_headers % 4 == 0) begin
          h.valid = 1'b1;
          h.frame_err = 1'b0;
          h.mtr_v = 1'b1;
          h.mtr = M_SLOW;
          h.len = 14'd1000;
          h.ts = slow_ts;
          slow_ts += 64'd1_000_000;
        end else if (h.mtr == M_SLOW) begin
          h.mtr_v = 1'b0;
        end
      end
      PH_STEP: begin
        h = random_header();
        if (phase_headers % 4 == 0) begin
          h.valid = 1'b1;
          h.frame_err = 1'b0;
          h.mtr_v = 1'b1;
          h.mtr = M_STEP;
          h.len = 14'd1500;
          h.ts = step_ts;
          if (!step_done && step_ts >= 64'd5_000_000_000) begin
            step_done = 1'b1;
            step_ts   = 64'd4_000_000_000;
          end else if (step_done) begin
            step_ts += 64'd10_000;
          end else begin
            step_ts += 64'd20;
          end
        end else if (h.mtr == M_STEP) begin
          h.mtr_v = 1'b0;
        end
      end
      PH_SKEW: begin
        h.mtr_v = 1'b1;
        h.mtr = M_SKEW;
        h.cnt_v = 4'b0001;
        h.cnt[0] = 12'd300;
      end
      PH_SAT: begin
        h = random_header();
        if (phase_headers % 2 == 0) begin
          h.valid = 1'b1;
          h.frame_err = 1'b0;
          h.mtr_v = 1'b1;
          h.mtr = M_SAT;
          h.len = 14'd16383;
          h.ts = sat_ts;
          sat_ts += (sat_packets == 20) ? (64'd1 << 41) : 64'd1;
          sat_packets++;
        end else if (h.mtr == M_SAT) begin
          h.mtr_v = 1'b0;
        end
      end
      PH_LONG: begin
        h = random_header();
        if (($urandom % 100) < 12) h.valid = 1'b0;
        case ($urandom % 10)
          0, 1, 2, 3: h.mtr = M_THIN;
          4, 5, 6: h.mtr = M_FAST;
          default: ;
        endcase
      end
      PH_LONG_SAME: begin
        h.frame_err = ($urandom % 100) < 5;
        h.valid = ($urandom % 100) >= 12;
        h.mtr_v = 1'b1;
        h.mtr = M_SAME;
        h.cnt_v = 4'hf;
        for (int b = 0; b < BANKS; b++) h.cnt[b] = 12'd5;
      end
      default:   h.valid = 1'b0;
    endcase
    return make_long(h);
  endfunction

  // Pack a header into the unit's inputs, every other bit random
  task automatic drive_header(header_t h);
    meta_t meta;
    ls_t   ls;
    hv_t   hv;
    for (int w = 0; w < `DFC_META_W; w += 32) meta[w+:32] = $urandom;
    for (int w = 0; w < `DFC_LS_W; w += 32) ls[w+:32] = $urandom;
    for (int w = 0; w < `DFC_HV_W; w += 32) hv[w+:32] = $urandom;
    meta[`DFC_META_PORT] = h.port;
    meta[`DFC_META_ENDED] = h.ended;
    meta[`DFC_META_TS+:64] = h.ts;
    meta[`DFC_META_FRAME_ERR] = h.frame_err;
    meta[`DFC_META_LEN+:`DFC_LEN_W] = h.len;
    ls[`DFC_LS_MTR_V] = h.mtr_v;
    ls[`DFC_LS_MTR+:`DFC_ACT_MTR_W] = h.mtr;
    for (int b = 0; b < BANKS; b++) begin
      ls[`DFC_LS_CNT_V+b] = h.cnt_v[b];
      ls[`DFC_LS_CNT+`DFC_LS_CNT_IDX_W*b+:`DFC_LS_CNT_IDX_W] = h.cnt[b];
    end
    hv[8*(`DFC_HV_OUTER+`DFC_L_TOS)+:8] = {h.dscp, 2'($urandom)};
    in_valid = h.valid;
    in_meta  = meta;
    in_ls    = ls;
    in_hv    = hv;
  endtask

  // Compare what the unit shows in this cycle. A cycle that no header
  // reaches shows no color and no response, except in the reset, because the
  // unit copy clears the outputs a cycle after the port reset.
  task automatic check_outputs();
    if (expected.exists(cycle)) begin
      expect_t e = expected[cycle];
      colors_checked++;
      if (out_color !== e.color || out_meter_drop !== e.drop) begin
        errors++;
        $error("cycle %0d: meter %0d color %0d drop %0b, expected color %0d drop %0b", cycle,
               e.meter, out_color, out_meter_drop, e.color, e.drop);
      end
      expected.delete(cycle);
    end else if (rst !== 1'b1 && (out_color !== `DFC_COLOR_NONE || out_meter_drop !== 1'b0)) begin
      errors++;
      $error("cycle %0d: color %0d drop %0b without a header", cycle, out_color, out_meter_drop);
    end

    if (upd_rsp_valid && rst !== 1'b1) begin
      if (!waiting) begin
        errors++;
        $error("cycle %0d: response with no read pending", cycle);
      end else if (upd_rsp_data !== rsp_expect && rsp_meter) begin
        errors++;
        $error({"cycle %0d: meter read gave config %h time %0d tokens %h/%h, ",
                "expected config %h time %0d tokens %h/%h"}, cycle,
                 upd_rsp_data[`DFC_MTR_RSP_ENABLE:0], upd_rsp_data[`DFC_MTR_RSP_TIME+:64],
                 upd_rsp_data[`DFC_MTR_RSP_TC+:TOK_W], upd_rsp_data[`DFC_MTR_RSP_TP+:TOK_W],
                 rsp_expect[`DFC_MTR_RSP_ENABLE:0], rsp_expect[`DFC_MTR_RSP_TIME+:64],
                 rsp_expect[`DFC_MTR_RSP_TC+:TOK_W], rsp_expect[`DFC_MTR_RSP_TP+:TOK_W]);
      end else if (upd_rsp_data !== rsp_expect) begin
        errors++;
        $error("cycle %0d: counter read gave packets %0d bytes %0d, expected %0d and %0d", cycle,
               upd_rsp_data[63:0], upd_rsp_data[127:64], rsp_expect[63:0], rsp_expect[127:64]);
      end
      waiting = 1'b0;
    end else if (waiting && cycle > rsp_deadline) begin
      errors++;
      $error("cycle %0d: no response to a read", cycle);
      waiting = 1'b0;
    end
  endtask

  // Drive what a unit ahead may still hold while the reset copies clear this
  // one. None of it may reach a counter, a meter or an output.
  task automatic drive_junk();
    header_t h = random_header();
    h.ended = ($urandom % 2) != 0;
    h.len   = 14'($urandom);
    drive_header(h);
    in_upd = 1'b0;
    upd_valid = 1'b0;
    if (h.valid) junk_headers++;
    for (int port = 0; port < 2; port++) begin
      end_valid[port] = ($urandom % 4) == 0;
      end_len[port]   = 14'($urandom);
    end
  endtask

  // One cycle: check, drive, then apply the transfers to the model
  task automatic tick(bit reset_now);
    header_t       h;
    bit            marker;
    logic    [1:0] pre;
    bit            drop;
    expect_t       e;

    @(negedge clk);
    cycle++;
    now_ns += 64'd3;
    check_outputs();

    rst = reset_now;
    time_ns = now_ns;
    if (reset_now) begin
      model_reset();
      long_reset();
      expected.delete();
      requests.delete();
      presenting = 1'b0;
      waiting = 1'b0;
      slot_pos = first_pos;
      since_reset = 0;
      drive_junk();
      return;
    end

    // Leave the cycles of the unit copy to junk and those of the group copies
    // empty, as the pipeline ahead does
    if (since_reset <= GROUP_DEPTH + 1) since_reset++;
    if (since_reset <= RESET_DEPTH) begin
      drive_junk();
      return;
    end
    if (since_reset <= GROUP_DEPTH) begin
      in_valid  = 1'b0;
      in_upd    = 1'b0;
      upd_valid = 1'b0;
      end_valid = 2'b00;
      return;
    end
    after_reset = since_reset == GROUP_DEPTH + 1;

    marker = (slot_pos % SLOT_PERIOD) == SLOT_PERIOD - 1;
    slot_pos++;
    in_upd = marker;
    if (marker) begin
      h = plain_header();
      h.valid = 1'b0;
    end else begin
      h = draw_header();
    end
    if (dscp_change) begin
      for (int d = 0; d < 64; d++) dscp_color[2*d+:2] = 2'($urandom);
      dscp_change = 1'b0;
    end
    drive_header(h);
    drive_ends();

    // Engine: one request at a time, held until taken
    if (!presenting && !waiting && requests.size() > 0) begin
      current = requests.pop_front();
      presenting = 1'b1;
    end
    upd_valid = presenting;
    if (presenting) begin
      upd_target = current.target;
      upd_op = current.op;
      upd_addr = current.addr;
      upd_data = '0;
      upd_data[255:0] = current.data;
    end else begin
      for (int w = 0; w < 256; w += 32) upd_data[w+:32] = $urandom;
      upd_target = `DFC_TGT_W'($urandom);
      upd_op = `DFC_UPD_OP_W'($urandom);
      upd_addr = `DFC_UPD_ADDR_W'($urandom);
    end
    upd_stage = 2'($urandom);
    upd_vis_we = 2'($urandom);
    upd_vis_val = 2'($urandom);
    upd_mask = {$urandom, $urandom};

    #1;
    if (upd_ready !== (presenting && marker && current.target == `DFC_TGT_CNTMTR)) begin
      errors++;
      $error("cycle %0d: upd_ready %0b with marker %0b", cycle, upd_ready, marker);
    end

    // Transfers in this cycle, in slot order
    if (presenting && marker) begin
      if (after_reset) first_cycle_updates++;
      if (current.target != `DFC_TGT_CNTMTR) begin
        foreign_seen++;
      end else if (current.op == UOP_MTR_WRITE) begin
        model_config(current, now_ns);
        configs_done++;
      end else if (current.op == UOP_CNT_READ) begin
        rsp_expect = {{(`DFC_UPD_RSP_W - 128) {1'b0}}, model_read(current)};
        rsp_meter = 1'b0;
        rsp_deadline = cycle + RSP_TIMEOUT;
        waiting = 1'b1;
        reads_done++;
        if (current.data[0]) clears_done++;
      end else if (current.op == UOP_MTR_READ) begin
        rsp_expect = model_meter_read(current);
        rsp_meter = 1'b1;
        rsp_deadline = cycle + RSP_TIMEOUT;
        waiting = 1'b1;
        meter_reads++;
      end
      presenting = 1'b0;
    end

    if (h.valid) begin
      bit hold = 1'b0;
      headers++;
      phase_headers++;
      pre = dscp_color[2*h.dscp+:2];

      // Take the true length from an end given two or more cycles ago, or
      // hold the counter update and color with the estimate
      if (!h.ended) begin
        int port = h.port;
        if (ends_model[port].size() > 0 && ends_model[port][0].cycle <= cycle - 2) begin
          end_t first = ends_model[port].pop_front();
          h.len = first.len;
          long_direct++;
        end else begin
          if (held_model[port].valid) begin
            errors++;
            $error("cycle %0d: test drove a second held header on port %0d", cycle, port);
          end
          hold = 1'b1;
          held_model[port] = '{
              valid: 1'b1,
              ended: 1'b0,
              header_cycle: cycle,
              end_cycle: 0,
              true_len: 14'd0,
              color: `DFC_COLOR_NONE,
              h: h
          };
          if (ends_model[port].size() > 0) begin
            end_t first = ends_model[port].pop_front();
            held_model[port].ended = 1'b1;
            held_model[port].end_cycle = first.cycle;
            held_model[port].true_len = first.len;
          end
          long_held++;
        end
      end

      if (!h.frame_err && !hold) model_count(h);
      e.color = h.frame_err ? `DFC_COLOR_NONE : model_color(h, pre, drop);
      e.drop  = h.frame_err ? 1'b0 : drop;
      if (hold) held_model[h.port].color = e.color;
      e.meter = h.mtr_v ? int'(h.mtr) : -1;
      expected[cycle+COLOR_LAT] = e;
      color_count[e.color]++;
      if (e.drop) drops++;
      if (h.mtr_v && h.mtr == M_SLOW && phase == PH_SLOW && !h.frame_err) begin
        slow_packets++;
        if (e.color == `DFC_COLOR_GREEN) slow_green++;
      end
      if (h.mtr_v && h.mtr == M_STEP && phase == PH_STEP && h.ts < 64'd4_500_000_000) begin
        step_packets++;
        if (e.color == `DFC_COLOR_GREEN) step_green++;
      end
    end else if (!marker) begin
      model_release();
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick(1'b0);
  endtask

  task automatic drain_requests();
    while (requests.size() > 0 || presenting || waiting) tick(1'b0);
  endtask

  task automatic start_phase(phase_t p, string name);
    phase = p;
    phase_headers = 0;
    $display("[%0d] phase %s: %0d headers, %0d colors checked, %0d reads, %0d errors so far",
             cycle, name, headers, colors_checked, reads_done, errors);
  endtask

  task automatic reset_for(int cycles);
    resets++;
    repeat (cycles) tick(1'b1);
  endtask

  // Configure the fixed meters and the random set
  task automatic configure_all();
    for (int m = 0; m < RANDOM_METERS; m++) push_random_config(m);
    push_config(M_SAME, rate_milli(100_000), rate_milli(250_000), 5000, 20000, 0, 1, 1);
    push_config(M_A, rate_milli(40_000), rate_milli(120_000), 3000, 9000, 0, 0, 1);
    push_config(M_B, rate_milli(90_000), rate_milli(200_000), 6000, 12000, 1, 1, 1);
    for (int m = M_AWARE; m < M_AWARE + 4; m++) begin
      push_config(m, rate_milli(rand_range(2000, 8000)), rate_milli(rand_range(8000, 20000)),
                  rand_range(2000, 8000), rand_range(8000, 20000), 1, $urandom % 2, 1);
    end
    push_config(M_SLOW, rate_milli(1), rate_milli(1000), 10_000, 100_000, 0, 0, 1);
    push_config(M_STEP, rate_milli(1000), rate_milli(2000), 3000, 6000, 0, 1, 1);
    push_config(M_SKEW, rate_milli(150_000), rate_milli(300_000), 4000, 8000, 0, 0, 1);
    push_config(M_SAT, 32'd1, 32'd2, 200_000, 400_000, 0, 0, 1);
    push_config(M_THIN, rate_milli(2_000), rate_milli(6_000), 3000, 12000, 0, 0, 1);
    push_config(M_FAST, rate_milli(60_000), rate_milli(120_000), 12000, 16000, 0, 1, 1);
  endtask

  // Random DSCP color table, taken at the next drive
  task automatic new_dscp_table();
    dscp_change = 1'b1;
  endtask

  initial begin
    rst = 1'b1;
    model_reset();
    dscp_color = '0;
    new_dscp_table();
    now_ns = 64'd1_000_000_000;
    in_valid = 1'b0;
    in_upd = 1'b0;
    upd_valid = 1'b0;
    end_valid = 2'b00;
    end_len[0] = '0;
    end_len[1] = '0;
    long_reset();
    held_discarded = 0;
    in_meta = '0;
    in_ls = '0;
    in_hv = '0;
    upd_data = '0;
    phase = PH_SETUP;

    // Reset, then configure with an update in the first cycle after reset
    $display("[%0d] reset from random state", cycle);
    first_pos = SLOT_PERIOD - 1;
    reset_for(5);
    configure_all();
    start_phase(PH_SETUP, "setup with unconfigured meters");
    drain_requests();
    run(200);

    // Every header on one counter and one meter, with reads at the slots and
    // new configurations between two headers of that meter
    start_phase(PH_SAME, "one counter and one meter at full rate");
    for (int i = 0; i < 150; i++) begin
      push_read($urandom % BANKS, 5, $urandom % 2);
      if (i % 8 == 7) push_same_config();
      else push_meter_read(M_SAME);
      run(SLOT_PERIOD * 2);
    end

    start_phase(PH_ABA, "A B A and A B patterns");
    repeat (250) begin
      push_read($urandom % BANKS, 100 + $urandom % 2, $urandom % 2);
      push_meter_read(($urandom % 2) != 0 ? M_A : M_B);
      run(SLOT_PERIOD * 2);
    end

    // Random mixes with reads, reconfigurations and foreign requests
    start_phase(PH_RANDOM, "random mix");
    for (int i = 0; i < 600; i++) begin
      case ($urandom % 8)
        0: push_random_config($urandom % RANDOM_METERS);
        1: begin
          request_t r;
          r.target = (($urandom % 2) != 0) ? `DFC_TGT_RSS : `DFC_TGT_RESOLVE;
          r.op = UOP_CNT_READ;
          r.addr = 16'($urandom);
          r.data = '0;
          requests.push_back(r);
        end
        2: begin
          request_t r;
          r.target = `DFC_TGT_CNTMTR;
          r.op = UOP_UNUSED;
          r.addr = 16'($urandom % RANDOM_METERS);
          r.data = {8{$urandom}};
          requests.push_back(r);
        end
        3:
        push_meter_read((($urandom % 8) == 0) ? rand_range(64, METERS - 1
                        ) : $urandom % RANDOM_METERS);
        default: push_touched_read();
      endcase
      run(SLOT_PERIOD);
    end

    start_phase(PH_AWARE, "color-aware meters");
    for (int i = 0; i < 8; i++) begin
      new_dscp_table();
      repeat (16) begin
        push_touched_read();
        run(SLOT_PERIOD);
      end
    end

    start_phase(PH_SLOW, "slow committed bucket");
    slow_ts = now_ns;
    run(4 * 800);

    start_phase(PH_STEP, "backward clock step");
    step_ts = 64'd5_000_000_000 - 64'd2_000;
    run(4 * 500);

    start_phase(PH_SKEW, "port skew on one meter");
    repeat (60) begin
      push_meter_read(M_SKEW);
      run(50);
    end

    start_phase(PH_SAT, "elapsed time saturation");
    sat_ts = now_ns;
    sat_packets = 0;
    run(2 * 40);

    // Frames longer than the window, with ends before and after their headers
    start_phase(PH_LONG, "long frames with held updates and charges");
    for (int i = 0; i < 1000; i++) begin
      if (i % 4 == 3) push_meter_read(($urandom % 2) != 0 ? M_THIN : M_FAST);
      else push_touched_read();
      run(SLOT_PERIOD);
    end

    // Reset while an update is held, then read its counters
    begin
      int guard = 0;
      int port = $urandom % 2;
      header_t lost;
      while (!(held_model[port].valid && !held_model[port].ended &&
               held_model[port].h.cnt_v != 0 && !held_model[port].h.frame_err) &&
             guard < 20000) begin
        tick(1'b0);
        guard++;
      end
      lost = held_model[port].h;
      $display("[%0d] reset while port %0d holds an update for counters %b", cycle, port,
               lost.cnt_v);
      first_pos = SLOT_PERIOD - 1;
      reset_for(3);
      for (int b = 0; b < BANKS; b++) begin
        if (lost.cnt_v[b]) push_read(b, lost.cnt[b], 1'b0);
      end
      if (lost.mtr_v) push_meter_read(lost.mtr);
      configure_all();
      drain_requests();
    end

    start_phase(PH_LONG_SAME, "long frames on one counter and one meter");
    repeat (100) begin
      push_read($urandom % BANKS, 5, $urandom % 2);
      push_meter_read(M_SAME);
      run(SLOT_PERIOD * 2);
    end

    // Reset in mid-traffic, then a counter read in the first cycle after it
    start_phase(PH_RANDOM, "reset in mid-traffic");
    configure_all();
    run(700 + $urandom % 13);
    begin
      int key;
      key = touched_list[$urandom%touched_list.size()];
      first_pos = SLOT_PERIOD - 1;
      reset_for(3);
      push_read(key / COUNTERS, key % COUNTERS, 1'b0);
      tick(1'b0);
    end
    configure_all();
    drain_requests();
    run(1000);

    // Reset for one cycle, so that operations in flight meet the reset copies
    // alone, then read a meter that was configured before it
    first_pos = SLOT_PERIOD - 1;
    run(333 + $urandom % 7);
    reset_for(1);
    push_meter_read(M_SAME);
    drain_requests();
    run(200);

    // Reset again with a meter write as the first update
    first_pos = SLOT_PERIOD - 1;
    run(333 + $urandom % 7);
    reset_for(2);
    push_config(M_SAME, rate_milli(100_000), rate_milli(250_000), 5000, 20000, 0, 1, 1);
    configure_all();
    first_pos = 0;
    start_phase(PH_SAME, "traffic after the second reset");
    repeat (40) begin
      push_read($urandom % BANKS, 5, $urandom % 2);
      run(SLOT_PERIOD * 2);
    end

    // Read every touched counter with clear, then a sample again, and every
    // meter of the tests
    start_phase(PH_SWEEP, "final counter and meter sweep");
    for (int m = 60; m < 64; m++) begin
      push_config(m, rate_milli(5000), rate_milli(9000), 4000, 8000, 1, 1, 1'b0);
    end
    for (int m = 0; m < 64; m++) push_meter_read(m);
    foreach (touched_list[i]) push_read(touched_list[i] / COUNTERS, touched_list[i] % COUNTERS, 1);
    for (int i = 0; i < 32 && i < touched_list.size(); i++) begin
      push_read(touched_list[i] / COUNTERS, touched_list[i] % COUNTERS, $urandom % 2);
    end
    drain_requests();
    run(2 * COLOR_LAT);

    // Results
    $display("[%0d] %0d headers, %0d colors checked (none %0d, green %0d, yellow %0d, red %0d)",
             cycle, headers, colors_checked, color_count[0], color_count[1], color_count[2],
             color_count[3]);
    $display("[%0d] %0d drops, %0d reads, %0d clears, %0d configs, %0d foreign requests", cycle,
             drops, reads_done, clears_done, configs_done, foreign_seen);
    $display("[%0d] %0d meter reads, %0d of unconfigured and %0d of disabled meters", cycle,
             meter_reads, unconfigured_reads, disabled_reads);
    $display("[%0d] %0d headers driven while the reset copy was high", cycle, junk_headers);
    $display("[%0d] %0d resets, %0d first-cycle updates, %0d aware colors, %0d skew keeps", cycle,
             resets, first_cycle_updates, aware_checked, skew_kept);
    $display("[%0d] slow bucket %0d of %0d green, clock step %0d of %0d green", cycle, slow_green,
             slow_packets, step_green, step_packets);
    $display("[%0d] long frames: %0d with the true length, %0d held, %0d discarded by reset",
             cycle, long_direct, long_held, held_discarded);
    $display("[%0d] charges: %0d up to %0d floors, %0d back to %0d caps", cycle, charges_more,
             floors, charges_less, caps);

    // Check the outcomes stated for the slow bucket and the clock step
    if (slow_packets < 700 || slow_green != slow_packets) begin
      errors++;
      $error("slow committed bucket: %0d of %0d packets green", slow_green, slow_packets);
    end
    if (step_packets < 250 || step_green < step_packets - 1) begin
      errors++;
      $error("clock step: %0d of %0d packets green after the step", step_green, step_packets);
    end

    // Check that every case was reached
    if (color_count[1] < 100 || color_count[2] < 100 || color_count[3] < 100 ||
        color_count[0] < 100 || drops < 20 || reads_done < 500 || clears_done < 100 ||
        foreign_seen < 10 || first_cycle_updates < 3 || aware_checked < 500 ||
        skew_kept < 100 || expected.size() != 0 || long_direct < 100 || long_held < 100 ||
        charges_more < 30 || charges_less < 30 || floors < 10 || caps < 10 ||
        held_discarded < 1 || meter_reads < 500 || unconfigured_reads < 20 ||
        disabled_reads < 10 || junk_headers < 5) begin
      errors++;
      $error("coverage short or outputs left unchecked (%0d pending)", expected.size());
    end

    $display("%0d errors, %0d assertion failures in the checkers", errors, dfc_check_pkg::failures);
    if (errors == 0 && dfc_check_pkg::failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_cntmtr: %0d errors, %0d assertion failures", errors, dfc_check_pkg::failures);
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
