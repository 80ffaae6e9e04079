// Digit-serial multiplier for the once-per-job products: up to four 16-bit
// digits of A times a 16-bit B, two 16 x 8 products and one 32-bit add per
// cycle, low digit first
module csl_acq_mul
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         mul_start,
    input  logic [4*CSL_ACQ_DIGIT_W-1:0] mul_a,
    input  logic [  CSL_ACQ_DIGIT_W-1:0] mul_b,
    input  logic [                  1:0] mul_last_digit,
    output logic [5*CSL_ACQ_DIGIT_W-1:0] mul_product,
    output logic                         mul_done
);

  localparam int unsigned DIGIT_W = CSL_ACQ_DIGIT_W;

  logic [  4*DIGIT_W-1:0] a;
  logic [    DIGIT_W-1:0] b;
  logic [            1:0] last_digit;
  logic                   issuing;
  logic [            1:0] issue_digit;
  logic                   partial_valid;
  logic                   partial_last;
  logic [            1:0] partial_digit;
  logic [3*DIGIT_W/2-1:0] partial_low;
  logic [3*DIGIT_W/2-1:0] partial_high;
  logic [    DIGIT_W-1:0] carry_digit;
  logic [  2*DIGIT_W-1:0] sum;

  // Partial products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing       <= 1'b0;
      issue_digit   <= '0;
      partial_valid <= 1'b0;
      partial_last  <= 1'b0;
      partial_digit <= '0;
    end else begin
      partial_valid <= issuing;
      partial_last  <= issuing && issue_digit == last_digit;
      partial_digit <= issue_digit;
      if (mul_start) begin
        issuing     <= 1'b1;
        issue_digit <= '0;
      end else if (issuing) begin
        issue_digit <= issue_digit + 2'd1;
        if (issue_digit == last_digit) issuing <= 1'b0;
      end
    end
  end

  // A moves down one digit per issue so that the multiplier always takes its
  // low digit and no digit select sits in front of it.
  always_ff @(posedge clk) begin
    if (mul_start) begin
      a          <= mul_a;
      b          <= mul_b;
      last_digit <= mul_last_digit;
    end else if (issuing) begin
      a <= a >> DIGIT_W;
    end
    partial_low  <= a[DIGIT_W-1:0] * b[DIGIT_W/2-1:0];
    partial_high <= a[DIGIT_W-1:0] * b[DIGIT_W-1:DIGIT_W/2];
  end

  // Accumulation, one result digit per cycle. The product comes as two
  // 16 x 8 halves, added here, because one 16 x 16 multiply missed the clock.
  assign sum = (2 * DIGIT_W)'(partial_low) + {partial_high, {(DIGIT_W / 2) {1'b0}}} +
      {{DIGIT_W{1'b0}}, carry_digit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_digit <= '0;
      mul_product <= '0;
      mul_done    <= 1'b0;
    end else begin
      mul_done <= partial_valid && partial_last;
      if (mul_start) begin
        carry_digit <= '0;
        mul_product <= '0;
      end else if (partial_valid) begin
        carry_digit <= sum[2*DIGIT_W-1:DIGIT_W];
        mul_product[DIGIT_W*partial_digit+:DIGIT_W] <= sum[DIGIT_W-1:0];
        if (partial_last) begin
          mul_product[DIGIT_W*(32'(partial_digit)+1)+:DIGIT_W] <= sum[2*DIGIT_W-1:DIGIT_W];
        end
      end
    end
  end

endmodule
