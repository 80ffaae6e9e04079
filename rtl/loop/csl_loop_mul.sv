// Pipelined 17x17 signed multiply with a left shift into 64 bits.
// The product is formed from two 17x9 halves of b in one stage and summed in
// the next, because a full 17x17 array in one stage misses the clock.
module csl_loop_mul #(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    seq_mul_valid,
    input logic signed [     16:0] seq_mul_a,
    input logic signed [     16:0] seq_mul_b,
    input logic        [      5:0] seq_mul_shift,
    input logic        [TAG_W-1:0] seq_mul_tag,

    output logic             mul_seq_valid,
    output logic [     63:0] mul_seq_term,
    output logic [TAG_W-1:0] mul_seq_tag
);

  logic                    valid_s1;
  logic signed [     16:0] a_s1;
  logic signed [     16:0] b_s1;
  logic        [      5:0] shift_s1;
  logic        [TAG_W-1:0] tag_s1;
  logic                    valid_s2;
  logic signed [     25:0] low_s2;
  logic signed [     25:0] high_s2;
  logic        [      5:0] shift_s2;
  logic        [TAG_W-1:0] tag_s2;
  logic                    valid_s3;
  logic signed [     33:0] product_s3;
  logic        [      5:0] shift_s3;
  logic        [TAG_W-1:0] tag_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1      <= 1'b0;
      valid_s2      <= 1'b0;
      valid_s3      <= 1'b0;
      mul_seq_valid <= 1'b0;
    end else begin
      valid_s1      <= seq_mul_valid;
      valid_s2      <= valid_s1;
      valid_s3      <= valid_s2;
      mul_seq_valid <= valid_s3;
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (seq_mul_valid) begin
      a_s1     <= seq_mul_a;
      b_s1     <= seq_mul_b;
      shift_s1 <= seq_mul_shift;
      tag_s1   <= seq_mul_tag;
    end
  end

  // Partial products on the low and high parts of b
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_s2   <= a_s1 * $signed({1'b0, b_s1[7:0]});
      high_s2  <= a_s1 * $signed(b_s1[16:8]);
      shift_s2 <= shift_s1;
      tag_s2   <= tag_s1;
    end
  end

  // Product
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      product_s3 <= 34'(low_s2) + (34'(high_s2) <<< 8);
      shift_s3   <= shift_s2;
      tag_s3     <= tag_s2;
    end
  end

  // Shift
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      mul_seq_term <= 64'($signed(product_s3)) << shift_s3;
      mul_seq_tag  <= tag_s3;
    end
  end

endmodule
