// Assertions on the correlator slice and its queue pushes
module csl_corr_chk
  import csl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // The checks read a few fields of the slot and the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_slot_t                         slot_in,
    input csl_slot_t                         slot_out,
    input logic                              integ_queue_push,
    input csl_dump_t                         integ_queue_dump,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [CSL_BLOCK_SAMPLES-1:0] mask_old_s0,
    input logic      [CSL_BLOCK_SAMPLES-1:0] mask_new_s0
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

  // Inputs
  logic replica_illegal;

  always_comb begin
    replica_illegal = 1'b0;
    for (int c = 0; c < CSL_CORRELATORS; c++) begin
      for (int k = 0; k < CSL_BLOCK_SAMPLES; k++) begin
        replica_illegal = replica_illegal || (slot_in.replica[c][k] == 2'sb10);
      end
    end
  end

  replica_legal :
  assert property (@(posedge clk) disable iff (!rst_n) slot_in.valid |-> !replica_illegal);

  sum_shift_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_in.valid |-> slot_in.setup.sum_shift <= 2'd2);

endmodule

bind csl_corr_integ csl_corr_chk u_csl_corr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_in         (slot_in),
    .slot_out        (slot_out),
    .integ_queue_push(integ_queue_push),
    .integ_queue_dump(integ_queue_dump),
    .mask_old_s0     (mask_old_s0),
    .mask_new_s0     (mask_new_s0)
);
