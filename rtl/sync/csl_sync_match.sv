// Secondary-code mismatch count over stages 1 to 4 of the dump side.
// The code is read backwards and masked to its length in stage 1, compared
// with the raw-sign register in stage 2, and the mismatches are counted in
// groups of sixteen and then summed. Stage 4 also tests the count against the
// allowed errors and works out the run count that a declaration needs, so
// that stage 5 receives a finished compare.
module csl_sync_match
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,

    input logic                        valid_s1,
    input logic                        valid_s2,
    input logic                        valid_s3,
    input logic                        valid_s4,
    input logic [     CSL_SEC_MAX-1:0] sec_code_s1,
    input logic [   CSL_SEC_LEN_W-1:0] sec_len_s1,
    input logic [     CSL_SEC_MAX-1:0] signs_s2,
    input logic [CSL_SYNC_EPOCH_W-1:0] dumps_s2,
    input logic [   CSL_SEC_LEN_W-1:0] sec_errors,
    input logic [      CSL_HITS_W-1:0] sec_hits,

    output logic close_s5,
    output logic [CSL_RUN_W-1:0] hits_needed_s5
);

  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_BITS = CSL_SEC_MAX / GROUPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_BITS + 1);

  // Stage 1: the code read backwards, so that sign k of the register meets chip K - 1 - k
  logic [CSL_SEC_MAX-1:0] code_next_s1;
  logic [CSL_SEC_MAX-1:0] window_next_s1;
  logic [CSL_SEC_MAX-1:0] code_s2;
  logic [CSL_SEC_MAX-1:0] window_s2;

  always_comb begin
    logic [CSL_SEC_MAX-1:0] reversed;
    for (int chip = 0; chip < CSL_SEC_MAX; chip++) begin
      reversed[chip] = sec_code_s1[CSL_SEC_MAX-1-chip];
    end
    window_next_s1 = ~({CSL_SEC_MAX{1'b1}} << sec_len_s1);
    code_next_s1   = reversed >> (CSL_SEC_LEN_W'(CSL_SEC_MAX) - sec_len_s1);
  end

  logic [CSL_SEC_LEN_W-1:0] sec_len_s2;
  logic [CSL_SEC_LEN_W-1:0] sec_len_s3;
  logic [CSL_SEC_LEN_W-1:0] sec_len_s4;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      code_s2    <= code_next_s1;
      window_s2  <= window_next_s1;
      sec_len_s2 <= sec_len_s1;
    end
  end

  // Stage 2: compare, and the code periods seen against K * 2^j
  logic [CSL_SEC_MAX-1:0] mismatch_s3;
  logic [CSL_SYNC_EPOCH_W-1:1] periods_s3;
  logic [CSL_SYNC_EPOCH_W-1:1] periods_next_s2;

  always_comb begin
    for (int shift = 1; shift < CSL_SYNC_EPOCH_W; shift++) begin
      periods_next_s2[shift] = (dumps_s2 >> shift) >= CSL_SYNC_EPOCH_W'(sec_len_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      mismatch_s3 <= (signs_s2 ^ code_s2) & window_s2;
      sec_len_s3  <= sec_len_s2;
      periods_s3  <= periods_next_s2;
    end
  end

  // Stage 3: count in groups
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_next_s3;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_s4;
  logic [CSL_PERIODS_LOG_W-1:0] periods_log_next_s3;
  logic [CSL_PERIODS_LOG_W-1:0] periods_log_s4;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_next_s3[group] = '0;
      for (int chip = 0; chip < GROUP_BITS; chip++) begin
        group_next_s3[group] = group_next_s3[group] +
            GROUP_COUNT_W'(mismatch_s3[group*GROUP_BITS+chip]);
      end
    end
    periods_log_next_s3 = '0;
    for (int shift = 1; shift < CSL_SYNC_EPOCH_W; shift++) begin
      periods_log_next_s3 = periods_log_next_s3 + CSL_PERIODS_LOG_W'(periods_s3[shift]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      group_s4       <= group_next_s3;
      sec_len_s4     <= sec_len_s3;
      periods_log_s4 <= periods_log_next_s3;
    end
  end

  // Stage 4: total, errors = min(D, K - D) against the allowed count, and
  // the run count needed
  logic close_next_s4;

  always_comb begin
    logic [CSL_SEC_LEN_W-1:0] mismatches;
    logic [CSL_SEC_LEN_W-1:0] errors;
    mismatches = '0;
    for (int group = 0; group < GROUPS; group++) begin
      mismatches = mismatches + CSL_SEC_LEN_W'(group_s4[group]);
    end
    errors = (mismatches > sec_len_s4 - mismatches) ? sec_len_s4 - mismatches : mismatches;
    close_next_s4 = (sec_len_s4 >= CSL_SEC_LEN_W'(2)) && (errors <= sec_errors);
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      close_s5       <= close_next_s4;
      hits_needed_s5 <= CSL_RUN_W'(sec_hits) + CSL_RUN_W'(periods_log_s4);
    end
  end

endmodule
