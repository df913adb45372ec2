// Top-level smoke testbench

`include "dfc_defs.vh"

module tb_core;

  localparam int INSTANCES = 2;
  localparam int PORTS = 2;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int SETTLE_CYCLES = 40;
  localparam int QUEUE_DEPTH = 4;
  localparam int HELD_COMMIT_CYCLES = 1000;

  // Build parameters as the interface specification lists them
  localparam int STAGES[INSTANCES] = '{4, 1};
  localparam int RULES[INSTANCES] = '{1024, 512};
  localparam int BUCKETS[INSTANCES] = '{1024, 512};
  localparam int LATENCY[INSTANCES] = '{64, 34};
  localparam string NAME[INSTANCES] = '{"rx", "tx"};

  // Identification, version 1.0
  localparam logic [31:0] BLOCK_ID = 32'h44464310;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_SIZES = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_VXLAN_PORT = 12'h020;
  localparam logic [11:0] REG_PORT0_CFG = 12'h030;
  localparam logic [11:0] REG_PORT1_CFG = 12'h034;
  localparam logic [11:0] REG_P0_STARTED = 12'h100;
  localparam logic [11:0] REG_P1_STARTED = 12'h120;
  localparam logic [11:0] REG_CMD_DONE = 12'h140;
  localparam logic [11:0] REG_COMMITS = 12'h160;
  localparam logic [11:0] REG_STASH_USED = 12'h168;
  localparam logic [11:0] REG_STASH_STAGE = 12'h170;
  localparam logic [11:0] REG_UNLISTED = 12'h0FC;

  typedef logic [7:0] byte_t;

  typedef struct {
    int           due;
    logic [127:0] record;
  } result_t;

  typedef struct {
    logic [15:0] seq;
    logic        frame_err;
    logic [63:0] ts;
  } header_t;

  // Clock, resets and time
  logic            clk = 1'b0;
  logic            por;
  logic            rst              [INSTANCES];
  logic    [ 63:0] time_ns;
  logic    [ 63:0] time_before;
  logic            time_held = 1'b0;
  int              cycle = 0;

  // Taps
  logic            tap_valid        [INSTANCES] [PORTS];
  logic    [511:0] tap_data         [INSTANCES] [PORTS];
  logic    [ 63:0] tap_keep         [INSTANCES] [PORTS];
  logic            tap_last         [INSTANCES] [PORTS];
  logic            tap_user         [INSTANCES] [PORTS];

  // Command ring and completions
  logic            cmd_valid        [INSTANCES];
  logic            cmd_ready        [INSTANCES];
  logic    [255:0] cmd_data         [INSTANCES];
  logic            cmd_last         [INSTANCES];
  logic            cpl_valid        [INSTANCES];
  logic            cpl_ready        [INSTANCES];
  logic    [255:0] cpl_data         [INSTANCES];

  // Results and interrupts
  logic            res_valid        [INSTANCES];
  logic    [127:0] res_data         [INSTANCES];
  logic            irq              [INSTANCES];

  // Register port
  logic            awvalid          [INSTANCES];
  logic            awready          [INSTANCES];
  logic    [ 11:0] awaddr           [INSTANCES];
  logic            wvalid           [INSTANCES];
  logic            wready           [INSTANCES];
  logic    [ 31:0] wdata            [INSTANCES];
  logic    [  3:0] wstrb            [INSTANCES];
  logic            bvalid           [INSTANCES];
  logic            bready           [INSTANCES];
  logic    [  1:0] bresp            [INSTANCES];
  logic            arvalid          [INSTANCES];
  logic            arready          [INSTANCES];
  logic    [ 11:0] araddr           [INSTANCES];
  logic            rvalid           [INSTANCES];
  logic            rready           [INSTANCES];
  logic    [ 31:0] rdata            [INSTANCES];
  logic    [  1:0] rresp            [INSTANCES];

  // Reference model state
  int              slot             [INSTANCES];
  logic    [ 15:0] seq_count        [INSTANCES] [PORTS];
  logic            in_frame         [INSTANCES] [PORTS];
  logic            capturing        [INSTANCES] [PORTS];
  header_t         open_header      [INSTANCES] [PORTS];
  logic            done_valid       [INSTANCES] [PORTS];
  header_t         done_header      [INSTANCES] [PORTS];
  header_t         waiting          [INSTANCES] [PORTS] [$];
  result_t         expected         [INSTANCES] [    $];
  logic    [ 11:0] default_queue    [INSTANCES] [PORTS];
  logic    [ 63:0] commit_at        [INSTANCES];
  logic            base_epoch       [INSTANCES];
  int              started          [INSTANCES] [PORTS];
  int              accepted         [INSTANCES] [PORTS];
  int              refused          [INSTANCES] [PORTS];
  int              frame_errors     [INSTANCES] [PORTS];
  int              results_seen     [INSTANCES];
  int              failures = 0;

  // DUT
  dfc_top u_dut (
      .clk              (clk),
      .por              (por),
      .rx_rst           (rst[0]),
      .tx_rst           (rst[1]),
      .time_ns          (time_ns),
      .s_rx_port0_tvalid(tap_valid[0][0]),
      .s_rx_port0_tdata (tap_data[0][0]),
      .s_rx_port0_tkeep (tap_keep[0][0]),
      .s_rx_port0_tlast (tap_last[0][0]),
      .s_rx_port0_tuser (tap_user[0][0]),
      .s_rx_port1_tvalid(tap_valid[0][1]),
      .s_rx_port1_tdata (tap_data[0][1]),
      .s_rx_port1_tkeep (tap_keep[0][1]),
      .s_rx_port1_tlast (tap_last[0][1]),
      .s_rx_port1_tuser (tap_user[0][1]),
      .s_rx_cmd_tvalid  (cmd_valid[0]),
      .s_rx_cmd_tready  (cmd_ready[0]),
      .s_rx_cmd_tdata   (cmd_data[0]),
      .s_rx_cmd_tlast   (cmd_last[0]),
      .m_rx_cpl_tvalid  (cpl_valid[0]),
      .m_rx_cpl_tready  (cpl_ready[0]),
      .m_rx_cpl_tdata   (cpl_data[0]),
      .m_rx_res_tvalid  (res_valid[0]),
      .m_rx_res_tdata   (res_data[0]),
      .s_rx_axil_awvalid(awvalid[0]),
      .s_rx_axil_awready(awready[0]),
      .s_rx_axil_awaddr (awaddr[0]),
      .s_rx_axil_wvalid (wvalid[0]),
      .s_rx_axil_wready (wready[0]),
      .s_rx_axil_wdata  (wdata[0]),
      .s_rx_axil_wstrb  (wstrb[0]),
      .s_rx_axil_bvalid (bvalid[0]),
      .s_rx_axil_bready (bready[0]),
      .s_rx_axil_bresp  (bresp[0]),
      .s_rx_axil_arvalid(arvalid[0]),
      .s_rx_axil_arready(arready[0]),
      .s_rx_axil_araddr (araddr[0]),
      .s_rx_axil_rvalid (rvalid[0]),
      .s_rx_axil_rready (rready[0]),
      .s_rx_axil_rdata  (rdata[0]),
      .s_rx_axil_rresp  (rresp[0]),
      .rx_irq           (irq[0]),
      .s_tx_port0_tvalid(tap_valid[1][0]),
      .s_tx_port0_tdata (tap_data[1][0]),
      .s_tx_port0_tkeep (tap_keep[1][0]),
      .s_tx_port0_tlast (tap_last[1][0]),
      .s_tx_port0_tuser (tap_user[1][0]),
      .s_tx_port1_tvalid(tap_valid[1][1]),
      .s_tx_port1_tdata (tap_data[1][1]),
      .s_tx_port1_tkeep (tap_keep[1][1]),
      .s_tx_port1_tlast (tap_last[1][1]),
      .s_tx_port1_tuser (tap_user[1][1]),
      .s_tx_cmd_tvalid  (cmd_valid[1]),
      .s_tx_cmd_tready  (cmd_ready[1]),
      .s_tx_cmd_tdata   (cmd_data[1]),
      .s_tx_cmd_tlast   (cmd_last[1]),
      .m_tx_cpl_tvalid  (cpl_valid[1]),
      .m_tx_cpl_tready  (cpl_ready[1]),
      .m_tx_cpl_tdata   (cpl_data[1]),
      .m_tx_res_tvalid  (res_valid[1]),
      .m_tx_res_tdata   (res_data[1]),
      .s_tx_axil_awvalid(awvalid[1]),
      .s_tx_axil_awready(awready[1]),
      .s_tx_axil_awaddr (awaddr[1]),
      .s_tx_axil_wvalid (wvalid[1]),
      .s_tx_axil_wready (wready[1]),
      .s_tx_axil_wdata  (wdata[1]),
      .s_tx_axil_wstrb  (wstrb[1]),
      .s_tx_axil_bvalid (bvalid[1]),
      .s_tx_axil_bready (bready[1]),
      .s_tx_axil_bresp  (bresp[1]),
      .s_tx_axil_arvalid(arvalid[1]),
      .s_tx_axil_arready(arready[1]),
      .s_tx_axil_araddr (araddr[1]),
      .s_tx_axil_rvalid (rvalid[1]),
      .s_tx_axil_rready (rready[1]),
      .s_tx_axil_rdata  (rdata[1]),
      .s_tx_axil_rresp  (rresp[1]),
      .tx_irq           (irq[1])
  );

  // Clock
  always #5 clk = !clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Nanosecond time bus, stable from one rising edge to the next
  always @(posedge clk) begin
    if (!time_held) time_ns <= time_ns + 64'd3;
  end

  // Expected result record of a frame that matches no rule
  function automatic logic [127:0] expected_record(int inst, int port, header_t header);
    logic [127:0] record;
    record = '0;
    record[79:64] = header.seq;
    record[111] = port[0];
    record[120] = base_epoch[inst] ^ (header.ts >= commit_at[inst]);
    if (header.frame_err) begin
      record[93:92] = 2'd1;
      record[112]   = 1'b1;
    end else begin
      record[93:92] = 2'd0;
      record[91:80] = default_queue[inst][port];
    end
    return record;
  endfunction

  // A window beat flags the frame with tuser, or when it is partly kept and
  // not the last
  function automatic logic window_error(int inst, int port);
    return tap_user[inst][port] || (!tap_last[inst][port] && tap_keep[inst][port] != '1);
  endfunction

  // Model one instance for the cycle just sampled
  task automatic model_cycle(int inst);
    int owner;
    header_t header;

    if (rst[inst]) begin
      slot[inst] = 0;
      for (int port = 0; port < PORTS; port++) begin
        seq_count[inst][port]  = '0;
        capturing[inst][port]  = 1'b0;
        done_valid[inst][port] = 1'b0;
        waiting[inst][port].delete();
        if (tap_valid[inst][port]) in_frame[inst][port] = !tap_last[inst][port];
      end
      for (int port = 0; port < PORTS; port++) begin
        default_queue[inst][port] = '0;
        started[inst][port] = 0;
        accepted[inst][port] = 0;
        refused[inst][port] = 0;
        frame_errors[inst][port] = 0;
      end
      commit_at[inst]  = '1;
      base_epoch[inst] = 1'b0;
      expected[inst].delete();
      return;
    end

    // Headers finished last cycle enter their queues
    for (int port = 0; port < PORTS; port++) begin
      if (done_valid[inst][port]) begin
        if (waiting[inst][port].size() == QUEUE_DEPTH) begin
          refused[inst][port]++;
        end else begin
          waiting[inst][port].push_back(done_header[inst][port]);
        end
      end
      done_valid[inst][port] = 1'b0;
    end

    // The owner of this slot takes its oldest header
    if (slot[inst] != 15 && slot[inst] != 31) begin
      owner = (slot[inst] < 15) ? (slot[inst] % 2) : (1 - slot[inst] % 2);
      if (waiting[inst][owner].size() > 0) begin
        header = waiting[inst][owner].pop_front();
        accepted[inst][owner]++;
        if (header.frame_err) frame_errors[inst][owner]++;
        expected[inst].push_back('{due: cycle + LATENCY[inst],
                                 record: expected_record(inst, owner, header)});
      end
    end
    slot[inst] = (slot[inst] + 1) % 32;

    // Follow the taps
    for (int port = 0; port < PORTS; port++) begin
      if (!tap_valid[inst][port]) continue;
      if (!in_frame[inst][port]) begin
        started[inst][port]++;
        open_header[inst][port] = '{
            seq: seq_count[inst][port],
            frame_err: window_error(inst, port),
            ts: time_before
        };
        seq_count[inst][port]++;
        capturing[inst][port] = !tap_last[inst][port];
        if (tap_last[inst][port]) begin
          done_valid[inst][port]  = 1'b1;
          done_header[inst][port] = open_header[inst][port];
        end
      end else if (capturing[inst][port]) begin
        open_header[inst][port].frame_err |= window_error(inst, port);
        capturing[inst][port]   = 1'b0;
        done_valid[inst][port]  = 1'b1;
        done_header[inst][port] = open_header[inst][port];
      end
      in_frame[inst][port] = !tap_last[inst][port];
    end
  endtask

  // Compare results with the model
  task automatic check_results(int inst);
    result_t want;
    if (rst[inst]) return;
    if (res_valid[inst]) begin
      results_seen[inst]++;
      if (expected[inst].size() == 0) begin
        failures++;
        $error("%s: unexpected result %h at cycle %0d", NAME[inst], res_data[inst], cycle);
        return;
      end
      want = expected[inst].pop_front();
      if (want.due != cycle) begin
        failures++;
        $error("%s: result seq %0d at cycle %0d, expected at %0d", NAME[inst],
               res_data[inst][79:64], cycle, want.due);
      end
      if (res_data[inst] !== want.record) begin
        failures++;
        $error("%s: result %h, expected %h", NAME[inst], res_data[inst], want.record);
      end
    end else if (expected[inst].size() > 0 && expected[inst][0].due <= cycle) begin
      want = expected[inst].pop_front();
      failures++;
      $error("%s: missing result seq %0d due at cycle %0d", NAME[inst], want.record[79:64],
             want.due);
    end
  endtask

  // Check every instance on each rising edge
  always @(posedge clk) begin
    if (por) begin
      for (int inst = 0; inst < INSTANCES; inst++) begin
        for (int port = 0; port < PORTS; port++) in_frame[inst][port] = 1'b0;
      end
    end
    for (int inst = 0; inst < INSTANCES; inst++) begin
      check_results(inst);
      model_cycle(inst);
      if (cycle > 0 && rst[inst] && (awready[inst] || wready[inst] || arready[inst] || cmd_ready[inst] ||
                        res_valid[inst] || cpl_valid[inst] || bvalid[inst] || rvalid[inst])) begin
        failures++;
        $error("%s: a port is ready or valid during reset", NAME[inst]);
      end
    end

    // A frame takes the time of the cycle before its first beat
    time_before = time_ns;
  end

  // Build an IPv4 UDP frame of LENGTH bytes
  function automatic void build_frame(ref byte_t frame[$], input int length, input int tag);
    int ip_length;
    int udp_length;
    frame.delete();
    ip_length = length - 14;
    udp_length = ip_length - 20;
    // Ethernet
    frame = '{8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02};
    frame.push_back(8'h08);
    frame.push_back(8'h00);
    // IPv4
    frame.push_back(8'h45);
    frame.push_back(8'h00);
    frame.push_back(ip_length[15:8]);
    frame.push_back(ip_length[7:0]);
    frame.push_back(tag[15:8]);
    frame.push_back(tag[7:0]);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'h40);
    frame.push_back(8'd17);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'd10);
    frame.push_back(8'd0);
    frame.push_back(8'd0);
    frame.push_back(tag[7:0]);
    frame.push_back(8'd10);
    frame.push_back(8'd0);
    frame.push_back(8'd1);
    frame.push_back(8'd1);
    // UDP, away from the tunnel ports
    frame.push_back(8'h30);
    frame.push_back(tag[7:0]);
    frame.push_back(8'h00);
    frame.push_back(8'd53);
    frame.push_back(udp_length[15:8]);
    frame.push_back(udp_length[7:0]);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    while (frame.size() < length) frame.push_back(byte_t'($urandom));
  endfunction

  // Drive one frame on a tap, one beat per cycle. Beat SHORT_BEAT, if any,
  // keeps only its low SHORT_KEEP bytes.
  task automatic send_frame(int inst, int port, int length, logic error, int short_beat = -1,
                            int short_keep = 40);
    byte_t frame[$];
    int beats;
    build_frame(frame, length, started[inst][port]);
    beats = (length + 63) / 64;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      tap_valid[inst][port] = 1'b1;
      tap_last[inst][port]  = (beat == beats - 1);
      tap_user[inst][port]  = error && (beat == 0);
      for (int lane = 0; lane < 64; lane++) begin
        int index = 64 * beat + lane;
        tap_keep[inst][port][lane] = (index < length) && (beat != short_beat || lane < short_keep);
        tap_data[inst][port][8*lane+:8] = (index < length) ? frame[index] : byte_t'($urandom);
      end
    end
    @(negedge clk);
    tap_valid[inst][port] = 1'b0;
    tap_last[inst][port]  = 1'b0;
    tap_user[inst][port]  = 1'b0;
    tap_keep[inst][port]  = '0;
  endtask

  // A few frames of mixed length on one tap
  task automatic tap_traffic(int inst, int port, int frames);
    for (int n = 0; n < frames; n++) begin
      int length = 64 + ($urandom % 200);
      int gap = $urandom % 6;
      send_frame(inst, port, length, (n == 2));
      repeat (gap) @(negedge clk);
    end
  endtask

  // Single-beat frames on every cycle, to fill a queue
  task automatic tap_burst(int inst, int port, int frames);
    for (int n = 0; n < frames; n++) begin
      byte_t frame[$];
      build_frame(frame, 64, started[inst][port]);
      @(negedge clk);
      tap_valid[inst][port] = 1'b1;
      tap_last[inst][port]  = 1'b1;
      tap_user[inst][port]  = 1'b0;
      tap_keep[inst][port]  = '1;
      for (int lane = 0; lane < 64; lane++) tap_data[inst][port][8*lane+:8] = frame[lane];
    end
    @(negedge clk);
    tap_valid[inst][port] = 1'b0;
    tap_last[inst][port]  = 1'b0;
  endtask

  // Write address and data channels
  task automatic send_aw(int inst);
    awvalid[inst] = 1'b1;
    do @(posedge clk); while (!awready[inst]);
    @(negedge clk);
    awvalid[inst] = 1'b0;
  endtask

  task automatic send_w(int inst);
    wvalid[inst] = 1'b1;
    do @(posedge clk); while (!wready[inst]);
    @(negedge clk);
    wvalid[inst] = 1'b0;
  endtask

  // Register write, AW and W together (0), AW first (1) or W first (2)
  task automatic reg_write(int inst, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           int order = 0);
    @(negedge clk);
    awaddr[inst] = addr;
    wdata[inst]  = data;
    wstrb[inst]  = strb;
    bready[inst] = 1'b1;
    case (order)
      1: begin
        send_aw(inst);
        send_w(inst);
      end
      2: begin
        send_w(inst);
        send_aw(inst);
      end
      default: begin
        fork
          send_aw(inst);
          send_w(inst);
        join
      end
    endcase
    while (!bvalid[inst]) @(negedge clk);
    if (bresp[inst] != 2'b00) begin
      failures++;
      $error("%s: write response %0d at %h", NAME[inst], bresp[inst], addr);
    end
    @(negedge clk);
    bready[inst] = 1'b0;
  endtask

  // Register read
  task automatic reg_read(int inst, logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr[inst]  = addr;
    arvalid[inst] = 1'b1;
    do @(posedge clk); while (!arready[inst]);
    @(negedge clk);
    arvalid[inst] = 1'b0;
    rready[inst]  = 1'b1;
    while (!rvalid[inst]) @(negedge clk);
    data = rdata[inst];
    if (rresp[inst] != 2'b00) begin
      failures++;
      $error("%s: read response %0d at %h", NAME[inst], rresp[inst], addr);
    end
    @(negedge clk);
    rready[inst] = 1'b0;
  endtask

  task automatic expect_reg(int inst, logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] got;
    reg_read(inst, addr, got);
    if (got !== want) begin
      failures++;
      $error("%s: %s reads %h, expected %h", NAME[inst], what, got, want);
    end else begin
      $display("%s: %s = %h", NAME[inst], what, got);
    end
  endtask

  // Send a command of one beat and check that it completes OK
  task automatic single_beat_command(int inst, logic [7:0] opcode, logic [255:0] beat);
    logic [15:0] tag;
    beat[7:0] = opcode;
    beat[15:8] = 8'd1;
    tag = beat[31:16];
    @(negedge clk);
    cmd_data[inst]  = beat;
    cmd_last[inst]  = 1'b1;
    cmd_valid[inst] = 1'b1;
    do @(posedge clk); while (!cmd_ready[inst]);
    @(negedge clk);
    cmd_valid[inst] = 1'b0;
    cmd_last[inst]  = 1'b0;
    cpl_ready[inst] = 1'b1;
    while (!cpl_valid[inst]) @(negedge clk);
    if (cpl_data[inst][7:0] !== opcode || cpl_data[inst][15:8] !== `DFC_ST_OK ||
        cpl_data[inst][31:16] !== tag || cpl_data[inst][255:192] !== '0) begin
      failures++;
      $error("%s: completion %h of opcode %h", NAME[inst], cpl_data[inst][63:0], opcode);
    end else begin
      $display("%s: opcode %h tag %h completed OK at time %0d", NAME[inst], opcode, tag, time_ns);
    end
    @(negedge clk);
    cpl_ready[inst] = 1'b0;
  endtask

  // NOP
  task automatic nop_command(int inst, logic [15:0] tag);
    logic [255:0] beat;
    beat = '0;
    beat[31:16] = tag;
    single_beat_command(inst, `DFC_OP_NOP, beat);
  endtask

  // DEFAULT of one group, answered once written
  task automatic default_command(int inst, logic [15:0] tag, logic [1:0] stage, logic [3:0] group,
                                 logic [95:0] action);
    logic [255:0] beat;
    beat = '0;
    beat[31:16] = tag;
    beat[33:32] = stage;
    beat[67:64] = group;
    beat[191:96] = action;
    single_beat_command(inst, `DFC_OP_DEFAULT, beat);
  endtask

  // COMMIT with time T, answered once the switch is done
  task automatic commit_command(int inst, logic [15:0] tag, logic [63:0] switch_time);
    logic [255:0] beat;
    beat = '0;
    beat[31:16] = tag;
    beat[127:64] = switch_time;
    $display("%s: COMMIT tag %h at time %0d", NAME[inst], tag, switch_time);
    single_beat_command(inst, `DFC_OP_COMMIT, beat);
  endtask

  // Return just before the cycle whose time is WHEN. A frame sent next
  // starts in that cycle and is stamped WHEN - 3.
  task automatic wait_time(logic [63:0] when);
    do @(negedge clk); while (time_ns + 64'd3 < when);
    if (time_ns + 64'd3 != when) begin
      failures++;
      $error("time %0d already passed", when);
    end
  endtask

  // Frames around a timed commit, one stamped exactly T and one just before
  task automatic commit_phase();
    logic [63:0] switch_time;
    switch_time = time_ns + 64'd600;
    for (int inst = 0; inst < INSTANCES; inst++) commit_at[inst] = switch_time;
    fork
      commit_command(0, 16'h0C01, switch_time);
      commit_command(1, 16'h0C02, switch_time);
      begin
        tap_traffic(0, 0, 3);
        wait_time(switch_time + 64'd3);
        send_frame(0, 0, 64, 1'b0);
        tap_traffic(0, 0, 3);
      end
      begin
        tap_traffic(0, 1, 3);
        wait_time(switch_time);
        send_frame(0, 1, 130, 1'b0);
        tap_traffic(0, 1, 3);
      end
      begin
        tap_traffic(1, 0, 3);
        wait_time(switch_time);
        send_frame(1, 0, 64, 1'b0);
        tap_traffic(1, 0, 3);
      end
      begin
        tap_traffic(1, 1, 3);
        wait_time(switch_time + 64'd3);
        send_frame(1, 1, 150, 1'b0);
        tap_traffic(1, 1, 3);
      end
    join
  endtask

  // Commit whose time bus stops at exactly T, with no frame waiting. A held
  // or stepped clock can stay at T, and the switch must not need it to pass.
  task automatic held_time_commit();
    logic [63:0] switch_time;
    logic [31:0] commits_before[INSTANCES];
    logic [31:0] commits_after;
    logic [63:0] done_time[INSTANCES];
    bit done[INSTANCES];
    int held_cycles;

    for (int inst = 0; inst < INSTANCES; inst++) begin
      reg_read(inst, REG_COMMITS, commits_before[inst]);
      done[inst] = 1'b0;
    end

    // Start from the epoch the last commit left active
    switch_time = time_ns + 64'd600;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      base_epoch[inst] = base_epoch[inst] ^ (commit_at[inst] != '1);
      commit_at[inst]  = switch_time;
    end

    fork
      begin
        commit_command(0, 16'h0C11, switch_time);
        done_time[0] = time_ns;
        done[0] = 1'b1;
      end
      begin
        commit_command(1, 16'h0C12, switch_time);
        done_time[1] = time_ns;
        done[1] = 1'b1;
      end
      begin
        // Stop the time bus once it shows T
        wait_time(switch_time);
        @(negedge clk);
        time_held = 1'b1;
        $display("time bus held at %0d", time_ns);
        held_cycles = 0;
        while (!(done[0] && done[1])) begin
          @(negedge clk);
          held_cycles++;
          if (held_cycles > HELD_COMMIT_CYCLES) begin
            $display("TEST FAILED");
            $fatal(1, "commit not completed %0d cycles after the time bus stopped at T",
                   held_cycles);
          end
        end
        $display("commits completed %0d cycles after the time bus stopped", held_cycles);
        time_held = 1'b0;
      end
    join

    // Check neither switch came before T
    for (int inst = 0; inst < INSTANCES; inst++) begin
      if (done_time[inst] != switch_time) begin
        failures++;
        $error("%s: COMMIT completed at time %0d, the time bus stopped at %0d", NAME[inst],
               done_time[inst], switch_time);
      end
      reg_read(inst, REG_COMMITS, commits_after);
      if (commits_after !== commits_before[inst] + 1) begin
        failures++;
        $error("%s: COMMITS went from %0d to %0d", NAME[inst], commits_before[inst], commits_after);
      end
    end

    // Frames after the switch take the new epoch
    fork
      send_frame(0, 0, 64, 1'b0);
      send_frame(0, 1, 100, 1'b0);
      send_frame(1, 0, 64, 1'b0);
      send_frame(1, 1, 100, 1'b0);
    join
  endtask

  // Receive reset in mid-traffic while the transmit instance runs
  task automatic reset_phase();
    logic [31:0] id;
    @(negedge clk);
    fork
      tap_traffic(1, 0, 8);
      tap_traffic(1, 1, 8);
      begin
        // Frame cut by the reset, then one in the first cycle after it
        send_frame(0, 0, 300, 1'b0);
        @(negedge clk);
        send_frame(0, 0, 64, 1'b0);
        tap_traffic(0, 0, 3);
      end
      begin
        // Frame started during the reset and ended after it
        repeat (3) @(negedge clk);
        send_frame(0, 1, 200, 1'b0);
        tap_traffic(0, 1, 3);
      end
      begin
        repeat (2) @(negedge clk);
        rst[0] = 1'b1;
        repeat (5) @(negedge clk);
        rst[0] = 1'b0;
        // Read in the first cycle after the reset
        araddr[0] = REG_ID;
        arvalid[0] = 1'b1;
        @(posedge clk);
        if (!arready[0]) begin
          failures++;
          $error("rx: register port not ready in the first cycle after reset");
        end
        while (!arready[0]) @(posedge clk);
        @(negedge clk);
        arvalid[0] = 1'b0;
        rready[0]  = 1'b1;
        while (!rvalid[0]) @(negedge clk);
        id = rdata[0];
        @(negedge clk);
        rready[0] = 1'b0;
        if (id !== BLOCK_ID) begin
          failures++;
          $error("rx: ID reads %h in the first cycle after reset", id);
        end
      end
    join
  endtask

  // Partly kept beats inside and past the capture window
  task automatic partial_keep_phase(int inst);
    fork
      begin
        // First or second beat partly kept and not the last: frame error
        send_frame(inst, 0, 200, 1'b0, 0);
        send_frame(inst, 0, 200, 1'b0, 1, 63);
        send_frame(inst, 0, 150, 1'b0, 1, 1);
        // Partly kept last beat in the window: no error
        send_frame(inst, 0, 100, 1'b0);
        send_frame(inst, 0, 60, 1'b0);
      end
      begin
        // Partly kept beat past the window: no error
        send_frame(inst, 1, 250, 1'b0, 2);
        send_frame(inst, 1, 300, 1'b0, 3, 8);
        send_frame(inst, 1, 64, 1'b0);
      end
    join
  endtask

  // True when a receive result is due exactly LEAD cycles after this one
  function automatic bit result_due_in(int lead);
    foreach (expected[0][i]) begin
      if (expected[0][i].due == cycle + lead) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One-cycle reset while headers of both ports are in the pipeline. With
  // LEAD above 0 the reset waits for a cycle whose header is LEAD cycles from
  // its result, so that header sits at the end of the post section when the
  // units behind the ports are still in reset.
  task automatic short_reset_phase(int delay, int lead = 0);
    fork
      tap_traffic(0, 0, 16);
      tap_traffic(0, 1, 16);
      tap_traffic(1, 0, 4);
      begin
        int waited;
        repeat (delay) @(negedge clk);
        waited = 0;
        while (lead > 0 && !result_due_in(
            lead
        ) && waited < SETTLE_CYCLES * 4) begin
          @(negedge clk);
          waited++;
        end
        if (lead > 0 && !result_due_in(lead)) begin
          failures++;
          $error("rx: no result due %0d cycles ahead to place the reset before", lead);
        end
        $display("rx: one-cycle reset at cycle %0d, %0d results due", cycle, expected[0].size());
        rst[0] = 1'b1;
        @(negedge clk);
        rst[0] = 1'b0;
      end
    join
  endtask

  // Wait until every expected result has come out
  task automatic drain();
    repeat (LATENCY[0] + SETTLE_CYCLES) @(negedge clk);
    for (int inst = 0; inst < INSTANCES; inst++) begin
      if (expected[inst].size() != 0) begin
        failures++;
        $error("%s: %0d results still missing", NAME[inst], expected[inst].size());
      end
    end
  endtask

  // Read the port statistics and compare them with the model
  task automatic check_statistics(int inst);
    logic [11:0] base;
    for (int port = 0; port < PORTS; port++) begin
      base = port ? REG_P1_STARTED : REG_P0_STARTED;
      expect_reg(inst, base + 12'h0, started[inst][port], $sformatf("P%0d_STARTED", port));
      expect_reg(inst, base + 12'h4, accepted[inst][port], $sformatf("P%0d_ACCEPTED", port));
      expect_reg(inst, base + 12'h8, refused[inst][port], $sformatf("P%0d_OVERFLOW", port));
      expect_reg(inst, base + 12'hC, frame_errors[inst][port], $sformatf("P%0d_FRAME_ERR", port));
      expect_reg(inst, base + 12'h10, 32'd0, $sformatf("P%0d_PARSE_ERR", port));
    end
  endtask

  initial begin
    logic [31:0] status;
    logic [ 7:0] irq_bits;

    // Idle inputs, all resets high
    por     = 1'b1;
    time_ns = 64'd1000;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      rst[inst] = 1'b1;
      cmd_valid[inst] = 1'b0;
      cmd_last[inst] = 1'b0;
      cmd_data[inst] = '0;
      cpl_ready[inst] = 1'b0;
      awvalid[inst] = 1'b0;
      awaddr[inst] = '0;
      wvalid[inst] = 1'b0;
      wdata[inst] = '0;
      wstrb[inst] = '0;
      bready[inst] = 1'b0;
      arvalid[inst] = 1'b0;
      araddr[inst] = '0;
      rready[inst] = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        tap_valid[inst][port] = 1'b0;
        tap_data[inst][port] = '0;
        tap_keep[inst][port] = '0;
        tap_last[inst][port] = 1'b0;
        tap_user[inst][port] = 1'b0;
        default_queue[inst][port] = '0;
        started[inst][port] = 0;
        accepted[inst][port] = 0;
        refused[inst][port] = 0;
        frame_errors[inst][port] = 0;
        in_frame[inst][port] = 1'b0;
      end
      results_seen[inst] = 0;
      commit_at[inst] = '1;
      base_epoch[inst] = 1'b0;
    end

    $display("reset");
    repeat (8) @(negedge clk);
    por = 1'b0;
    repeat (4) @(negedge clk);
    rst[0] = 1'b0;
    rst[1] = 1'b0;

    // Nothing comes out of an idle block
    $display("idle after reset");
    repeat (100) @(negedge clk);
    for (int inst = 0; inst < INSTANCES; inst++) begin
      if (irq[inst] !== 1'b0 || results_seen[inst] != 0 || cpl_valid[inst] !== 1'b0) begin
        failures++;
        $error("%s: not idle after reset", NAME[inst]);
      end
    end

    // Identification
    $display("identification registers");
    for (int inst = 0; inst < INSTANCES; inst++) begin
      expect_reg(inst, REG_ID, BLOCK_ID, "ID");
      expect_reg(inst, REG_BUILD, {16'd0, 8'(LATENCY[inst]), 4'(inst), 4'(STAGES[inst])}, "BUILD");
      expect_reg(inst, REG_SIZES, {16'(BUCKETS[inst]), 16'(RULES[inst])}, "SIZES");
      expect_reg(inst, REG_VXLAN_PORT, 32'd4789, "VXLAN_PORT");
      expect_reg(inst, REG_UNLISTED, 32'd0, "unlisted offset");
      expect_reg(inst, REG_STASH_USED, 32'd0, "STASH_USED");
      expect_reg(inst, REG_STASH_STAGE, 32'd0, "STASH_STAGE");
    end

    // Frames with the reset configuration
    $display("frames on every tap");
    fork
      tap_traffic(0, 0, 6);
      tap_traffic(0, 1, 6);
      tap_traffic(1, 0, 6);
      tap_traffic(1, 1, 6);
    join
    drain();

    // Port configuration, with strobes and either channel order
    $display("port configuration");
    reg_write(0, REG_PORT0_CFG, 32'hFFFF_FFFF, 4'hF);
    expect_reg(0, REG_PORT0_CFG, 32'h0FFF_000F, "PORT0_CFG all ones");
    reg_write(0, REG_PORT0_CFG, 32'h0ABC_0005, 4'hF, 1);
    expect_reg(0, REG_PORT0_CFG, 32'h0ABC_0005, "PORT0_CFG");
    reg_write(0, REG_PORT0_CFG, 32'h5512_3300, 4'b0100, 2);
    expect_reg(0, REG_PORT0_CFG, 32'h0A12_0005, "PORT0_CFG byte 2");
    default_queue[0][0] = 12'hA12;
    reg_write(1, REG_PORT1_CFG, 32'h0077_0003, 4'hF, 2);
    expect_reg(1, REG_PORT1_CFG, 32'h0077_0003, "PORT1_CFG");
    default_queue[1][1] = 12'h077;
    repeat (SETTLE_CYCLES) @(negedge clk);

    // Frames with the new default queues
    $display("frames after the configuration");
    fork
      tap_traffic(0, 0, 4);
      tap_traffic(0, 1, 4);
      tap_traffic(1, 0, 4);
      tap_traffic(1, 1, 4);
    join
    drain();

    // Overflow a queue on each instance
    $display("queue overflow");
    reg_write(0, REG_IRQ_ENABLE, 32'h0000_00FF, 4'hF);
    fork
      tap_burst(0, 0, 12);
      tap_burst(1, 1, 12);
    join
    drain();
    for (int inst = 0; inst < INSTANCES; inst++) begin
      if (refused[inst][inst] == 0) begin
        failures++;
        $error("%s: the burst overflowed nothing in the model", NAME[inst]);
      end
    end

    // Overflow and frame error status bits
    irq_bits = 8'h00;
    if (refused[0][0] > 0) irq_bits[0] = 1'b1;
    if (frame_errors[0][0] > 0) irq_bits[4] = 1'b1;
    if (frame_errors[0][1] > 0) irq_bits[5] = 1'b1;
    expect_reg(0, REG_IRQ_STATUS, {24'd0, irq_bits}, "IRQ_STATUS");
    if (irq[0] !== 1'b1) begin
      failures++;
      $error("rx: irq low with status %h enabled", irq_bits);
    end
    reg_write(0, REG_IRQ_STATUS, 32'h0000_00FF, 4'hF);
    expect_reg(0, REG_IRQ_STATUS, 32'd0, "IRQ_STATUS after clear");
    if (irq[0] !== 1'b0 || irq[1] !== 1'b0) begin
      failures++;
      $error("irq high after the clear");
    end

    // Commands
    $display("NOP commands");
    nop_command(0, 16'h1234);
    nop_command(1, 16'hBEEF);
    repeat (4) @(negedge clk);
    expect_reg(0, REG_CMD_DONE, 32'd1, "CMD_DONE");
    expect_reg(1, REG_CMD_DONE, 32'd1, "CMD_DONE");

    // Timed commit
    $display("timed commit");
    commit_phase();
    drain();
    expect_reg(0, REG_COMMITS, 32'd1, "COMMITS");
    expect_reg(1, REG_COMMITS, 32'd1, "COMMITS");
    expect_reg(0, REG_CMD_DONE, 32'd2, "CMD_DONE");

    // Reset of one instance in mid-traffic
    $display("receive reset in mid-traffic");
    reset_phase();
    drain();

    // Commit with the time bus held at T
    $display("commit with the time bus held at T");
    held_time_commit();
    drain();

    // Receive reset for one cycle in mid-traffic, at several slot phases
    $display("one-cycle receive reset in mid-traffic");
    for (int phase = 0; phase < 4; phase++) begin
      short_reset_phase(LATENCY[0] / 2 + 20 + 5 * phase);
      drain();
    end
    for (int lead = 1; lead <= `DFC_RST_TAIL + 2; lead++) begin
      short_reset_phase(LATENCY[0] / 2, lead);
      drain();
    end
    expect_reg(0, REG_STASH_STAGE, 32'd0, "STASH_STAGE after reset");

    // Partly kept beats
    $display("partly kept beats");
    for (int inst = 0; inst < INSTANCES; inst++) partial_keep_phase(inst);
    drain();

    // Statistics
    $display("statistics");
    for (int inst = 0; inst < INSTANCES; inst++) check_statistics(inst);

    // Start group defaults at every phase of the slot frame, so that some
    // request reaches the bus in the cycle of its update slot. The writes go
    // to the shadow epoch, which no later commit makes active.
    $display("group defaults at every slot phase");
    for (int delay = 0; delay < `DFC_SLOT_FRAME; delay++) begin
      logic [95:0] action;
      action = '0;
      action[`DFC_ACT_MARK_V] = 1'b1;
      action[`DFC_ACT_MARK+:32] = 32'(delay + 1);
      repeat (delay) @(negedge clk);
      default_command(0, 16'h4000 + 16'(delay), 2'(delay % STAGES[0]), 4'd15, action);
    end

    for (int inst = 0; inst < INSTANCES; inst++) begin
      $display("%s: %0d results checked", NAME[inst], results_seen[inst]);
    end
    $display("%0d errors in the testbench, %0d assertion failures in the checkers", failures,
             dfc_check_pkg::failures);
    if (failures == 0 && dfc_check_pkg::failures == 0 && results_seen[0] > 0 &&
        results_seen[1] > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_core: %0d errors, %0d assertion failures", failures, dfc_check_pkg::failures);
    end
  end

endmodule
