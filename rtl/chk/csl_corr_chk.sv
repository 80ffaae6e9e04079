// Assertions on the correlator slice and its queue pushes
module csl_corr_chk
  import csl_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // The checks read a few fields of the slot and the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t                          slot_in,
    input csl_slot_t                          slot_out,
    input logic                               integ_queue_push,
    input csl_dump_t                          integ_queue_dump,
    input csl_shape_t                         integ_queue_shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [CSL_BLOCK_SAMPLES-1:0] mask_old_s0,
    input logic       [CSL_BLOCK_SAMPLES-1:0] mask_new_s0
);

  localparam int unsigned KEY_W = CSL_BLOCK_INDEX_W + CSL_CHANNEL_W;

  // Push order key, block then channel
  logic [KEY_W-1:0] push_key;
  logic [KEY_W-1:0] last_push_key;
  logic             pushed_before;

  assign push_key = {
    integ_queue_dump.boundary[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W], integ_queue_dump.channel
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_before <= 1'b0;
      last_push_key <= '0;
    end else if (integ_queue_push) begin
      pushed_before <= 1'b1;
      last_push_key <= push_key;
    end
  end

  // Latency
  slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##CSL_CORR_LATENCY slot_out.valid == $past(
      slot_in.valid, CSL_CORR_LATENCY
  ));

  slot_channel_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##CSL_CORR_LATENCY slot_out.valid |-> slot_out.channel == $past(
      slot_in.channel, CSL_CORR_LATENCY
  ));

  // Exactly one entry per dump, start or applied commit
  one_push_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push == (slot_out.valid &&
      (slot_out.interval_closed || slot_out.start_apply || slot_out.commit_apply)));

  push_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push |->
      integ_queue_dump.channel == slot_out.channel &&
      integ_queue_dump.generation == slot_out.generation &&
      integ_queue_dump.start_marker == slot_out.start_apply &&
      integ_queue_dump.apply_marker == (slot_out.commit_apply && !slot_out.start_apply));

  push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_queue_push && pushed_before |-> push_key > last_push_key);

  // Dumps only where an interval can close
  close_needs_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid && slot_out.interval_closed
      |-> slot_out.nco.epoch_valid &&
      (slot_out.state == CSL_CH_RUNNING || slot_out.state == CSL_CH_STOPPING));

  last_only_when_stopping :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push && integ_queue_dump.last
      |-> slot_out.state == CSL_CH_STOPPING);

  // An apply follows a boundary block, and every code period is longer than
  // two blocks, so a marker slot never closes an interval
  marker_not_with_dump :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid &&
      (slot_out.start_apply || slot_out.commit_apply) |-> !slot_out.interval_closed);

  start_not_with_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out.valid && slot_out.start_apply |-> !slot_out.commit_apply);

  // Each sample of a channel enters exactly one integration: the interval
  // that closes at the epoch or the one that opens there
  segments_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid |-> (mask_old_s0 & mask_new_s0) == '0);

  running_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid && slot_in.state == CSL_CH_RUNNING
      |-> (mask_old_s0 | mask_new_s0) == ~slot_in.block.blank);

  idle_block_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid && (slot_in.state == CSL_CH_STOPPED || slot_in.state == CSL_CH_ARMED)
      |-> mask_old_s0 == '0 && mask_new_s0 == '0);

  waiting_block_opens_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid && slot_in.state == CSL_CH_WAIT_EPOCH |-> mask_old_s0 == '0);

  // Shape taps
  markers_without_shape :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push &&
      (integ_queue_dump.start_marker || integ_queue_dump.apply_marker) |-> !integ_queue_dump.shape);

  shape_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push &&
      !integ_queue_dump.start_marker && !integ_queue_dump.apply_marker
      |-> integ_queue_dump.shape == slot_out.setup.shape.enable);

  shape_matches_dump :
  assert property (@(posedge clk) disable iff (!rst_n) integ_queue_push && integ_queue_dump.shape
      |-> integ_queue_shape.channel == integ_queue_dump.channel &&
      integ_queue_shape.generation == integ_queue_dump.generation &&
      integ_queue_shape.boundary_tag == integ_queue_dump.boundary[CSL_SHAPE_TAG_W-1:0] &&
      integ_queue_shape.setup_version == integ_queue_dump.setup_version &&
      integ_queue_shape.first == slot_out.setup.shape.first &&
      integ_queue_shape.step == slot_out.setup.shape.step);

  taps_off_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out.valid && !slot_out.setup.shape.enable
      |-> slot_out.ctx.tap_acc == '0 && slot_out.ctx.tap_saturated == '0 &&
      !slot_out.ctx.tap_partial);

  interval_opens_whole :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid && slot_out.interval_closed
      |-> slot_out.ctx.tap_saturated == '0 && !slot_out.ctx.tap_partial);

  // Inputs
  logic replica_illegal;

  always_comb begin
    replica_illegal = 1'b0;
    for (int c = 0; c < CSL_CORRELATORS; c++) begin
      for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
        replica_illegal = replica_illegal || (slot_in.replica[c][k] == 2'sb10);
      end
    end
    for (int t = 0; t < CSL_SHAPE_TAPS; t++) begin
      for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
        replica_illegal = replica_illegal || (slot_in.tap_replica[t][k] == 2'sb10);
      end
    end
  end

  // The command checks keep every tap within 1.5 chips of the prompt
  int shape_first_offset;
  int shape_last_offset;

  assign shape_first_offset = int'(slot_in.setup.shape.first);
  assign shape_last_offset = shape_first_offset +
      (int'(CSL_SHAPE_TAPS) - 1) * int'(slot_in.setup.shape.step);

  shape_setup_legal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_in.valid && slot_in.setup.shape.enable
      |-> slot_in.setup.shape.step != '0 &&
      int'(slot_in.setup.shape.step) <= int'(CSL_SHAPE_STEP_MAX) &&
      shape_first_offset >= -int'(CSL_SHAPE_SPAN) &&
      shape_last_offset <= int'(CSL_SHAPE_SPAN));

endmodule

bind csl_corr_integ csl_corr_chk u_csl_corr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_in          (slot_in),
    .slot_out         (slot_out),
    .integ_queue_push (integ_queue_push),
    .integ_queue_dump (integ_queue_dump),
    .integ_queue_shape(integ_queue_shape),
    .mask_old_s0      (mask_old_s0),
    .mask_new_s0      (mask_new_s0)
);
