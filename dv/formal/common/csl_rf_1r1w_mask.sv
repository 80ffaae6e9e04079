// Stand-in for the register file in proofs: the flop array of the real
// wrapper at any size, so proofs need no macro models
module csl_rf_1r1w_mask #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter bit          MASKED = 1'b1,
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

  // A packed vector, not a memory, so the solver sees plain flops
  logic [WORDS-1:0][WIDTH-1:0] mem;

  always_ff @(posedge clk) begin
    for (int word = 0; word < WORDS; word++) begin
      if (write && (write_addr == ADDR_W'(word))) begin
        mem[word] <= MASKED ? ((mem[word] & ~wmask) | (wdata & wmask)) : wdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read) rdata <= (32'(read_addr) < WORDS) ? mem[read_addr] : '0;
  end

endmodule
