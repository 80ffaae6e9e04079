// Requantization of one conditioned value to a sign bit and a magnitude bit.
module csl_ic_requant
  import csl_pkg::*;
(
    input  logic                           clk,
    input  logic                           front_requant_valid_s2,
    input  logic                           front_requant_valid_s3,
    input  logic signed [  CSL_COND_W-1:0] dc_requant_value_s2,
    input  logic        [CSL_THRESH_W-1:0] front_requant_thresh_s1,
    input  logic                           front_requant_one_bit_s1,
    output logic                           requant_packer_sign_s4,
    output logic                           requant_packer_mag_s4
);

  logic                  sign_s3;
  logic [CSL_COND_W-1:0] magnitude_s3;

  // Magnitude
  always_ff @(posedge clk) begin
    if (front_requant_valid_s2) begin
      sign_s3 <= dc_requant_value_s2 < 0;
      magnitude_s3 <= (dc_requant_value_s2 < 0) ? CSL_COND_W'(-dc_requant_value_s2)
                                                : CSL_COND_W'(dc_requant_value_s2);
    end
  end

  // Threshold
  always_ff @(posedge clk) begin
    if (front_requant_valid_s3) begin
      requant_packer_sign_s4 <= sign_s3;
      requant_packer_mag_s4  <= !front_requant_one_bit_s1
          && (magnitude_s3 >= CSL_COND_W'(front_requant_thresh_s1));
    end
  end

endmodule
