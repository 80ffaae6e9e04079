// Bit-sync histogram ranking over stages 2 to 4 of the dump side.
// It finds the largest bin and its position, sums all bins, and tests the lead
// of the largest bin over the mean of the others. The products of that test are
// formed in stage 4 for both candidates of the last merge, so stage 5 receives
// a finished decision.
module csl_sync_rank
  import csl_sync_pkg::*;
(
    input logic clk,

    input logic                           valid_s2,
    input logic                           valid_s3,
    input logic                           valid_s4,
    input csl_bin_t [       CSL_BINS-1:0] histogram_s2,
    input logic     [CSL_BIN_INDEX_W-1:0] bit_len_s2,
    input logic     [      CSL_BIN_W-1:0] bit_margin,

    output csl_bin_t                       top_s5,
    output logic     [CSL_BIN_INDEX_W-1:0] index_s5,
    output logic                           lead_s5
);

  localparam int unsigned GROUPS = CSL_BINS / 4;
  localparam int unsigned SUM_W = $clog2(CSL_BINS * ((1 << CSL_BIN_W) - 1) + 1);
  localparam int unsigned GROUP_SUM_W = CSL_BIN_W + 2;
  localparam int unsigned WEIGHT_W = CSL_BIN_W + 1;
  localparam int unsigned SCALE_W = CSL_BIN_INDEX_W + 4;
  localparam int unsigned PRODUCT_W = SUM_W + WEIGHT_W;

  typedef struct packed {
    csl_bin_t                   top;
    logic [CSL_BIN_INDEX_W-1:0] index;
  } rank_t;

  // Larger of two, the left one winning a tie
  function automatic rank_t rank_merge(input rank_t left, input rank_t right);
    return (right.top > left.top) ? right : left;
  endfunction

  // Largest of four bins, the lower index winning a tie. Every pair is compared
  // at once to keep the depth of one compare.
  function automatic rank_t rank_four(input csl_bin_t [3:0] value,
                                      input logic [CSL_BIN_INDEX_W-1:0] base);
    logic [3:0][3:0] ahead;
    rank_t ranked;

    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 4; j++) begin
        if (j < k) begin
          ahead[k][j] = value[k] > value[j];
        end else if (j > k) begin
          ahead[k][j] = value[k] >= value[j];
        end else begin
          ahead[k][j] = 1'b1;
        end
      end
    end

    ranked = '0;
    for (int k = 0; k < 4; k++) begin
      if (&ahead[k]) begin
        ranked.top   = ranked.top | value[k];
        ranked.index = ranked.index | (base + CSL_BIN_INDEX_W'(k));
      end
    end
    return ranked;
  endfunction

  // Stage 2: groups of four, ranked and summed
  rank_t [GROUPS-1:0] rank_next_s2;
  rank_t [GROUPS-1:0] rank_s3;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] sum_next_s2;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] sum_s3;
  logic [CSL_BIN_INDEX_W-1:0] bit_len_s3;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      rank_next_s2[group] = rank_four(histogram_s2[4*group+:4], CSL_BIN_INDEX_W'(4 * group));
      sum_next_s2[group]  = '0;
      for (int bin = 0; bin < 4; bin++) begin
        sum_next_s2[group] = sum_next_s2[group] + GROUP_SUM_W'(histogram_s2[4*group+bin]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      rank_s3    <= rank_next_s2;
      sum_s3     <= sum_next_s2;
      bit_len_s3 <= bit_len_s2;
    end
  end

  // Stage 3: two more merge levels and the total
  rank_t [1:0] rank_next_s3;
  rank_t [1:0] rank_s4;
  logic [SUM_W-1:0] sum_next_s3;
  logic [SUM_W-1:0] sum_s4;
  logic [CSL_BIN_INDEX_W-1:0] bit_len_s4;

  assign rank_next_s3[0] = rank_merge(
      rank_merge(rank_s3[0], rank_s3[1]), rank_merge(rank_s3[2], rank_s3[3])
  );
  assign rank_next_s3[1] = rank_s3[4];

  always_comb begin
    sum_next_s3 = '0;
    for (int group = 0; group < GROUPS; group++) begin
      sum_next_s3 = sum_next_s3 + SUM_W'(sum_s3[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      rank_s4    <= rank_next_s3;
      sum_s4     <= sum_next_s3;
      bit_len_s4 <= bit_len_s3;
    end
  end

  // Stage 4: last merge and the lead test, (8 L + margin) top >= (8 + margin) sum
  rank_t rank_next_s4;
  logic  lead_next_s4;

  assign rank_next_s4 = rank_merge(rank_s4[0], rank_s4[1]);

  always_comb begin
    logic [SCALE_W-1:0] scale;
    logic [WEIGHT_W-1:0] weight;
    logic [PRODUCT_W-1:0] total;
    logic [1:0] lead;

    scale  = {bit_len_s4, 3'b000} + SCALE_W'(bit_margin);
    weight = WEIGHT_W'(8) + WEIGHT_W'(bit_margin);
    total  = PRODUCT_W'(weight) * PRODUCT_W'(sum_s4);
    for (int side = 0; side < 2; side++) begin
      lead[side] = PRODUCT_W'(scale) * PRODUCT_W'(rank_s4[side].top) >= total;
    end
    lead_next_s4 = (rank_s4[1].top > rank_s4[0].top) ? lead[1] : lead[0];
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      top_s5   <= rank_next_s4.top;
      index_s5 <= rank_next_s4.index;
      lead_s5  <= lead_next_s4;
    end
  end

endmodule
