// Widths and helpers of the correlator and integration stage
package csl_corr_pkg;
  import csl_pkg::*;

  // Sample values are small signed integers
  localparam int unsigned CSL_CORR_SAMPLE_W = 3;

  // A wiped sample is at most 3 * 9 = 27 in magnitude
  localparam int unsigned CSL_CORR_WIPE_W = 6;

  // Sixteen wiped samples sum to at most 432 in magnitude
  localparam int unsigned CSL_CORR_PAIR_W = CSL_CORR_WIPE_W + 1;
  localparam int unsigned CSL_CORR_QUAD_W = CSL_CORR_WIPE_W + 2;
  localparam int unsigned CSL_CORR_OCTET_W = CSL_CORR_WIPE_W + 3;
  localparam int unsigned CSL_CORR_SEGMENT_W = CSL_CORR_WIPE_W + 4;

  localparam int unsigned CSL_CORR_PAIRS = CSL_BLOCK_SAMPLES / 2;

  typedef logic signed [CSL_CORR_SAMPLE_W-1:0] csl_corr_sample_t;
  typedef logic signed [CSL_CORR_WIPE_W-1:0] csl_corr_wipe_t;
  typedef logic signed [CSL_CORR_PAIR_W-1:0] csl_corr_pair_t;
  typedef logic signed [CSL_CORR_QUAD_W-1:0] csl_corr_quad_t;
  typedef logic signed [CSL_CORR_OCTET_W-1:0] csl_corr_octet_t;
  typedef logic signed [CSL_CORR_SEGMENT_W-1:0] csl_corr_segment_t;

  // Shift right by 0 to 3 bits with rounding half to even
  function automatic csl_corr_segment_t csl_corr_round(input csl_corr_segment_t sum,
                                                       input logic [CSL_SHIFT_W-1:0] shift);
    csl_corr_segment_t truncated;
    logic [2:0] remainder;
    logic [2:0] half;
    logic round_up;

    truncated = sum >>> shift;
    remainder = sum[2:0] & ((3'd1 << shift) - 3'd1);
    half = (shift == '0) ? 3'd0 : (3'd1 << (shift - 2'd1));
    round_up = (shift != '0) && ((remainder > half) || ((remainder == half) && truncated[0]));
    return truncated + CSL_CORR_SEGMENT_W'(round_up);
  endfunction

  // Saturating accumulator add, with the clip reported
  typedef struct packed {
    logic     clipped;
    csl_acc_t value;
  } csl_corr_acc_add_t;

  function automatic csl_corr_acc_add_t csl_corr_acc_add(input csl_acc_t acc,
                                                         input csl_corr_segment_t segment);
    logic signed [CSL_ACC_W:0] exact;
    csl_corr_acc_add_t result;

    exact = (CSL_ACC_W + 1)'(acc) + (CSL_ACC_W + 1)'(segment);
    result.clipped = exact[CSL_ACC_W] != exact[CSL_ACC_W-1];
    if (!result.clipped) begin
      result.value = exact[CSL_ACC_W-1:0];
    end else if (exact[CSL_ACC_W]) begin
      result.value = {1'b1, {(CSL_ACC_W - 1) {1'b0}}};
    end else begin
      result.value = {1'b0, {(CSL_ACC_W - 1) {1'b1}}};
    end
    return result;
  endfunction

endpackage
