// Rotated prompt terms: the NB-DPD numerator and denominator for the divider,
// and the gain-compensated prompt rounded to 2^-7 of a sum LSB
module csl_loop_disc_rotated (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               rotated_valid,
    input  logic signed [31:0] rotated_x,
    input  logic signed [31:0] rotated_y,
    input  logic signed [ 5:0] rotated_shift,
    output logic               rotated_nb_valid,
    output logic        [31:0] rotated_nb_num,
    output logic        [31:0] rotated_nb_den,
    output logic               rotated_nb_negative,
    output logic signed [31:0] rotated_prompt_i,
    output logic signed [31:0] rotated_prompt_q
);

  // round(2^16 / K) for the CORDIC gain K after 20 iterations
  localparam logic [15:0] GAIN_INVERSE = 16'd39797;

  // NB-DPD ratio terms

  logic        nb_valid_p1;
  logic [31:0] nb_abs_i_p1;
  logic [31:0] nb_abs_q_p1;
  logic        nb_neg_i_p1;
  logic        nb_neg_q_p1;
  logic        nb_valid_p2;
  logic [31:0] nb_abs_i_p2;
  logic [31:0] nb_sum_p2;
  logic        nb_neg_i_p2;
  logic        nb_neg_q_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nb_valid_p1 <= 1'b0;
      nb_valid_p2 <= 1'b0;
      rotated_nb_valid <= 1'b0;
    end else begin
      nb_valid_p1 <= rotated_valid;
      nb_valid_p2 <= nb_valid_p1;
      rotated_nb_valid <= nb_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      nb_abs_i_p1 <= rotated_x[31] ? -rotated_x : rotated_x;
      nb_abs_q_p1 <= rotated_y[31] ? -rotated_y : rotated_y;
      nb_neg_i_p1 <= rotated_x[31];
      nb_neg_q_p1 <= rotated_y[31];
    end
  end

  always_ff @(posedge clk) begin
    if (nb_valid_p1) begin
      nb_abs_i_p2 <= nb_abs_i_p1;
      nb_sum_p2   <= nb_abs_i_p1 + nb_abs_q_p1;
      nb_neg_i_p2 <= nb_neg_i_p1;
      nb_neg_q_p2 <= nb_neg_q_p1;
    end
  end

  // n = |Q| for I >= 0 and 2|I| + |Q| for I < 0, over d = 2(|I| + |Q|)
  always_ff @(posedge clk) begin
    if (nb_valid_p2) begin
      rotated_nb_num <= nb_neg_i_p2 ? nb_abs_i_p2 + nb_sum_p2 : nb_sum_p2 - nb_abs_i_p2;
      rotated_nb_den <= nb_sum_p2 << 1;
      rotated_nb_negative <= nb_neg_q_p2;
    end
  end

  // Gain compensation of the rotated prompt

  logic               gain_valid_g1;
  logic signed [32:0] gain_high_i_g1;
  logic        [31:0] gain_low_i_g1;
  logic signed [32:0] gain_high_q_g1;
  logic        [31:0] gain_low_q_g1;
  logic        [ 5:0] gain_shift_g1;
  logic               gain_valid_g2;
  logic signed [48:0] gain_product_i_g2;
  logic signed [48:0] gain_product_q_g2;
  logic        [ 5:0] gain_shift_g2;
  logic               gain_valid_g3;
  logic signed [34:0] gain_half_i_g3;
  logic signed [34:0] gain_half_q_g3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid_g1 <= 1'b0;
      gain_valid_g2 <= 1'b0;
      gain_valid_g3 <= 1'b0;
    end else begin
      gain_valid_g1 <= rotated_valid;
      gain_valid_g2 <= gain_valid_g1;
      gain_valid_g3 <= gain_valid_g2;
    end
  end

  // Each 32x16 product is two 16x16 products here and one add below
  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      gain_high_i_g1 <= 33'($signed(rotated_x[31:16])) * $signed({1'b0, GAIN_INVERSE});
      gain_low_i_g1  <= 32'(rotated_x[15:0]) * 32'(GAIN_INVERSE);
      gain_high_q_g1 <= 33'($signed(rotated_y[31:16])) * $signed({1'b0, GAIN_INVERSE});
      gain_low_q_g1  <= 32'(rotated_y[15:0]) * 32'(GAIN_INVERSE);
      gain_shift_g1  <= 6'd8 + rotated_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid_g1) begin
      gain_product_i_g2 <= {gain_high_i_g1 + 33'(gain_low_i_g1[31:16]), gain_low_i_g1[15:0]};
      gain_product_q_g2 <= {gain_high_q_g1 + 33'(gain_low_q_g1[31:16]), gain_low_q_g1[15:0]};
      gain_shift_g2 <= gain_shift_g1;
    end
  end

  // Shift to one bit above the output LSB, then round half up
  always_ff @(posedge clk) begin
    if (gain_valid_g2) begin
      gain_half_i_g3 <= 35'(gain_product_i_g2 >>> gain_shift_g2);
      gain_half_q_g3 <= 35'(gain_product_q_g2 >>> gain_shift_g2);
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid_g3) begin
      rotated_prompt_i <= 32'((gain_half_i_g3 + 35'sd1) >>> 1);
      rotated_prompt_q <= 32'((gain_half_q_g3 + 35'sd1) >>> 1);
    end
  end

endmodule
