// DC removal of one input path.
// A leaky accumulator in units of 2^-16 LSB follows the input mean, and its
// top bits are subtracted from the sample scaled to 2^-8 LSB. The accumulator
// update takes three cycles, well inside the ten cycles of one sample.
module csl_ic_dc
  import csl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         front_dc_valid_s1,
    input  logic signed [  CSL_FE_W-1:0] front_dc_sample_s1,
    input  logic                         front_dc_enable_s1,
    input  logic        [           3:0] front_dc_shift_s1,
    output logic signed [CSL_COND_W-1:0] dc_notch_value_s2,
    output logic signed [          15:0] dc_host_estimate
);

  localparam int unsigned DIFF_W = CSL_DC_ACC_W + 1;
  localparam int unsigned SCALE_SHIFT = 16;
  localparam int unsigned ESTIMATE_SHIFT = 8;
  localparam int unsigned GRID = 128;

  logic signed [CSL_DC_ACC_W-1:0] acc;
  logic signed [            15:0] estimate;
  logic signed [  CSL_COND_W-1:0] estimate_grid;
  logic signed [  CSL_COND_W-1:0] sample_fine;
  logic signed [      DIFF_W-1:0] sample_scaled;
  logic signed [      DIFF_W-1:0] diff_s2;
  logic signed [CSL_DC_ACC_W-1:0] step_s3;
  logic                           update_s2;
  logic                           update_s3;

  assign estimate = 16'(acc >>> ESTIMATE_SHIFT);

  // The subtraction takes the estimate rounded to half an input LSB, so the
  // values stay on the converter's levels and a threshold settled on a level
  // never sees the estimate's jitter
  assign estimate_grid = CSL_COND_W'((estimate + 16'(GRID / 2)) & ~16'(GRID - 1));
  assign sample_fine = CSL_COND_W'(front_dc_sample_s1) <<< ESTIMATE_SHIFT;
  assign sample_scaled = DIFF_W'(front_dc_sample_s1) <<< SCALE_SHIFT;

  // Conditioned value and accumulator error
  // y is 256 x - r, which stays within 14 bits because |r| never exceeds
  // 8 x 256.
  always_ff @(posedge clk) begin
    if (front_dc_valid_s1) begin
      dc_notch_value_s2 <= front_dc_enable_s1 ? sample_fine - estimate_grid : sample_fine;
      diff_s2 <= sample_scaled - DIFF_W'(acc);
    end
  end

  // Shift
  always_ff @(posedge clk) begin
    if (update_s2) begin
      step_s3 <= CSL_DC_ACC_W'(diff_s2 >>> front_dc_shift_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s2 <= 1'b0;
      update_s3 <= 1'b0;
    end else begin
      update_s2 <= front_dc_valid_s1 && front_dc_enable_s1;
      update_s3 <= update_s2;
    end
  end

  // Accumulator
  // A sample taken with DC removal off clears the accumulator. The sum stays
  // between the old value and 65536 x, so it never wraps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
    end else if (front_dc_valid_s1 && !front_dc_enable_s1) begin
      acc <= '0;
    end else if (update_s3) begin
      acc <= acc + step_s3;
    end
  end

  assign dc_host_estimate = estimate;

endmodule
