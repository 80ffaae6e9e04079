// Requantization of one conditioned value to a sign bit and a magnitude bit.
module csl_ic_requant
  import csl_pkg::*;
(
    input  logic                           clk,
    input  logic                           front_requant_valid_s5,
    input  logic                           front_requant_valid_s6,
    input  logic signed [  CSL_COND_W-1:0] blank_requant_value_s5,
    input  logic        [CSL_THRESH_W-1:0] front_requant_thresh_s1,
    input  logic                           front_requant_one_bit_s1,
    output logic                           requant_packer_sign_s7,
    output logic                           requant_packer_mag_s7
);

  logic                  sign_s6;
  logic [CSL_COND_W-1:0] magnitude_s6;

  // Magnitude
  always_ff @(posedge clk) begin
    if (front_requant_valid_s5) begin
      sign_s6 <= blank_requant_value_s5 < 0;
      magnitude_s6 <= (blank_requant_value_s5 < 0) ? CSL_COND_W'(-blank_requant_value_s5)
                                                   : CSL_COND_W'(blank_requant_value_s5);
    end
  end

  // Threshold
  always_ff @(posedge clk) begin
    if (front_requant_valid_s6) begin
      requant_packer_sign_s7 <= sign_s6;
      requant_packer_mag_s7  <= !front_requant_one_bit_s1
          && (magnitude_s6 >= CSL_COND_W'(front_requant_thresh_s1));
    end
  end

endmodule
