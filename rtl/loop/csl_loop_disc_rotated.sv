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

  // Local copy of the rotation, so that the CORDIC output drives one register
  // and both chains below start from it. Without it the output net's fan-out
  // into the abs values and the gain products missed timing in the full design.

  logic               copy_valid_c1;
  logic signed [31:0] copy_x_c1;
  logic signed [31:0] copy_y_c1;
  logic signed [ 5:0] copy_shift_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_c1 <= 1'b0;
    end else begin
      copy_valid_c1 <= rotated_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      copy_x_c1     <= rotated_x;
      copy_y_c1     <= rotated_y;
      copy_shift_c1 <= rotated_shift;
    end
  end

  // NB-DPD ratio terms

  logic        nb_valid_p2;
  logic [31:0] nb_abs_i_p2;
  logic [31:0] nb_abs_q_p2;
  logic [31:0] nb_twice_i_p2;
  logic        nb_neg_q_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nb_valid_p2 <= 1'b0;
      rotated_nb_valid <= 1'b0;
    end else begin
      nb_valid_p2 <= copy_valid_c1;
      rotated_nb_valid <= nb_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid_c1) begin
      nb_abs_i_p2   <= copy_x_c1[31] ? -copy_x_c1 : copy_x_c1;
      nb_abs_q_p2   <= copy_y_c1[31] ? -copy_y_c1 : copy_y_c1;
      nb_twice_i_p2 <= copy_x_c1[31] ? -copy_x_c1 << 1 : 32'h0;
      nb_neg_q_p2   <= copy_y_c1[31];
    end
  end

  // n = |Q| for I >= 0 and 2|I| + |Q| for I < 0, over d = 2(|I| + |Q|)
  always_ff @(posedge clk) begin
    if (nb_valid_p2) begin
      rotated_nb_num <= nb_abs_q_p2 + nb_twice_i_p2;
      rotated_nb_den <= (nb_abs_i_p2 + nb_abs_q_p2) << 1;
      rotated_nb_negative <= nb_neg_q_p2;
    end
  end

  // Gain compensation of the rotated prompt

  localparam logic [7:0] GAIN_HIGH = GAIN_INVERSE[15:8];
  localparam logic [7:0] GAIN_LOW = GAIN_INVERSE[7:0];

  logic               gain_valid_g1;
  logic signed [24:0] gain_hh_i_g1;
  logic signed [24:0] gain_hl_i_g1;
  logic        [23:0] gain_lh_i_g1;
  logic        [23:0] gain_ll_i_g1;
  logic signed [24:0] gain_hh_q_g1;
  logic signed [24:0] gain_hl_q_g1;
  logic        [23:0] gain_lh_q_g1;
  logic        [23:0] gain_ll_q_g1;
  logic        [ 5:0] gain_shift_g1;
  logic               gain_valid_g2;
  logic signed [32:0] gain_high_i_g2;
  logic        [31:0] gain_low_i_g2;
  logic signed [32:0] gain_high_q_g2;
  logic        [31:0] gain_low_q_g2;
  logic        [ 5:0] gain_shift_g2;
  logic               gain_valid_g3;
  logic signed [48:0] gain_product_i_g3;
  logic signed [48:0] gain_product_q_g3;
  logic        [ 5:0] gain_shift_g3;
  logic               gain_valid_g4;
  logic signed [34:0] gain_half_i_g4;
  logic signed [34:0] gain_half_q_g4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid_g1 <= 1'b0;
      gain_valid_g2 <= 1'b0;
      gain_valid_g3 <= 1'b0;
      gain_valid_g4 <= 1'b0;
    end else begin
      gain_valid_g1 <= copy_valid_c1;
      gain_valid_g2 <= gain_valid_g1;
      gain_valid_g3 <= gain_valid_g2;
      gain_valid_g4 <= gain_valid_g3;
    end
  end

  // Each 32x16 product is four 16x8 products, then two adds, then one more add
  always_ff @(posedge clk) begin
    if (copy_valid_c1) begin
      gain_hh_i_g1  <= 25'($signed(copy_x_c1[31:16])) * $signed({1'b0, GAIN_HIGH});
      gain_hl_i_g1  <= 25'($signed(copy_x_c1[31:16])) * $signed({1'b0, GAIN_LOW});
      gain_lh_i_g1  <= 24'(copy_x_c1[15:0]) * 24'(GAIN_HIGH);
      gain_ll_i_g1  <= 24'(copy_x_c1[15:0]) * 24'(GAIN_LOW);
      gain_hh_q_g1  <= 25'($signed(copy_y_c1[31:16])) * $signed({1'b0, GAIN_HIGH});
      gain_hl_q_g1  <= 25'($signed(copy_y_c1[31:16])) * $signed({1'b0, GAIN_LOW});
      gain_lh_q_g1  <= 24'(copy_y_c1[15:0]) * 24'(GAIN_HIGH);
      gain_ll_q_g1  <= 24'(copy_y_c1[15:0]) * 24'(GAIN_LOW);
      gain_shift_g1 <= 6'd8 + copy_shift_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid_g1) begin
      gain_high_i_g2 <= (33'(gain_hh_i_g1) <<< 8) + 33'(gain_hl_i_g1);
      gain_low_i_g2  <= (32'(gain_lh_i_g1) << 8) + 32'(gain_ll_i_g1);
      gain_high_q_g2 <= (33'(gain_hh_q_g1) <<< 8) + 33'(gain_hl_q_g1);
      gain_low_q_g2  <= (32'(gain_lh_q_g1) << 8) + 32'(gain_ll_q_g1);
      gain_shift_g2  <= gain_shift_g1;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid_g2) begin
      gain_product_i_g3 <= {gain_high_i_g2 + 33'(gain_low_i_g2[31:16]), gain_low_i_g2[15:0]};
      gain_product_q_g3 <= {gain_high_q_g2 + 33'(gain_low_q_g2[31:16]), gain_low_q_g2[15:0]};
      gain_shift_g3 <= gain_shift_g2;
    end
  end

  // Shift to one bit above the output LSB, then round half up
  always_ff @(posedge clk) begin
    if (gain_valid_g3) begin
      gain_half_i_g4 <= 35'(gain_product_i_g3 >>> gain_shift_g3);
      gain_half_q_g4 <= 35'(gain_product_q_g3 >>> gain_shift_g3);
    end
  end

  always_ff @(posedge clk) begin
    if (gain_valid_g4) begin
      rotated_prompt_i <= 32'((gain_half_i_g4 + 35'sd1) >>> 1);
      rotated_prompt_q <= 32'((gain_half_q_g4 + 35'sd1) >>> 1);
    end
  end

endmodule
