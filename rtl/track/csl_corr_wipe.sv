// Carrier wipe-off of one block, two pipeline stages
module csl_corr_wipe
  import csl_pkg::*;
  import csl_corr_pkg::*;
(
    input logic clk,
    input logic slot_valid_s0,
    input logic slot_valid_s1,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_sign_i_s0,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_mag_i_s0,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_sign_q_s0,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_mag_q_s0,
    input logic [CSL_BLOCK_SAMPLES-1:0][CSL_CARR_TABLE_W-1:0] slot_carr_index_s0,
    input logic slot_one_bit_s0,
    output csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_i_s2,
    output csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_q_s2
);

  localparam int unsigned STEP_W = CSL_CARR_TABLE_W - 2;

  // Decode
  csl_corr_sample_t [CSL_BLOCK_SAMPLES-1:0] sample_i_s1;
  csl_corr_sample_t [CSL_BLOCK_SAMPLES-1:0] sample_q_s1;
  csl_carrier_t [CSL_BLOCK_SAMPLES-1:0] carrier_cos_s1;
  csl_carrier_t [CSL_BLOCK_SAMPLES-1:0] carrier_sin_s1;

  always_ff @(posedge clk) begin
    if (slot_valid_s0) begin
      for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
        logic [STEP_W-1:0] step;
        csl_carrier_t cos_value;
        csl_carrier_t sin_value;
        csl_carrier_t base_cos;
        csl_carrier_t base_sin;
        logic big_i;
        logic big_q;

        big_i = slot_mag_i_s0[k] && !slot_one_bit_s0;
        big_q = slot_mag_q_s0[k] && !slot_one_bit_s0;
        sample_i_s1[k] <= slot_sign_i_s0[k] ? (big_i ? -3'sd3 : -3'sd1) : (big_i ? 3'sd3 : 3'sd1);
        sample_q_s1[k] <= slot_sign_q_s0[k] ? (big_q ? -3'sd3 : -3'sd1) : (big_q ? 3'sd3 : 3'sd1);

        step = slot_carr_index_s0[k][STEP_W-1:0];
        base_cos = csl_carr_cos(step);
        base_sin = csl_carr_sin(step);
        case (slot_carr_index_s0[k][CSL_CARR_TABLE_W-1-:2])
          2'd0: begin
            cos_value = base_cos;
            sin_value = base_sin;
          end
          2'd1: begin
            cos_value = -base_sin;
            sin_value = base_cos;
          end
          2'd2: begin
            cos_value = -base_cos;
            sin_value = -base_sin;
          end
          default: begin
            cos_value = base_sin;
            sin_value = -base_cos;
          end
        endcase

        // 1-bit mode keeps only the signs
        if (slot_one_bit_s0) begin
          cos_value = cos_value[CSL_CARR_VALUE_W-1] ? -4'sd1 : 4'sd1;
          sin_value = sin_value[CSL_CARR_VALUE_W-1] ? -4'sd1 : 4'sd1;
        end
        carrier_cos_s1[k] <= cos_value;
        carrier_sin_s1[k] <= sin_value;
      end
    end
  end

  // Product with the conjugate carrier
  always_ff @(posedge clk) begin
    if (slot_valid_s1) begin
      for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
        wipe_sum_i_s2[k] <= CSL_CORR_WIPE_W'(sample_i_s1[k] * carrier_cos_s1[k])
                          + CSL_CORR_WIPE_W'(sample_q_s1[k] * carrier_sin_s1[k]);
        wipe_sum_q_s2[k] <= CSL_CORR_WIPE_W'(sample_q_s1[k] * carrier_cos_s1[k])
                          - CSL_CORR_WIPE_W'(sample_i_s1[k] * carrier_sin_s1[k]);
      end
    end
  end

endmodule
