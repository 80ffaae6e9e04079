// Proof that the prepared sample count + 1 holds whenever a sample can be accepted
module count_prop
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] gap,
    input logic count_step_low,
    input logic count_step_high,
    input logic [63:0] count,
    input logic [63:0] count_plus_one,
    input logic count_carry
);
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n && gap == '0) assert (count_plus_one == count + 64'd1);
    if (started && rst_n) begin
      assert (!(count_step_low && count_step_high));
      if (count_step_low) assert (gap == 4'd9 && count_plus_one == count);
      if (count_step_high) begin
        assert (gap == 4'd8);
        assert (count_plus_one[31:0] == count[31:0] + 32'd1);
        assert (count_carry == (count[31:0] == '1));
        assert (count_plus_one[63:32] == count[63:32]);
      end
      if (!count_step_low && !count_step_high) assert (count_plus_one == count + 64'd1);
      assert (gap <= 4'd9);
    end
  end
endmodule
