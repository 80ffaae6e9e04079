// Exact power I^2 + Q^2 of one 24-bit correlator sum from 16x16 partial products
module csl_loop_disc_power
  import csl_pkg::*;
#(
    parameter int unsigned TAG_W = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 disc_power_valid,
    input  csl_sum_t             disc_power_sum,
    input  logic     [TAG_W-1:0] disc_power_tag,
    output logic                 power_disc_valid,
    output logic     [     47:0] power_disc_power,
    output logic     [TAG_W-1:0] power_disc_tag
);

  localparam int unsigned HIGH_W = CSL_ACC_W - 16;
  localparam int unsigned CROSS_W = HIGH_W / 2 + 16;

  // Stage 1: magnitudes
  logic                 valid_s1;
  logic [    TAG_W-1:0] tag_s1;
  logic [CSL_ACC_W-1:0] magnitude_i_s1;
  logic [CSL_ACC_W-1:0] magnitude_q_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= disc_power_valid;
    end
  end

  // -2^23 gives 2^23, which still fits 24 bits unsigned
  always_ff @(posedge clk) begin
    if (disc_power_valid) begin
      tag_s1 <= disc_power_tag;
      magnitude_i_s1 <= disc_power_sum.i[CSL_ACC_W-1] ? -disc_power_sum.i : disc_power_sum.i;
      magnitude_q_s1 <= disc_power_sum.q[CSL_ACC_W-1] ? -disc_power_sum.q : disc_power_sum.q;
    end
  end

  // Stage 2: partial products
  // The cross product takes the high byte a nibble at a time, because the
  // whole 8x16 product missed the clock at the slow corner. The two halves
  // meet again in stage 4.
  logic                valid_s2;
  logic [   TAG_W-1:0] tag_s2;
  logic [2*HIGH_W-1:0] high_i_s2;
  logic [2*HIGH_W-1:0] high_q_s2;
  logic [ CROSS_W-1:0] cross_upper_i_s2;
  logic [ CROSS_W-1:0] cross_upper_q_s2;
  logic [ CROSS_W-1:0] cross_lower_i_s2;
  logic [ CROSS_W-1:0] cross_lower_q_s2;
  logic [        31:0] low_i_s2;
  logic [        31:0] low_q_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2 <= tag_s1;
      high_i_s2 <= (2 * HIGH_W)'(magnitude_i_s1[CSL_ACC_W-1:16]) * (2 * HIGH_W)'(magnitude_i_s1[CSL_ACC_W-1:16]);
      high_q_s2 <= (2 * HIGH_W)'(magnitude_q_s1[CSL_ACC_W-1:16]) * (2 * HIGH_W)'(magnitude_q_s1[CSL_ACC_W-1:16]);
      cross_upper_i_s2 <= CROSS_W'(magnitude_i_s1[CSL_ACC_W-1:CSL_ACC_W-HIGH_W/2]) * CROSS_W'(magnitude_i_s1[15:0]);
      cross_upper_q_s2 <= CROSS_W'(magnitude_q_s1[CSL_ACC_W-1:CSL_ACC_W-HIGH_W/2]) * CROSS_W'(magnitude_q_s1[15:0]);
      cross_lower_i_s2 <= CROSS_W'(magnitude_i_s1[CSL_ACC_W-HIGH_W/2-1:16]) * CROSS_W'(magnitude_i_s1[15:0]);
      cross_lower_q_s2 <= CROSS_W'(magnitude_q_s1[CSL_ACC_W-HIGH_W/2-1:16]) * CROSS_W'(magnitude_q_s1[15:0]);
      low_i_s2 <= 32'(magnitude_i_s1[15:0]) * 32'(magnitude_i_s1[15:0]);
      low_q_s2 <= 32'(magnitude_q_s1[15:0]) * 32'(magnitude_q_s1[15:0]);
    end
  end

  // Stage 3: sums of I and Q terms
  logic              valid_s3;
  logic [ TAG_W-1:0] tag_s3;
  logic [2*HIGH_W:0] high_s3;
  logic [ CROSS_W:0] cross_upper_s3;
  logic [ CROSS_W:0] cross_lower_s3;
  logic [      32:0] low_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      tag_s3 <= tag_s2;
      high_s3 <= (2 * HIGH_W + 1)'(high_i_s2) + (2 * HIGH_W + 1)'(high_q_s2);
      cross_upper_s3 <= (CROSS_W + 1)'(cross_upper_i_s2) + (CROSS_W + 1)'(cross_upper_q_s2);
      cross_lower_s3 <= (CROSS_W + 1)'(cross_lower_i_s2) + (CROSS_W + 1)'(cross_lower_q_s2);
      low_s3 <= 33'(low_i_s2) + 33'(low_q_s2);
    end
  end

  // Stage 4: upper terms, power = upper * 2^17 + low
  logic             valid_s4;
  logic [TAG_W-1:0] tag_s4;
  logic [     30:0] upper_s4;
  logic [     32:0] low_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tag_s4   <= tag_s3;
      upper_s4 <= (31'(high_s3) << 15) + (31'(cross_upper_s3) << HIGH_W / 2) + 31'(cross_lower_s3);
      low_s4   <= low_s3;
    end
  end

  // Stage 5: carry of the low term into the upper bits
  logic [TAG_W-1:0] tag_s5;
  logic [     30:0] power_upper_s5;
  logic [     16:0] power_low_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_disc_valid <= 1'b0;
    end else begin
      power_disc_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      tag_s5 <= tag_s4;
      power_upper_s5 <= upper_s4 + 31'(low_s4[32:17]);
      power_low_s5 <= low_s4[16:0];
    end
  end

  assign power_disc_power = {power_upper_s5, power_low_s5};
  assign power_disc_tag   = tag_s5;

endmodule
