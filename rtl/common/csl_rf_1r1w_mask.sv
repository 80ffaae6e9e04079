// Register file with one read and one write port, and a write mask per bit
module csl_rf_1r1w_mask
  import csl_ram_pkg::*;
#(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 32,
    // 0 when every write is whole, so flops are written as one array
    parameter bit          MASKED = 1'b1,
    // 1 puts the array into macros whatever its size
    parameter bit          USE_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(WORDS)-1:0] write_addr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [        WIDTH-1:0] wmask,
    input  logic                     read,
    input  logic [$clog2(WORDS)-1:0] read_addr,
    output logic [        WIDTH-1:0] rdata
);

  // A read and a write of the same address in the same cycle return the old
  // word, and the tracking path relies on it. The flops do so by design. For
  // the macros it rests on the models in dv/macros, because the platform's
  // LEF and Liberty views do not state what a collision reads.
  // rdata holds the last word read until the next read.

  if (!USE_MACRO && WORDS * WIDTH <= CSL_RAM_FLOP_BITS_MAX) begin : g_flops

    localparam int unsigned ADDR_W = $clog2(WORDS);

    logic [WIDTH-1:0] mem[WORDS];

    // With a mask each word keeps its own bits where the mask is clear, so a
    // write needs no read of the array and an address past the end writes
    // nothing
    if (MASKED) begin : g_masked_write
      always_ff @(posedge clk) begin
        for (int word = 0; word < WORDS; word++) begin
          if (write && (write_addr == ADDR_W'(word))) begin
            mem[word] <= (mem[word] & ~wmask) | (wdata & wmask);
          end
        end
      end
    end else begin : g_whole_write
      // Whole writes leave the mask unread
      logic unused_mask;
      assign unused_mask = ^wmask;

      always_ff @(posedge clk) begin
        if (write) mem[write_addr] <= wdata;
      end
    end

    // A word count short of a power of two gets a guarded read, so an
    // address past the end reads zero in simulation and synthesis alike
    if (WORDS == 2 ** ADDR_W) begin : g_full_read
      always_ff @(posedge clk) begin
        if (read) rdata <= mem[read_addr];
      end
    end else begin : g_guarded_read
      always_ff @(posedge clk) begin
        if (read) rdata <= read_addr < ADDR_W'(WORDS) ? mem[read_addr] : '0;
      end
    end

  end else begin : g_macros

    // Deeper arrays take rows of 64x64 register files, not the 128x64 one,
    // because the router cannot reach the 128x64 pins. Its M4 power
    // rectangles stop 0.024 um from them (0.072 um on the 64x64).
    localparam int unsigned MACRO = CSL_MACRO_RF_64X64;
    localparam int unsigned MACRO_DEPTH = csl_macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = csl_macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned SPLIT_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

    logic [     SPLIT_W-1:0] write_split;
    logic [     SPLIT_W-1:0] read_split;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] rdata_row;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [    PADDED_W-1:0] padded_wdata;
    logic [    PADDED_W-1:0] padded_wmask;
    logic [        ROWS-1:0] row_write;
    logic [        ROWS-1:0] row_read;
    // Pad columns past WIDTH are written with 0 and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] row_rdata        [ROW_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign write_split = SPLIT_W'(write_addr);
    assign read_split = SPLIT_W'(read_addr);
    assign write_row = write_split[SPLIT_W-1:MACRO_ADDR_W];
    assign read_row = read_split[SPLIT_W-1:MACRO_ADDR_W];
    assign macro_write_addr = write_split[MACRO_ADDR_W-1:0];
    assign macro_read_addr = read_split[MACRO_ADDR_W-1:0];
    assign padded_wdata = PADDED_W'(wdata);
    assign padded_wmask = PADDED_W'(wmask);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row_enable
      assign row_write[row_index] = write && (write_row == ROW_W'(row_index));
      assign row_read[row_index]  = read && (read_row == ROW_W'(row_index));
    end

    // Read row
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (read) rdata_row <= read_row;
      end
    end else begin : g_one_row
      assign rdata_row = '0;
    end

    assign rdata = row_rdata[rdata_row][WIDTH-1:0];

    // Unused row slots read as zero, so the read mux never indexes past
    // its end
    for (genvar row_index = ROWS; row_index < ROW_SLOTS; row_index++) begin : g_row_spare
      assign row_rdata[row_index] = '0;
    end

    // Tiles
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_rf (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read[row_index]),
            .wen_in   (row_write[row_index]),
            .raddr_in (macro_read_addr),
            .waddr_in (macro_write_addr),
            .wdata_in (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (padded_wmask[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

  end

endmodule
