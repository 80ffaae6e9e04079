// Stand-in for the single-port SRAM where a proof cuts the datapath: the
// read data are free, so nothing proved may rest on what the SRAM holds
module csl_sram_1p #(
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

  // Undriven, so the solver picks it freely in every cycle
  logic [WIDTH-1:0] free_data;

  always_ff @(posedge clk) begin
    if (en && !write) rdata <= free_data;
  end

  logic unused;
  assign unused = ^{addr, wdata};

endmodule
