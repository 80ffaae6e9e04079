// Blocks come at least 160 cycles apart, and two cycles are enough for the proofs
module block_spacing (
    input logic clk,
    input logic block_valid
);
  logic block_valid_last = 1'b0;
  always_ff @(posedge clk) block_valid_last <= block_valid;
  always_comb assume (!(block_valid && block_valid_last));
endmodule
