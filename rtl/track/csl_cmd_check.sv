// Field limits, field rules and the dump rate check of host and acquisition
// commands. The image half of every check is worked out ahead of the
// decision from the command's image, and the channel half comes from a few
// bits per channel that follow every accepted start and checked commit, so
// only compares and selects are left for the decision cycle. The host holds
// its staged image for four cycles before a command, and its image checks
// take three register stages. The acquisition's command is decided from its
// third cycle, so its checks take two, and it waits while a write to its
// channel's bits is pending.
module csl_cmd_check
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands as presented
    input logic     host_track_cmd_valid,
    input csl_cmd_t host_track_cmd,
    input csl_cmd_t acq_track_cmd,

    // The decided command
    input logic     life_check_valid,
    input logic     life_check_accepted,
    input csl_cmd_t life_check_cmd,

    // Results against the flops of each command's channel
    output logic check_host_start_ok,
    output logic check_host_commit_ok,
    output logic check_host_rate_ok,
    output logic check_acq_start_ok,
    output logic check_acq_commit_ok,
    output logic check_acq_rate_ok,

    // The acquisition's channel was written by the last decided command
    output logic check_acq_wait
);

  // Dump rate check, E x L >= need with need = ceil(2176 x R / 2^32). The
  // channel parts are the code length, the chips of the shortest interval
  // (E x L) and the fewest epochs that cover the checked rate's need.
  localparam int unsigned RATE_LENGTH_W = 11;
  localparam int unsigned RATE_NEED_W = 12;
  localparam int unsigned RATE_RECIP_SHIFT = 18;
  localparam int unsigned RATE_RECIP_W = RATE_RECIP_SHIFT + 1;
  localparam int unsigned RATE_EPOCHS_NEVER = CSL_INTERVAL_MAX + 1;
  localparam int unsigned RATE_HALF_W = CSL_RATE_W / 2;

  function automatic int unsigned trailing_zeros(int unsigned value);
    int unsigned count;
    count = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) count = bit_index;
    end
    return count;
  endfunction

  // Both scales are sums of two powers of two (2176 = 2^11 + 2^7)
  localparam int unsigned RATE_SCALE_LOW = trailing_zeros(CSL_MIN_INTERVAL_SAMPLES);
  localparam int unsigned RATE_SCALE_TOP = trailing_zeros(
      CSL_MIN_INTERVAL_SAMPLES - (1 << RATE_SCALE_LOW)
  );

  // Epoch bound, L >= ceil(2064 x min(R + (R >> 4), RATE_MAX) / 2^32),
  // 2064 = 2^11 + 2^4
  localparam int unsigned EPOCH_SCALE_TOP = 11;
  localparam int unsigned EPOCH_SCALE_LOW = 4;
  localparam int unsigned EPOCH_NEED_W = 11;

  // Highest rate that the clamp leaves below RATE_MAX, R = 16 q + r with
  // 17 q + r at most RATE_MAX
  localparam longint unsigned RATE_RAISE_QUOTIENT = longint'(CSL_RATE_MAX) / 17;
  localparam longint unsigned RATE_RAISE_REST = longint'(CSL_RATE_MAX) - 17 * RATE_RAISE_QUOTIENT;
  localparam logic [CSL_RATE_W-1:0] RATE_RAISE_LIMIT = CSL_RATE_W'(16 * RATE_RAISE_QUOTIENT +
      ((RATE_RAISE_REST > 15) ? 15 : RATE_RAISE_REST));

  // Restoring remainder of the secondary lengths, half the steps a stage
  localparam int unsigned REM_STEPS = CSL_SEC_LEN_W;
  localparam int unsigned REM_W = 2 * CSL_SEC_LEN_W;

  // Last tap offset, first + 7 x 63 at most
  localparam int unsigned SHAPE_SUM_W = CSL_SHAPE_OFFSET_W + CSL_SHAPE_STEP_W;
  localparam logic signed [SHAPE_SUM_W-1:0] SHAPE_HIGHEST = SHAPE_SUM_W'(CSL_SHAPE_SPAN);
  localparam logic signed [SHAPE_SUM_W-1:0] SHAPE_LOWEST = -SHAPE_HIGHEST;

  // Image after the first stage
  typedef struct packed {
    logic                      rate_ok;
    logic                      offsets_ok;
    logic                      interval_ok;
    logic                      other_ok;
    logic                      shape_ok;
    logic [CSL_INTERVAL_W-1:0] epochs;
    logic [RATE_LENGTH_W-1:0]  length;
    logic [RATE_NEED_W-1:0]    scaled_high;
    logic                      scaled_whole;
    logic [RATE_RECIP_W-1:0]   recip;
    logic [RATE_RECIP_W-1:0]   rounding;
    logic [CSL_RATE_W-1:0]     rate_top;
    logic [CSL_CHIP_W-1:0]     code_len;
    logic [CSL_SEC_LEN_W-1:0]  pilot_len;
    logic [CSL_SEC_LEN_W-1:0]  data_len;
    logic [REM_W-1:0]          pilot_rem;
    logic [REM_W-1:0]          data_rem;
    csl_align_e                align;
    logic                      use_data;
  } image_first_t;

  // Image after the second stage
  typedef struct packed {
    logic                      rate_ok;
    logic                      offsets_ok;
    logic                      interval_ok;
    logic                      other_ok;
    logic                      shape_ok;
    logic [CSL_INTERVAL_W-1:0] epochs;
    logic [RATE_LENGTH_W-1:0]  length;
    logic [RATE_NEED_W-1:0]    need;
    logic [RATE_NEED_W-1:0]    chips;
    logic                      start_fits;
    logic [RATE_NEED_W-1:0]    scaled_high;
    logic [RATE_RECIP_W-1:0]   recip;
    logic [RATE_RECIP_W-1:0]   rounding;
    logic [EPOCH_NEED_W-1:0]   epoch_need;
    logic [CSL_CHIP_W-1:0]     code_len;
    logic                      pilot_follow;
    logic                      data_follow;
    csl_align_e                align;
    logic                      use_data;
  } image_second_t;

  // Image as the decision reads it
  typedef struct packed {
    logic                      start_ok;
    logic                      rate_ok;
    logic                      offsets_ok;
    logic                      interval_ok;
    logic                      shape_ok;
    logic [CSL_INTERVAL_W-1:0] epochs;
    logic [RATE_LENGTH_W-1:0]  length;
    logic [RATE_NEED_W-1:0]    need;
    logic [RATE_NEED_W-1:0]    chips;
    logic                      start_fits;
    logic [RATE_NEED_W-1:0]    length_need;
    logic [EPOCH_NEED_W-1:0]   epoch_need;
    logic                      epoch_ok;
    logic                      pilot_follow;
    logic                      data_follow;
    csl_align_e                align;
    logic                      use_data;
  } image_t;

  // Values of a channel as its start and the commits accepted since left them
  typedef struct packed {
    logic [RATE_LENGTH_W-1:0]  length;
    logic [RATE_NEED_W-1:0]    chips;
    logic [CSL_INTERVAL_W-1:0] epochs_need;
    csl_align_e                align;
    logic                      use_data;
    logic                      epoch_ok;
    logic                      pilot_follow;
    logic                      data_follow;
  } channel_t;

  // Field limits
  function automatic logic offset_ok(logic [CSL_OFFSET_W-1:0] offset);
    return (offset >= CSL_OFFSET_W'(1)) && (offset <= CSL_OFFSET_W'(CSL_OFFSET_MAX));
  endfunction

  function automatic logic interval_ok(logic [CSL_INTERVAL_W-1:0] epochs,
                                       logic [CSL_SHIFT_W-1:0] shift, csl_align_e align);
    return (epochs >= CSL_INTERVAL_W'(1)) && (epochs <= CSL_INTERVAL_W'(CSL_INTERVAL_MAX)) &&
        (shift <= CSL_SHIFT_W'(2)) && (align != 2'd3);
  endfunction

  function automatic logic secondary_ok(logic [CSL_SEC_LEN_W-1:0] len,
                                        logic [CSL_SEC_INDEX_W-1:0] init);
    return ((len <= CSL_SEC_LEN_W'(CSL_SEC_MAX)) && (CSL_SEC_LEN_W'(init) < len)) ||
        ((len == '0) && (init == '0));
  endfunction

  function automatic logic lfsr_ok(logic [CSL_LFSR_W-1:0] mask_pilot,
                                   logic [CSL_LFSR_W-1:0] mask_data,
                                   logic [CSL_LFSR_STAGES_W-1:0] stages);
    return ((mask_pilot == '0) && (mask_data == '0)) ||
        ((stages >= CSL_LFSR_STAGES_W'(1)) && (stages <= CSL_LFSR_STAGES_W'(CSL_LFSR_W)));
  endfunction

  // Taps from first to first + 7 x step, all within the span. Disabled taps
  // are not checked.
  function automatic logic shape_ok(csl_shape_setup_t shape);
    logic signed [SHAPE_SUM_W-1:0] first;
    logic signed [SHAPE_SUM_W-1:0] reach;
    logic signed [SHAPE_SUM_W-1:0] last;
    first = {{(SHAPE_SUM_W - CSL_SHAPE_OFFSET_W) {shape.first[CSL_SHAPE_OFFSET_W-1]}}, shape.first};
    reach = SHAPE_SUM_W'(shape.step) * SHAPE_SUM_W'(CSL_SHAPE_TAPS - 1);
    last = first + reach;
    return !shape.enable || ((shape.step >= CSL_SHAPE_STEP_W'(1)) &&
        (shape.step <= CSL_SHAPE_STEP_W'(CSL_SHAPE_STEP_MAX)) && (first >= SHAPE_LOWEST) &&
        (last <= SHAPE_HIGHEST));
  endfunction

  function automatic logic [RATE_NEED_W-1:0] rate_chips(logic [CSL_INTERVAL_W-1:0] epochs,
                                                        logic [RATE_LENGTH_W-1:0] length);
    logic [CSL_INTERVAL_W+RATE_LENGTH_W-1:0] product;
    product = (CSL_INTERVAL_W + RATE_LENGTH_W)'(epochs) * (CSL_INTERVAL_W + RATE_LENGTH_W)'(length);
    return (product > (CSL_INTERVAL_W + RATE_LENGTH_W)'({RATE_NEED_W{1'b1}})) ? '1 :
        product[RATE_NEED_W-1:0];
  endfunction

  // Fewest epochs of this length that cover the need, by constant multiples
  function automatic logic [CSL_INTERVAL_W-1:0] rate_epochs_need(logic [RATE_LENGTH_W-1:0] length,
                                                                 logic [RATE_NEED_W-1:0] need);
    logic [CSL_INTERVAL_W-1:0] epochs;
    epochs = CSL_INTERVAL_W'(RATE_EPOCHS_NEVER);
    for (int count = CSL_INTERVAL_MAX; count >= 1; count--) begin
      if ((RATE_NEED_W + CSL_INTERVAL_W)'(length) * (RATE_NEED_W + CSL_INTERVAL_W)'(count) >=
          (RATE_NEED_W + CSL_INTERVAL_W)'(need)) begin
        epochs = CSL_INTERVAL_W'(count);
      end
    end
    return epochs;
  endfunction

  // ceil(need / epochs) by a reciprocal, exact for a need below 2^12
  function automatic logic [RATE_RECIP_W-1:0] rate_recip(logic [CSL_INTERVAL_W-1:0] epochs);
    logic [RATE_RECIP_W-1:0] recip;
    recip = '0;
    for (int count = 1; count <= CSL_INTERVAL_MAX; count++) begin
      if (epochs == CSL_INTERVAL_W'(count)) begin
        recip = RATE_RECIP_W'(((1 << RATE_RECIP_SHIFT) + count - 1) / count);
      end
    end
    return recip;
  endfunction

  // (E - whole) x ceil(2^18 / E), the part of (need + E - 1) x ceil(2^18 / E)
  // that does not come from the high half of the scaled rate
  function automatic logic [RATE_RECIP_W-1:0] rate_rounding(logic [CSL_INTERVAL_W-1:0] epochs,
                                                            logic whole);
    logic [RATE_RECIP_W-1:0] rounding;
    rounding = '0;
    for (int count = 1; count <= CSL_INTERVAL_MAX; count++) begin
      if (epochs == CSL_INTERVAL_W'(count)) begin
        rounding = RATE_RECIP_W'((count - int'(whole)) *
                                 (((1 << RATE_RECIP_SHIFT) + count - 1) / count));
      end
    end
    return rounding;
  endfunction

  // Sum of two rates in two halves, the high half formed for both carries
  function automatic logic [CSL_RATE_W-1:0] rate_sum(logic [CSL_RATE_W-1:0] first,
                                                     logic [CSL_RATE_W-1:0] second);
    logic [  RATE_HALF_W:0] low;
    logic [RATE_HALF_W-1:0] high;
    logic [RATE_HALF_W-1:0] high_carried;
    low = {1'b0, first[RATE_HALF_W-1:0]} + {1'b0, second[RATE_HALF_W-1:0]};
    high = first[CSL_RATE_W-1:RATE_HALF_W] + second[CSL_RATE_W-1:RATE_HALF_W];
    high_carried = first[CSL_RATE_W-1:RATE_HALF_W] + second[CSL_RATE_W-1:RATE_HALF_W] + 1'b1;
    return {low[RATE_HALF_W] ? high_carried : high, low[RATE_HALF_W-1:0]};
  endfunction

  // R x (2^top + 2^low) / 2^32 rounded down. Only the carry of the low 32
  // bits is needed, and it selects between two sums of the high bits.
  function automatic logic [CSL_RATE_W-1:0] rate_scaled_high(logic [CSL_RATE_W-1:0] rate,
                                                             int unsigned top, int unsigned low);
    logic [CSL_RATE_W-1:0] shifted_top;
    logic [CSL_RATE_W-1:0] shifted_low;
    logic [  CSL_RATE_W:0] low_sum;
    logic [CSL_RATE_W-1:0] high;
    logic [CSL_RATE_W-1:0] high_carried;
    shifted_top = rate << top;
    shifted_low = rate << low;
    low_sum = {1'b0, shifted_top} + {1'b0, shifted_low};
    high = (rate >> (CSL_RATE_W - top)) + (rate >> (CSL_RATE_W - low));
    high_carried = (rate >> (CSL_RATE_W - top)) + (rate >> (CSL_RATE_W - low)) + 1'b1;
    return low_sum[CSL_RATE_W] ? high_carried : high;
  endfunction

  // Steps of a restoring remainder, divisor shifted by FIRST down to LAST bits
  function automatic logic [REM_W-1:0] remainder_steps(
      logic [REM_W-1:0] remainder, logic [CSL_SEC_LEN_W-1:0] divisor, int first, int last);
    logic [REM_W-1:0] result;
    logic [REM_W-1:0] shifted;
    result = remainder;
    for (int step = REM_STEPS - 1; step >= 0; step--) begin
      shifted = REM_W'(divisor) << step;
      if ((step <= first) && (step >= last) && (result >= shifted)) result = result - shifted;
    end
    return result;
  endfunction

  // Only the fields with limits or rules are read
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic image_first_t image_first(csl_cmd_t command);
    csl_slot_setup_t                  setup;
    csl_sync_cfg_t                    sync_cfg;
    image_first_t                     view;
    logic            [CSL_RATE_W-1:0] rate_raised;

    setup = command.image.setup.slot;
    sync_cfg = csl_sync_cfg_t'(command.image.setup.sync_cfg);

    // Field limits. Under multiplexing an LFSR only steps on its own
    // stream's chips, so a mask on the other stream is refused.
    view.rate_ok = command.image.code_rate <= CSL_RATE_MAX;
    view.offsets_ok = offset_ok(setup.offset_early) && offset_ok(setup.offset_very_early);
    view.interval_ok = interval_ok(setup.interval_epochs, setup.sum_shift, setup.align);
    view.other_ok = (setup.code_len >= CSL_CHIP_W'(CSL_CODE_LEN_MIN)) &&
        (command.image.code_chip < setup.code_len) &&
        (setup.boc_log2 <= CSL_BOC_W'(CSL_BOC_LOG2_MAX)) &&
        secondary_ok(setup.sec_pilot_len, setup.sec_pilot_init) &&
        secondary_ok(setup.sec_data_len, setup.sec_data_init) &&
        lfsr_ok(setup.lfsr[0].mask_pilot, setup.lfsr[0].mask_data, setup.lfsr[0].stages) &&
        lfsr_ok(setup.lfsr[1].mask_pilot, setup.lfsr[1].mask_data, setup.lfsr[1].stages) &&
        (!setup.mux || ((setup.lfsr[0].mask_data == '0) && (setup.lfsr[1].mask_pilot == '0)));
    view.shape_ok = shape_ok(setup.shape);

    // Rate check
    view.epochs = (setup.align == CSL_ALIGN_CODE) ? setup.interval_epochs : CSL_INTERVAL_W'(1);
    view.length = (setup.code_len > CSL_CHIP_W'({RATE_LENGTH_W{1'b1}})) ? '1 :
        setup.code_len[RATE_LENGTH_W-1:0];
    view.scaled_high =
        RATE_NEED_W'(rate_scaled_high(command.image.code_rate, RATE_SCALE_TOP, RATE_SCALE_LOW));
    // The scale is 2^RATE_SCALE_LOW times an odd number, so the low 32 bits
    // of the scaled rate are zero exactly when these bits of the rate are
    view.scaled_whole = command.image.code_rate[CSL_RATE_W-1-RATE_SCALE_LOW:0] == '0;
    view.recip = rate_recip(view.epochs);
    view.rounding = rate_rounding(view.epochs, view.scaled_whole);

    // Epoch bound at the loop clamp's highest rate. The clamp is selected
    // from the rate itself, beside the add rather than after it.
    rate_raised = rate_sum(command.image.code_rate, command.image.code_rate >> 4);
    view.rate_top = (command.image.code_rate > RATE_RAISE_LIMIT) ? CSL_RATE_MAX : rate_raised;
    view.code_len = setup.code_len;

    // Secondary lengths, each against the other
    view.pilot_len = setup.sec_pilot_len;
    view.data_len = setup.sec_data_len;
    view.pilot_rem = remainder_steps(REM_W'(setup.sec_pilot_len), setup.sec_data_len, REM_STEPS - 1,
                                     REM_STEPS / 2);
    view.data_rem = remainder_steps(REM_W'(setup.sec_data_len), setup.sec_pilot_len, REM_STEPS - 1,
                                    REM_STEPS / 2);
    view.align = setup.align;
    view.use_data = sync_cfg.use_data;
    return view;
  endfunction

  function automatic image_second_t image_second(image_first_t first);
    image_second_t                  view;
    logic          [CSL_RATE_W-1:0] epoch_high;
    logic          [     REM_W-1:0] pilot_rem;
    logic          [     REM_W-1:0] data_rem;

    view.rate_ok = first.rate_ok;
    view.offsets_ok = first.offsets_ok;
    view.interval_ok = first.interval_ok;
    view.other_ok = first.other_ok;
    view.shape_ok = first.shape_ok;
    view.epochs = first.epochs;
    view.length = first.length;
    view.chips = rate_chips(first.epochs, first.length);
    view.recip = first.recip;
    view.rounding = first.rounding;
    view.scaled_high = first.scaled_high;
    view.code_len = first.code_len;
    view.align = first.align;
    view.use_data = first.use_data;

    view.need = first.scaled_high + RATE_NEED_W'(!first.scaled_whole);
    view.start_fits = view.chips >= view.need;

    epoch_high = rate_scaled_high(first.rate_top, EPOCH_SCALE_TOP, EPOCH_SCALE_LOW);
    view.epoch_need = EPOCH_NEED_W'(epoch_high) +
        EPOCH_NEED_W'(first.rate_top[CSL_RATE_W-1-EPOCH_SCALE_LOW:0] != '0);

    pilot_rem = remainder_steps(first.pilot_rem, first.data_len, REM_STEPS / 2 - 1, 0);
    data_rem = remainder_steps(first.data_rem, first.pilot_len, REM_STEPS / 2 - 1, 0);
    view.pilot_follow = (first.pilot_len != '0) && ((first.data_len == '0) || (pilot_rem == '0));
    view.data_follow = (first.data_len != '0) && ((first.pilot_len == '0) || (data_rem == '0));
    return view;
  endfunction

  function automatic image_t image_last(image_second_t second);
    image_t                              view;
    logic   [RATE_NEED_W+RATE_RECIP_W:0] quotient;
    logic                                follow;

    view.rate_ok = second.rate_ok;
    view.offsets_ok = second.offsets_ok;
    view.interval_ok = second.interval_ok;
    view.shape_ok = second.shape_ok;
    view.epochs = second.epochs;
    view.length = second.length;
    view.need = second.need;
    view.chips = second.chips;
    view.start_fits = second.start_fits;
    view.epoch_need = second.epoch_need;
    view.pilot_follow = second.pilot_follow;
    view.data_follow = second.data_follow;
    view.align = second.align;
    view.use_data = second.use_data;

    // (need + E - 1) x ceil(2^18 / E) with the rounding term added in the
    // multiply, so that no add comes ahead of it
    quotient = (RATE_NEED_W + RATE_RECIP_W + 1)'(second.scaled_high) *
        (RATE_NEED_W + RATE_RECIP_W + 1)'(second.recip) +
        (RATE_NEED_W + RATE_RECIP_W + 1)'(second.rounding);
    view.length_need = RATE_NEED_W'(quotient >> RATE_RECIP_SHIFT);

    view.epoch_ok = second.code_len >= CSL_CHIP_W'(second.epoch_need);
    follow = second.use_data ? second.data_follow : second.pilot_follow;
    view.start_ok = second.rate_ok && second.offsets_ok && second.interval_ok &&
        second.other_ok && second.shape_ok &&
        ((second.align != CSL_ALIGN_SECONDARY) || follow) &&
        ((second.align == CSL_ALIGN_CODE) || view.epoch_ok);
    return view;
  endfunction

  // A commit that names neither the rate nor the interval is not rate checked
  function automatic logic rate_checked(csl_cmd_t command);
    return (command.op == CSL_OP_START) || ((command.op == CSL_OP_COMMIT) &&
        (command.mask[CSL_FIELD_INTERVAL] || command.mask[CSL_FIELD_CODE_RATE]));
  endfunction

  // The field rules and the channel values follow a commit naming ST_SYNC too
  function automatic logic values_follow(csl_cmd_t command);
    return rate_checked(command) || ((command.op == CSL_OP_COMMIT) && command.mask[CSL_FIELD_SYNC]);
  endfunction

  function automatic logic rate_fits(csl_cmd_t command, image_t image, channel_t channel);
    logic named_interval;
    logic named_rate;
    named_interval = command.mask[CSL_FIELD_INTERVAL];
    named_rate = command.mask[CSL_FIELD_CODE_RATE];
    if (command.op == CSL_OP_START) begin
      return image.start_fits;
    end else if (named_interval && named_rate) begin
      return (RATE_NEED_W)'(channel.length) >= image.length_need;
    end else if (named_rate) begin
      return channel.chips >= image.need;
    end
    return image.epochs >= channel.epochs_need;
  endfunction

  // Named fields of a commit within their limits, and the field rules with
  // the named values and the channel's own for the rest
  function automatic logic commit_fits(csl_cmd_t command, image_t image, channel_t channel);
    logic       named_interval;
    logic       named_rate;
    logic       named_sync;
    csl_align_e align;
    logic       use_data;
    logic       epoch_ok;
    logic       follow;
    logic       limits_ok;
    named_interval = command.mask[CSL_FIELD_INTERVAL];
    named_rate = command.mask[CSL_FIELD_CODE_RATE];
    named_sync = command.mask[CSL_FIELD_SYNC];
    limits_ok = (!named_rate || image.rate_ok) &&
        (!command.mask[CSL_FIELD_CORR] || image.offsets_ok) &&
        (!named_interval || image.interval_ok) &&
        (!command.mask[CSL_FIELD_SHAPE] || image.shape_ok);
    align = named_interval ? image.align : channel.align;
    use_data = named_sync ? image.use_data : channel.use_data;
    epoch_ok = named_rate ? (RATE_NEED_W'(channel.length) >= RATE_NEED_W'(image.epoch_need)) :
        channel.epoch_ok;
    follow = use_data ? channel.data_follow : channel.pilot_follow;
    return limits_ok && (!(named_interval || named_rate || named_sync) ||
        (((align != CSL_ALIGN_SECONDARY) || follow) && ((align == CSL_ALIGN_CODE) || epoch_ok)));
  endfunction

  // The channel's values after an accepted start or checked commit
  function automatic channel_t channel_next(csl_op_e op, logic [CSL_FIELDS-1:0] mask, image_t image,
                                            channel_t channel);
    channel_t next;
    next = channel;
    if (op == CSL_OP_START) begin
      next.length = image.length;
      next.chips = image.chips;
      next.epochs_need = rate_epochs_need(image.length, image.need);
      next.align = image.align;
      next.use_data = image.use_data;
      next.epoch_ok = image.epoch_ok;
      next.pilot_follow = image.pilot_follow;
      next.data_follow = image.data_follow;
    end else begin
      if (mask[CSL_FIELD_INTERVAL]) begin
        next.chips = rate_chips(image.epochs, channel.length);
        next.align = image.align;
      end
      if (mask[CSL_FIELD_CODE_RATE]) begin
        next.epochs_need = rate_epochs_need(channel.length, image.need);
        next.epoch_ok = RATE_NEED_W'(channel.length) >= RATE_NEED_W'(image.epoch_need);
      end
      if (mask[CSL_FIELD_SYNC]) next.use_data = image.use_data;
    end
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  channel_t                          stored             [CSL_CHANNELS];
  image_first_t                      host_first_q;
  image_second_t                     host_second_q;
  image_t                            host_image_q;
  image_first_t                      acq_first_q;
  image_t                            acq_image_q;
  channel_t                          acq_seen;
  channel_t                          acq_seen_q;
  channel_t                          host_stored;
  channel_t                          acq_stored;
  channel_t                          host_channel;
  logic                              host_from_acq;
  logic                              host_from_late;
  logic                              host_commit_stored;
  logic                              host_commit_acq;
  logic                              host_commit_late;
  logic                              host_rate_stored;
  logic                              host_rate_acq;
  logic                              host_rate_late;
  logic                              host_rate_fits;
  logic                              acq_rate_fits;
  channel_t                          acq_values;
  channel_t                          acq_values_q;
  logic                              write;
  logic                              write_q;
  logic                              write_acq_q;
  logic          [CSL_CHANNEL_W-1:0] write_channel_q;
  csl_op_e                           write_op_q;
  logic          [   CSL_FIELDS-1:0] write_mask_q;
  image_t                            write_image_q;
  channel_t                          write_before_q;
  channel_t                          write_values;
  logic                              late_q;
  logic          [CSL_CHANNEL_W-1:0] late_channel_q;
  channel_t                          late_values_q;

  // Image checks. The host's image is held for four cycles before its
  // valid, so its checks run in three stages that need no valid. The
  // acquisition's command is held until done and decided from its third
  // cycle, so its checks run in two.
  always_ff @(posedge clk) begin
    host_first_q  <= image_first(host_track_cmd);
    host_second_q <= image_second(host_first_q);
    host_image_q  <= image_last(host_second_q);
    acq_first_q   <= image_first(acq_track_cmd);
    acq_image_q   <= image_last(image_second(acq_first_q));
  end

  always_comb begin
    host_stored = '0;
    acq_stored  = '0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (host_track_cmd.channel == CSL_CHANNEL_W'(channel)) host_stored = stored[channel];
      if (acq_track_cmd.channel == CSL_CHANNEL_W'(channel)) acq_stored = stored[channel];
    end
  end

  // New values reach the channel flops at the end of the second cycle after
  // the decision. The host's are worked out in the cycle after it from the
  // registered command and channel values, and registered again ahead of the
  // store, so neither the channel select nor the store's fan-out is in
  // series with the multiplies. The acquisition's are worked out in its
  // decision cycle from registers alone. Two host commands are never decided
  // in adjacent cycles, so a host command reads the pending values from a
  // register. An acquisition command waits while a write to its channel is
  // pending.
  assign acq_values = channel_next(acq_track_cmd.op, acq_track_cmd.mask, acq_image_q, acq_seen_q);
  assign write_values = write_acq_q ? acq_values_q : channel_next(
      write_op_q, write_mask_q, write_image_q, write_before_q
  );

  assign host_from_acq = write_q && write_acq_q && (write_channel_q == host_track_cmd.channel);
  assign host_from_late = late_q && (late_channel_q == host_track_cmd.channel);
  assign host_channel = host_from_acq ? acq_values_q : host_from_late ? late_values_q : host_stored;

  // The acquisition's channel is held with its command, so its values are
  // read a cycle ahead and taken past the store of that cycle
  assign acq_seen = (late_q && (late_channel_q == acq_track_cmd.channel)) ?
      late_values_q : acq_stored;
  assign check_acq_wait = (write_q && (write_channel_q == acq_track_cmd.channel)) ||
      (late_q && (late_channel_q == acq_track_cmd.channel));

  always_ff @(posedge clk) begin
    acq_seen_q <= acq_seen;
  end

  // Results. The host's are worked out against each source of its channel's
  // values and selected after, to keep the pending compares off the checks.
  assign host_commit_stored = commit_fits(host_track_cmd, host_image_q, host_stored);
  assign host_commit_acq = commit_fits(host_track_cmd, host_image_q, acq_values_q);
  assign host_commit_late = commit_fits(host_track_cmd, host_image_q, late_values_q);
  assign host_rate_stored = rate_fits(host_track_cmd, host_image_q, host_stored);
  assign host_rate_acq = rate_fits(host_track_cmd, host_image_q, acq_values_q);
  assign host_rate_late = rate_fits(host_track_cmd, host_image_q, late_values_q);

  assign check_host_start_ok = host_image_q.start_ok;
  assign check_host_commit_ok = host_from_acq ? host_commit_acq :
      host_from_late ? host_commit_late : host_commit_stored;
  assign host_rate_fits = host_from_acq ? host_rate_acq :
      host_from_late ? host_rate_late : host_rate_stored;
  assign acq_rate_fits = rate_fits(acq_track_cmd, acq_image_q, acq_seen_q);
  assign check_host_rate_ok = !rate_checked(host_track_cmd) || host_rate_fits;
  assign check_acq_start_ok = acq_image_q.start_ok;
  assign check_acq_commit_ok = commit_fits(acq_track_cmd, acq_image_q, acq_seen_q);
  assign check_acq_rate_ok = !rate_checked(acq_track_cmd) || acq_rate_fits;

  // Values follow every accepted start and checked commit
  assign write = life_check_accepted && values_follow(life_check_cmd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      late_q  <= 1'b0;
    end else begin
      write_q <= write;
      late_q  <= write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (life_check_valid) begin
      write_acq_q     <= !host_track_cmd_valid;
      write_channel_q <= life_check_cmd.channel;
      write_op_q      <= life_check_cmd.op;
      write_mask_q    <= life_check_cmd.mask;
      write_image_q   <= host_image_q;
      write_before_q  <= host_channel;
      acq_values_q    <= acq_values;
    end
    if (write_q) begin
      late_channel_q <= write_channel_q;
      late_values_q  <= write_values;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        stored[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (late_q && (late_channel_q == CSL_CHANNEL_W'(channel))) begin
          stored[channel] <= late_values_q;
        end
      end
    end
  end

endmodule
