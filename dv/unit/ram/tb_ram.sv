// RAM wrapper testbench

module tb_ram_sp_port #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64,
    parameter int RANDOM_CYCLES = 3000,
    parameter string NAME = "sp"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   reads,
    output int   checker_failures
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam bit MACRO_MAPPED = (DEPTH * WIDTH > 4096);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] rdata;

  dfc_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .wmask(wmask),
      .rdata(rdata)
  );

  assign checker_failures = u_dut.u_ram_checker.failures;

  // Reference contents and which bits of them were written
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] known[DEPTH];
  logic [WIDTH-1:0] last_rdata;
  int recent[8];
  int cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic int random_addr();
    int pick = $urandom_range(5);
    case (pick)
      0: return recent[$urandom_range(7)];
      1: return $urandom_range(1) ? 0 : DEPTH - 1;
      2: return ($urandom_range(1) ? 255 : 256) % DEPTH;
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  // Drive one cycle and check what the wrapper gives back
  task automatic step(input bit do_en, input bit do_we, input int a, input logic [WIDTH-1:0] d,
                      input logic [WIDTH-1:0] m);
    logic [WIDTH-1:0] diff;
    en    = do_en;
    we    = do_we;
    addr  = ADDR_W'(a);
    wdata = d;
    wmask = m;
    @(negedge clk);
    cycle++;

    if (do_en && !do_we) begin
      diff = (rdata ^ model[a]) & known[a];
      if (diff !== '0) begin
        $error("%s: cycle %0d read of address %0d gave %h, expected %h under %h", NAME, cycle, a,
               rdata, model[a], known[a]);
        errors++;
      end
      reads++;
    end else if (rdata !== last_rdata) begin
      $error("%s: cycle %0d read data changed without a read", NAME, cycle);
      errors++;
    end

    if (do_en && do_we) begin
      model[a] = (model[a] & ~m) | (d & m);
      known[a] = known[a] | m;
      recent[$urandom_range(7)] = a;
    end
    last_rdata = rdata;
  endtask

  initial begin
    logic [WIDTH-1:0] mask;
    done   = 1'b0;
    errors = 0;
    reads  = 0;
    cycle  = 0;
    en     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    wmask  = '0;
    foreach (known[i]) known[i] = '0;
    foreach (recent[i]) recent[i] = 0;
    @(negedge clk);
    last_rdata = rdata;

    // Write every word, then read every word
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b1, a, random_word(), '1);
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b0, a, random_word(), random_word());
    $display("%s: sweep done, %0d reads, %0d errors", NAME, reads, errors);

    // Random reads, writes and idle cycles
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      mask = '1;
      if (!MACRO_MAPPED && $urandom_range(1)) mask = random_word();
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: step(1'b1, 1'b1, random_addr(), random_word(), mask);
        4, 5, 6, 7: step(1'b1, 1'b0, random_addr(), random_word(), random_word());
        default: step(1'b0, 1'($urandom_range(1)), random_addr(), random_word(), random_word());
      endcase
    end
    $display("%s: random done, %0d reads, %0d errors", NAME, reads, errors);
    done = 1'b1;
  end

endmodule

