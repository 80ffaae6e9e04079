// Detection decision and handover of a finished search. The products of
// the detection rule, the start position and the carrier frequency go through
// one digit-serial multiplier, wide sums are split into 32-bit halves over
// two cycles, and the start block is found by stepping whole code periods
// past the margin, so there is no divide and no wide adder. The start command
// is held until the tracking path answers it, also across an abort.
module csl_acq_post
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       ctrl_post_start,
    input logic                                       ctrl_post_stop,
    // The capture and search fields of the job are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_acq_job_t                               ctrl_post_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input csl_acq_template_t                          regs_post_template,
    input csl_acq_peak_t                              detect_post_peak,
    input logic              [   CSL_ACQ_FLOOR_W-1:0] detect_post_floor,
    input logic              [CSL_SAMPLE_COUNT_W-1:0] ctrl_post_snap_start,
    input logic              [ CSL_BLOCK_INDEX_W-1:0] ctrl_post_block,

    // Start command
    output logic        acq_track_cmd_valid,
    output csl_cmd_t    acq_track_cmd,
    input  logic        track_acq_cmd_done,
    input  csl_result_e track_acq_cmd_result,

    output logic                                post_ctrl_done,
    output logic                                post_ctrl_detected,
    output csl_acq_ho_e                         post_ctrl_handover,
    output logic        [CSL_BLOCK_INDEX_W-1:0] post_ctrl_block,
    output logic        [       CSL_CHIP_W-1:0] post_ctrl_chip,
    output logic        [       CSL_FRAC_W-1:0] post_ctrl_frac
);

  localparam int unsigned DIGIT_W = CSL_ACQ_DIGIT_W;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned COMPARE_DIGITS = 5;

  typedef enum logic [4:0] {
    POST_IDLE,
    POST_LEFT_COUNT,
    POST_LEFT_BINS,
    POST_RIGHT,
    POST_COMPARE,
    POST_DECIDE,
    POST_BLOCK_HIGH,
    POST_OFFSET_MUL,
    POST_PERIOD_MUL,
    POST_FREQ_MUL,
    POST_START_LOW,
    POST_START_HIGH,
    POST_TARGET_LOW,
    POST_TARGET_HIGH,
    POST_GAP_LOW,
    POST_GAP_HIGH,
    POST_GAP_CHECK,
    POST_STEP,
    POST_FOLD,
    POST_BLOCK_LOW,
    POST_BLOCK_END,
    POST_PREPARE,
    POST_CORRECT,
    POST_CHECK,
    POST_COMMAND,
    POST_FINISH
  } post_state_e;

  post_state_e                                state;

  // Multiplier
  logic                                       mul_start;
  logic        [               4*DIGIT_W-1:0] mul_a;
  logic        [                 DIGIT_W-1:0] mul_b;
  logic        [                         1:0] mul_last_digit;
  logic        [               5*DIGIT_W-1:0] mul_product;
  logic                                       mul_done;
  logic                                       mul_busy;

  // Detection
  logic        [               5*DIGIT_W-1:0] left_side;
  logic        [               5*DIGIT_W-1:0] right_side;
  logic        [                         2:0] compare_digit;
  logic                                       borrow;
  logic        [                   DIGIT_W:0] difference;

  // Handover
  logic                                       boc;
  logic        [              CSL_RATE_W-1:0] rate_units;
  logic        [           CSL_ACQ_LEN_W-1:0] entries;
  logic        [       CSL_BLOCK_INDEX_W-1:0] first_block;
  logic                                       first_block_carry;
  logic        [                         3:0] offset;
  logic        [               3*DIGIT_W-1:0] offset_rate;
  logic signed [                  WORD_W-1:0] delta_low;
  logic signed [                  WORD_W-1:0] delta_high;
  logic        [                  WORD_W-1:0] position_low;
  logic signed [                  WORD_W-1:0] position_high;
  logic                                       position_carry;
  logic        [       CSL_BLOCK_INDEX_W-1:0] target;
  logic        [       CSL_BLOCK_INDEX_W-1:0] current_block;
  logic                                       target_carry;
  logic        [                  WORD_W-1:0] gap_low;
  logic                                       gap_borrow;
  logic signed [                    WORD_W:0] remaining;
  logic        [       CSL_BLOCK_INDEX_W-1:0] start_block;
  logic                                       block_carry;
  logic        [                  WORD_W-1:0] block_low;
  logic signed [                    WORD_W:0] remaining_next;
  logic        [                    WORD_W:0] position_low_sum;
  logic signed [            CSL_ACQ_BINS_W:0] bin_offset;
  logic        [              CSL_FREQ_W-1:0] carr_freq;
  logic        [              CSL_FREQ_W-1:0] carr_freq_above;
  logic        [              CSL_FREQ_W-1:0] carr_freq_below;
  logic        [              CSL_FREQ_W-1:0] carr_freq_pick;
  logic                                       in_range;
  logic                                       floor_seen;
  logic signed [                  WORD_W-1:0] addend;
  logic signed [                  WORD_W-1:0] position_high_sum;
  logic        [                  WORD_W-1:0] overshoot;
  logic        [CSL_BLOCK_INDEX_W-WORD_W-1:0] gap_high;
  logic        [              CSL_CHIP_W-1:0] chip_value;
  logic        [              CSL_FRAC_W-1:0] frac_value;
  csl_cmd_t                                   command;

  // Multiplier
  csl_acq_mul u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .mul_start     (mul_start),
      .mul_a         (mul_a),
      .mul_b         (mul_b),
      .mul_last_digit(mul_last_digit),
      .mul_product   (mul_product),
      .mul_done      (mul_done)
  );

  // Code units of the job and the bin offset, taken once per job because
  // they feed the long handover adds
  assign boc = ctrl_post_job.boc;

  always_ff @(posedge clk) begin
    if (ctrl_post_start) begin
      rate_units <= boc ? {ctrl_post_job.rate[CSL_RATE_W-2:0], 1'b0} : ctrl_post_job.rate;
      entries <= boc ? CSL_ACQ_LEN_W'({ctrl_post_job.code_len, 1'b0}) :
          CSL_ACQ_LEN_W'(ctrl_post_job.code_len);
      bin_offset <= (CSL_ACQ_BINS_W + 1)'(detect_post_peak.bin) -
          (CSL_ACQ_BINS_W + 1)'(ctrl_post_job.bin_count >> 1);
    end
  end

  // d = 16 B0 - S0
  assign offset = 4'd0 - ctrl_post_snap_start[3:0];


  // Multiplier operands by step
  always_comb begin
    mul_start      = 1'b0;
    mul_a          = '0;
    mul_b          = '0;
    mul_last_digit = 2'd1;
    case (state)
      POST_LEFT_COUNT: begin
        mul_a = 64'(detect_post_peak.power);
        mul_b = DIGIT_W'({entries, 1'b0});
      end
      POST_LEFT_BINS: begin
        mul_a          = 64'(mul_product);
        mul_b          = DIGIT_W'(ctrl_post_job.bin_count);
        mul_last_digit = 2'd2;
      end
      POST_RIGHT: begin
        mul_a          = 64'(detect_post_floor);
        mul_b          = ctrl_post_job.thr;
        mul_last_digit = 2'd3;
      end
      POST_OFFSET_MUL: begin
        mul_a = 64'(rate_units);
        mul_b = DIGIT_W'(offset);
      end
      POST_PERIOD_MUL: begin
        mul_a = 64'(rate_units);
        mul_b = ctrl_post_job.period;
      end
      POST_FREQ_MUL: begin
        mul_a = 64'(ctrl_post_job.ho_freq_step);
        mul_b = bin_offset[CSL_ACQ_BINS_W] ? DIGIT_W'(-bin_offset) : DIGIT_W'(bin_offset);
      end
      default: ;
    endcase
    mul_start = !mul_busy && (state == POST_LEFT_COUNT || state == POST_LEFT_BINS ||
                              state == POST_RIGHT || state == POST_OFFSET_MUL ||
                              state == POST_PERIOD_MUL || state == POST_FREQ_MUL);
  end

  // Loop arithmetic
  assign remaining_next = remaining - (WORD_W + 1)'(ctrl_post_job.period);
  assign position_low_sum = {1'b0, position_low} + {1'b0, delta_low};
  assign difference = {1'b0, left_side[DIGIT_W-1:0]} - {1'b0, right_side[DIGIT_W-1:0]} -
      (DIGIT_W + 1)'(borrow);
  assign floor_seen = detect_post_floor != '0;
  assign position_high_sum = position_high + addend + WORD_W'(position_carry);
  assign chip_value = boc ? CSL_CHIP_W'(position_high >>> 1) : CSL_CHIP_W'(position_high);
  assign frac_value = boc ? {position_high[0], position_low[WORD_W-1:1]} : position_low;
  assign in_range = !position_high[WORD_W-1] && position_high < WORD_W'(entries);

  // Both bin directions are added and the sign only picks, by an AND-OR so
  // that synthesis does not fold the two adders into one add-subtract with
  // the sign in front of its carry chain
  assign carr_freq_above = ctrl_post_job.ho_freq + mul_product[CSL_FREQ_W-1:0];
  assign carr_freq_below = ctrl_post_job.ho_freq - mul_product[CSL_FREQ_W-1:0];
  assign carr_freq_pick = (carr_freq_below & {CSL_FREQ_W{bin_offset[CSL_ACQ_BINS_W]}}) |
      (carr_freq_above & {CSL_FREQ_W{!bin_offset[CSL_ACQ_BINS_W]}});

  // The low halves of the gap and of B are added in every cycle rather than
  // in their own steps, where synthesis merged them with the other block adds
  // behind a state decode. Their operands are set a step before each read and
  // hold until the last one.
  always_ff @(posedge clk) begin
    {gap_borrow, gap_low} <= {1'b0, target[WORD_W-1:0]} - {1'b0, first_block[WORD_W-1:0]};
    {block_carry, block_low} <= {1'b0, target[WORD_W-1:0]} + {1'b0, overshoot};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state               <= POST_IDLE;
      mul_busy            <= 1'b0;
      acq_track_cmd_valid <= 1'b0;
      post_ctrl_done      <= 1'b0;
      post_ctrl_detected  <= 1'b0;
      post_ctrl_handover  <= CSL_ACQ_HO_NONE;
      post_ctrl_block     <= '0;
      post_ctrl_chip      <= '0;
      post_ctrl_frac      <= '0;
      compare_digit       <= '0;
      borrow              <= 1'b0;
    end else begin
      post_ctrl_done <= 1'b0;
      if (mul_start) mul_busy <= 1'b1;
      if (mul_done) mul_busy <= 1'b0;
      if (acq_track_cmd_valid && track_acq_cmd_done) acq_track_cmd_valid <= 1'b0;

      if (ctrl_post_stop) begin
        state <= POST_IDLE;
      end else begin
        case (state)
          POST_IDLE: begin
            if (ctrl_post_start) begin
              state              <= POST_LEFT_COUNT;
              post_ctrl_detected <= 1'b0;
              post_ctrl_handover <= CSL_ACQ_HO_NONE;
              post_ctrl_block    <= '0;
              post_ctrl_chip     <= '0;
              post_ctrl_frac     <= '0;
            end
          end

          // Detection rule: N * 2 Le * NB * 256 >= THR * F
          POST_LEFT_COUNT: if (mul_done) state <= POST_LEFT_BINS;
          POST_LEFT_BINS: begin
            if (mul_done) begin
              left_side <= mul_product << 8;
              state     <= POST_RIGHT;
            end
          end
          POST_RIGHT: begin
            if (mul_done) begin
              right_side    <= mul_product;
              compare_digit <= '0;
              borrow        <= 1'b0;
              state         <= POST_COMPARE;
            end
          end
          // Both sides shift down one digit per cycle
          POST_COMPARE: begin
            borrow        <= difference[DIGIT_W];
            left_side     <= left_side >> DIGIT_W;
            right_side    <= right_side >> DIGIT_W;
            compare_digit <= compare_digit + 3'd1;
            if (compare_digit == 3'(COMPARE_DIGITS - 1)) state <= POST_DECIDE;
          end
          POST_DECIDE: begin
            // Both halves of the target come from one copy of the block index
            current_block      <= ctrl_post_block;
            // An empty search (floor 0) never detects, whatever the threshold
            post_ctrl_detected <= !borrow && floor_seen;
            if (!borrow && floor_seen && ctrl_post_job.handover) begin
              {first_block_carry, first_block[WORD_W-1:0]} <=
                  {1'b0, ctrl_post_snap_start[4+:WORD_W]} + (WORD_W + 1)'(offset != '0);
              state <= POST_BLOCK_HIGH;
            end else begin
              state <= POST_FINISH;
            end
          end

          // B0 = ceil(S0 / 16)
          POST_BLOCK_HIGH: begin
            first_block[CSL_BLOCK_INDEX_W-1:WORD_W] <=
                ctrl_post_snap_start[CSL_SAMPLE_COUNT_W-1:4+WORD_W] +
                (CSL_BLOCK_INDEX_W - WORD_W)'(first_block_carry);
            state <= POST_OFFSET_MUL;
          end

          // d Re and 16 P Re
          POST_OFFSET_MUL: begin
            if (mul_done) begin
              offset_rate <= mul_product[3*DIGIT_W-1:0];
              state       <= POST_PERIOD_MUL;
            end
          end
          POST_PERIOD_MUL: begin
            if (mul_done) begin
              delta_low  <= {mul_product[WORD_W-5:0], 4'd0};
              delta_high <= WORD_W'(mul_product[3*DIGIT_W-1:WORD_W-4]) - WORD_W'(entries);
              state      <= POST_FREQ_MUL;
            end
          end

          // Carrier frequency of the bin
          POST_FREQ_MUL: begin
            if (mul_done) begin
              carr_freq <= carr_freq_pick;
              state <= POST_START_LOW;
            end
          end

          // X = h 2^31 + d Re. Every add to the high half of X goes through
          // one adder with a prepared addend, to keep the state decode off it.
          POST_START_LOW: begin
            {position_carry, position_low} <= {1'b0, offset_rate[WORD_W-1:0]} +
                {1'b0, detect_post_peak.hyp[0], 31'd0};
            position_high <= WORD_W'(detect_post_peak.hyp >> 1);
            addend <= WORD_W'(offset_rate[3*DIGIT_W-1:WORD_W]);
            state <= POST_START_HIGH;
          end
          POST_START_HIGH: begin
            position_high  <= position_high_sum;
            position_carry <= 1'b0;
            addend         <= delta_high;
            state          <= POST_TARGET_LOW;
          end

          // gap = cur + margin - B0
          POST_TARGET_LOW: begin
            {target_carry, target[WORD_W-1:0]} <= {1'b0, current_block[WORD_W-1:0]} +
                (WORD_W + 1)'(CSL_ACQ_MARGIN);
            state <= POST_TARGET_HIGH;
          end
          POST_TARGET_HIGH: begin
            target[CSL_BLOCK_INDEX_W-1:WORD_W] <= current_block[CSL_BLOCK_INDEX_W-1:WORD_W] +
                (CSL_BLOCK_INDEX_W - WORD_W)'(target_carry);
            state <= POST_GAP_LOW;
          end
          POST_GAP_LOW: begin
            state <= POST_GAP_HIGH;
          end
          POST_GAP_HIGH: begin
            gap_high <= target[CSL_BLOCK_INDEX_W-1:WORD_W] - first_block[CSL_BLOCK_INDEX_W-1:WORD_W] -
                (CSL_BLOCK_INDEX_W - WORD_W)'(gap_borrow);
            state <= POST_GAP_CHECK;
          end
          POST_GAP_CHECK: begin
            if (gap_high[CSL_BLOCK_INDEX_W-WORD_W-1] || (gap_high == '0 && gap_low == '0)) begin
              start_block <= first_block;
              state       <= POST_PREPARE;
            end else if (gap_high != '0 || gap_low[WORD_W-1]) begin
              post_ctrl_handover <= CSL_ACQ_HO_RANGE;
              state              <= POST_FINISH;
            end else begin
              remaining <= (WORD_W + 1)'(gap_low);
              state     <= POST_STEP;
            end
          end

          // One code period per cycle until B is past the margin. The carry
          // of the low half lands in the high half one cycle later.
          POST_STEP: begin
            remaining      <= remaining_next;
            position_low   <= position_low_sum[WORD_W-1:0];
            position_carry <= position_low_sum[WORD_W];
            position_high  <= position_high_sum;
            if (remaining_next <= 0) begin
              addend <= '0;
              state  <= POST_FOLD;
            end
          end
          POST_FOLD: begin
            position_high  <= position_high_sum;
            position_carry <= 1'b0;
            overshoot      <= WORD_W'(-remaining);
            state          <= POST_BLOCK_LOW;
          end

          // B = cur + margin - remaining
          POST_BLOCK_LOW: begin
            state <= POST_BLOCK_END;
          end
          POST_BLOCK_END: begin
            start_block <= {
              target[CSL_BLOCK_INDEX_W-1:WORD_W] + (CSL_BLOCK_INDEX_W - WORD_W)'(block_carry),
              block_low
            };
            state <= POST_PREPARE;
          end

          // One add or subtract of the period
          POST_PREPARE: begin
            if (position_high[WORD_W-1]) begin
              addend <= WORD_W'(entries);
            end else if (position_high >= WORD_W'(entries)) begin
              addend <= -WORD_W'(entries);
            end else begin
              addend <= '0;
            end
            state <= POST_CORRECT;
          end
          POST_CORRECT: begin
            position_high <= position_high_sum;
            state         <= POST_CHECK;
          end
          POST_CHECK: begin
            if (in_range) begin
              post_ctrl_block <= start_block;
              post_ctrl_chip <= chip_value;
              post_ctrl_frac <= frac_value;
              acq_track_cmd_valid <= 1'b1;
              state <= POST_COMMAND;
            end else begin
              post_ctrl_handover <= CSL_ACQ_HO_RANGE;
              state              <= POST_FINISH;
            end
          end

          POST_COMMAND: begin
            if (track_acq_cmd_done) begin
              case (track_acq_cmd_result)
                CSL_RESULT_ACCEPTED: post_ctrl_handover <= CSL_ACQ_HO_ACCEPTED;
                CSL_RESULT_BUSY: post_ctrl_handover <= CSL_ACQ_HO_BUSY;
                CSL_RESULT_LATE: post_ctrl_handover <= CSL_ACQ_HO_LATE;
                default: post_ctrl_handover <= CSL_ACQ_HO_REFUSED;
              endcase
              state <= POST_FINISH;
            end
          end

          POST_FINISH: begin
            post_ctrl_done <= 1'b1;
            state          <= POST_IDLE;
          end

          default: state <= POST_IDLE;
        endcase
      end
    end
  end

  // Start image, registered with the valid so that template writes during
  // the command cannot change it
  always_comb begin
    command                               = '0;
    command.op                            = CSL_OP_START;
    command.channel                       = ctrl_post_job.channel;
    command.image.start_block             = start_block;
    command.image.carr_freq               = carr_freq;
    command.image.code_rate               = ctrl_post_job.rate;
    command.image.code_frac               = frac_value;
    command.image.code_chip               = chip_value;
    command.image.setup.slot.lfsr              = ctrl_post_job.lfsr;
    command.image.setup.slot.pilot_mem         = ctrl_post_job.pilot_mem;
    command.image.setup.slot.data_mem          = ctrl_post_job.data_mem;
    command.image.setup.slot.boc_log2          = CSL_BOC_W'(boc);
    command.image.setup.slot.mem_base_pilot    = ctrl_post_job.mem_base_pilot;
    command.image.setup.slot.mem_base_data     = ctrl_post_job.mem_base_data;
    command.image.setup.slot.code_len          = ctrl_post_job.code_len;
    command.image.setup.slot.sec_pilot         = regs_post_template.sec_pilot;
    command.image.setup.slot.sec_pilot_len     = regs_post_template.sec_pilot_len;
    command.image.setup.slot.sec_pilot_init    = regs_post_template.sec_pilot_init;
    command.image.setup.slot.sec_data          = regs_post_template.sec_data;
    command.image.setup.slot.sec_data_len      = regs_post_template.sec_data_len;
    command.image.setup.slot.sec_data_init     = regs_post_template.sec_data_init;
    command.image.setup.slot.offset_early      = regs_post_template.offset_early;
    command.image.setup.slot.offset_very_early = regs_post_template.offset_very_early;
    command.image.setup.slot.interval_epochs   = regs_post_template.interval_epochs;
    command.image.setup.slot.align             = csl_align_e'(regs_post_template.align);
    command.image.setup.slot.sum_shift         = regs_post_template.sum_shift;
    command.image.setup.slot.one_bit           = regs_post_template.one_bit;
    command.image.setup.loop_cfg               = regs_post_template.loop_cfg;
    command.image.setup.sync_cfg               = regs_post_template.sync_cfg;
    command.image.setup.slot.shape             = regs_post_template.shape;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_track_cmd <= '0;
    end else if (state == POST_CHECK && in_range && !ctrl_post_stop) begin
      acq_track_cmd <= command;
    end
  end

endmodule
