// Correlator slice and slot-side integration manager.
// Every slot of a waiting, running or stopping channel has its block wiped off,
// correlated against the six replicas and, with the taps enabled, the eight
// shape tap replicas, and split at the epoch sample into the segment that
// closes the open interval and the one that opens the next. The interval
// decision is taken from the slot on entry, the segments are rounded and added
// to the context accumulators, and a closing slot pushes its dump with its tap
// sums (or a start or apply slot its marker) into the queue as the slot leaves.
module csl_corr_integ
  import csl_pkg::*;
  import csl_corr_pkg::*;
  import csl_codegen_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The strobe, code position and NCO measurement fields stop here
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t slot_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output csl_slot_t slot_out,

    // Loop and dump-side words, read a cycle ahead of the queue entry
    output logic integ_cfg_read,
    output logic [CSL_CHANNEL_W-1:0] integ_cfg_channel,
    input csl_cfg_words_t store_integ_cfg,

    output logic integ_queue_push,
    output csl_dump_t integ_queue_dump,
    output csl_shape_t integ_queue_shape
);

  localparam int unsigned STAGES = CSL_CORR_LATENCY;
  localparam int unsigned SEGMENTS = 2;

  typedef struct packed {
    logic                      tracking;
    logic                      epoch;
    logic                      close;
    logic                      arm;
    logic                      last;
    logic                      marker;
    logic [CSL_INTERVAL_W-1:0] count_next;
  } plan_t;

  // Interval decision on entry
  plan_t plan_s0;
  logic [CSL_BLOCK_SAMPLES-1:0] mask_old_s0;
  logic [CSL_BLOCK_SAMPLES-1:0] mask_new_s0;

  always_comb begin
    logic waiting;
    logic boundary;
    logic one_epoch;
    logic [CSL_BLOCK_SAMPLES-1:0] before_epoch;
    // Only the alignment flag is read
    /* verilator lint_off UNUSEDSIGNAL */
    csl_codegen_state_t codegen;
    /* verilator lint_on UNUSEDSIGNAL */

    codegen = csl_codegen_state_t'(slot_in.ctx.codegen);
    one_epoch = (slot_in.setup.align != CSL_ALIGN_CODE) && !codegen.aligned;
    waiting = slot_in.valid && (slot_in.state == CSL_CH_WAIT_EPOCH);
    plan_s0.tracking = slot_in.valid && ((slot_in.state == CSL_CH_RUNNING) ||
                                         (slot_in.state == CSL_CH_STOPPING));
    plan_s0.epoch = (waiting || plan_s0.tracking) && slot_in.nco.epoch_valid;
    plan_s0.count_next = slot_in.ctx.interval_count + 1'b1;
    plan_s0.close = plan_s0.tracking && slot_in.nco.epoch_valid &&
        (one_epoch || (plan_s0.count_next >= slot_in.setup.interval_epochs));
    plan_s0.arm = waiting && slot_in.nco.epoch_valid;
    plan_s0.last = plan_s0.close && (slot_in.state == CSL_CH_STOPPING);
    plan_s0.marker = slot_in.valid && (slot_in.start_apply || slot_in.commit_apply);
    boundary = plan_s0.close || plan_s0.arm;

    for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
      before_epoch[k] = !boundary || (k < int'(slot_in.nco.epoch_sample));
    end

    // A stopping channel drops the segment after its last boundary
    mask_old_s0 = plan_s0.tracking ? (before_epoch & ~slot_in.block.blank) : '0;
    mask_new_s0 = (boundary && !plan_s0.last) ? (~before_epoch & ~slot_in.block.blank) : '0;
  end

  // Slot identity, state and apply flags
  typedef struct packed {
    logic                        active;
    logic [CSL_CHANNEL_W-1:0]    channel;
    csl_ch_state_e               state;
    logic [CSL_GENERATION_W-1:0] generation;
    logic                        start_apply;
    logic                        commit_apply;
  } slot_id_t;

  // Slot fields that a later stage, the writeback or the queue entry reads
  typedef struct packed {
    slot_id_t                      id;
    logic [CSL_FIELDS-1:0]         commit_mask;
    logic [CSL_BLOCK_INDEX_W-1:0]  block_index;
    logic                          epoch_valid;
    logic [CSL_SAMPLE_INDEX_W-1:0] epoch_sample;
    logic [CSL_PHASE_W-1:0]        epoch_phase;
    csl_slot_setup_t               setup;
    csl_ctx_t                      ctx;
  } carry_t;

  // Slot fields that leave the slice
  typedef struct packed {
    slot_id_t        id;
    logic            epoch_valid;
    logic            interval_closed;
    csl_slot_setup_t setup;
    csl_ctx_t        ctx;
  } writeback_t;

  carry_t carry_s0;

  always_comb begin
    carry_s0.id = '{
        active: slot_in.active,
        channel: slot_in.channel,
        state: slot_in.state,
        generation: slot_in.generation,
        start_apply: slot_in.start_apply,
        commit_apply: slot_in.commit_apply
    };

    carry_s0.commit_mask = slot_in.commit_mask;
    carry_s0.block_index = slot_in.block.index;
    carry_s0.epoch_valid = slot_in.nco.epoch_valid;
    carry_s0.epoch_sample = slot_in.nco.epoch_sample;
    carry_s0.epoch_phase = slot_in.nco.epoch_phase;
    carry_s0.setup = slot_in.setup;
    carry_s0.ctx = slot_in.ctx;
  end

  // Slot pipeline
  logic         [STAGES-1:0] valid_stage;
  carry_t                    carry_stage [STAGES-1];
  plan_t                     plan_stage  [STAGES-1];
  csl_replica_t              replica_s1;
  csl_replica_t              replica_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_stage <= '0;
    end else begin
      valid_stage <= {valid_stage[STAGES-2:0], slot_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (slot_in.valid) begin
      carry_stage[0] <= carry_s0;
      plan_stage[0]  <= plan_s0;
      replica_s1     <= slot_in.replica;
    end
    if (valid_stage[0]) begin
      replica_s2 <= replica_s1;
    end
  end

  for (genvar s = 1; s < STAGES - 1; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (valid_stage[s-1]) begin
        carry_stage[s] <= carry_stage[s-1];
        plan_stage[s]  <= plan_stage[s-1];
      end
    end
  end

  // Segment masks
  logic [CSL_BLOCK_SAMPLES-1:0] mask_old_s1;
  logic [CSL_BLOCK_SAMPLES-1:0] mask_new_s1;
  logic [CSL_BLOCK_SAMPLES-1:0] mask_old_s2;
  logic [CSL_BLOCK_SAMPLES-1:0] mask_new_s2;

  always_ff @(posedge clk) begin
    if (slot_in.valid) begin
      mask_old_s1 <= mask_old_s0;
      mask_new_s1 <= mask_new_s0;
    end
    if (valid_stage[0]) begin
      mask_old_s2 <= mask_old_s1;
      mask_new_s2 <= mask_new_s1;
    end
  end

  // Wipe-off
  csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_i_s2;
  csl_corr_wipe_t [CSL_BLOCK_SAMPLES-1:0] wipe_sum_q_s2;

  csl_corr_wipe u_wipe (
      .clk(clk),
      .slot_valid_s0(slot_in.valid),
      .slot_valid_s1(valid_stage[0]),
      .slot_sign_i_s0(slot_in.block.sign_i),
      .slot_mag_i_s0(slot_in.block.mag_i),
      .slot_sign_q_s0(slot_in.block.sign_q),
      .slot_mag_q_s0(slot_in.block.mag_q),
      .slot_carr_index_s0(slot_in.nco.carr_index),
      .slot_one_bit_s0(slot_in.setup.one_bit),
      .wipe_sum_i_s2(wipe_sum_i_s2),
      .wipe_sum_q_s2(wipe_sum_q_s2)
  );

  // Correlation sums, old then new segment
  csl_corr_segment_t [SEGMENTS-1:0][CSL_CORRELATORS-1:0] sum_i_s6;
  csl_corr_segment_t [SEGMENTS-1:0][CSL_CORRELATORS-1:0] sum_q_s6;

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_segment
    for (genvar c = 0; c < CSL_CORRELATORS; c++) begin : g_correlator
      csl_corr_sum u_sum_i (
          .clk(clk),
          .slot_valid_s2(valid_stage[1]),
          .slot_valid_s3(valid_stage[2]),
          .slot_valid_s4(valid_stage[3]),
          .slot_valid_s5(valid_stage[4]),
          .wipe_sum_s2(wipe_sum_i_s2),
          .slot_replica_s2(replica_s2[c]),
          .slot_mask_s2((g == 0) ? mask_old_s2 : mask_new_s2),
          .sum_segment_s6(sum_i_s6[g][c])
      );

      csl_corr_sum u_sum_q (
          .clk(clk),
          .slot_valid_s2(valid_stage[1]),
          .slot_valid_s3(valid_stage[2]),
          .slot_valid_s4(valid_stage[3]),
          .slot_valid_s5(valid_stage[4]),
          .wipe_sum_s2(wipe_sum_q_s2),
          .slot_replica_s2(replica_s2[c]),
          .slot_mask_s2((g == 0) ? mask_old_s2 : mask_new_s2),
          .sum_segment_s6(sum_q_s6[g][c])
      );
    end
  end

  // Shape taps
  csl_sum_t [CSL_SHAPE_TAPS-1:0] tap_sum_s8;
  csl_sum_t [CSL_SHAPE_TAPS-1:0] tap_open_s8;
  logic [CSL_SHAPE_TAPS-1:0] tap_clipped_s8;

  csl_corr_taps u_taps (
      .clk(clk),
      .slot_valid_s0(slot_in.valid),
      .slot_valid_s1(valid_stage[0]),
      .slot_valid_s2(valid_stage[1]),
      .slot_valid_s3(valid_stage[2]),
      .slot_valid_s4(valid_stage[3]),
      .slot_valid_s5(valid_stage[4]),
      .slot_valid_s6(valid_stage[5]),
      .slot_valid_s7(valid_stage[6]),
      .slot_enable_s0(slot_in.setup.shape.enable),
      .slot_tap_replica_s0(slot_in.tap_replica),
      .wipe_sum_i_s2(wipe_sum_i_s2),
      .wipe_sum_q_s2(wipe_sum_q_s2),
      .slot_mask_old_s2(mask_old_s2),
      .slot_mask_new_s2(mask_new_s2),
      .slot_sum_shift_s6(carry_stage[5].setup.sum_shift),
      .slot_tap_acc_s7(carry_stage[6].ctx.tap_acc),
      .taps_sum_s8(tap_sum_s8),
      .taps_open_s8(tap_open_s8),
      .taps_clipped_s8(tap_clipped_s8)
  );

  // Rounding
  csl_corr_segment_t [SEGMENTS-1:0][CSL_CORRELATORS-1:0] round_i_s7;
  csl_corr_segment_t [SEGMENTS-1:0][CSL_CORRELATORS-1:0] round_q_s7;

  always_ff @(posedge clk) begin
    if (valid_stage[5]) begin
      for (int g = 0; g < SEGMENTS; g++) begin
        for (int c = 0; c < CSL_CORRELATORS; c++) begin
          round_i_s7[g][c] <= csl_corr_round(sum_i_s6[g][c], carry_stage[5].setup.sum_shift);
          round_q_s7[g][c] <= csl_corr_round(sum_q_s6[g][c], carry_stage[5].setup.sum_shift);
        end
      end
    end
  end

  // Accumulation of the old segment
  csl_corr_acc_add_t [CSL_CORRELATORS-1:0] add_i_s8;
  csl_corr_acc_add_t [CSL_CORRELATORS-1:0] add_q_s8;
  csl_corr_segment_t [CSL_CORRELATORS-1:0] open_i_s8;
  csl_corr_segment_t [CSL_CORRELATORS-1:0] open_q_s8;

  always_ff @(posedge clk) begin
    if (valid_stage[6]) begin
      for (int c = 0; c < CSL_CORRELATORS; c++) begin
        add_i_s8[c]  <= csl_corr_acc_add(carry_stage[6].ctx.acc[c].i, round_i_s7[0][c]);
        add_q_s8[c]  <= csl_corr_acc_add(carry_stage[6].ctx.acc[c].q, round_q_s7[0][c]);
        open_i_s8[c] <= round_i_s7[1][c];
        open_q_s8[c] <= round_q_s7[1][c];
      end
    end
  end

  // Context update and queue entry
  carry_t carry_s8;
  writeback_t writeback_s8;
  plan_t plan_s8;
  writeback_t writeback_s9;
  csl_dump_t dump_s9;
  logic push_s9;
  csl_dump_t dump_s8;
  csl_shape_t shape_s8;
  csl_shape_t shape_s9;
  logic shape_load_s8;
  csl_sum_t [CSL_CORRELATORS-1:0] acc_sum_s8;
  csl_sum_t [CSL_CORRELATORS-1:0] acc_open_s8;
  logic clipped_s8;
  csl_marker_t marker_s8;
  // Views of the generator state and the sync setup, of which one flag each is read
  /* verilator lint_off UNUSEDSIGNAL */
  csl_codegen_state_t codegen_held_s8;
  csl_sync_cfg_t sync_cfg_held_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carry_s8 = carry_stage[STAGES-2];
  assign plan_s8 = plan_stage[STAGES-2];
  assign codegen_held_s8 = csl_codegen_state_t'(carry_s8.ctx.codegen);
  assign sync_cfg_held_s8 = csl_sync_cfg_t'(store_integ_cfg.sync_cfg);

  assign integ_cfg_read = valid_stage[STAGES-3];
  assign integ_cfg_channel = carry_stage[STAGES-3].id.channel;

  // An alignment waiting for this boundary takes effect in the interval it opens
  function automatic logic [CSL_CODEGEN_STATE_W-1:0] align_landed(
      input logic [CSL_CODEGEN_STATE_W-1:0] codegen);
    csl_codegen_state_t state;
    state = csl_codegen_state_t'(codegen);
    if (state.align_pending) begin
      state.aligned       = 1'b1;
      state.align_pending = 1'b0;
    end
    return CSL_CODEGEN_STATE_W'(state);
  endfunction

  always_comb begin
    clipped_s8 = 1'b0;
    for (int c = 0; c < CSL_CORRELATORS; c++) begin
      acc_sum_s8[c].i = add_i_s8[c].value;
      acc_sum_s8[c].q = add_q_s8[c].value;
      acc_open_s8[c].i = CSL_ACC_W'(open_i_s8[c]);
      acc_open_s8[c].q = CSL_ACC_W'(open_q_s8[c]);
      clipped_s8 = clipped_s8 || add_i_s8[c].clipped || add_q_s8[c].clipped;
    end
  end

  always_comb begin
    csl_ctx_t ctx;

    writeback_s8.id = carry_s8.id;
    writeback_s8.epoch_valid = carry_s8.epoch_valid;
    writeback_s8.interval_closed = plan_s8.close;
    writeback_s8.setup = carry_s8.setup;
    ctx = carry_s8.ctx;

    if (plan_s8.close || plan_s8.arm) begin
      ctx.acc = acc_open_s8;
      ctx.interval_count = '0;
      ctx.start_phase = carry_s8.epoch_phase;
      ctx.boundary_seen = 1'b1;
    end else if (plan_s8.tracking) begin
      ctx.acc = acc_sum_s8;
      ctx.saturated = ctx.saturated || clipped_s8;
      ctx.boundary_seen = 1'b0;
      if (plan_s8.epoch) begin
        ctx.interval_count = plan_s8.count_next;
      end
    end else if (carry_s8.id.state == CSL_CH_WAIT_EPOCH) begin
      ctx.boundary_seen = 1'b0;
    end

    if (plan_s8.close) begin
      ctx.first_interval = 1'b0;
      ctx.freq_committed = 1'b0;
      ctx.saturated = 1'b0;
      ctx.codegen = align_landed(ctx.codegen);
    end

    // Shape taps, cleared by every block that runs with them off
    if (!carry_s8.setup.shape.enable) begin
      ctx.tap_acc = '0;
      ctx.tap_saturated = '0;
      ctx.tap_partial = 1'b0;
    end else if (plan_s8.close || plan_s8.arm) begin
      ctx.tap_acc = tap_open_s8;
      ctx.tap_saturated = '0;
      ctx.tap_partial = 1'b0;
    end else begin
      if (plan_s8.tracking) begin
        ctx.tap_acc = tap_sum_s8;
        ctx.tap_saturated = ctx.tap_saturated | tap_clipped_s8;
      end
      // The open interval ran its first samples under the old tap setup
      if (carry_s8.id.commit_apply && carry_s8.commit_mask[CSL_FIELD_SHAPE]) begin
        ctx.tap_partial = 1'b1;
      end
    end
    writeback_s8.ctx = ctx;
  end

  // A start names every field
  always_comb begin
    marker_s8 = '0;
    marker_s8.mask = carry_s8.id.start_apply ? '1 : carry_s8.commit_mask;
    marker_s8.sync_cfg = store_integ_cfg.sync_cfg;
    marker_s8.loop_cfg = store_integ_cfg.loop_cfg;
  end

  always_comb begin
    dump_s8 = '0;
    dump_s8.channel = carry_s8.id.channel;
    dump_s8.generation = carry_s8.id.generation;
    dump_s8.setup_version = carry_s8.ctx.setup_version;
    dump_s8.carr_freq = carry_s8.ctx.carr_freq;
    dump_s8.code_rate = carry_s8.ctx.code_rate;
    dump_s8.interval_epochs = carry_s8.setup.interval_epochs;
    dump_s8.one_bit = carry_s8.setup.one_bit;
    dump_s8.align = carry_s8.setup.align;
    dump_s8.aligned = codegen_held_s8.aligned;
    // The generator runs ahead of the prompt, so it has entered the epoch
    // that opens at the boundary and holds that epoch's secondary index
    if (sync_cfg_held_s8.use_data) begin
      dump_s8.sec_code  = carry_s8.setup.sec_data;
      dump_s8.sec_len   = carry_s8.setup.sec_data_len;
      dump_s8.sec_index = codegen_held_s8.gen.sec_data;
    end else begin
      dump_s8.sec_code  = carry_s8.setup.sec_pilot;
      dump_s8.sec_len   = carry_s8.setup.sec_pilot_len;
      dump_s8.sec_index = codegen_held_s8.gen.sec_pilot;
    end

    // The NCO stage has already moved the phase on to the next block
    if (plan_s8.marker) begin
      dump_s8.start_marker = carry_s8.id.start_apply;
      dump_s8.apply_marker = !carry_s8.id.start_apply;
      dump_s8.boundary = {carry_s8.block_index, CSL_SAMPLE_INDEX_W'(0)};
      dump_s8.start_phase = carry_s8.ctx.carr_phase -
          (carry_s8.ctx.carr_freq << CSL_SAMPLE_INDEX_W);
      dump_s8.sums = marker_s8;
    end else begin
      dump_s8.last = plan_s8.last;
      dump_s8.first = carry_s8.ctx.first_interval;
      dump_s8.saturated = carry_s8.ctx.saturated || clipped_s8;
      dump_s8.freq_committed = carry_s8.ctx.freq_committed;
      dump_s8.boundary = {carry_s8.block_index, carry_s8.epoch_sample};
      dump_s8.sums = acc_sum_s8;
      dump_s8.start_phase = carry_s8.ctx.start_phase;
      dump_s8.shape = carry_s8.setup.shape.enable;
    end
  end

  always_comb begin
    shape_s8.channel = carry_s8.id.channel;
    shape_s8.generation = carry_s8.id.generation;
    shape_s8.boundary_tag = CSL_SHAPE_TAG_W'({carry_s8.block_index, carry_s8.epoch_sample});
    shape_s8.setup_version = carry_s8.ctx.setup_version;
    shape_s8.partial = carry_s8.ctx.tap_partial;
    shape_s8.saturated = carry_s8.ctx.tap_saturated | tap_clipped_s8;
    shape_s8.first = carry_s8.setup.shape.first;
    shape_s8.step = carry_s8.setup.shape.step;
    shape_s8.sums = tap_sum_s8;
  end

  // Loaded only for a dump that carries the taps
  assign shape_load_s8 = valid_stage[STAGES-2] && plan_s8.close && carry_s8.setup.shape.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s9 <= 1'b0;
    end else begin
      push_s9 <= valid_stage[STAGES-2] && (plan_s8.close || plan_s8.marker);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_stage[STAGES-2]) begin
      writeback_s9 <= writeback_s8;
      dump_s9 <= dump_s8;
    end
    if (shape_load_s8) begin
      shape_s9 <= shape_s8;
    end
  end

  // Slot valid comes from the reset chain, the payload flops are not reset.
  // Nothing past the slice reads the block, strobe, replicas, commit mask or
  // the NCO fields other than epoch_valid, so they are driven to zero.
  always_comb begin
    slot_out                 = '0;
    slot_out.valid           = valid_stage[STAGES-1];
    slot_out.active          = writeback_s9.id.active;
    slot_out.channel         = writeback_s9.id.channel;
    slot_out.state           = writeback_s9.id.state;
    slot_out.generation      = writeback_s9.id.generation;
    slot_out.start_apply     = writeback_s9.id.start_apply;
    slot_out.commit_apply    = writeback_s9.id.commit_apply;
    slot_out.nco.epoch_valid = writeback_s9.epoch_valid;
    slot_out.interval_closed = writeback_s9.interval_closed;
    slot_out.setup           = writeback_s9.setup;
    slot_out.ctx             = writeback_s9.ctx;
  end

  assign integ_queue_push  = push_s9;
  assign integ_queue_dump  = dump_s9;
  assign integ_queue_shape = shape_s9;

endmodule
