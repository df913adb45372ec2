// RSS unit testbench

`include "dfc_defs.vh"

module tb_rss;

  import "DPI-C" function int unsigned rss_ref_toeplitz(
    input bit [319:0] key,
    input bit [287:0] tuple,
    input int length
  );

  localparam int LAT = `DFC_POST_LAT;
  localparam int FRAME = `DFC_SLOT_FRAME;
  localparam int UPD_SLOT_A = `DFC_SLOT_UPD_A;
  localparam int UPD_SLOT_B = `DFC_SLOT_UPD_B;
  // Sizes of a reduced unit
`ifdef TB_REDUCED
  localparam int CONTEXTS = 4;
`else
  localparam int CONTEXTS = 64;
`endif
  localparam int CONTEXT_SLOTS = 1 << `DFC_UPD_RSS_CONTEXT_W;
  localparam int MIN_MISSING = 50;
  localparam int ENTRIES = 128;
  localparam int GROUPS = 8;
  localparam int GROUP_ENTRIES = 16;
  localparam int KEY_BYTES = 40;
  localparam int KEY_W = 8 * KEY_BYTES;
  localparam int TUPLE_W = 288;
  localparam int QUEUE_W = `DFC_ACT_QUEUE_W;
  localparam int DATA_W = `DFC_UPD_DATA_W;
  localparam int ADDR_W = `DFC_UPD_ADDR_W;
  localparam int HV_W = `DFC_HV_W;
  localparam int LS_W = `DFC_LS_W;
  localparam int META_W = `DFC_META_W;
  localparam bit [3:0] OP_KEY_WRITE = 4'd0;
  localparam bit [3:0] OP_TABLE_WRITE = 4'd1;
  localparam int L3_NONE = 0;
  localparam int L3_IPV4 = 1;
  localparam int L3_IPV6 = 2;
  localparam longint MAX_CYCLES = 200000;
  localparam int RESET_DEPTH = `DFC_RST_UNIT_DEPTH;
  localparam int GROUP_DEPTH = `DFC_RST_GROUP_DEPTH;

  typedef logic [HV_W-1:0] hv_t;
  typedef logic [LS_W-1:0] ls_t;
  typedef bit [KEY_W-1:0] key_t;

  typedef struct {
    bit [`DFC_TGT_W-1:0] target;
    bit [3:0]            op;
    bit [ADDR_W-1:0]     addr;
    bit [DATA_W-1:0]     data;
  } request_t;

  typedef struct {
    hv_t               hv;
    ls_t               ls;
    logic [META_W-1:0] meta;
    bit                published;
    bit [31:0]         published_hash;
    string             what;
  } header_t;

  typedef struct {
    longint             due;
    bit                 valid;
    bit [31:0]          hash;
    bit [QUEUE_W-1:0]   queue;
    string              what;
  } expect_t;

  // Unit under test
  logic                        clk = 1'b0;
  logic                        rst;
  logic                        in_valid;
  logic                        in_upd;
  logic   [      META_W-1:0]   in_meta;
  hv_t                         in_hv;
  ls_t                         in_ls;
  logic                        out_rss_valid;
  logic   [              31:0] out_rss_hash;
  logic   [       QUEUE_W-1:0] out_rss_queue;
  logic                        upd_valid;
  logic   [    `DFC_TGT_W-1:0] upd_target;
  logic   [               1:0] upd_stage;
  logic   [ `DFC_UPD_OP_W-1:0] upd_op;
  logic   [        ADDR_W-1:0] upd_addr;
  logic   [               1:0] upd_vis_we;
  logic   [               1:0] upd_vis_val;
  logic   [`DFC_UPD_MASK_W-1:0] upd_mask;
  logic   [        DATA_W-1:0] upd_data;
  logic                        upd_ready;
  logic                        upd_rsp_valid;
  logic   [`DFC_UPD_RSP_W-1:0] upd_rsp_data;

  always #5 clk = !clk;

  dfc_rss #(
      .RSS_CONTEXTS(CONTEXTS)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .in_valid     (in_valid),
      .in_upd       (in_upd),
      .in_meta      (in_meta),
      .in_hv        (in_hv),
      .in_ls        (in_ls),
      .out_rss_valid(out_rss_valid),
      .out_rss_hash (out_rss_hash),
      .out_rss_queue(out_rss_queue),
      .upd_valid    (upd_valid),
      .upd_target   (upd_target),
      .upd_stage    (upd_stage),
      .upd_op       (upd_op),
      .upd_addr     (upd_addr),
      .upd_vis_we   (upd_vis_we),
      .upd_vis_val  (upd_vis_val),
      .upd_mask     (upd_mask),
      .upd_data     (upd_data),
      .upd_ready    (upd_ready),
      .upd_rsp_valid(upd_rsp_valid),
      .upd_rsp_data (upd_rsp_data)
  );

  // Reference state, written from the unit's description
  key_t model_key[CONTEXTS];
  bit [3:0] model_type[CONTEXTS];
  bit [QUEUE_W-1:0] model_table[CONTEXTS][ENTRIES];

  // Driver state
  longint cycle = 0;
  int slot_pos;
  int errors = 0;
  request_t request_queue[$];
  header_t header_queue[$];
  expect_t expect_queue[$];
  bit focus_pending;
  request_t focus_request;
  int header_percent;
  int rss_percent;
  int context_low;
  int context_high;
  bit reset_active;
  int reset_left;
  int reset_length;
  bit reset_after_table;
  longint reset_at;
  bit marker_last;
  bit rst_last;
  int quiet_left;
  int junk_headers;

  // Counts for the summary
  int headers_checked;
  int hashed_checked;
  int published_checked;
  int updates_taken;
  int focus_headers;
  int missing_updates;
  int missing_lookups;
  int focus_group_hits;
  int resets_done;
  int type_seen[16][2];
  int type_hashed[16][2];

  // Vectors and standard key of the RSS verification suite, typed in from
  // "Verifying the RSS Hash Calculation" (Windows driver documentation)
  bit [7:0] standard_key[KEY_BYTES] = '{
      8'h6d, 8'h5a, 8'h56, 8'hda, 8'h25, 8'h5b, 8'h0e, 8'hc2,
      8'h41, 8'h67, 8'h25, 8'h3d, 8'h43, 8'ha3, 8'h8f, 8'hb0,
      8'hd0, 8'hca, 8'h2b, 8'hcb, 8'hae, 8'h7b, 8'h30, 8'hb4,
      8'h77, 8'hcb, 8'h2d, 8'ha3, 8'h80, 8'h30, 8'hf2, 8'h0c,
      8'h6a, 8'h42, 8'hb7, 8'h3b, 8'hbe, 8'hac, 8'h01, 8'hfa
  };

  // Destination, destination port, source, source port, address hash, hash with ports
  bit [31:0] v4_dst[5] = '{
      {8'd161, 8'd142, 8'd100, 8'd80},
      {8'd65, 8'd69, 8'd140, 8'd83},
      {8'd12, 8'd22, 8'd207, 8'd184},
      {8'd209, 8'd142, 8'd163, 8'd6},
      {8'd202, 8'd188, 8'd127, 8'd2}
  };
  bit [15:0] v4_dport[5] = '{16'd1766, 16'd4739, 16'd38024, 16'd2217, 16'd1303};
  bit [31:0] v4_src[5] = '{
      {8'd66, 8'd9, 8'd149, 8'd187},
      {8'd199, 8'd92, 8'd111, 8'd2},
      {8'd24, 8'd19, 8'd198, 8'd95},
      {8'd38, 8'd27, 8'd205, 8'd30},
      {8'd153, 8'd39, 8'd163, 8'd191}
  };
  bit [15:0] v4_sport[5] = '{16'd2794, 16'd14230, 16'd12898, 16'd48228, 16'd44251};
  bit [31:0] v4_hash_addr[5] = '{32'h323e8fc2, 32'hd718262a, 32'hd2d0a5de, 32'h82989176, 32'h5d1809c5};
  bit [31:0] v4_hash_ports[5] = '{32'h51ccc178, 32'hc626b0ea, 32'h5c2b394a, 32'hafc7327f, 32'h10e828a2};

  bit [127:0] v6_dst[3] = '{
      128'h3ffe_2501_0200_0003_0000_0000_0000_0001,
      128'hff02_0000_0000_0000_0000_0000_0000_0001,
      128'hfe80_0000_0000_0000_0200_f8ff_fe21_67cf
  };
  bit [15:0] v6_dport[3] = '{16'd1766, 16'd4739, 16'd38024};
  bit [127:0] v6_src[3] = '{
      128'h3ffe_2501_0200_1fff_0000_0000_0000_0007,
      128'h3ffe_0501_0008_0000_0260_97ff_fe40_efab,
      128'h3ffe_1900_4545_0003_0200_f8ff_fe21_67cf
  };
  bit [15:0] v6_sport[3] = '{16'd2794, 16'd14230, 16'd44251};
  bit [31:0] v6_hash_addr[3] = '{32'h2cc18cd5, 32'h0f0c461c, 32'h4b61e985};
  bit [31:0] v6_hash_ports[3] = '{32'h40207d3d, 32'hdde51bbf, 32'h02d1feef};

  // Contexts given the standard key, outer then inner layer, in batches as
  // many as the contexts
  localparam int PUBLISHED_BATCH = (CONTEXTS < 8) ? CONTEXTS : 8;
  localparam int PUBLISHED_BASE = (CONTEXTS < 48) ? 0 : 40;
  bit [3:0] published_types[8] = '{4'h1, 4'h5, 4'h2, 4'h6, 4'h9, 4'hd, 4'ha, 4'he};

  // Context of a request or header, now and then past the last one of a
  // reduced unit
  function automatic int random_context(input int low, input int high);
    if (CONTEXTS < CONTEXT_SLOTS && $urandom_range(7) == 0) begin
      return $urandom_range(CONTEXT_SLOTS - 1, CONTEXTS);
    end
    return $urandom_range(high, low);
  endfunction

  // Random values
  function automatic key_t random_key();
    key_t key;
    for (int w = 0; w < KEY_W / 32; w++) key[32*w+:32] = $urandom();
    return key;
  endfunction

  function automatic bit [DATA_W-1:0] random_data();
    bit [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  function automatic hv_t random_hv();
    hv_t hv;
    for (int w = 0; w < HV_W / 32; w++) hv[32*w+:32] = $urandom();
    return hv;
  endfunction

  function automatic ls_t random_ls();
    ls_t ls;
    for (int w = 0; w < (LS_W + 31) / 32; w++) ls[32*w+:32] = $urandom();
    return ls;
  endfunction

  function automatic logic [META_W-1:0] random_meta();
    logic [127:0] bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    return bits[META_W-1:0];
  endfunction

  function automatic bit [7:0] random_l4();
    case ($urandom_range(9))
      0, 1, 2: return `DFC_L4_TCP;
      3, 4:    return `DFC_L4_UDP;
      5:       return `DFC_L4_SCTP;
      6:       return `DFC_L4_ICMP;
      7:       return `DFC_L4_ICMP6;
      8:       return `DFC_L4_NONE;
      default: return 8'($urandom_range(255, 6));
    endcase
  endfunction

  function automatic bit [7:0] port_l4();
    case ($urandom_range(2))
      0:       return `DFC_L4_TCP;
      1:       return `DFC_L4_UDP;
      default: return `DFC_L4_SCTP;
    endcase
  endfunction

  // Header vector fields
  function automatic void put_bytes(inout hv_t hv, input int offset, input bit [127:0] value,
                                    input int count);
    for (int b = 0; b < count; b++) hv[8*(offset+b)+:8] = value[8*(count-1-b)+:8];
  endfunction

  function automatic void set_layer(inout hv_t hv, input int base, input int l3_class,
                                    input bit [7:0] l4_type);
    bit [7:0] info = 8'($urandom());
    info[`DFC_L3I_IPV4] = (l3_class == L3_IPV4);
    info[`DFC_L3I_IPV6] = (l3_class == L3_IPV6);
    hv[8*(base+`DFC_L_L3INFO)+:8] = info;
    hv[8*(base+`DFC_L_L4TYPE)+:8] = l4_type;
  endfunction

  function automatic void set_tunnel(inout hv_t hv, input bit tunnel);
    bit [15:0] flags = 16'($urandom());
    flags[`DFC_PF_TUNNEL] = tunnel;
    put_bytes(hv, `DFC_HV_PFLAGS, 128'(flags), 2);
  endfunction

  function automatic void set_rss(inout header_t header, input int rss_context);
    header.ls[`DFC_LS_FATE+:2] = `DFC_FATE_RSS;
    header.ls[`DFC_LS_QUEUE+:QUEUE_W] = QUEUE_W'(rss_context);
  endfunction

  // Headers
  function automatic header_t random_header();
    header_t header;
    header.hv = random_hv();
    header.ls = random_ls();
    header.meta = random_meta();
    header.published = 1'b0;
    header.what = "random";
    set_layer(header.hv, `DFC_HV_OUTER, $urandom_range(2), random_l4());
    set_layer(header.hv, `DFC_HV_INNER, $urandom_range(2), random_l4());
    set_tunnel(header.hv, $urandom_range(1));
    if ($urandom_range(99) < rss_percent) begin
      set_rss(header, random_context(context_low, context_high));
    end else begin
      header.ls[`DFC_LS_FATE+:2] = 2'($urandom_range(2));
    end
    return header;
  endfunction

  // A header that takes the fields chosen by a hash type
  function automatic header_t header_for(input int rss_context, input bit [3:0] hash_type);
    header_t header = random_header();
    bit tunnel = hash_type[3] ? 1'b1 : 1'($urandom_range(1));
    int base = (hash_type[3] && tunnel) ? `DFC_HV_INNER : `DFC_HV_OUTER;
    int l3_class = hash_type[0] ? L3_IPV4 : (hash_type[1] ? L3_IPV6 : $urandom_range(2));
    set_rss(header, rss_context);
    set_tunnel(header.hv, tunnel);
    set_layer(header.hv, base, l3_class, hash_type[2] ? port_l4() : random_l4());
    return header;
  endfunction

  // Tuple bytes in hashing order
  function automatic void tuple_of(input hv_t hv, input bit [3:0] hash_type, output bit [7:0] tuple[$],
                                   output bit inner);
    bit [15:0] flags = {hv[8*`DFC_HV_PFLAGS+:8], hv[8*(`DFC_HV_PFLAGS+1)+:8]};
    int base;
    bit [7:0] info;
    bit [7:0] l4_type;
    tuple = {};
    inner = hash_type[3] && flags[`DFC_PF_TUNNEL];
    base = inner ? `DFC_HV_INNER : `DFC_HV_OUTER;
    info = hv[8*(base+`DFC_L_L3INFO)+:8];
    l4_type = hv[8*(base+`DFC_L_L4TYPE)+:8];
    if (info[`DFC_L3I_IPV4] && hash_type[0]) begin
      for (int b = 12; b < 16; b++) tuple.push_back(hv[8*(base+`DFC_L_SRC+b)+:8]);
      for (int b = 12; b < 16; b++) tuple.push_back(hv[8*(base+`DFC_L_DST+b)+:8]);
    end else if (info[`DFC_L3I_IPV6] && hash_type[1]) begin
      for (int b = 0; b < 16; b++) tuple.push_back(hv[8*(base+`DFC_L_SRC+b)+:8]);
      for (int b = 0; b < 16; b++) tuple.push_back(hv[8*(base+`DFC_L_DST+b)+:8]);
    end
    if (tuple.size() > 0 && hash_type[2] &&
        (l4_type == `DFC_L4_TCP || l4_type == `DFC_L4_UDP || l4_type == `DFC_L4_SCTP)) begin
      for (int b = 0; b < 2; b++) tuple.push_back(hv[8*(base+`DFC_L_SPORT+b)+:8]);
      for (int b = 0; b < 2; b++) tuple.push_back(hv[8*(base+`DFC_L_DPORT+b)+:8]);
    end
  endfunction

  function automatic bit [31:0] toeplitz(input key_t key, input bit [7:0] tuple[$]);
    bit [TUPLE_W-1:0] packed_tuple = '0;
    foreach (tuple[b]) packed_tuple[8*b+:8] = tuple[b];
    return rss_ref_toeplitz(key, packed_tuple, tuple.size());
  endfunction

  // Expected outputs for one header
  function automatic expect_t predict(input header_t header);
    expect_t result;
    bit [7:0] tuple[$];
    bit inner;
    int rss_context;
    result.valid = 1'b0;
    result.hash = '0;
    result.queue = '0;
    result.what = header.what;
    if (!(header.ls[`DFC_LS_FATE+:2] == `DFC_FATE_RSS)) return result;
    rss_context = int'(header.ls[`DFC_LS_QUEUE+:6]);
    if (rss_context >= CONTEXTS) return result;
    tuple_of(header.hv, model_type[rss_context], tuple, inner);
    if (tuple.size() > 0) begin
      result.valid = 1'b1;
      result.hash = toeplitz(model_key[rss_context], tuple);
    end
    result.queue = model_table[rss_context][result.hash[6:0]];
    return result;
  endfunction

  // Update requests
  function automatic request_t key_request(input int rss_context, input key_t key,
                                           input bit [3:0] hash_type);
    request_t request;
    request.target = `DFC_TGT_RSS;
    request.op = OP_KEY_WRITE;
    request.addr = 16'($urandom());
    request.addr[5:0] = 6'(rss_context);
    request.data = random_data();
    request.data[KEY_W-1:0] = key;
    request.data[KEY_W+:4] = hash_type;
    return request;
  endfunction

  function automatic request_t table_request(input int rss_context, input int group);
    request_t request;
    request.target = `DFC_TGT_RSS;
    request.op = OP_TABLE_WRITE;
    request.addr = 16'($urandom());
    request.addr[5:0] = 6'(rss_context);
    request.addr[8:6] = 3'(group);
    request.data = random_data();
    return request;
  endfunction

  function automatic request_t other_request();
    request_t request;
    do request.target = 3'($urandom()); while (request.target == `DFC_TGT_RSS);
    request.op = 4'($urandom());
    request.addr = 16'($urandom());
    request.data = random_data();
    return request;
  endfunction

  function automatic void apply_request(input request_t request);
    int rss_context = int'(request.addr[5:0]);
    int group = int'(request.addr[8:6]);
    if (rss_context >= CONTEXTS) begin
      missing_updates++;
      return;
    end
    if (request.op == OP_KEY_WRITE) begin
      model_key[rss_context]  = request.data[KEY_W-1:0];
      model_type[rss_context] = request.data[KEY_W+:4];
    end else begin
      for (int e = 0; e < GROUP_ENTRIES; e++) begin
        model_table[rss_context][GROUP_ENTRIES*group+e] = request.data[QUEUE_W*e+:QUEUE_W];
      end
    end
  endfunction

  function automatic void model_reset();
    foreach (model_type[c]) model_type[c] = '0;
    foreach (model_table[c, e]) model_table[c][e] = '0;
  endfunction

  // A header right ahead of or behind an update, on the context it writes
  function automatic header_t focus_header(input request_t request);
    int rss_context = int'(request.addr[5:0]);
    int group = int'(request.addr[8:6]);
    bit [3:0] hash_type = (rss_context < CONTEXTS) ? model_type[rss_context] : 4'h0;
    header_t header;
    expect_t guess;
    if (request.op == OP_KEY_WRITE) begin
      hash_type = hash_type | request.data[KEY_W+:4];
      header = header_for(rss_context, hash_type);
    end else begin
      // Draw tuples until one hashes into the group written
      for (int tries = 0; tries < 64; tries++) begin
        header = header_for(rss_context, hash_type);
        guess = predict(header);
        if (guess.hash[6:4] == group[2:0]) begin
          focus_group_hits++;
          break;
        end
      end
    end
    header.what = "next to an update";
    focus_headers++;
    return header;
  endfunction

  // Compare the outputs due in this cycle
  task automatic check_outputs();
    if (expect_queue.size() > 0 && expect_queue[0].due == cycle) begin
      expect_t want = expect_queue.pop_front();
      headers_checked++;
      if (want.valid) hashed_checked++;
      if (out_rss_valid !== want.valid || out_rss_hash !== want.hash ||
          out_rss_queue !== want.queue) begin
        errors++;
        $error("cycle %0d (%s): got valid %0b hash %08h queue %0d, expected %0b %08h %0d", cycle,
               want.what, out_rss_valid, out_rss_hash, out_rss_queue, want.valid, want.hash,
               want.queue);
      end
    end else if (out_rss_valid !== 1'b0 && !rst_last) begin
      errors++;
      $error("cycle %0d: rss_valid with no RSS header due", cycle);
    end
  endtask

  // Drive the cycles after the port reset in which the reset copies still
  // clear the unit, as the pipeline ahead does: what a unit ahead may still
  // hold while the unit copy is high, then nothing while the table copy is
  // high. None of it may reach an output.
  task automatic drive_quiet(input bit junk);
    header_t header = random_header();
    upd_valid = 1'b0;
    in_upd = 1'b0;
    in_valid = junk && ($urandom_range(99) < header_percent);
    if (in_valid) junk_headers++;
    in_hv = header.hv;
    in_ls = header.ls;
    in_meta = header.meta;
    marker_last = 1'b0;
    rst_last = 1'b0;
    slot_pos = UPD_SLOT_A;
  endtask

  // Look at the handshake of the inputs driven in the cycle that just ended
  task automatic check_handshake();
    bit want_ready = !rst_last && upd_valid && marker_last && (upd_target == `DFC_TGT_RSS);
    if (upd_ready !== want_ready) begin
      errors++;
      $error("cycle %0d: upd_ready %0b, expected %0b", cycle - 1, upd_ready, want_ready);
    end
    if (!(upd_valid && marker_last && !rst_last)) return;
    if (upd_target == `DFC_TGT_RSS) begin
      apply_request(request_queue[0]);
      updates_taken++;
      focus_pending = 1'b1;
      focus_request = request_queue[0];
      if (reset_after_table && request_queue[0].op == OP_TABLE_WRITE) begin
        reset_after_table = 1'b0;
        reset_at = cycle + 1;
      end
    end
    void'(request_queue.pop_front());
  endtask

  // Drive the inputs of one cycle
  task automatic drive_cycle();
    bit marker;
    bit next_marker;
    header_t header;
    expect_t want;

    // Enter and leave reset
    if (!reset_active && cycle == reset_at) begin
      reset_active = 1'b1;
      reset_left = reset_length;
      expect_queue.delete();
      focus_pending = 1'b0;
      model_reset();
      resets_done++;
      request_queue.push_back(key_request($urandom_range(CONTEXTS - 1), random_key(),
                                          4'($urandom_range(15, 1))));
      $display("tb_rss: cycle %0d, reset for %0d cycles", cycle, reset_length);
    end else if (reset_active && reset_left == 0) begin
      reset_active = 1'b0;
      quiet_left = GROUP_DEPTH;
      request_queue.push_front(key_request($urandom_range(CONTEXTS - 1), random_key(),
                                           4'($urandom_range(15, 1))));
    end
    if (reset_active) reset_left--;
    rst = reset_active;
    if (!reset_active && quiet_left > 0) begin
      quiet_left--;
      drive_quiet(quiet_left >= GROUP_DEPTH - RESET_DEPTH);
      return;
    end

    marker = (slot_pos == UPD_SLOT_A) || (slot_pos == UPD_SLOT_B);
    next_marker = ((slot_pos + 1) % FRAME == UPD_SLOT_A) || ((slot_pos + 1) % FRAME == UPD_SLOT_B);

    // Update bus, held until the marker passes
    upd_stage   = 2'($urandom());
    upd_vis_we  = 2'($urandom());
    upd_vis_val = 2'($urandom());
    upd_mask    = {$urandom(), $urandom()};
    if (request_queue.size() > 0) begin
      upd_valid  = 1'b1;
      upd_target = request_queue[0].target;
      upd_op     = request_queue[0].op;
      upd_addr   = request_queue[0].addr;
      upd_data   = request_queue[0].data;
    end else begin
      upd_valid  = 1'b0;
      upd_target = `DFC_TGT_RSS;
      upd_op     = 4'($urandom());
      upd_addr   = 16'($urandom());
      upd_data   = random_data();
    end

    // Header or marker
    header = random_header();
    in_upd = marker;
    in_valid = 1'b0;
    if (!marker) begin
      if (focus_pending) begin
        header = focus_header(focus_request);
        focus_pending = 1'b0;
        in_valid = 1'b1;
      end else if (next_marker && request_queue.size() > 0 &&
                   request_queue[0].target == `DFC_TGT_RSS) begin
        header = focus_header(request_queue[0]);
        in_valid = 1'b1;
      end else if (header_queue.size() > 0 && !reset_active) begin
        header = header_queue.pop_front();
        in_valid = 1'b1;
      end else begin
        in_valid = ($urandom_range(99) < header_percent);
      end
    end
    in_hv   = header.hv;
    in_ls   = header.ls;
    in_meta = header.meta;

    // Expected outputs
    if (in_valid && !reset_active) begin
      want = predict(header);
      want.due = cycle + LAT;
      if (header.published) begin
        published_checked++;
        if (want.hash != header.published_hash) begin
          errors++;
          $error("reference model gives %08h for %s, published %08h", want.hash, header.what,
                 header.published_hash);
        end
        want.hash = header.published_hash;
      end
      if (header.ls[`DFC_LS_FATE+:2] == `DFC_FATE_RSS) begin
        int rss_context = int'(header.ls[`DFC_LS_QUEUE+:6]);
        bit [15:0] flags = {header.hv[8*`DFC_HV_PFLAGS+:8], header.hv[8*(`DFC_HV_PFLAGS+1)+:8]};
        if (rss_context < CONTEXTS) begin
          type_seen[model_type[rss_context]][flags[`DFC_PF_TUNNEL]]++;
          if (want.valid) type_hashed[model_type[rss_context]][flags[`DFC_PF_TUNNEL]]++;
        end else begin
          missing_lookups++;
        end
      end
      expect_queue.push_back(want);
    end

    marker_last = marker;
    rst_last = reset_active;
    slot_pos = (slot_pos + 1) % FRAME;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      check_outputs();
      check_handshake();
      drive_cycle();
    end
  endtask

  task automatic run_until_updated();
    while (request_queue.size() > 0 || header_queue.size() > 0) run(1);
    run(LAT + 2);
  endtask

  // Published vectors: check the reference, then the unit
  task automatic published_vectors();
    key_t key;
    bit [7:0] tuple[$];
    for (int b = 0; b < KEY_BYTES; b++) key[8*b+:8] = standard_key[b];

    for (int v = 0; v < 5; v++) begin
      tuple = {};
      for (int b = 3; b >= 0; b--) tuple.push_back(v4_src[v][8*b+:8]);
      for (int b = 3; b >= 0; b--) tuple.push_back(v4_dst[v][8*b+:8]);
      if (toeplitz(key, tuple) != v4_hash_addr[v]) begin
        errors++;
        $error("reference model fails IPv4 vector %0d", v);
      end
      tuple.push_back(v4_sport[v][15:8]);
      tuple.push_back(v4_sport[v][7:0]);
      tuple.push_back(v4_dport[v][15:8]);
      tuple.push_back(v4_dport[v][7:0]);
      if (toeplitz(key, tuple) != v4_hash_ports[v]) begin
        errors++;
        $error("reference model fails IPv4 vector %0d with ports", v);
      end
    end
    for (int v = 0; v < 3; v++) begin
      tuple = {};
      for (int b = 15; b >= 0; b--) tuple.push_back(v6_src[v][8*b+:8]);
      for (int b = 15; b >= 0; b--) tuple.push_back(v6_dst[v][8*b+:8]);
      if (toeplitz(key, tuple) != v6_hash_addr[v]) begin
        errors++;
        $error("reference model fails IPv6 vector %0d", v);
      end
    end
    $display("tb_rss: reference model checked against the published vectors");

    for (int first = 0; first < 8; first += PUBLISHED_BATCH) begin
      // Load the standard key and full tables
      for (int p = first; p < first + PUBLISHED_BATCH; p++) begin
        int rss_context = PUBLISHED_BASE + p - first;
        request_queue.push_back(key_request(rss_context, key, published_types[p]));
        for (int g = 0; g < GROUPS; g++) request_queue.push_back(table_request(rss_context, g));
      end
      run_until_updated();

      // Each vector in the outer layer and, under a tunnel, in the inner one
      for (int p = first; p < first + PUBLISHED_BATCH; p++) begin
        bit [3:0] hash_type = published_types[p];
        int count = hash_type[0] ? 5 : 3;
        for (int v = 0; v < count; v++) begin
          header_t header = header_for(PUBLISHED_BASE + p - first, hash_type);
          int base = hash_type[3] ? `DFC_HV_INNER : `DFC_HV_OUTER;
          set_layer(header.hv, base, hash_type[0] ? L3_IPV4 : L3_IPV6, `DFC_L4_TCP);
          if (hash_type[0]) begin
            put_bytes(header.hv, base + `DFC_L_SRC + 12, 128'(v4_src[v]), 4);
            put_bytes(header.hv, base + `DFC_L_DST + 12, 128'(v4_dst[v]), 4);
            header.published_hash = hash_type[2] ? v4_hash_ports[v] : v4_hash_addr[v];
          end else begin
            put_bytes(header.hv, base + `DFC_L_SRC, v6_src[v], 16);
            put_bytes(header.hv, base + `DFC_L_DST, v6_dst[v], 16);
            header.published_hash = hash_type[2] ? v6_hash_ports[v] : v6_hash_addr[v];
          end
          put_bytes(header.hv, base + `DFC_L_SPORT, 128'(hash_type[0] ? v4_sport[v] : v6_sport[v]), 2);
          put_bytes(header.hv, base + `DFC_L_DPORT, 128'(hash_type[0] ? v4_dport[v] : v6_dport[v]), 2);
          header.published = 1'b1;
          header.what = $sformatf("published %s vector %0d, type %h", hash_type[0] ? "IPv4" : "IPv6",
                                  v, hash_type);
          header_queue.push_back(header);
        end
      end
      run_until_updated();
    end
  endtask

  // Keys for every hash type, and tables
  task automatic load_contexts();
    for (int c = 0; c < 16; c++) begin
      request_queue.push_back(key_request(c, random_key(), 4'(c)));
      for (int g = 0; g < GROUPS; g++) request_queue.push_back(table_request(c, g));
    end
    for (int c = 16; c < CONTEXTS; c++) begin
      if (c >= PUBLISHED_BASE && c < PUBLISHED_BASE + 8) continue;
      request_queue.push_back(key_request(c, random_key(), 4'($urandom())));
      for (int n = 0; n < 3; n++) request_queue.push_back(table_request(c, $urandom_range(GROUPS - 1)));
    end
    run_until_updated();
  endtask

  // Random updates between headers
  task automatic random_updates(input int frames);
    for (int f = 0; f < frames; f++) begin
      for (int s = 0; s < 2; s++) begin
        case ($urandom_range(9))
          0, 1, 2, 3: request_queue.push_back(table_request(random_context(0, CONTEXTS - 1),
                                                           $urandom_range(GROUPS - 1)));
          4, 5, 6:    request_queue.push_back(key_request(random_context(0, CONTEXTS - 1),
                                                         random_key(), 4'($urandom())));
          7:          request_queue.push_back(other_request());
          default:    ;
        endcase
      end
      while (request_queue.size() > 2) run(1);
      if (f % 100 == 99) begin
        $display("tb_rss: cycle %0d, %0d headers checked, %0d updates taken", cycle,
                 headers_checked, updates_taken);
      end
    end
    run_until_updated();
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: no finish after %0d cycles", MAX_CYCLES);
    end
  end

  initial begin
    int missing;

    rst = 1'b1;
    in_valid = 1'b0;
    in_upd = 1'b0;
    in_meta = '0;
    in_hv = '0;
    in_ls = '0;
    upd_valid = 1'b0;
    upd_target = '0;
    upd_stage = '0;
    upd_op = '0;
    upd_addr = '0;
    upd_vis_we = '0;
    upd_vis_val = '0;
    upd_mask = '0;
    upd_data = '0;
    slot_pos = 0;
    header_percent = 90;
    rss_percent = 70;
    context_low = 0;
    context_high = CONTEXTS - 1;
    reset_active = 1'b0;
    reset_left = 0;
    reset_after_table = 1'b0;
    reset_at = 1;
    reset_length = FRAME;
    focus_pending = 1'b0;
    marker_last = 1'b0;
    rst_last = 1'b1;
    quiet_left = 0;
    junk_headers = 0;
    foreach (model_key[c]) model_key[c] = '0;
    model_reset();

    // Reset from random state, with an update in the first cycle after the
    // reset copies
    $display("tb_rss: reset, then a key write in the first cycle the unit takes");
    run(3 * FRAME);

    // Tables read empty before they are written
    $display("tb_rss: headers on contexts not yet written");
    run(8 * FRAME);

    $display("tb_rss: published vectors");
    published_vectors();

    $display("tb_rss: keys and tables for every hash type");
    load_contexts();

    $display("tb_rss: random updates between headers");
    random_updates(400);

    $display("tb_rss: non-RSS fates only");
    rss_percent = 0;
    random_updates(20);
    rss_percent = 70;

    $display("tb_rss: reset with a table write in flight");
    reset_after_table = 1'b1;
    request_queue.push_back(table_request($urandom_range(CONTEXTS - 1), $urandom_range(GROUPS - 1)));
    while (reset_after_table || reset_active) run(1);
    run(8 * FRAME);

    $display("tb_rss: traffic and updates after reset");
    random_updates(200);
    run(2 * FRAME);

    // Every hash type must have been met with and without a tunnel
    missing = 0;
    for (int t = 0; t < 16; t++) begin
      for (int tunnel = 0; tunnel < 2; tunnel++) begin
        if (type_seen[t][tunnel] == 0 || ((t & 3) != 0 && type_hashed[t][tunnel] == 0)) begin
          missing++;
          $error("hash type %h with tunnel %0d: %0d headers, %0d hashed", t, tunnel,
                 type_seen[t][tunnel], type_hashed[t][tunnel]);
        end
      end
    end
    errors += missing;
    if (junk_headers == 0) begin
      errors++;
      $error("no header was driven while the reset copy was high");
    end

    // A reduced run must have sent enough updates and headers past the last context
    if (CONTEXTS < CONTEXT_SLOTS &&
        (missing_updates < MIN_MISSING || missing_lookups < MIN_MISSING)) begin
      errors++;
      $error("only %0d updates and %0d headers named missing contexts", missing_updates,
             missing_lookups);
    end

    $display("tb_rss: %0d cycles, %0d headers checked (%0d hashed, %0d published), %0d updates",
             cycle, headers_checked, hashed_checked, published_checked, updates_taken);
    $display("tb_rss: %0d headers next to updates (%0d in the written group), %0d resets",
             focus_headers, focus_group_hits, resets_done);
    $display("tb_rss: %0d headers while the reset copy was high", junk_headers);
    $display("tb_rss: %0d contexts, %0d updates and %0d headers to missing contexts", CONTEXTS,
             missing_updates, missing_lookups);
    $display("tb_rss: %0d testbench errors, %0d assertion failures in the checkers", errors,
             dfc_check_pkg::failures);
    if (errors == 0 && dfc_check_pkg::failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_rss: %0d errors, %0d assertion failures", errors, dfc_check_pkg::failures);
    end
  end

endmodule
