// Stand-in for the register file where a proof cuts the datapath: the read
// data are free, so nothing proved may rest on what the file holds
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

  logic [WIDTH-1:0] free_data;

  always_ff @(posedge clk) begin
    if (read) rdata <= free_data;
  end

  logic unused;
  assign unused = ^{write, write_addr, wdata, wmask, read_addr};

endmodule
