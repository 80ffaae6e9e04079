// Single-port RAM: flops up to 4,096 bits, platform macros above
module csl_sram_1p
  import csl_ram_pkg::*;
#(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     write,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // rdata is valid in the cycle after a read and holds until the next
  // access. After a write it is undefined, so never rely on it.

  if (WORDS * WIDTH <= CSL_RAM_FLOP_BITS_MAX) begin : g_flops

    localparam int unsigned ADDR_W = $clog2(WORDS);

    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (en && write) mem[addr] <= wdata;
    end

    // A word count short of a power of two gets a guarded read, so an
    // address past the end reads zero in simulation and synthesis alike
    if (WORDS == 2 ** ADDR_W) begin : g_full_read
      always_ff @(posedge clk) begin
        if (en && !write) rdata <= mem[addr];
      end
    end else begin : g_guarded_read
      always_ff @(posedge clk) begin
        if (en && !write) rdata <= addr < ADDR_W'(WORDS) ? mem[addr] : '0;
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = csl_macro_choice(
        CSL_MACRO_SRAM_64X256, CSL_MACRO_SRAM_2048X39, WORDS, WIDTH
    );
    localparam int unsigned MACRO_DEPTH = csl_macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = csl_macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned SPLIT_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

    logic [     SPLIT_W-1:0] split_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [    PADDED_W-1:0] padded_wdata;
    logic [        ROWS-1:0] row_enable;
    // Pad columns past WIDTH are written with 0 and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] row_rdata    [ROW_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign split_addr = SPLIT_W'(addr);
    assign row = split_addr[SPLIT_W-1:MACRO_ADDR_W];
    assign macro_addr = split_addr[MACRO_ADDR_W-1:0];
    assign padded_wdata = PADDED_W'(wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row_enable
      assign row_enable[row_index] = en && (row == ROW_W'(row_index));
    end

    // Read row
    if (ROWS > 1) begin : g_read_row
      always_ff @(posedge clk) begin
        if (en && !write) read_row <= row;
      end
    end else begin : g_one_row
      assign read_row = '0;
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

    // Unused row slots read as zero, so the read mux never indexes past
    // its end
    for (genvar row_index = ROWS; row_index < ROW_SLOTS; row_index++) begin : g_row_spare
      assign row_rdata[row_index] = '0;
    end

    // Tiles
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (MACRO)
          CSL_MACRO_SRAM_64X256: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          CSL_MACRO_SRAM_256X256: begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          CSL_MACRO_SRAM_128X64: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          CSL_MACRO_SRAM_256X32: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          CSL_MACRO_SRAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (row_enable[row_index]),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

  end

endmodule
