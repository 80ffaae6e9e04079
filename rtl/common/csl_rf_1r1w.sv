// Register file with one read and one write port
module csl_rf_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit          USE_MACRO = 1'b0
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(WORDS)-1:0] write_addr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     read,
    input  logic [$clog2(WORDS)-1:0] read_addr,
    output logic [        WIDTH-1:0] rdata
);

  csl_rf_1r1w_mask #(
      .WORDS (WORDS),
      .WIDTH (WIDTH),
      .MASKED(1'b0),
      .USE_MACRO(USE_MACRO)
  ) u_rf (
      .clk       (clk),
      .write     (write),
      .write_addr(write_addr),
      .wdata     (wdata),
      .wmask     ('1),
      .read      (read),
      .read_addr (read_addr),
      .rdata     (rdata)
  );

endmodule
