// Carrier and code NCOs of the slot pipeline. From the block's first-sample
// words we form k * F and k * R by shift-add (stages 1 and 2) and add them to
// the phase and the chip fraction (the lower half in stage 2, the upper in
// stage 3), then find the epoch, the strobe values and the next block's words
// (stage 4). The 40-bit carrier cycle counts get their low 20 bits in stage 4
// and their high 20 bits in stage 5.
module csl_nco_stage
  import csl_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  csl_slot_t slot_in,
    output csl_slot_t slot_out
);

  localparam int unsigned POINTS = CSL_BLOCK_SAMPLES + 1;
  localparam int unsigned CYCLES_HIGH_W = CSL_CYCLES_W - CSL_CYCLES_SPLIT;

  // k * F and k * R both fit 38-bit signed, with F sign-extended and R not
  localparam int unsigned WIDE_W = 38;
  localparam int unsigned CARRY_W = WIDE_W - CSL_PHASE_W;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CARRY_W-1:0] carry_t;
  typedef logic [CSL_REL_CHIP_W-1:0] rel_t;

  // k * value from value and 3 * value as two terms and a carry, where a
  // difference takes the complement and a carry of 1
  typedef struct packed {
    wide_t first;
    wide_t second;
    logic  carry;
  } terms_t;

  function automatic terms_t multiple(input wide_t value, input wide_t value3,
                                      input int unsigned factor);
    case (factor)
      0: return '{'0, '0, 1'b0};
      1: return '{value, '0, 1'b0};
      2: return '{value <<< 1, '0, 1'b0};
      3: return '{value3, '0, 1'b0};
      4: return '{value <<< 2, '0, 1'b0};
      5: return '{value <<< 2, value, 1'b0};
      6: return '{value3 <<< 1, '0, 1'b0};
      7: return '{value <<< 3, ~value, 1'b1};
      8: return '{value <<< 3, '0, 1'b0};
      9: return '{value <<< 3, value, 1'b0};
      10: return '{value <<< 3, value <<< 1, 1'b0};
      11: return '{value <<< 3, value3, 1'b0};
      12: return '{value3 <<< 2, '0, 1'b0};
      13: return '{value <<< 4, ~value3, 1'b1};
      14: return '{value <<< 4, ~(value <<< 1), 1'b1};
      15: return '{value <<< 4, ~value, 1'b1};
      default: return '{value <<< 4, '0, 1'b0};
    endcase
  endfunction

  // Sum of a word and k * value in two halves, the lower one with its carry
  // out, so that stage 3 only carries into the upper half. Each stage then
  // holds an add of half the width, because the whole 38-bit sum in stage 3
  // missed the clock.
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;

  typedef struct packed {
    logic [HIGH_W-1:0] high;
    logic [1:0]        carry;
    logic [LOW_W-1:0]  low;
  } split_t;

  function automatic split_t split_sum(input wide_t word, input terms_t terms);
    logic   [LOW_W+1:0] low;
    split_t             split;
    low = (LOW_W + 2)'(word[LOW_W-1:0]) + (LOW_W + 2)'(terms.first[LOW_W-1:0]) +
        (LOW_W + 2)'(terms.second[LOW_W-1:0]) + (LOW_W + 2)'(terms.carry);
    split.low = low[LOW_W-1:0];
    split.carry = low[LOW_W+1:LOW_W];
    split.high = word[WIDE_W-1:LOW_W] + terms.first[WIDE_W-1:LOW_W] + terms.second[WIDE_W-1:LOW_W];
    return split;
  endfunction

  // Stage 1: three times F and R, chips left in the epoch
  logic                        valid_s1;
  csl_slot_t                   slot_s1;
  logic                        active_s1;
  wide_t                       freq_s1;
  wide_t                       freq3_s1;
  wide_t                       rate_s1;
  wide_t                       rate3_s1;
  rel_t                        left_s1;
  logic      [CSL_EPOCH_W-1:0] epoch_next_s1;

  logic                        active_in;
  wide_t                       freq_in;
  wide_t                       rate_in;
  logic      [ CSL_CHIP_W-1:0] left_in;

  assign active_in = slot_in.valid && csl_ch_started(slot_in.state);
  assign freq_in   = WIDE_W'(signed'(slot_in.ctx.carr_freq));
  assign rate_in   = WIDE_W'(slot_in.ctx.code_rate);
  assign left_in   = slot_in.setup.code_len - slot_in.ctx.code_chip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= slot_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_in.valid) begin
      slot_s1       <= slot_in;
      active_s1     <= active_in;
      freq_s1       <= freq_in;
      freq3_s1      <= freq_in + (freq_in <<< 1);
      rate_s1       <= rate_in;
      rate3_s1      <= rate_in + (rate_in <<< 1);
      left_s1       <= (left_in > CSL_CHIP_W'(7)) ? rel_t'(7) : rel_t'(left_in);
      epoch_next_s1 <= slot_in.ctx.epoch_count + CSL_EPOCH_W'(1);
    end
  end

  // Stage 2: sixteen multiples of F and R, added to the phase and the chip
  // fraction in halves
  logic                        valid_s2;
  csl_slot_t                   slot_s2;
  logic                        active_s2;
  split_t    [     POINTS-1:0] phase_split_s2;
  split_t    [     POINTS-1:0] code_split_s2;
  rel_t                        left_s2;
  logic      [CSL_EPOCH_W-1:0] epoch_next_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      slot_s2       <= slot_s1;
      active_s2     <= active_s1;
      left_s2       <= left_s1;
      epoch_next_s2 <= epoch_next_s1;
      for (int unsigned point = 0; point < POINTS; point++) begin
        phase_split_s2[point] <= split_sum(
            WIDE_W'(slot_s1.ctx.carr_phase), multiple(freq_s1, freq3_s1, point)
        );
        code_split_s2[point] <= split_sum(
            WIDE_W'(slot_s1.ctx.code_frac), multiple(rate_s1, rate3_s1, point)
        );
      end
    end
  end

  // Stage 3: per-sample phase and code position
  logic                                         valid_s3;
  csl_slot_t                                    slot_s3;
  logic                                         active_s3;
  logic      [     POINTS-1:0][CSL_PHASE_W-1:0] phase_s3;
  carry_t    [     POINTS-1:0]                  carry_s3;
  rel_t      [     POINTS-1:0]                  rel_s3;
  logic      [     POINTS-1:0][ CSL_FRAC_W-1:0] frac_s3;
  rel_t                                         left_s3;
  logic      [CSL_EPOCH_W-1:0]                  epoch_next_s3;

  wide_t     [     POINTS-1:0]                  phase_sum_s2;
  wide_t     [     POINTS-1:0]                  code_sum_s2;

  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      phase_sum_s2[point] = {
        phase_split_s2[point].high + HIGH_W'(phase_split_s2[point].carry), phase_split_s2[point].low
      };
      code_sum_s2[point] = {
        code_split_s2[point].high + HIGH_W'(code_split_s2[point].carry), code_split_s2[point].low
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3       <= slot_s2;
      active_s3     <= active_s2;
      left_s3       <= left_s2;
      epoch_next_s3 <= epoch_next_s2;
      for (int unsigned point = 0; point < POINTS; point++) begin
        phase_s3[point] <= phase_sum_s2[point][CSL_PHASE_W-1:0];
        carry_s3[point] <= phase_sum_s2[point][WIDE_W-1:CSL_PHASE_W];
        rel_s3[point]   <= code_sum_s2[point][CSL_FRAC_W+CSL_REL_CHIP_W-1:CSL_FRAC_W];
        frac_s3[point]  <= code_sum_s2[point][CSL_FRAC_W-1:0];
      end
    end
  end

  // Stage 4: epoch, strobe values and next-block words
  localparam int unsigned LAST = CSL_BLOCK_SAMPLES - 1;

  logic         [            POINTS-1:0] hit_s3;
  logic                                  epoch_valid_s3;
  logic         [CSL_SAMPLE_INDEX_W-1:0] epoch_sample_s3;
  logic                                  counting_s3;
  logic         [CSL_SAMPLE_INDEX_W-1:0] strobe_sample_s3;
  rel_t                                  strobe_rel_s3;
  logic                                  strobe_epoch_s3;
  csl_nco_res_t                          nco_s3;
  csl_ctx_t                              ctx_next_s3;
  csl_slot_t                             slot_next_s3;
  logic         [    CSL_CYCLES_SPLIT:0] next_low_s3;
  logic         [    CSL_CYCLES_SPLIT:0] meas_low_s3;

  // A crossing of the epoch shows as rel_k reaching the chips left in it
  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      hit_s3[point] = (point != 0) && (rel_s3[point] >= left_s3);
    end
  end

  always_comb begin
    epoch_valid_s3  = slot_s3.ctx.epoch_at_first;
    epoch_sample_s3 = '0;
    for (int point = LAST; point >= 1; point--) begin
      if (!slot_s3.ctx.epoch_at_first && hit_s3[point]) begin
        epoch_valid_s3  = 1'b1;
        epoch_sample_s3 = CSL_SAMPLE_INDEX_W'(point);
      end
    end
  end

  assign counting_s3 = slot_s3.state != CSL_CH_WAIT_EPOCH;
  assign strobe_sample_s3 = slot_s3.strobe.sample;
  assign strobe_rel_s3 = rel_s3[strobe_sample_s3];
  assign strobe_epoch_s3 = epoch_valid_s3 && (epoch_sample_s3 <= strobe_sample_s3);

  always_comb begin
    nco_s3 = '0;
    for (int unsigned sample = 0; sample < CSL_BLOCK_SAMPLES; sample ++) begin
      nco_s3.carr_index[sample]        = phase_s3[sample][CSL_PHASE_W-1-:CSL_CARR_TABLE_W];
      nco_s3.code_pos[sample].rel_chip = rel_s3[sample];
      nco_s3.code_pos[sample].frac_top = frac_s3[sample][CSL_FRAC_W-1-:CSL_FRAC_TOP_W];
    end
    nco_s3.epoch_valid  = epoch_valid_s3;
    nco_s3.epoch_sample = epoch_sample_s3;
    nco_s3.epoch_phase  = epoch_valid_s3 ? phase_s3[epoch_sample_s3] : '0;

    if (slot_s3.strobe.valid) begin
      nco_s3.meas_carr_phase = phase_s3[strobe_sample_s3];
      nco_s3.meas_carr_cycles = slot_s3.ctx.carr_cycles;
      nco_s3.meas_carr_cycles[CSL_CYCLES_SPLIT-1:0] = meas_low_s3[CSL_CYCLES_SPLIT-1:0];
      nco_s3.meas_code_frac = frac_s3[strobe_sample_s3];
      nco_s3.meas_code_chip = hit_s3[{1'b0, strobe_sample_s3}] ?
          CSL_CHIP_W'(strobe_rel_s3 - left_s3) :
          slot_s3.ctx.code_chip + CSL_CHIP_W'(strobe_rel_s3);
      if (counting_s3) begin
        nco_s3.meas_epoch_count = strobe_epoch_s3 ? epoch_next_s3 : slot_s3.ctx.epoch_count;
      end
    end
  end

  // Low halves of the cycle counts, the carry out goes on to stage 5
  function automatic logic [CSL_CYCLES_SPLIT:0] low_sum(logic [CSL_CYCLES_SPLIT-1:0] low,
                                                        carry_t carry);
    return {1'b0, low} + {1'b0, CSL_CYCLES_SPLIT'(signed'(carry))};
  endfunction

  assign next_low_s3 = low_sum(
      slot_s3.ctx.carr_cycles[CSL_CYCLES_SPLIT-1:0], carry_s3[CSL_BLOCK_SAMPLES]
  );
  assign meas_low_s3 = low_sum(
      slot_s3.ctx.carr_cycles[CSL_CYCLES_SPLIT-1:0], carry_s3[strobe_sample_s3]
  );

  always_comb begin
    ctx_next_s3 = slot_s3.ctx;
    ctx_next_s3.carr_phase = phase_s3[CSL_BLOCK_SAMPLES];
    ctx_next_s3.carr_cycles[CSL_CYCLES_SPLIT-1:0] = next_low_s3[CSL_CYCLES_SPLIT-1:0];
    ctx_next_s3.code_frac = frac_s3[CSL_BLOCK_SAMPLES];
    ctx_next_s3.code_chip      = hit_s3[CSL_BLOCK_SAMPLES] ?
        CSL_CHIP_W'(rel_s3[CSL_BLOCK_SAMPLES] - left_s3) :
        slot_s3.ctx.code_chip + CSL_CHIP_W'(rel_s3[CSL_BLOCK_SAMPLES]);
    ctx_next_s3.epoch_at_first = hit_s3[CSL_BLOCK_SAMPLES] && !hit_s3[LAST];
    ctx_next_s3.epoch_count = '0;
    if (counting_s3) begin
      ctx_next_s3.epoch_count = epoch_valid_s3 ? epoch_next_s3 : slot_s3.ctx.epoch_count;
    end
  end

  always_comb begin
    slot_next_s3     = slot_s3;
    slot_next_s3.nco = '0;
    if (active_s3) begin
      slot_next_s3.nco = nco_s3;
      slot_next_s3.ctx = ctx_next_s3;
    end
  end

  // Stage 5: high halves of the cycle counts. Each takes the sign of the
  // carry from stage 3 and the carry out of the low half.
  logic      valid_s4;
  csl_slot_t slot_s4;
  logic      next_adjust_s4;
  logic      next_sign_s4;
  logic      next_carry_s4;
  logic      meas_adjust_s4;
  logic      meas_sign_s4;
  logic      meas_carry_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      slot_s4        <= slot_next_s3;
      next_adjust_s4 <= active_s3;
      next_sign_s4   <= carry_s3[CSL_BLOCK_SAMPLES][CARRY_W-1];
      next_carry_s4  <= next_low_s3[CSL_CYCLES_SPLIT];
      meas_adjust_s4 <= active_s3 && slot_s3.strobe.valid;
      meas_sign_s4   <= carry_s3[strobe_sample_s3][CARRY_W-1];
      meas_carry_s4  <= meas_low_s3[CSL_CYCLES_SPLIT];
    end
  end

  function automatic logic [CYCLES_HIGH_W-1:0] high_sum(logic [CYCLES_HIGH_W-1:0] high,
                                                        logic sign, logic carry);
    return high + {CYCLES_HIGH_W{sign}} + CYCLES_HIGH_W'(carry);
  endfunction

  logic      valid_s5;
  csl_slot_t slot_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      slot_s5 <= slot_s4;
      if (next_adjust_s4) begin
        slot_s5.ctx.carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT] <=
            high_sum(slot_s4.ctx.carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT], next_sign_s4,
                     next_carry_s4);
      end
      if (meas_adjust_s4) begin
        slot_s5.nco.meas_carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT] <=
            high_sum(slot_s4.nco.meas_carr_cycles[CSL_CYCLES_W-1:CSL_CYCLES_SPLIT], meas_sign_s4,
                     meas_carry_s4);
      end
    end
  end

  always_comb begin
    slot_out       = slot_s5;
    slot_out.valid = valid_s5;
  end

endmodule
