// Unit test of the RAM wrappers, the FIFO and the reset synchronizer
module csl_sram_1p_test #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic              en;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model              [WORDS];
  bit                written            [WORDS];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  bit                never_written_seen;

  csl_sram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .write(write),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [CHUNKS*32-1:0] value;
    for (int chunk = 0; chunk < CHUNKS; chunk++) value[chunk*32+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  initial begin
    errors = 0;
    done = 1'b0;
    en = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    expected_known = 1'b0;
    never_written_seen = 1'b0;
    for (int word = 0; word < WORDS; word++) written[word] = 1'b0;

    // Random start contents show on a word never written
    @(negedge clk);
    en   = 1'b1;
    addr = ADDR_W'(WORDS - 1);
    @(negedge clk);
    en = 1'b0;
    if (rdata == '0) never_written_seen = 1'b1;

    for (int op = 0; op < OPS; op++) begin
      automatic int unsigned choice = $urandom_range(0, 9);
      bit reading;
      en = choice < 8;
      write = choice < 4;
      addr = ADDR_W'($urandom_range(0, WORDS - 1));
      wdata = random_data();
      reading = en && !write;
      @(negedge clk);

      // Read data holds until the next access
      if (reading) begin
        expected = model[addr];
        expected_known = written[addr];
      end else if (en) begin
        expected_known = 1'b0;
      end
      if (expected_known && rdata !== expected) begin
        errors++;
        if (errors < 5)
          $display(
              "sram %0dx%0d: address %0d read %h, expected %h", WORDS, WIDTH, addr, rdata, expected
          );
      end
      if (en && write) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
    en = 1'b0;
    if (never_written_seen && WORDS * WIDTH > 4096) begin
      errors++;
      $display("sram %0dx%0d: a macro started at zero", WORDS, WIDTH);
    end
    done = 1'b1;
  end

endmodule

module csl_rf_1r1w_test #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned OPS    = 4000,
    parameter bit          MASKED = 1'b0,
    parameter bit          USE_MACRO = 1'b0
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic              write;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic              read;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model          [WORDS];
  bit                written        [WORDS];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  int                collisions;

  if (MASKED) begin : g_masked
    csl_rf_1r1w_mask #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk       (clk),
        .write     (write),
        .write_addr(write_addr),
        .wdata     (wdata),
        .wmask     (wmask),
        .read      (read),
        .read_addr (read_addr),
        .rdata     (rdata)
    );
  end else begin : g_plain
    csl_rf_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH),
        .USE_MACRO(USE_MACRO)
    ) u_dut (
        .clk       (clk),
        .write     (write),
        .write_addr(write_addr),
        .wdata     (wdata),
        .read      (read),
        .read_addr (read_addr),
        .rdata     (rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_data();
    logic [CHUNKS*32-1:0] value;
    for (int chunk = 0; chunk < CHUNKS; chunk++) value[chunk*32+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  initial begin
    errors = 0;
    done = 1'b0;
    collisions = 0;
    write = 1'b0;
    read = 1'b0;
    write_addr = '0;
    read_addr = '0;
    wdata = '0;
    expected_known = 1'b0;
    for (int word = 0; word < WORDS; word++) written[word] = 1'b0;

    for (int op = 0; op < OPS; op++) begin
      write = $urandom_range(0, 2) != 0;
      read = $urandom_range(0, 2) != 0;
      write_addr = ADDR_W'($urandom_range(0, WORDS - 1));
      // Same-address read and write in a quarter of the cycles
      read_addr = $urandom_range(0, 3) == 0 ? write_addr : ADDR_W'($urandom_range(0, WORDS - 1));
      wdata = random_data();
      // A masked write leaves the first write of a word whole, so the
      // model never holds unknown bits
      wmask = (MASKED && written[write_addr]) ? random_data() : '1;
      if (read) begin
        expected = model[read_addr];
        expected_known = written[read_addr];
        if (write && read_addr == write_addr && expected_known) collisions++;
      end
      if (write) begin
        model[write_addr]   = (model[write_addr] & ~wmask) | (wdata & wmask);
        written[write_addr] = 1'b1;
      end
      @(negedge clk);
      if (expected_known && rdata !== expected) begin
        errors++;
        if (errors < 5) $display("rf %0dx%0d: read %h, expected %h", WORDS, WIDTH, rdata, expected);
      end
    end
    write = 1'b0;
    read  = 1'b0;
    if (collisions == 0) begin
      errors++;
      $display("rf %0dx%0d: no same-address read and write was checked", WORDS, WIDTH);
    end
    done = 1'b1;
  end

endmodule

module csl_fifo_test #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output logic done
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               full;
  logic [  WIDTH-1:0] queue      [$];
  int                 streamed;
  int                 max_seen;

  csl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .full      (full)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [CHUNKS*32-1:0] value;
    for (int chunk = 0; chunk < CHUNKS; chunk++) value[chunk*32+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  // One cycle: check the outputs against the queue, then apply the handshakes
  task automatic step(input bit want_push, input bit want_pop);
    push_valid = want_push;
    push_data  = random_data();
    pop_ready  = want_pop;
    #1;
    if (count != COUNT_W'(queue.size()) || full != (queue.size() == DEPTH)) begin
      errors++;
      if (errors < 5)
        $display("fifo %0d: count %0d full %0d, expected %0d", DEPTH, count, full, queue.size());
    end
    if (push_ready == full) begin
      errors++;
      if (errors < 5) $display("fifo %0d: push_ready %0d with full %0d", DEPTH, push_ready, full);
    end
    if (pop_valid && pop_ready) begin
      if (queue.size() == 0 || pop_data !== queue[0]) begin
        errors++;
        if (errors < 5) $display("fifo %0d: popped %h, expected %h", DEPTH, pop_data, queue[0]);
      end
      if (queue.size() != 0) void'(queue.pop_front());
      streamed++;
    end
    if (push_valid && push_ready) queue.push_back(push_data);
    if (queue.size() > max_seen) max_seen = queue.size();
    @(negedge clk);
  endtask

  initial begin
    int pops_before;
    errors = 0;
    done = 1'b0;
    streamed = 0;
    max_seen = 0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    wait (rst_n);
    @(negedge clk);

    // Random traffic with phases that fill and drain
    for (int op = 0; op < OPS; op++) begin
      automatic int unsigned phase = (op / 500) % 3;
      automatic int unsigned push_odds = phase == 0 ? 9 : phase == 1 ? 2 : 5;
      automatic int unsigned pop_odds = phase == 0 ? 2 : phase == 1 ? 9 : 5;
      step($urandom_range(0, 9) < push_odds, $urandom_range(0, 9) < pop_odds);
    end

    // Drain, then fill to the top
    while (queue.size() != 0) step(1'b0, 1'b1);
    for (int fill = 0; fill < DEPTH + 4; fill++) step(1'b1, 1'b0);
    if (max_seen != DEPTH) begin
      errors++;
      $display("fifo %0d: held at most %0d words", DEPTH, max_seen);
    end

    // Steady streaming keeps one pop per cycle from every fill level
    for (int level = 0; level < 3; level++) begin
      while (queue.size() != 0) step(1'b0, 1'b1);
      for (int fill = 0; fill < level; fill++) step(1'b1, 1'b0);
      for (int settle = 0; settle < 3; settle++) step(1'b0, 1'b0);
      pops_before = streamed;
      for (int cycle = 0; cycle < 4 * DEPTH; cycle++) step(1'b1, 1'b1);
      if (streamed - pops_before < 4 * DEPTH - 2) begin
        errors++;
        $display("fifo %0d: %0d pops in %0d streaming cycles from level %0d", DEPTH,
                 streamed - pops_before, 4 * DEPTH, level);
      end
    end
    while (queue.size() != 0) step(1'b0, 1'b1);
    push_valid = 1'b0;
    pop_ready = 1'b0;
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned TESTS = 14;

  logic clk = 1'b0;
  logic async_rst_n = 1'b0;
  logic rst_n;
  int   errors [TESTS];
  logic done   [TESTS];
  int   reset_errors = 0;

  always #5 clk = ~clk;

  csl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (async_rst_n),
      .rst_sync_n(rst_n)
  );

  // Flops
  csl_sram_1p_test #(
      .WORDS(64),
      .WIDTH(32)
  ) u_sram_small (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  // Context-like: 48 words over four 64x256 macros
  csl_sram_1p_test #(
      .WORDS(48),
      .WIDTH(870)
  ) u_sram_context (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  // Code memory: two 2048x39 macros deep
  csl_sram_1p_test #(
      .WORDS(4096),
      .WIDTH(32),
      .OPS  (20000)
  ) u_sram_code (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  // Three rows of 128x64
  csl_sram_1p_test #(
      .WORDS(300),
      .WIDTH(40)
  ) u_sram_rows (
      .clk   (clk),
      .errors(errors[3]),
      .done  (done[3])
  );

  // Flops
  csl_rf_1r1w_test #(
      .WORDS(96),
      .WIDTH(40)
  ) u_rf_small (
      .clk   (clk),
      .errors(errors[4]),
      .done  (done[4])
  );

  // A small array forced into two 64x64 register files
  csl_rf_1r1w_test #(
      .WORDS(96),
      .WIDTH(32),
      .USE_MACRO(1'b1)
  ) u_rf_small_macro (
      .clk   (clk),
      .errors(errors[13]),
      .done  (done[13])
  );

  // Three rows of eight 64x64 register files
  csl_rf_1r1w_test #(
      .WORDS(192),
      .WIDTH(470)
  ) u_rf_queue (
      .clk   (clk),
      .errors(errors[5]),
      .done  (done[5])
  );

  // Two 64x64 register files side by side
  csl_rf_1r1w_test #(
      .WORDS(48),
      .WIDTH(100)
  ) u_rf_narrow (
      .clk   (clk),
      .errors(errors[6]),
      .done  (done[6])
  );

  // Masked writes in flops, and over two rows of five 64x64 register files
  csl_rf_1r1w_test #(
      .WORDS (96),
      .WIDTH (32),
      .MASKED(1'b1)
  ) u_rf_mask_small (
      .clk   (clk),
      .errors(errors[11]),
      .done  (done[11])
  );

  csl_rf_1r1w_test #(
      .WORDS (96),
      .WIDTH (272),
      .MASKED(1'b1)
  ) u_rf_mask_wide (
      .clk   (clk),
      .errors(errors[12]),
      .done  (done[12])
  );

  csl_fifo_test #(
      .DEPTH(2),
      .WIDTH(8)
  ) u_fifo_two (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[7]),
      .done  (done[7])
  );

  csl_fifo_test #(
      .DEPTH(5),
      .WIDTH(16)
  ) u_fifo_small (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[8]),
      .done  (done[8])
  );

  // Record FIFO size on macros
  csl_fifo_test #(
      .DEPTH(96),
      .WIDTH(512)
  ) u_fifo_records (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[9]),
      .done  (done[9])
  );

  // Dump queue depth, three macro rows
  csl_fifo_test #(
      .DEPTH(192),
      .WIDTH(100)
  ) u_fifo_dumps (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[10]),
      .done  (done[10])
  );

  // Expected tiling: the build fails when a wrapper picks other macros
  wire [11:0] tiles = {
    u_sram_small.u_dut.g_flops.mem[0][0],
    u_sram_context.u_dut.g_macros.g_row[0].g_column[3].g_64x256.u_ram.clk,
    u_sram_code.u_dut.g_macros.g_row[1].g_column[0].g_2048x39.u_ram.clk,
    u_sram_rows.u_dut.g_macros.g_row[2].g_column[0].g_128x64.u_ram.clk,
    u_rf_small.g_plain.u_dut.u_rf.g_flops.mem[0][0],
    u_rf_queue.g_plain.u_dut.u_rf.g_macros.g_row[2].g_column[7].u_rf.rclk,
    u_rf_narrow.g_plain.u_dut.u_rf.g_macros.g_row[0].g_column[1].u_rf.rclk,
    u_fifo_records.u_dut.u_storage.u_rf.g_macros.g_row[1].g_column[7].u_rf.rclk,
    u_fifo_dumps.u_dut.u_storage.u_rf.g_macros.g_row[2].g_column[1].u_rf.rclk,
    u_rf_mask_small.g_masked.u_dut.g_flops.mem[0][0],
    u_rf_mask_wide.g_masked.u_dut.g_macros.g_row[1].g_column[4].u_rf.rclk,
    u_rf_small_macro.g_plain.u_dut.u_rf.g_macros.g_row[1].g_column[0].u_rf.rclk
  };

  // Reset synchronizer: assert at once, release on the second edge
  initial begin
    #1;
    if (rst_n !== 1'b0) reset_errors++;
    repeat (3) @(posedge clk);
    #1;
    if (rst_n !== 1'b0) reset_errors++;
    @(negedge clk);
    async_rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0) reset_errors++;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1) reset_errors++;
  end

  initial begin
    int total;
    wait (done.and() == 1'b1);
    total = reset_errors;
    if (reset_errors != 0) $display("reset_sync: %0d errors", reset_errors);
    for (int test = 0; test < TESTS; test++) total += errors[test];
    if (total != 0) $fatal(1, "%0d errors", total);
    $display("all wrapper checks passed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "time-out");
  end

endmodule
