// Unit testbench top: flat ports around the correlator slice, dump queue and measurement buffer
module csl_corr_unit_tb
  import csl_pkg::*;
  import csl_codegen_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot fields, the rest of the slot is filled from noise
    input logic [$bits(csl_slot_t)-1:0] in_noise,
    input logic in_valid,
    input logic [CSL_CHANNEL_W-1:0] in_channel,
    input logic [2:0] in_state,
    input logic [CSL_GENERATION_W-1:0] in_generation,
    input logic in_start_apply,
    input logic in_commit_apply,
    input logic [CSL_FIELDS-1:0] in_commit_mask,
    input logic [CSL_BLOCK_INDEX_W-1:0] in_block_index,
    input logic [CSL_BLOCK_SAMPLES-1:0] in_sign_i,
    input logic [CSL_BLOCK_SAMPLES-1:0] in_mag_i,
    input logic [CSL_BLOCK_SAMPLES-1:0] in_sign_q,
    input logic [CSL_BLOCK_SAMPLES-1:0] in_mag_q,
    input logic [CSL_BLOCK_SAMPLES-1:0] in_blank,
    input logic [CSL_BLOCK_SAMPLES*CSL_CARR_TABLE_W-1:0] in_carr_index,
    input logic [CSL_CORRELATORS*CSL_BLOCK_SAMPLES*2-1:0] in_replica,
    input logic [CSL_SHAPE_TAPS*CSL_BLOCK_SAMPLES*2-1:0] in_tap_replica,
    input logic in_shape_enable,
    input logic [CSL_SHAPE_OFFSET_W-1:0] in_shape_first,
    input logic [CSL_SHAPE_STEP_W-1:0] in_shape_step,
    input logic in_epoch_valid,
    input logic [CSL_SAMPLE_INDEX_W-1:0] in_epoch_sample,
    input logic [CSL_PHASE_W-1:0] in_epoch_phase,
    input logic [CSL_SHIFT_W-1:0] in_sum_shift,
    input logic [CSL_INTERVAL_W-1:0] in_interval_epochs,
    input logic in_one_bit,
    input logic [1:0] in_align,
    input logic in_aligned,
    input logic in_align_pending,
    input logic [CSL_CORRELATORS*2*CSL_ACC_W-1:0] in_acc,
    input logic [CSL_SHAPE_TAPS*2*CSL_ACC_W-1:0] in_tap_acc,
    input logic [CSL_SHAPE_TAPS-1:0] in_tap_saturated,
    input logic in_tap_partial,
    input logic [CSL_INTERVAL_W-1:0] in_interval_count,
    input logic in_first_interval,
    input logic in_freq_committed,
    input logic in_saturated,
    input logic in_boundary_seen,
    input logic [CSL_PHASE_W-1:0] in_start_phase,
    input logic in_setup_version,
    input logic [CSL_FREQ_W-1:0] in_carr_freq,
    input logic [CSL_RATE_W-1:0] in_code_rate,
    input logic [CSL_PHASE_W-1:0] in_carr_phase,
    input logic in_strobe_valid,
    input logic [CSL_SAMPLE_INDEX_W-1:0] in_strobe_sample,
    input logic [CSL_SEQ_W-1:0] in_strobe_index,
    input logic [CSL_PHASE_W-1:0] in_meas_carr_phase,
    input logic [CSL_CYCLES_W-1:0] in_meas_carr_cycles,
    input logic [CSL_FRAC_W-1:0] in_meas_code_frac,
    input logic [CSL_CHIP_W-1:0] in_meas_code_chip,
    input logic [CSL_EPOCH_W-1:0] in_meas_epoch_count,

    // Slot out
    output logic out_valid,
    output logic out_interval_closed,
    output logic [CSL_CORRELATORS*2*CSL_ACC_W-1:0] out_acc,
    output logic [CSL_SHAPE_TAPS*2*CSL_ACC_W-1:0] out_tap_acc,
    output logic [CSL_SHAPE_TAPS-1:0] out_tap_saturated,
    output logic out_tap_partial,
    output logic [CSL_INTERVAL_W-1:0] out_interval_count,
    output logic out_first_interval,
    output logic out_freq_committed,
    output logic out_saturated,
    output logic out_boundary_seen,
    output logic [CSL_PHASE_W-1:0] out_start_phase,
    output logic out_passthru_ok,
    output logic out_aligned,
    output logic out_align_pending,

    // Queue push
    output logic push,
    output logic push_start_marker,
    output logic push_apply_marker,
    output logic push_shape,
    output logic [CSL_CHANNEL_W-1:0] push_channel,
    output logic [CSL_GENERATION_W-1:0] push_generation,
    output logic push_setup_version,
    output logic push_last,
    output logic push_first,
    output logic push_saturated,
    output logic push_freq_committed,
    output logic [CSL_SAMPLE_COUNT_W-1:0] push_boundary,
    output logic [CSL_CORRELATORS*2*CSL_ACC_W-1:0] push_sums,
    output logic [CSL_PHASE_W-1:0] push_start_phase,
    output logic [CSL_FREQ_W-1:0] push_carr_freq,
    output logic [CSL_RATE_W-1:0] push_code_rate,

    // Shape entry of the push
    output logic [CSL_CHANNEL_W-1:0] shape_channel,
    output logic [CSL_GENERATION_W-1:0] shape_generation,
    output logic [CSL_SHAPE_TAG_W-1:0] shape_boundary_tag,
    output logic shape_setup_version,
    output logic shape_partial,
    output logic [CSL_SHAPE_TAPS-1:0] shape_saturated,
    output logic [CSL_SHAPE_OFFSET_W-1:0] shape_first,
    output logic [CSL_SHAPE_STEP_W-1:0] shape_step,
    output logic [CSL_SHAPE_TAPS*2*CSL_ACC_W-1:0] shape_sums,

    // Queue host side
    output logic q_valid,
    input logic q_ready,
    output logic q_drop_valid,
    output logic [CSL_CHANNEL_W-1:0] q_drop_channel,
    output logic q_start_marker,
    output logic q_apply_marker,
    output logic q_shape,
    output logic [CSL_CHANNEL_W-1:0] q_channel,
    output logic [CSL_GENERATION_W-1:0] q_generation,
    output logic q_setup_version,
    output logic q_last,
    output logic q_first,
    output logic q_saturated,
    output logic q_freq_committed,
    output logic [CSL_SAMPLE_COUNT_W-1:0] q_boundary,
    output logic [CSL_CORRELATORS*2*CSL_ACC_W-1:0] q_sums,
    output logic [CSL_PHASE_W-1:0] q_start_phase,
    output logic [CSL_FREQ_W-1:0] q_carr_freq,
    output logic [CSL_RATE_W-1:0] q_code_rate,

    // Shape FIFO host side
    output logic qs_valid,
    input logic qs_pop,
    output logic [CSL_CHANNEL_W-1:0] qs_channel,
    output logic [CSL_GENERATION_W-1:0] qs_generation,
    output logic [CSL_SHAPE_TAG_W-1:0] qs_boundary_tag,
    output logic qs_setup_version,
    output logic qs_partial,
    output logic [CSL_SHAPE_TAPS-1:0] qs_saturated,
    output logic [CSL_SHAPE_OFFSET_W-1:0] qs_first,
    output logic [CSL_SHAPE_STEP_W-1:0] qs_step,
    output logic [CSL_SHAPE_TAPS*2*CSL_ACC_W-1:0] qs_sums,

    // Measurement host side
    output logic m_valid,
    input logic m_ready,
    output logic [CSL_CHANNEL_W-1:0] m_channel,
    output logic [CSL_GENERATION_W-1:0] m_generation,
    output logic [2:0] m_state,
    output logic [CSL_FRAC_W-1:0] m_code_frac,
    output logic [CSL_CHIP_W-1:0] m_code_chip,
    output logic [CSL_EPOCH_W-1:0] m_epoch_count,
    output logic [CSL_RATE_W-1:0] m_code_rate,
    output logic [CSL_PHASE_W-1:0] m_carr_phase,
    output logic [CSL_FREQ_W-1:0] m_carr_freq,
    output logic [CSL_CYCLES_W-1:0] m_carr_cycles,
    output logic [63:0] m_loop_fields,
    output logic [CSL_SAMPLE_COUNT_W-1:0] m_strobe_sample,
    output logic [CSL_SEQ_W-1:0] m_strobe_index
);

  // Slot assembly
  csl_slot_t slot_in;
  csl_codegen_state_t codegen_in;
  csl_codegen_state_t codegen_out;

  always_comb begin
    slot_in = csl_slot_t'(in_noise);
    slot_in.valid = in_valid;
    slot_in.channel = in_channel;
    slot_in.state = csl_ch_state_e'(in_state);
    slot_in.generation = in_generation;
    slot_in.start_apply = in_start_apply;
    slot_in.commit_apply = in_commit_apply;
    slot_in.commit_mask = in_commit_mask;
    slot_in.block.index = in_block_index;
    slot_in.block.sign_i = in_sign_i;
    slot_in.block.mag_i = in_mag_i;
    slot_in.block.sign_q = in_sign_q;
    slot_in.block.mag_q = in_mag_q;
    slot_in.block.blank = in_blank;
    slot_in.nco.carr_index = in_carr_index;
    slot_in.replica = in_replica;
    slot_in.tap_replica = in_tap_replica;
    slot_in.setup.shape.enable = in_shape_enable;
    slot_in.setup.shape.first = in_shape_first;
    slot_in.setup.shape.step = in_shape_step;
    slot_in.nco.epoch_valid = in_epoch_valid;
    slot_in.nco.epoch_sample = in_epoch_sample;
    slot_in.nco.epoch_phase = in_epoch_phase;
    slot_in.setup.sum_shift = in_sum_shift;
    slot_in.setup.interval_epochs = in_interval_epochs;
    slot_in.setup.one_bit = in_one_bit;
    slot_in.setup.align = csl_align_e'(in_align);
    codegen_in = csl_codegen_state_t'(slot_in.ctx.codegen);
    codegen_in.aligned = in_aligned;
    codegen_in.align_pending = in_align_pending;
    slot_in.ctx.codegen = CSL_CODEGEN_STATE_W'(codegen_in);
    slot_in.ctx.acc = in_acc;
    slot_in.ctx.tap_acc = in_tap_acc;
    slot_in.ctx.tap_saturated = in_tap_saturated;
    slot_in.ctx.tap_partial = in_tap_partial;
    slot_in.ctx.interval_count = in_interval_count;
    slot_in.ctx.first_interval = in_first_interval;
    slot_in.ctx.freq_committed = in_freq_committed;
    slot_in.ctx.saturated = in_saturated;
    slot_in.ctx.boundary_seen = in_boundary_seen;
    slot_in.ctx.start_phase = in_start_phase;
    slot_in.ctx.setup_version = in_setup_version;
    slot_in.ctx.carr_freq = in_carr_freq;
    slot_in.ctx.code_rate = in_code_rate;
    slot_in.ctx.carr_phase = in_carr_phase;
    slot_in.strobe.valid = in_strobe_valid;
    slot_in.strobe.sample = in_strobe_sample;
    slot_in.strobe.index = in_strobe_index;
    slot_in.nco.meas_carr_phase = in_meas_carr_phase;
    slot_in.nco.meas_carr_cycles = in_meas_carr_cycles;
    slot_in.nco.meas_code_frac = in_meas_code_frac;
    slot_in.nco.meas_code_chip = in_meas_code_chip;
    slot_in.nco.meas_epoch_count = in_meas_epoch_count;
  end

  // Units under test
  csl_slot_t  slot_out;
  logic       integ_queue_push;
  csl_dump_t  integ_queue_dump;
  csl_shape_t integ_queue_shape;
  logic       queue_host_valid;
  csl_dump_t  queue_host_dump;
  csl_meas_t  buffer_host_meas;
  csl_shape_t queue_host_shape;

  // The apply hold is left to the tracking test, which fills the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic            queue_apply_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            queue_drop_valid;
  csl_queue_drop_t queue_drop;

  assign q_drop_valid = queue_drop_valid;
  assign q_drop_channel = queue_drop.channel;

  // The loop and sync words read as zero here, as the marker words are
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     integ_cfg_read;
  logic [CSL_CHANNEL_W-1:0] integ_cfg_channel;
  /* verilator lint_on UNUSEDSIGNAL */

  csl_corr_integ u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .slot_in(slot_in),
      .slot_out(slot_out),
      .integ_cfg_read(integ_cfg_read),
      .integ_cfg_channel(integ_cfg_channel),
      .store_integ_cfg('0),
      .integ_queue_push(integ_queue_push),
      .integ_queue_dump(integ_queue_dump),
      .integ_queue_shape(integ_queue_shape)
  );

  // The bench has no lifecycle, so each marker takes its place as it is pushed
  logic queue_marker_push;
  assign queue_marker_push = integ_queue_push &&
      (integ_queue_dump.start_marker || integ_queue_dump.apply_marker);

  csl_dump_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .integ_queue_push(integ_queue_push),
      .integ_queue_dump(integ_queue_dump),
      .integ_queue_shape(integ_queue_shape),
      .queue_host_valid(queue_host_valid),
      .queue_host_dump(queue_host_dump),
      .host_queue_ready(q_ready),
      .queue_host_shape_valid(qs_valid),
      .queue_host_shape(queue_host_shape),
      .host_queue_shape_pop(qs_pop),
      .life_queue_start(1'b0),
      .life_queue_apply(queue_marker_push),
      .life_queue_abort_armed(1'b0),
      .queue_life_marker_full(),
      .queue_life_apply_hold(queue_apply_hold),
      .track_host_queue_drop_valid(queue_drop_valid),
      .track_host_queue_drop(queue_drop)
  );

  csl_meas_buffer u_meas (
      .clk(clk),
      .rst_n(rst_n),
      .slot_in(slot_in),
      .meas_status_read(),
      .meas_status_channel(),
      .status_meas('0),
      .status_meas_block('0),
      .buffer_host_valid(m_valid),
      .buffer_host_meas(buffer_host_meas),
      .buffer_host_strobe_sample(m_strobe_sample),
      .buffer_host_strobe_index(m_strobe_index),
      .host_buffer_ready(m_ready)
  );

  // Input delayed by the slice latency, for the pass-through check
  csl_slot_t slot_delay[CSL_CORR_LATENCY];

  always_ff @(posedge clk) begin
    slot_delay[0] <= slot_in;
    for (int s = 1; s < CSL_CORR_LATENCY; s++) begin
      slot_delay[s] <= slot_delay[s-1];
    end
  end

  always_comb begin
    csl_slot_t expected;
    csl_codegen_state_t expected_codegen;

    expected = slot_delay[CSL_CORR_LATENCY-1];

    // Fields the slice drives to zero
    expected.commit_mask = '0;
    expected.block = '0;
    expected.strobe = '0;
    expected.nco = '0;
    expected.nco.epoch_valid = slot_delay[CSL_CORR_LATENCY-1].nco.epoch_valid;
    expected.replica = '0;
    expected.tap_replica = '0;

    expected.interval_closed = slot_out.interval_closed;
    expected.ctx.acc = slot_out.ctx.acc;
    expected.ctx.tap_acc = slot_out.ctx.tap_acc;
    expected.ctx.tap_saturated = slot_out.ctx.tap_saturated;
    expected.ctx.tap_partial = slot_out.ctx.tap_partial;
    expected.ctx.interval_count = slot_out.ctx.interval_count;
    expected.ctx.first_interval = slot_out.ctx.first_interval;
    expected.ctx.freq_committed = slot_out.ctx.freq_committed;
    expected.ctx.saturated = slot_out.ctx.saturated;
    expected.ctx.boundary_seen = slot_out.ctx.boundary_seen;
    expected.ctx.start_phase = slot_out.ctx.start_phase;
    expected_codegen = csl_codegen_state_t'(expected.ctx.codegen);
    expected_codegen.aligned = codegen_out.aligned;
    expected_codegen.align_pending = codegen_out.align_pending;
    expected.ctx.codegen = CSL_CODEGEN_STATE_W'(expected_codegen);
    out_passthru_ok = expected == slot_out;
  end

  assign codegen_out = csl_codegen_state_t'(slot_out.ctx.codegen);
  assign out_aligned = codegen_out.aligned;
  assign out_align_pending = codegen_out.align_pending;

  // Flat outputs
  assign out_valid = slot_out.valid;
  assign out_interval_closed = slot_out.interval_closed;
  assign out_acc = slot_out.ctx.acc;
  assign out_tap_acc = slot_out.ctx.tap_acc;
  assign out_tap_saturated = slot_out.ctx.tap_saturated;
  assign out_tap_partial = slot_out.ctx.tap_partial;
  assign out_interval_count = slot_out.ctx.interval_count;
  assign out_first_interval = slot_out.ctx.first_interval;
  assign out_freq_committed = slot_out.ctx.freq_committed;
  assign out_saturated = slot_out.ctx.saturated;
  assign out_boundary_seen = slot_out.ctx.boundary_seen;
  assign out_start_phase = slot_out.ctx.start_phase;

  assign push = integ_queue_push;
  assign push_start_marker = integ_queue_dump.start_marker;
  assign push_apply_marker = integ_queue_dump.apply_marker;
  assign push_shape = integ_queue_dump.shape;
  assign push_channel = integ_queue_dump.channel;
  assign push_generation = integ_queue_dump.generation;
  assign push_setup_version = integ_queue_dump.setup_version;
  assign push_last = integ_queue_dump.last;
  assign push_first = integ_queue_dump.first;
  assign push_saturated = integ_queue_dump.saturated;
  assign push_freq_committed = integ_queue_dump.freq_committed;
  assign push_boundary = integ_queue_dump.boundary;
  assign push_sums = integ_queue_dump.sums;
  assign push_start_phase = integ_queue_dump.start_phase;
  assign push_carr_freq = integ_queue_dump.carr_freq;
  assign push_code_rate = integ_queue_dump.code_rate;

  assign shape_channel = integ_queue_shape.channel;
  assign shape_generation = integ_queue_shape.generation;
  assign shape_boundary_tag = integ_queue_shape.boundary_tag;
  assign shape_setup_version = integ_queue_shape.setup_version;
  assign shape_partial = integ_queue_shape.partial;
  assign shape_saturated = integ_queue_shape.saturated;
  assign shape_first = integ_queue_shape.first;
  assign shape_step = integ_queue_shape.step;
  assign shape_sums = integ_queue_shape.sums;

  assign q_valid = queue_host_valid;
  assign q_start_marker = queue_host_dump.start_marker;
  assign q_apply_marker = queue_host_dump.apply_marker;
  assign q_shape = queue_host_dump.shape;
  assign q_channel = queue_host_dump.channel;
  assign q_generation = queue_host_dump.generation;
  assign q_setup_version = queue_host_dump.setup_version;
  assign q_last = queue_host_dump.last;
  assign q_first = queue_host_dump.first;
  assign q_saturated = queue_host_dump.saturated;
  assign q_freq_committed = queue_host_dump.freq_committed;
  assign q_boundary = queue_host_dump.boundary;
  assign q_sums = queue_host_dump.sums;
  assign q_start_phase = queue_host_dump.start_phase;
  assign q_carr_freq = queue_host_dump.carr_freq;
  assign q_code_rate = queue_host_dump.code_rate;

  assign qs_channel = queue_host_shape.channel;
  assign qs_generation = queue_host_shape.generation;
  assign qs_boundary_tag = queue_host_shape.boundary_tag;
  assign qs_setup_version = queue_host_shape.setup_version;
  assign qs_partial = queue_host_shape.partial;
  assign qs_saturated = queue_host_shape.saturated;
  assign qs_first = queue_host_shape.first;
  assign qs_step = queue_host_shape.step;
  assign qs_sums = queue_host_shape.sums;

  assign m_channel = buffer_host_meas.channel;
  assign m_generation = buffer_host_meas.generation;
  assign m_state = buffer_host_meas.state;
  assign m_code_frac = buffer_host_meas.code_frac;
  assign m_code_chip = buffer_host_meas.code_chip;
  assign m_epoch_count = buffer_host_meas.epoch_count;
  assign m_code_rate = buffer_host_meas.code_rate;
  assign m_carr_phase = buffer_host_meas.carr_phase;
  assign m_carr_freq = buffer_host_meas.carr_freq;
  assign m_carr_cycles = buffer_host_meas.carr_cycles;
  assign m_loop_fields = {buffer_host_meas.cn0, buffer_host_meas.status, buffer_host_meas.residual};

endmodule
