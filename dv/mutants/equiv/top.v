// Top of the equivalence proofs around the miter of the original and the mutant
module csl_equiv_top (
    input clk,
    input rst_n
);

  wire trigger;
  reg  started = 1'b0;

  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (trigger)
  );

  always @(posedge clk) started <= 1'b1;

  // Both copies start in reset
  always @* begin
    if (!started) assume (!rst_n);
    assert (!trigger);
  end

endmodule
