// One masked sixteen-sample correlation sum, four pipeline stages
module csl_corr_sum
  import csl_pkg::*;
  import csl_corr_pkg::*;
(
    input logic clk,
    input logic slot_valid_s2,
    input logic slot_valid_s3,
    input logic slot_valid_s4,
    input logic slot_valid_s5,
    input csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_s2,
    input csl_chip_t [CSL_BLOCK_SAMPLES-1:0] slot_replica_s2,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_mask_s2,
    output csl_corr_segment_t sum_segment_s6
);

  // Replica product and first level
  csl_corr_pair_t [CSL_CORR_PAIRS-1:0] pair_s3;

  always_ff @(posedge clk) begin
    if (slot_valid_s2) begin
      for (int p = 0; p < CSL_CORR_PAIRS; p++) begin
        csl_corr_pair_t term_even;
        csl_corr_pair_t term_odd;

        term_even = '0;
        term_odd  = '0;
        if (slot_mask_s2[2*p] && (slot_replica_s2[2*p] == CSL_CHIP_PLUS)) begin
          term_even = CSL_CORR_PAIR_W'(wipe_sum_s2[2*p]);
        end else if (slot_mask_s2[2*p] && (slot_replica_s2[2*p] == CSL_CHIP_MINUS)) begin
          term_even = -CSL_CORR_PAIR_W'(wipe_sum_s2[2*p]);
        end
        if (slot_mask_s2[2*p+1] && (slot_replica_s2[2*p+1] == CSL_CHIP_PLUS)) begin
          term_odd = CSL_CORR_PAIR_W'(wipe_sum_s2[2*p+1]);
        end else if (slot_mask_s2[2*p+1] && (slot_replica_s2[2*p+1] == CSL_CHIP_MINUS)) begin
          term_odd = -CSL_CORR_PAIR_W'(wipe_sum_s2[2*p+1]);
        end
        pair_s3[p] <= term_even + term_odd;
      end
    end
  end

  // Second level
  csl_corr_quad_t [CSL_CORR_PAIRS/2-1:0] quad_s4;

  always_ff @(posedge clk) begin
    if (slot_valid_s3) begin
      for (int q = 0; q < CSL_CORR_PAIRS / 2; q++) begin
        quad_s4[q] <= CSL_CORR_QUAD_W'(pair_s3[2*q]) + CSL_CORR_QUAD_W'(pair_s3[2*q+1]);
      end
    end
  end

  // Third level
  csl_corr_octet_t [1:0] octet_s5;

  always_ff @(posedge clk) begin
    if (slot_valid_s4) begin
      for (int o = 0; o < 2; o++) begin
        octet_s5[o] <= CSL_CORR_OCTET_W'(quad_s4[2*o]) + CSL_CORR_OCTET_W'(quad_s4[2*o+1]);
      end
    end
  end

  // Last level
  always_ff @(posedge clk) begin
    if (slot_valid_s5) begin
      sum_segment_s6 <= CSL_CORR_SEGMENT_W'(octet_s5[0]) + CSL_CORR_SEGMENT_W'(octet_s5[1]);
    end
  end

endmodule
