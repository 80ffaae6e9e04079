// Stand-in for the register file that keeps one word whole, at an address
// picked freely at the start and then held. Other addresses read free.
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

  // A flop with no reset, because the reader ignores anyconst
  logic [$clog2(WORDS)-1:0] kept_addr;
  logic [        WIDTH-1:0] kept;
  logic [        WIDTH-1:0] free_data;

  always_ff @(posedge clk) kept_addr <= kept_addr;

  always_ff @(posedge clk) begin
    if (write && write_addr == kept_addr) begin
      kept <= MASKED ? ((kept & ~wmask) | (wdata & wmask)) : wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (read) rdata <= read_addr == kept_addr ? kept : free_data;
  end

endmodule
