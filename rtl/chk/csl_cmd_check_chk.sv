// Assertions on the field rules and the dump rate check of decided commands,
// against channel values kept here in full and worked out by division
module csl_cmd_check_chk
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_valid,
    input logic        cmd_accepted,
    input csl_result_e cmd_result,
    // Only the rule fields of the command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_cmd_t    cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic [CSL_CHIP_W-1:0]     code_len;
    logic [CSL_RATE_W-1:0]     code_rate;
    logic [CSL_INTERVAL_W-1:0] interval_epochs;
    csl_align_e                align;
    logic                      use_data;
    logic [CSL_SEC_LEN_W-1:0]  pilot_len;
    logic [CSL_SEC_LEN_W-1:0]  data_len;
  } values_t;

  values_t values[CSL_CHANNELS];
  values_t current;
  values_t next;
  logic    named;
  logic    rate_named;
  logic    shape_named;

  // Values of the command's channel before and after the command
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    csl_sync_cfg_t sync_cfg;
    sync_cfg = csl_sync_cfg_t'(cmd.image.setup.sync_cfg);
    current  = '0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (cmd.channel == CSL_CHANNEL_W'(channel)) current = values[channel];
    end
    next = current;
    if (cmd.op == CSL_OP_START) begin
      next.code_len        = cmd.image.setup.slot.code_len;
      next.code_rate       = cmd.image.code_rate;
      next.interval_epochs = cmd.image.setup.slot.interval_epochs;
      next.align           = cmd.image.setup.slot.align;
      next.use_data        = sync_cfg.use_data;
      next.pilot_len       = cmd.image.setup.slot.sec_pilot_len;
      next.data_len        = cmd.image.setup.slot.sec_data_len;
    end else begin
      if (cmd.mask[CSL_FIELD_CODE_RATE]) next.code_rate = cmd.image.code_rate;
      if (cmd.mask[CSL_FIELD_INTERVAL]) begin
        next.interval_epochs = cmd.image.setup.slot.interval_epochs;
        next.align = cmd.image.setup.slot.align;
      end
      if (cmd.mask[CSL_FIELD_SYNC]) next.use_data = sync_cfg.use_data;
    end
    named = (cmd.op == CSL_OP_START) || ((cmd.op == CSL_OP_COMMIT) &&
        (cmd.mask[CSL_FIELD_CODE_RATE] || cmd.mask[CSL_FIELD_INTERVAL] ||
         cmd.mask[CSL_FIELD_SYNC]));
    rate_named = (cmd.op == CSL_OP_START) || ((cmd.op == CSL_OP_COMMIT) &&
        (cmd.mask[CSL_FIELD_CODE_RATE] || cmd.mask[CSL_FIELD_INTERVAL]));
    shape_named = (cmd.op == CSL_OP_START) ||
        ((cmd.op == CSL_OP_COMMIT) && cmd.mask[CSL_FIELD_SHAPE]);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) values[channel] <= '0;
    end else if (cmd_valid && cmd_accepted && named) begin
      values[cmd.channel] <= next;
    end
  end

  // Each rule reads a few of the values
  /* verilator lint_off UNUSEDSIGNAL */

  // The followed code has a length, and the other one's divides it
  function automatic logic followable(values_t value);
    int followed;
    int other;
    followed = value.use_data ? int'(value.data_len) : int'(value.pilot_len);
    other = value.use_data ? int'(value.pilot_len) : int'(value.data_len);
    return (followed != 0) && ((other == 0) || (followed % other == 0));
  endfunction

  // One code period at the clamp's highest rate lasts 2,064 samples or more
  function automatic logic epoch_long(values_t value);
    longint rate_top;
    rate_top = longint'(value.code_rate) + longint'({4'd0, value.code_rate[CSL_RATE_W-1:4]});
    if (rate_top > longint'(CSL_RATE_MAX)) rate_top = longint'(CSL_RATE_MAX);
    return (longint'(value.code_len) << 32) >= 64'd2064 * rate_top;
  endfunction

  // The shortest interval lasts 2,176 samples or more
  function automatic logic rate_slow(values_t value);
    longint epochs;
    epochs = (value.align == CSL_ALIGN_CODE) ? longint'(value.interval_epochs) : 64'd1;
    return ((epochs * longint'(value.code_len)) << 32) >=
        longint'(CSL_MIN_INTERVAL_SAMPLES) * longint'(value.code_rate);
  endfunction

  // Every tap of an enabled setup within the span
  function automatic logic shape_legal(csl_shape_setup_t shape);
    int first;
    int step;
    first = int'($signed(shape.first));
    step  = int'(shape.step);
    return !shape.enable || ((step >= 1) && (step <= int'(CSL_SHAPE_STEP_MAX)) &&
        (first >= -int'(CSL_SHAPE_SPAN)) &&
        (first + (int'(CSL_SHAPE_TAPS) - 1) * step <= int'(CSL_SHAPE_SPAN)));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // The rate check takes its scale as a sum of two powers of two
  initial begin
    scale_two_terms : assert ($countones(CSL_MIN_INTERVAL_SAMPLES) == 2);
  end

  accepted_follows_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_accepted && named && (cmd.channel < CSL_CHANNEL_W'(CSL_CHANNELS)) |->
      ((next.align != CSL_ALIGN_SECONDARY) || followable(
      next
  )) && ((next.align == CSL_ALIGN_CODE) || epoch_long(
      next
  )));

  // A rate-checked command is accepted only within the dump rate, and
  // refused as too fast only beyond it
  accepted_within_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_accepted && rate_named && (cmd.channel < CSL_CHANNEL_W'(CSL_CHANNELS)) |->
      rate_slow(
      next
  ));

  too_fast_beyond_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && (cmd_result == CSL_RESULT_TOO_FAST) |-> rate_named && !rate_slow(
      next
  ));

  accepted_shape_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_accepted && shape_named |-> shape_legal(
      cmd.image.setup.slot.shape
  ));

endmodule

bind csl_lifecycle csl_cmd_check_chk u_cmd_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (cmd_valid),
    .cmd_accepted(cmd_accepted),
    .cmd_result  (cmd_result),
    .cmd         (cmd)
);
