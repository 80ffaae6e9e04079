// Shape taps of the correlator slice.
// The eight taps correlate the slice's wiped samples against their own pilot
// replicas with the segment masks of the six correlators, so they split at the
// prompt's epoch sample and skip blanked samples alike. Each segment sum is
// rounded like the correlators' and the closing segment is added to the tap
// accumulators, in the same stages as the correlators' own sums.
module csl_corr_taps
  import csl_pkg::*;
  import csl_corr_pkg::*;
(
    input logic clk,
    input logic slot_valid_s0,
    input logic slot_valid_s1,
    input logic slot_valid_s2,
    input logic slot_valid_s3,
    input logic slot_valid_s4,
    input logic slot_valid_s5,
    input logic slot_valid_s6,
    input logic slot_valid_s7,
    input logic slot_enable_s0,
    input csl_tap_replica_t slot_tap_replica_s0,
    input csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_i_s2,
    input csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_q_s2,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_mask_old_s2,
    input logic [CSL_BLOCK_SAMPLES-1:0] slot_mask_new_s2,
    input logic [CSL_SHIFT_W-1:0] slot_sum_shift_s6,
    input csl_sum_t [CSL_SHAPE_TAPS-1:0] slot_tap_acc_s7,
    output csl_sum_t [CSL_SHAPE_TAPS-1:0] taps_sum_s8,
    output csl_sum_t [CSL_SHAPE_TAPS-1:0] taps_open_s8,
    output logic [CSL_SHAPE_TAPS-1:0] taps_clipped_s8
);

  localparam int unsigned SEGMENTS = 2;

  // Replicas, zero for a block with the taps off so that its trees stay still
  csl_tap_replica_t replica_s1;
  csl_tap_replica_t replica_s2;

  always_ff @(posedge clk) begin
    if (slot_valid_s0) begin
      replica_s1 <= slot_enable_s0 ? slot_tap_replica_s0 : '0;
    end
    if (slot_valid_s1) begin
      replica_s2 <= replica_s1;
    end
  end

  // Segment sums, old then new
  csl_corr_segment_t [SEGMENTS-1:0][CSL_SHAPE_TAPS-1:0] sum_i_s6;
  csl_corr_segment_t [SEGMENTS-1:0][CSL_SHAPE_TAPS-1:0] sum_q_s6;

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_segment
    for (genvar t = 0; t < CSL_SHAPE_TAPS; t++) begin : g_tap
      csl_corr_sum u_sum_i (
          .clk(clk),
          .slot_valid_s2(slot_valid_s2),
          .slot_valid_s3(slot_valid_s3),
          .slot_valid_s4(slot_valid_s4),
          .slot_valid_s5(slot_valid_s5),
          .wipe_sum_s2(wipe_sum_i_s2),
          .slot_replica_s2(replica_s2[t]),
          .slot_mask_s2((g == 0) ? slot_mask_old_s2 : slot_mask_new_s2),
          .sum_segment_s6(sum_i_s6[g][t])
      );

      csl_corr_sum u_sum_q (
          .clk(clk),
          .slot_valid_s2(slot_valid_s2),
          .slot_valid_s3(slot_valid_s3),
          .slot_valid_s4(slot_valid_s4),
          .slot_valid_s5(slot_valid_s5),
          .wipe_sum_s2(wipe_sum_q_s2),
          .slot_replica_s2(replica_s2[t]),
          .slot_mask_s2((g == 0) ? slot_mask_old_s2 : slot_mask_new_s2),
          .sum_segment_s6(sum_q_s6[g][t])
      );
    end
  end

  // Rounding
  csl_corr_segment_t [SEGMENTS-1:0][CSL_SHAPE_TAPS-1:0] round_i_s7;
  csl_corr_segment_t [SEGMENTS-1:0][CSL_SHAPE_TAPS-1:0] round_q_s7;

  always_ff @(posedge clk) begin
    if (slot_valid_s6) begin
      for (int g = 0; g < SEGMENTS; g++) begin
        for (int t = 0; t < CSL_SHAPE_TAPS; t++) begin
          round_i_s7[g][t] <= csl_corr_round(sum_i_s6[g][t], slot_sum_shift_s6);
          round_q_s7[g][t] <= csl_corr_round(sum_q_s6[g][t], slot_sum_shift_s6);
        end
      end
    end
  end

  // Accumulation of the old segment
  csl_corr_acc_add_t [CSL_SHAPE_TAPS-1:0] add_i_s8;
  csl_corr_acc_add_t [CSL_SHAPE_TAPS-1:0] add_q_s8;
  csl_corr_segment_t [CSL_SHAPE_TAPS-1:0] open_i_s8;
  csl_corr_segment_t [CSL_SHAPE_TAPS-1:0] open_q_s8;

  always_ff @(posedge clk) begin
    if (slot_valid_s7) begin
      for (int t = 0; t < CSL_SHAPE_TAPS; t++) begin
        add_i_s8[t]  <= csl_corr_acc_add(slot_tap_acc_s7[t].i, round_i_s7[0][t]);
        add_q_s8[t]  <= csl_corr_acc_add(slot_tap_acc_s7[t].q, round_q_s7[0][t]);
        open_i_s8[t] <= round_i_s7[1][t];
        open_q_s8[t] <= round_q_s7[1][t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < CSL_SHAPE_TAPS; t++) begin
      taps_sum_s8[t].i   = add_i_s8[t].value;
      taps_sum_s8[t].q   = add_q_s8[t].value;
      taps_open_s8[t].i  = CSL_ACC_W'(open_i_s8[t]);
      taps_open_s8[t].q  = CSL_ACC_W'(open_q_s8[t]);
      taps_clipped_s8[t] = add_i_s8[t].clipped || add_q_s8[t].clipped;
    end
  end

endmodule