module tb_ram_1r1w_port #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 64,
    parameter int RANDOM_CYCLES = 3000,
    parameter string NAME = "1r1w"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   reads,
    output int   checker_failures
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = 2048;
  localparam int TARGETS = 6;

  logic              rst;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  dfc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  assign checker_failures = u_dut.u_ram_checker.failures;

  // Ideal memory, and the words written since the last reset
  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] last_rdata;
  int recent[16];
  int cycle;
  int phase_reads;
  int phase_collisions;
  int phase_unknown;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Pick recent words, words one address bit away from them, both ends and the macro row boundary
  function automatic int random_addr();
    int near;
    case ($urandom_range(7))
      0, 1: return recent[$urandom_range(15)];
      2: begin
        near = recent[$urandom_range(15)] ^ (1 << $urandom_range(ADDR_W - 1));
        return near < DEPTH ? near : DEPTH - 1;
      end
      3: return $urandom_range(1) ? $urandom_range(1) : DEPTH - 1 - $urandom_range(1);
      4: begin
        if (DEPTH > MACRO_DEPTH) return MACRO_DEPTH - 2 + $urandom_range(3);
        return $urandom_range(DEPTH - 1);
      end
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  // Pick any word but the given one
  function automatic int other_addr(input int a);
    return (a + 1 + $urandom_range(DEPTH - 2)) % DEPTH;
  endfunction

  // Words each directed case starts from: both ends, the macro row boundary and two at random
  function automatic int target(input int i);
    case (i)
      0: return 0;
      1: return DEPTH - 1;
      2: return DEPTH > MACRO_DEPTH ? MACRO_DEPTH - 1 : DEPTH / 2;
      3: return DEPTH > MACRO_DEPTH ? MACRO_DEPTH : DEPTH / 2 - 1;
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  // Drive one cycle, check the read against the model, then apply the write
  task automatic drive(input bit do_reset, input bit do_read, input int read_addr,
                       input bit do_write, input int write_addr);
    logic [WIDTH-1:0] data = random_word();
    rst   = do_reset;
    ren   = do_read;
    raddr = ADDR_W'(read_addr);
    wen   = do_write;
    waddr = ADDR_W'(write_addr);
    wdata = data;
    @(negedge clk);
    cycle++;

    // Read data of a reset cycle is not defined, so neither a read in it nor the hold of read
    // data across it is checked
    if (do_read && (do_reset || !known[read_addr])) begin
      phase_unknown++;
    end else if (do_read) begin
      if (rdata !== model[read_addr]) begin
        $error("%s: cycle %0d read of address %0d gave %h, expected %h%s", NAME, cycle, read_addr,
               rdata, model[read_addr], do_write && write_addr == read_addr ?
               " from before the same-cycle write" : "");
        errors++;
      end
      if (do_write && write_addr == read_addr) phase_collisions++;
      phase_reads++;
    end else if (!do_reset && rdata !== last_rdata) begin
      $error("%s: cycle %0d read data changed from %h to %h without a read", NAME, cycle,
             last_rdata, rdata);
      errors++;
    end

    // A reset leaves every word undefined, including one written in the reset cycle
    if (do_reset) begin
      foreach (known[i]) known[i] = 1'b0;
    end else if (do_write) begin
      model[write_addr] = data;
      known[write_addr] = 1'b1;
      recent[$urandom_range(15)] = write_addr;
    end
    last_rdata = rdata;
  endtask

  task automatic step(input bit do_read, input int read_addr, input bit do_write,
                      input int write_addr);
    drive(1'b0, do_read, read_addr, do_write, write_addr);
  endtask

  task automatic random_cycle();
    bit do_read = ($urandom_range(3) != 0);
    bit do_write = ($urandom_range(3) != 0);
    int read_addr = random_addr();
    int write_addr = random_addr();
    if ($urandom_range(5) == 0) write_addr = read_addr;
    step(do_read, read_addr, do_write, write_addr);
  endtask

  // Report a phase, and fail one that checked no read
  task automatic end_phase(input string phase);
    if (phase_reads == 0) begin
      $error("%s: %s checked no reads", NAME, phase);
      errors++;
    end
    $display("%s: %s done, %0d reads checked, %0d colliding, %0d of unwritten words, %0d errors",
             NAME, phase, phase_reads, phase_collisions, phase_unknown, errors);
    reads += phase_reads;
    phase_reads = 0;
    phase_collisions = 0;
    phase_unknown = 0;
  endtask

  initial begin
    int word;
    int length;
    int written[4];
    done             = 1'b0;
    errors           = 0;
    reads            = 0;
    cycle            = 0;
    phase_reads      = 0;
    phase_collisions = 0;
    phase_unknown    = 0;
    rst              = 1'b0;
    ren              = 1'b0;
    raddr            = '0;
    wen              = 1'b0;
    waddr            = '0;
    wdata            = '0;
    foreach (known[i]) known[i] = 1'b0;
    foreach (recent[i]) recent[i] = 0;
    @(negedge clk);
    last_rdata = rdata;

    // Write every word, then read each one while writing the next
    for (int a = 0; a < DEPTH; a++) step(1'b0, 0, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) step(1'b1, a, 1'b1, (a + 1) % DEPTH);
    end_phase("sweep");

    // Read and write one word in every cycle
    for (int t = 0; t < TARGETS; t++) begin
      word = target(t);
      repeat (12) step(1'b1, word, 1'b1, word);
      step(1'b1, word, 1'b0, 0);
    end
    end_phase("same-word read and write");

    // Write one word twice in a row, with and without reads of others
    for (int t = 0; t < TARGETS; t++) begin
      word = target(t);
      for (int pattern = 0; pattern < 4; pattern++) begin
        step(pattern[0], other_addr(word), 1'b1, word);
        step(pattern[1], other_addr(word), 1'b1, word);
        step(1'b1, word, 1'b1, other_addr(word));
      end
      repeat (3) step(1'b1, other_addr(word), 1'b1, word);
      step(1'b1, word, 1'b0, 0);
    end
    end_phase("back-to-back writes");

    // Read a word one and two cycles after writing it
    for (int t = 0; t < TARGETS; t++) begin
      word = target(t);
      for (int first = 0; first < 2; first++) begin
        for (int middle = 0; middle < 3; middle++) begin
          step(first[0], other_addr(word), 1'b1, word);
          case (middle)
            0: step(1'b1, word, 1'b1, other_addr(word));
            1: step(1'b1, other_addr(word), 1'b1, other_addr(word));
            default: step(1'b0, 0, 1'b0, 0);
          endcase
          step(1'b1, word, 1'($urandom_range(1)), other_addr(word));
        end
      end
    end
    end_phase("read after write");

    // Write with no read, then read the words back
    for (int t = 0; t < TARGETS; t++) begin
      word = target(t);
      step(1'b1, word, 1'b0, 0);
      step(1'b0, 0, 1'b1, word);
      step(1'b0, 0, 1'b1, word);
      step(1'b0, 0, 1'b0, 0);
      foreach (written[i]) begin
        written[i] = random_addr();
        step(1'b0, 0, 1'b1, written[i]);
      end
      step(1'b1, word, 1'b0, 0);
      foreach (written[i]) step(1'b1, written[i], 1'b0, 0);
    end
    end_phase("write without read");

    // Random traffic on both ports
    for (int n = 0; n < RANDOM_CYCLES; n++) random_cycle();
    end_phase("random");

    // Reset in mid-traffic, then access words in the first cycle after it
    for (int round = 0; round < 6; round++) begin
      repeat (100) random_cycle();
      length = round < 3 ? 1 : 2 + $urandom_range(1);
      repeat (length) begin
        drive(1'b1, 1'($urandom_range(1)), random_addr(), 1'($urandom_range(1)), random_addr());
      end
      word = random_addr();
      case (round % 3)
        0: begin
          step(1'b1, word, 1'b1, word);
          step(1'b1, word, 1'b1, other_addr(word));
        end
        1: step(1'b1, other_addr(word), 1'b1, word);
        default: step(1'b0, 0, 1'b1, word);
      endcase
      step(1'b1, word, 1'b0, 0);
    end
    repeat (100) random_cycle();
    end_phase("reset");

    $display("%s: %0d cycles", NAME, cycle);
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int SP_PORTS = 9;
  localparam int TP_PORTS = 8;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic [SP_PORTS-1:0] sp_done;
  logic [TP_PORTS-1:0] tp_done;
  int sp_errors[SP_PORTS];
  int sp_reads[SP_PORTS];
  int tp_errors[TP_PORTS];
  int tp_reads[TP_PORTS];
  int sp_failures[SP_PORTS];
  int tp_failures[TP_PORTS];
  int cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Single-port, flops
  tb_ram_sp_port #(
      .DEPTH(16),
      .WIDTH(64),
      .NAME ("sp 16x64 flops")
  ) u_sp_16x64 (
      .clk(clk),
      .done(sp_done[0]),
      .errors(sp_errors[0]),
      .reads(sp_reads[0]),
      .checker_failures(sp_failures[0])
  );
  tb_ram_sp_port #(
      .DEPTH(64),
      .WIDTH(64),
      .NAME ("sp 64x64 flops")
  ) u_sp_64x64 (
      .clk(clk),
      .done(sp_done[1]),
      .errors(sp_errors[1]),
      .reads(sp_reads[1]),
      .checker_failures(sp_failures[1])
  );

  // Single-port, wide macros
  tb_ram_sp_port #(
      .DEPTH(1024),
      .WIDTH(1728),
      .NAME ("sp 1024x1728 macros")
  ) u_sp_1024x1728 (
      .clk(clk),
      .done(sp_done[2]),
      .errors(sp_errors[2]),
      .reads(sp_reads[2]),
      .checker_failures(sp_failures[2])
  );
  tb_ram_sp_port #(
      .DEPTH(512),
      .WIDTH(1728),
      .NAME ("sp 512x1728 macros")
  ) u_sp_512x1728 (
      .clk(clk),
      .done(sp_done[3]),
      .errors(sp_errors[3]),
      .reads(sp_reads[3]),
      .checker_failures(sp_failures[3])
  );
  tb_ram_sp_port #(
      .DEPTH(288),
      .WIDTH(96),
      .NAME ("sp 288x96 macros")
  ) u_sp_288x96 (
      .clk(clk),
      .done(sp_done[4]),
      .errors(sp_errors[4]),
      .reads(sp_reads[4]),
      .checker_failures(sp_failures[4])
  );
  tb_ram_sp_port #(
      .DEPTH(160),
      .WIDTH(96),
      .NAME ("sp 160x96 macros")
  ) u_sp_160x96 (
      .clk(clk),
      .done(sp_done[5]),
      .errors(sp_errors[5]),
      .reads(sp_reads[5]),
      .checker_failures(sp_failures[5])
  );

  // Single-port, shallower than one macro
  tb_ram_sp_port #(
      .DEPTH(64),
      .WIDTH(96),
      .NAME ("sp 64x96 macros")
  ) u_sp_64x96 (
      .clk(clk),
      .done(sp_done[8]),
      .errors(sp_errors[8]),
      .reads(sp_reads[8]),
      .checker_failures(sp_failures[8])
  );

  // Single-port, narrow macros
  tb_ram_sp_port #(
      .DEPTH(300),
      .WIDTH(48),
      .NAME ("sp 300x48 macros")
  ) u_sp_300x48 (
      .clk(clk),
      .done(sp_done[6]),
      .errors(sp_errors[6]),
      .reads(sp_reads[6]),
      .checker_failures(sp_failures[6])
  );
  tb_ram_sp_port #(
      .DEPTH(1024),
      .WIDTH(16),
      .NAME ("sp 1024x16 macros")
  ) u_sp_1024x16 (
      .clk(clk),
      .done(sp_done[7]),
      .errors(sp_errors[7]),
      .reads(sp_reads[7]),
      .checker_failures(sp_failures[7])
  );

  // Two-port, flops
  tb_ram_1r1w_port #(
      .DEPTH(16),
      .WIDTH(64),
      .NAME ("1r1w 16x64 flops")
  ) u_tp_16x64 (
      .clk(clk),
      .done(tp_done[0]),
      .errors(tp_errors[0]),
      .reads(tp_reads[0]),
      .checker_failures(tp_failures[0])
  );
  tb_ram_1r1w_port #(
      .DEPTH(64),
      .WIDTH(64),
      .NAME ("1r1w 64x64 flops")
  ) u_tp_64x64 (
      .clk(clk),
      .done(tp_done[1]),
      .errors(tp_errors[1]),
      .reads(tp_reads[1]),
      .checker_failures(tp_failures[1])
  );

  // Two-port, macros
  tb_ram_1r1w_port #(
      .DEPTH(4096),
      .WIDTH(128),
      .NAME ("1r1w 4096x128 macros")
  ) u_tp_4096x128 (
      .clk(clk),
      .done(tp_done[2]),
      .errors(tp_errors[2]),
      .reads(tp_reads[2]),
      .checker_failures(tp_failures[2])
  );
  tb_ram_1r1w_port #(
      .DEPTH(200),
      .WIDTH(100),
      .NAME ("1r1w 200x100 macros")
  ) u_tp_200x100 (
      .clk(clk),
      .done(tp_done[3]),
      .errors(tp_errors[3]),
      .reads(tp_reads[3]),
      .checker_failures(tp_failures[3])
  );
  tb_ram_1r1w_port #(
      .DEPTH(130),
      .WIDTH(64),
      .NAME ("1r1w 130x64 macros")
  ) u_tp_130x64 (
      .clk(clk),
      .done(tp_done[4]),
      .errors(tp_errors[4]),
      .reads(tp_reads[4]),
      .checker_failures(tp_failures[4])
  );

  tb_ram_1r1w_port #(
      .DEPTH(1024),
      .WIDTH(176),
      .NAME ("1r1w 1024x176 macros")
  ) u_tp_1024x176 (
      .clk(clk),
      .done(tp_done[6]),
      .errors(tp_errors[6]),
      .reads(tp_reads[6]),
      .checker_failures(tp_failures[6])
  );

  // Two-port, exactly one macro deep
  tb_ram_1r1w_port #(
      .DEPTH(2048),
      .WIDTH(40),
      .NAME ("1r1w 2048x40 macros")
  ) u_tp_2048x40 (
      .clk(clk),
      .done(tp_done[7]),
      .errors(tp_errors[7]),
      .reads(tp_reads[7]),
      .checker_failures(tp_failures[7])
  );

  // Two-port, shallower than one macro
  tb_ram_1r1w_port #(
      .DEPTH(64),
      .WIDTH(100),
      .NAME ("1r1w 64x100 macros")
  ) u_tp_64x100 (
      .clk(clk),
      .done(tp_done[5]),
      .errors(tp_errors[5]),
      .reads(tp_reads[5]),
      .checker_failures(tp_failures[5])
  );

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // Collect the results
  initial begin
    int errors;
    int reads;
    int failures;
    $display("tb_ram: %0d single-port and %0d two-port wrappers", SP_PORTS, TP_PORTS);
    wait (&sp_done && &tp_done);
    errors   = 0;
    reads    = 0;
    failures = 0;
    foreach (sp_errors[i]) begin
      errors += sp_errors[i];
      reads += sp_reads[i];
      failures += sp_failures[i];
    end
    foreach (tp_errors[i]) begin
      errors += tp_errors[i];
      reads += tp_reads[i];
      failures += tp_failures[i];
    end
    $display("tb_ram: %0d reads checked, %0d errors, %0d cycles", reads, errors, cycles);
    $display("tb_ram: %0d assertion failures in the wrapper checkers, %0d in all checkers",
             failures, dfc_check_pkg::failures);
    if (errors == 0 && failures == 0 && dfc_check_pkg::failures == 0 && reads > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_ram: %0d errors, %0d assertion failures", errors, dfc_check_pkg::failures);
    end
  end

endmodule
