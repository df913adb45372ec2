// Compress unit testbench

`include "dfc_defs.vh"

module tb_compress;

  localparam int LAT = `DFC_CMP_LAT;
  localparam int RESET_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int TABLES = `DFC_LPM_TABLES;
  localparam int FIELDS = `DFC_RNG_FIELDS;
  // Sizes of a reduced unit
`ifdef TB_REDUCED
  localparam int ENTRIES = 8;
  localparam int RANGES = 4;
`else
  localparam int ENTRIES = `DFC_LPM_ENTRIES;
  localparam int RANGES = `DFC_RNG_ENTRIES;
`endif
  localparam int ENTRY_SLOTS = 1 << `DFC_UPD_LPM_ENTRY_W;
  localparam int RANGE_SLOTS = 1 << `DFC_UPD_RNG_ENTRY_W;
  localparam int MIN_MISSING = 50;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MIN_HITS = 20;

  typedef logic [`DFC_HV_W-1:0] hv_t;
  typedef logic [`DFC_META_W-1:0] meta_t;
  typedef logic [`DFC_CLS_W-1:0] cls_t;

  // Table geometry
  function automatic int field_width(int t);
    case (t)
      `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: return 16;
      `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: return 8;
      `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: return 6;
      `DFC_CLS_V4_SRC, `DFC_CLS_V4_DST, `DFC_CLS_TUN_ID: return 32;
      default: return 128;
    endcase
  endfunction

  function automatic int class_width(int t);
    case (t)
      `DFC_CLS_O_ETYPE, `DFC_CLS_I_ETYPE: return `DFC_CLSW_ETYPE;
      `DFC_CLS_O_PROTO, `DFC_CLS_I_PROTO: return `DFC_CLSW_PROTO;
      `DFC_CLS_O_DSCP, `DFC_CLS_I_DSCP: return `DFC_CLSW_DSCP;
      `DFC_CLS_TUN_ID, `DFC_CLS_TUN_DST: return `DFC_CLSW_TUN;
      default: return `DFC_CLSW_ADDR;
    endcase
  endfunction

  function automatic logic [127:0] width_mask(int width);
    return (width >= 128) ? '1 : ((128'd1 << width) - 128'd1);
  endfunction

  // DUT
  logic                        clk = 1'b0;
  logic                        rst;
  logic                        in_valid;
  logic                        in_upd;
  hv_t                         in_hv;
  meta_t                       in_meta;
  logic                        out_valid;
  logic                        out_upd;
  hv_t                         out_hv;
  cls_t                        out_cls;
  meta_t                       out_meta;
  logic                        upd_valid;
  logic  [     `DFC_TGT_W-1:0] upd_target;
  logic  [                1:0] upd_stage;
  logic  [  `DFC_UPD_OP_W-1:0] upd_op;
  logic  [`DFC_UPD_ADDR_W-1:0] upd_addr;
  logic  [                1:0] upd_vis_we;
  logic  [                1:0] upd_vis_val;
  logic  [`DFC_UPD_MASK_W-1:0] upd_mask;
  logic  [`DFC_UPD_DATA_W-1:0] upd_data;
  logic                        view_copy;
  logic                        view_copy_epoch;
  logic                        upd_ready;
  logic                        upd_rsp_valid;
  logic  [ `DFC_UPD_RSP_W-1:0] upd_rsp_data;
  logic  [     `DFC_TGT_W-1:0] vq_target;
  logic  [                1:0] vq_stage;
  logic  [                4:0] vq_addr;
  logic  [              127:0] vq_vis;

  dfc_compress #(
      .LPM_ENTRIES(ENTRIES),
      .RNG_ENTRIES(RANGES)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (in_valid),
      .in_upd         (in_upd),
      .in_hv          (in_hv),
      .in_meta        (in_meta),
      .out_valid      (out_valid),
      .out_upd        (out_upd),
      .out_hv         (out_hv),
      .out_cls        (out_cls),
      .out_meta       (out_meta),
      .upd_valid      (upd_valid),
      .upd_target     (upd_target),
      .upd_stage      (upd_stage),
      .upd_op         (upd_op),
      .upd_addr       (upd_addr),
      .upd_vis_we     (upd_vis_we),
      .upd_vis_val    (upd_vis_val),
      .upd_mask       (upd_mask),
      .upd_data       (upd_data),
      .view_copy      (view_copy),
      .view_copy_epoch(view_copy_epoch),
      .upd_ready      (upd_ready),
      .upd_rsp_valid  (upd_rsp_valid),
      .upd_rsp_data   (upd_rsp_data),
      .vq_target      (vq_target),
      .vq_stage       (vq_stage),
      .vq_addr        (vq_addr),
      .vq_vis         (vq_vis)
  );

  always #5 clk = ~clk;

  // Reference tables
  logic [127:0] lpm_value  [TABLES][ENTRIES];
  int           lpm_length [TABLES][ENTRIES];
  int           lpm_class  [TABLES][ENTRIES];
  logic [  1:0] lpm_vis    [TABLES][ENTRIES];
  bit           lpm_written[TABLES][ENTRIES];
  logic [ 15:0] rng_low    [FIELDS][ RANGES];
  logic [ 15:0] rng_high   [FIELDS][ RANGES];
  int           rng_class  [FIELDS][ RANGES];
  logic [  1:0] rng_vis    [FIELDS][ RANGES];
  bit           rng_written[FIELDS][ RANGES];

  // Expected outputs, one per cycle
  typedef struct {
    logic  valid;
    logic  upd;
    hv_t   hv;
    meta_t meta;
    cls_t  cls;
  } expect_t;

  expect_t expected[$];

  // Pending engine request
  typedef struct {
    bit                         valid;
    logic [`DFC_TGT_W-1:0]      target;
    logic [`DFC_UPD_OP_W-1:0]   op;
    logic [`DFC_UPD_ADDR_W-1:0] addr;
    logic [1:0]                 vis_we;
    logic [1:0]                 vis_val;
    logic [`DFC_UPD_DATA_W-1:0] data;
    int                         markers_seen;
  } request_t;

  request_t         request;

  int               cycle = 0;
  int               errors = 0;
  int               headers_checked = 0;
  int               requests_done = 0;
  int               view_copies = 0;
  int               queries_checked = 0;
  int               missing_updates = 0;
  int               lpm_hits               [TABLES];
  int               rng_hits               [FIELDS];
  int               lpm_misses             [TABLES];
  int               rng_misses             [FIELDS];
  int               last_vis_change = -100;
  bit               query_pending = 1'b0;
  bit               query_checkable;
  logic     [127:0] query_expect;

  // Header vector access in network byte order
  function automatic logic [127:0] get_bytes(hv_t hv, int offset, int count);
    logic [127:0] value = '0;
    for (int k = 0; k < count; k++) begin
      value = (value << 8) | 128'(hv[8*(offset+k)+:8]);
    end
    return value;
  endfunction

  function automatic hv_t put_bytes(hv_t hv, int offset, int count, logic [127:0] value);
    for (int k = 0; k < count; k++) begin
      hv[8*(offset+k)+:8] = value[8*(count-1-k)+:8];
    end
    return hv;
  endfunction

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Field of table t, and whether its condition holds
  function automatic logic [127:0] lpm_field(hv_t hv, int t, output bit present);
    logic [15:0] flags = 16'(get_bytes(hv, `DFC_HV_PFLAGS, 2));
    int          inner = flags[`DFC_PF_TUNNEL] ? `DFC_HV_INNER : `DFC_HV_OUTER;
    logic [ 7:0] l3info = hv[8*(inner+`DFC_L_L3INFO)+:8];
    present = 1'b1;
    case (t)
      `DFC_CLS_O_ETYPE: return get_bytes(hv, `DFC_HV_OUTER + `DFC_L_ETYPE, 2);
      `DFC_CLS_O_PROTO: return get_bytes(hv, `DFC_HV_OUTER + `DFC_L_PROTO, 1);
      `DFC_CLS_O_DSCP:  return get_bytes(hv, `DFC_HV_OUTER + `DFC_L_TOS, 1) >> 2;
      `DFC_CLS_I_ETYPE: return get_bytes(hv, `DFC_HV_INNER + `DFC_L_ETYPE, 2);
      `DFC_CLS_I_PROTO: return get_bytes(hv, `DFC_HV_INNER + `DFC_L_PROTO, 1);
      `DFC_CLS_I_DSCP:  return get_bytes(hv, `DFC_HV_INNER + `DFC_L_TOS, 1) >> 2;
      `DFC_CLS_V4_SRC: begin
        present = l3info[`DFC_L3I_IPV4];
        return get_bytes(hv, inner + `DFC_L_SRC + 12, 4);
      end
      `DFC_CLS_V4_DST: begin
        present = l3info[`DFC_L3I_IPV4];
        return get_bytes(hv, inner + `DFC_L_DST + 12, 4);
      end
      `DFC_CLS_V6_SRC: begin
        present = l3info[`DFC_L3I_IPV6];
        return get_bytes(hv, inner + `DFC_L_SRC, 16);
      end
      `DFC_CLS_V6_DST: begin
        present = l3info[`DFC_L3I_IPV6];
        return get_bytes(hv, inner + `DFC_L_DST, 16);
      end
      `DFC_CLS_TUN_ID: begin
        present = flags[`DFC_PF_TUNNEL];
        return get_bytes(hv, `DFC_HV_TUN_ID, 4);
      end
      default: begin
        present = flags[`DFC_PF_TUNNEL];
        return get_bytes(hv, `DFC_HV_OUTER + `DFC_L_DST, 16);
      end
    endcase
  endfunction

  function automatic logic [15:0] port_field(hv_t hv, int f);
    logic [15:0] flags = 16'(get_bytes(hv, `DFC_HV_PFLAGS, 2));
    int          inner = flags[`DFC_PF_TUNNEL] ? `DFC_HV_INNER : `DFC_HV_OUTER;
    return 16'(get_bytes(hv, inner + ((f == 0) ? `DFC_L_SPORT : `DFC_L_DPORT), 2));
  endfunction

  // Top `length` bits of two width-bit values agree
  function automatic bit prefix_equal(logic [127:0] a, logic [127:0] b, int length, int width);
    for (int i = width - length; i < width; i++) begin
      if (a[i] !== b[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reference lookup
  function automatic cls_t reference_classes(hv_t hv, logic epoch);
    cls_t cls = '0;
    for (int t = 0; t < TABLES; t++) begin
      bit present;
      int width = field_width(t);
      logic [127:0] field = lpm_field(hv, t, present);
      int best = -1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (present && lpm_vis[t][e][epoch] && prefix_equal(
                field, lpm_value[t][e], lpm_length[t][e], width
            )) begin
          if (best < 0 || lpm_length[t][e] > lpm_length[t][best]) best = e;
        end
      end
      if (best >= 0) cls[8*t+:8] = 8'(lpm_class[t][best]);
    end
    for (int f = 0; f < FIELDS; f++) begin
      logic [15:0] port = port_field(hv, f);
      for (int e = 0; e < RANGES; e++) begin
        if (rng_vis[f][e][epoch] && port >= rng_low[f][e] && port <= rng_high[f][e]) begin
          cls[8*(`DFC_CLS_SPORT+f)+:8] = 8'(rng_class[f][e]);
          break;
        end
      end
    end
    return cls;
  endfunction

  // Value near a stored entry, so that prefixes hit and just miss
  function automatic logic [127:0] near_lpm(int t);
    int width = field_width(t);
    int e = $urandom_range(ENTRIES - 1);
    int keep;
    logic [127:0] top;
    if (!lpm_written[t][e] || $urandom_range(5) == 0) return random_wide() & width_mask(width);
    case ($urandom_range(
        3
    ))
      0: keep = width;
      1: keep = (lpm_length[t][e] > 0) ? lpm_length[t][e] - 1 : 0;
      default: keep = lpm_length[t][e];
    endcase
    top = width_mask(width) & ~(width_mask(width) >> keep);
    return (lpm_value[t][e] & top) | (random_wide() & width_mask(width) & ~top);
  endfunction

  function automatic logic [15:0] near_range(int f);
    int e = $urandom_range(RANGES - 1);
    if (!rng_written[f][e]) return 16'($urandom());
    case ($urandom_range(
        5
    ))
      0: return rng_low[f][e] - 16'd1;
      1: return rng_low[f][e];
      2: return rng_high[f][e];
      3: return rng_high[f][e] + 16'd1;
      4: return 16'($urandom());
      default: return 16'($urandom_range(rng_high[f][e], rng_low[f][e]));
    endcase
  endfunction

  // Random header whose fields sit near the stored entries
  function automatic hv_t random_hv();
    hv_t hv;
    logic [15:0] flags = 16'($urandom());
    int inner;
    logic [7:0] l3info;
    for (int i = 0; i < `DFC_HV_W / 32; i++) hv[32*i+:32] = $urandom();
    hv = put_bytes(hv, `DFC_HV_PFLAGS, 2, 128'(flags));
    inner = flags[`DFC_PF_TUNNEL] ? `DFC_HV_INNER : `DFC_HV_OUTER;
    l3info = hv[8*(inner+`DFC_L_L3INFO)+:8];

    hv = put_bytes(hv, `DFC_HV_OUTER + `DFC_L_ETYPE, 2, near_lpm(`DFC_CLS_O_ETYPE));
    hv = put_bytes(hv, `DFC_HV_OUTER + `DFC_L_PROTO, 1, near_lpm(`DFC_CLS_O_PROTO));
    hv[8*(`DFC_HV_OUTER+`DFC_L_TOS)+2+:6] = 6'(near_lpm(`DFC_CLS_O_DSCP));
    hv = put_bytes(hv, `DFC_HV_INNER + `DFC_L_ETYPE, 2, near_lpm(`DFC_CLS_I_ETYPE));
    hv = put_bytes(hv, `DFC_HV_INNER + `DFC_L_PROTO, 1, near_lpm(`DFC_CLS_I_PROTO));
    hv[8*(`DFC_HV_INNER+`DFC_L_TOS)+2+:6] = 6'(near_lpm(`DFC_CLS_I_DSCP));
    hv = put_bytes(hv, `DFC_HV_TUN_ID, 4, near_lpm(`DFC_CLS_TUN_ID));
    hv = put_bytes(hv, `DFC_HV_OUTER + `DFC_L_DST, 16, near_lpm(`DFC_CLS_TUN_DST));

    if (l3info[`DFC_L3I_IPV6] && $urandom_range(1) != 0) begin
      hv = put_bytes(hv, inner + `DFC_L_SRC, 16, near_lpm(`DFC_CLS_V6_SRC));
      hv = put_bytes(hv, inner + `DFC_L_DST, 16, near_lpm(`DFC_CLS_V6_DST));
    end else begin
      hv = put_bytes(hv, inner + `DFC_L_SRC + 12, 4, near_lpm(`DFC_CLS_V4_SRC));
      hv = put_bytes(hv, inner + `DFC_L_DST + 12, 4, near_lpm(`DFC_CLS_V4_DST));
    end

    hv = put_bytes(hv, inner + `DFC_L_SPORT, 2, 128'(near_range(0)));
    hv = put_bytes(hv, inner + `DFC_L_DPORT, 2, 128'(near_range(1)));
    return hv;
  endfunction

  // Entry of a request, now and then past the end of a reduced table
  function automatic int request_entry(int size, int slots);
    if (size < slots && $urandom_range(7) == 0) return $urandom_range(slots - 1, size);
    return $urandom_range(size - 1);
  endfunction

  // Engine side: make the next request
  function automatic request_t random_request();
    request_t r;
    int t;
    int e;
    r.valid  = 1'b1;
    r.target = `DFC_TGT_COMPRESS;
    r.addr   = 16'($urandom());
    r.data   = '0;
    for (int i = 0; i < `DFC_UPD_DATA_W / 32; i++) r.data[32*i+:32] = $urandom();
    r.vis_we = 2'($urandom());
    r.vis_val = 2'($urandom());
    r.markers_seen = 0;

    if ($urandom_range(99) < 8) begin
      r.target = 3'($urandom_range(`DFC_TGT_RSS, `DFC_TGT_KEYBUILD));
      r.op = 4'($urandom());
      return r;
    end

    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: begin
        t = $urandom_range(TABLES - 1);
        e = request_entry(ENTRIES, ENTRY_SLOTS);
        r.addr[8:0] = {4'(t), 5'(e)};
        if (e >= ENTRIES) begin
          r.op = ($urandom_range(1) == 0) ? `DFC_UOP_LPM_WRITE : `DFC_UOP_LPM_VIS;
        end else if (lpm_vis[t][e] != 2'b00) begin
          r.op = `DFC_UOP_LPM_VIS;
        end else begin
          int width = field_width(t);
          int length;
          logic [127:0] value;
          int other = $urandom_range(ENTRIES - 1);
          r.op = `DFC_UOP_LPM_WRITE;
          if (lpm_written[t][other] && $urandom_range(2) != 0) begin
            value  = lpm_value[t][other];
            length = lpm_length[t][other];
            if ($urandom_range(2) != 0) length = $urandom_range(width, 0);
            value = value ^ (random_wide() & (width_mask(width) >> length));
          end else begin
            value  = random_wide();
            length = ($urandom_range(15) == 0) ? $urandom_range(2, 0) : $urandom_range(width, 0);
          end
          r.data[143:0] = {
            8'($urandom_range((1 << class_width(t)) - 1, 1)), 8'(length), value & width_mask(width)
          };
        end
      end
      4, 5: begin
        t = $urandom_range(TABLES - 1);
        e = request_entry(ENTRIES, ENTRY_SLOTS);
        r.addr[8:0] = {4'(t), 5'(e)};
        r.op = `DFC_UOP_LPM_VIS;
      end
      6, 7, 8: begin
        t = $urandom_range(FIELDS - 1);
        e = request_entry(RANGES, RANGE_SLOTS);
        r.addr[4:0] = {1'(t), 4'(e)};
        if (e >= RANGES) begin
          r.op = ($urandom_range(1) == 0) ? `DFC_UOP_RNG_WRITE : `DFC_UOP_RNG_VIS;
        end else if (rng_vis[t][e] != 2'b00) begin
          r.op = `DFC_UOP_RNG_VIS;
        end else begin
          logic [15:0] low = 16'($urandom());
          logic [15:0] span = 16'($urandom_range(4000));
          logic [15:0] high = (low > 16'hffff - span) ? 16'hffff : low + span;
          r.op = `DFC_UOP_RNG_WRITE;
          r.data[39:0] = {8'($urandom_range(31, 1)), high, low};
        end
      end
      default: begin
        t = $urandom_range(FIELDS - 1);
        e = request_entry(RANGES, RANGE_SLOTS);
        r.addr[4:0] = {1'(t), 4'(e)};
        r.op = `DFC_UOP_RNG_VIS;
      end
    endcase

    // Never expose an entry whose contents were not written
    if (r.op == `DFC_UOP_LPM_VIS && r.addr[4:0] < ENTRIES && !lpm_written[r.addr[8:5]][r.addr[4:0]])
      r.vis_val = 2'b00;
    if (r.op == `DFC_UOP_RNG_VIS && r.addr[3:0] < RANGES && !rng_written[r.addr[4]][r.addr[3:0]])
      r.vis_val = 2'b00;
    return r;
  endfunction

  // Apply an accepted request to the reference tables. A request to an
  // entry past the end of a reduced table changes nothing.
  task automatic apply_request(request_t r);
    int t;
    int e;
    if (r.op inside {`DFC_UOP_LPM_WRITE, `DFC_UOP_LPM_VIS} ? r.addr[4:0] >= ENTRIES :
        r.addr[3:0] >= RANGES) begin
      missing_updates++;
      return;
    end
    case (r.op)
      `DFC_UOP_LPM_WRITE, `DFC_UOP_LPM_VIS: begin
        t = r.addr[8:5];
        e = r.addr[4:0];
        if (r.op == `DFC_UOP_LPM_WRITE) begin
          lpm_value[t][e]   = r.data[127:0];
          lpm_length[t][e]  = r.data[135:128];
          lpm_class[t][e]   = r.data[143:136];
          lpm_written[t][e] = 1'b1;
        end
        for (int p = 0; p < 2; p++) if (r.vis_we[p]) lpm_vis[t][e][p] = r.vis_val[p];
      end
      default: begin
        t = r.addr[4];
        e = r.addr[3:0];
        if (r.op == `DFC_UOP_RNG_WRITE) begin
          rng_low[t][e]     = r.data[15:0];
          rng_high[t][e]    = r.data[31:16];
          rng_class[t][e]   = r.data[39:32];
          rng_written[t][e] = 1'b1;
        end
        for (int p = 0; p < 2; p++) if (r.vis_we[p]) rng_vis[t][e][p] = r.vis_val[p];
      end
    endcase
  endtask

  task automatic clear_visibility();
    for (int t = 0; t < TABLES; t++) for (int e = 0; e < ENTRIES; e++) lpm_vis[t][e] = 2'b00;
    for (int f = 0; f < FIELDS; f++) for (int e = 0; e < RANGES; e++) rng_vis[f][e] = 2'b00;
  endtask

  task automatic copy_view(logic from_epoch);
    for (int t = 0; t < TABLES; t++)
      for (int e = 0; e < ENTRIES; e++) lpm_vis[t][e][!from_epoch] = lpm_vis[t][e][from_epoch];
    for (int f = 0; f < FIELDS; f++)
      for (int e = 0; e < RANGES; e++) rng_vis[f][e][!from_epoch] = rng_vis[f][e][from_epoch];
  endtask

  function automatic logic [127:0] reference_query(logic [2:0] target, logic [4:0] addr);
    logic [127:0] bits = '0;
    if (target != `DFC_TGT_COMPRESS) return bits;
    if (addr[4]) begin
      if (addr[3:0] < FIELDS) for (int e = 0; e < RANGES; e++) bits[2*e+:2] = rng_vis[addr[0]][e];
    end else if (addr[3:0] < TABLES) begin
      for (int e = 0; e < ENTRIES; e++) bits[2*e+:2] = lpm_vis[addr[3:0]][e];
    end
    return bits;
  endfunction

  // Compare the oldest expected slot with the outputs
  task automatic check_outputs();
    expect_t x;
    if (expected.size() < LAT) return;
    x = expected.pop_front();
    if (out_valid !== x.valid || out_upd !== x.upd) begin
      $error("cycle %0d: valid/upd %b%b, expected %b%b", cycle, out_valid, out_upd, x.valid, x.upd);
      errors++;
      return;
    end
    if (!x.valid) return;
    headers_checked++;
    if (out_hv !== x.hv || out_meta !== x.meta) begin
      $error("cycle %0d: header or metadata changed in the unit", cycle);
      errors++;
    end
    if (out_cls !== x.cls) begin
      $error("cycle %0d: classes %h, expected %h", cycle, out_cls, x.cls);
      errors++;
    end
    for (int t = 0; t < TABLES; t++) begin
      if (x.cls[8*t+:8] != 0) lpm_hits[t]++;
      else lpm_misses[t]++;
    end
    for (int f = 0; f < FIELDS; f++) begin
      if (x.cls[8*(`DFC_CLS_SPORT+f)+:8] != 0) rng_hits[f]++;
      else rng_misses[f]++;
    end
  endtask

  // One cycle: check, then drive the next slot
  task automatic step(input bit marker, input bit header, input bit allow_requests,
                      input bit copy = 1'b0, input logic copy_epoch = 1'b0);
    expect_t x;
    logic epoch;
    bit handshake;
    @(negedge clk);
    cycle++;
    rst = 1'b0;
    check_outputs();

    // Visibility query issued last cycle
    if (query_pending && query_checkable) begin
      queries_checked++;
      if (vq_vis !== query_expect) begin
        $error("cycle %0d: vq_vis %h, expected %h", cycle, vq_vis, query_expect);
        errors++;
      end
    end

    // Engine request
    if (!request.valid && allow_requests && $urandom_range(2) == 0) request = random_request();
    upd_valid       = request.valid;
    upd_target      = request.target;
    upd_op          = request.op;
    upd_addr        = request.addr;
    upd_vis_we      = request.vis_we;
    upd_vis_val     = request.vis_val;
    upd_data        = request.data;
    upd_stage       = 2'($urandom());
    upd_mask        = {$urandom(), $urandom()};
    view_copy       = copy;
    view_copy_epoch = copy_epoch;

    // Slot contents
    epoch           = 1'($urandom());
    in_upd          = marker;
    in_valid        = header && !marker;
    in_hv           = random_hv();
    for (int i = 0; i < `DFC_META_W; i += 32) in_meta[i+:32] = $urandom();
    in_meta[`DFC_META_EPOCH] = epoch;

    // Visibility query
    vq_target = ($urandom_range(3) == 0) ? 3'($urandom()) : `DFC_TGT_COMPRESS;
    vq_stage = 2'($urandom());
    vq_addr = {1'($urandom()), ($urandom_range(3) == 0) ? 4'($urandom()) : 4'($urandom_range(1))};
    if (!vq_addr[4])
      vq_addr[3:0] = ($urandom_range(7) == 0) ? 4'($urandom()) : 4'($urandom_range(TABLES - 1));
    query_pending = 1'b1;
    query_checkable = (cycle - last_vis_change >= 2);
    query_expect = reference_query(vq_target, vq_addr);

    #1;
    handshake = request.valid && request.target == `DFC_TGT_COMPRESS && marker;
    if (upd_ready !== handshake) begin
      $error("cycle %0d: upd_ready %b, expected %b", cycle, upd_ready, handshake);
      errors++;
    end
    if (copy) begin
      copy_view(copy_epoch);
      view_copies++;
      last_vis_change = cycle;
    end
    if (handshake) begin
      apply_request(request);
      requests_done++;
      last_vis_change = cycle;
      request.valid   = 1'b0;
    end else if (request.valid && marker) begin
      // Another unit takes a request aimed elsewhere at its own marker
      request.markers_seen++;
      if (request.markers_seen >= 2) request.valid = 1'b0;
    end

    x.valid = in_valid;
    x.upd   = in_upd;
    x.hv    = in_hv;
    x.meta  = in_meta;
    x.cls   = reference_classes(in_hv, epoch);
    expected.push_back(x);
  endtask

  // Reset for a few cycles with traffic still arriving
  task automatic apply_reset(int cycles);
    expect_t idle;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cycle++;
      rst       = 1'b1;
      in_valid  = 1'($urandom());
      in_upd    = 1'b0;
      upd_valid = 1'b0;
      view_copy = 1'b0;
      in_hv     = random_hv();
      if (i > RESET_DEPTH && (out_valid !== 1'b0 || out_upd !== 1'b0)) begin
        $error("cycle %0d: output slot valid during reset", cycle);
        errors++;
      end
    end
    clear_visibility();
    request.valid = 1'b0;
    query_pending = 1'b0;
    expected.delete();
    idle.valid = 1'b0;
    idle.upd   = 1'b0;
    for (int i = 0; i < LAT; i++) expected.push_back(idle);
  endtask

  // Keep the cycles after a reset empty, as the parser's output does, because
  // the unit's reset copy still clears the pipeline then
  task automatic idle_after_reset();
    for (int i = 0; i < RESET_DEPTH; i++) step(1'b0, 1'b0, 1'b0);
  endtask

  // Random traffic with update slots every few cycles
  task automatic run_traffic(int cycles, int header_percent);
    int until_marker = $urandom_range(6, 1);
    for (int i = 0; i < cycles; i++) begin
      bit marker = (until_marker == 0);
      if (marker) until_marker = $urandom_range(8, 1);
      else until_marker--;
      step(marker, $urandom_range(99) < header_percent, 1'b1);
    end
  endtask

  // Drain, copy one view into the other, and go on
  task automatic run_view_copy();
    logic from_epoch = 1'($urandom());
    for (int i = 0; i < LAT + 1; i++) step(1'b0, 1'b0, 1'b0);
    step(1'b0, 1'b0, 1'b0, 1'b1, from_epoch);
    for (int i = 0; i < LAT + 1; i++) step(1'b0, 1'b0, 1'b0);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int failures;
    request.valid = 1'b0;
    in_valid = 1'b0;
    in_upd = 1'b0;
    upd_valid = 1'b0;
    view_copy = 1'b0;
    view_copy_epoch = 1'b0;
    vq_target = '0;
    vq_stage = '0;
    vq_addr = '0;
    rst = 1'b1;
    for (int t = 0; t < TABLES; t++) begin
      lpm_hits[t]   = 0;
      lpm_misses[t] = 0;
    end
    for (int f = 0; f < FIELDS; f++) begin
      rng_hits[f]   = 0;
      rng_misses[f] = 0;
    end
    for (int t = 0; t < TABLES; t++) for (int e = 0; e < ENTRIES; e++) lpm_written[t][e] = 1'b0;
    for (int f = 0; f < FIELDS; f++) for (int e = 0; e < RANGES; e++) rng_written[f][e] = 1'b0;

    $display("reset from random state");
    apply_reset(4);
    idle_after_reset();

    $display("empty tables give class 0");
    run_traffic(200, 90);

    $display("filling tables");
    run_traffic(3000, 40);

    $display("random traffic with updates and view copies");
    for (int round = 0; round < 8; round++) begin
      run_traffic(RANDOM_CYCLES / 8, 85);
      run_view_copy();
      $display("  round %0d: %0d headers, %0d updates (%0d missing), %0d queries, %0d errors",
               round, headers_checked, requests_done, missing_updates, queries_checked, errors);
    end

    $display("reset in mid-traffic, then a marker and a header as soon as they can come");
    apply_reset(3);
    idle_after_reset();
    step(1'b1, 1'b0, 1'b1);
    step(1'b0, 1'b1, 1'b0);
    run_traffic(2000, 85);

    for (int i = 0; i < LAT + 2; i++) step(1'b0, 1'b0, 1'b0);

    // Every table must have been hit often enough to mean something
    for (int t = 0; t < TABLES; t++) begin
      $display("table %0d: %0d hits, %0d misses", t, lpm_hits[t], lpm_misses[t]);
      if (lpm_hits[t] < MIN_HITS || lpm_misses[t] < MIN_HITS) begin
        $error("table %0d has too few hits or misses", t);
        errors++;
      end
    end
    for (int f = 0; f < FIELDS; f++) begin
      $display("range field %0d: %0d hits, %0d misses", f, rng_hits[f], rng_misses[f]);
      if (rng_hits[f] < MIN_HITS || rng_misses[f] < MIN_HITS) begin
        $error("range field %0d has too few hits or misses", f);
        errors++;
      end
    end

    // A reduced run must have sent enough updates past the table ends
    if ((ENTRIES < ENTRY_SLOTS || RANGES < RANGE_SLOTS) && missing_updates < MIN_MISSING) begin
      $error("only %0d updates named missing entries", missing_updates);
      errors++;
    end
    $display("%0d LPM entries, %0d range entries, %0d updates to missing entries", ENTRIES, RANGES,
             missing_updates);

    failures = dfc_check_pkg::failures;
    $display(
        "%0d headers, %0d updates, %0d view copies, %0d queries, %0d errors, %0d assertion failures",
        headers_checked, requests_done, view_copies, queries_checked, errors, failures);
    if (errors == 0 && failures == 0 && headers_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_compress: %0d errors, %0d assertion failures", errors, failures);
    end
  end

endmodule
