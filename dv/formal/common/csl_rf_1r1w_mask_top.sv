// Stand-in for the register file that keeps only the top 32 bits of each
// word, for proofs that follow a number stored there. The other bits read free.
module csl_rf_1r1w_mask #(
    parameter int unsigned WORDS     = 64,
    parameter int unsigned WIDTH     = 32,
    parameter bit          MASKED    = 1'b1,
    // Taken only so the wrapper's override elaborates, the stand-in ignores it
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

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned KEEP_W = WIDTH < 32 ? WIDTH : 32;

  logic [WORDS-1:0][KEEP_W-1:0] mem;
  logic [WIDTH-1:0] free_data;

  always_ff @(posedge clk) begin
    for (int word = 0; word < WORDS; word++) begin
      if (write && (write_addr == ADDR_W'(word))) begin
        mem[word] <= MASKED ? ((mem[word] & ~wmask[WIDTH-1-:KEEP_W]) | (wdata[WIDTH-1-:KEEP_W] &
            wmask[WIDTH-1-:KEEP_W])) : wdata[WIDTH-1-:KEEP_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) rdata <= free_data;
    if (read) rdata[WIDTH-1-:KEEP_W] <= mem[read_addr];
  end

endmodule
