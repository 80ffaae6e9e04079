// Assertions on the channel lifecycle flops and the commit apply
module csl_lifecycle_chk
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only a few fields of each input are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_ch_state_e                        state                   [CSL_CHANNELS],
    input logic          [CSL_GENERATION_W-1:0] generation              [CSL_CHANNELS],
    input logic                                 life_store_start,
    input logic          [   CSL_CHANNEL_W-1:0] life_store_start_channel,
    input logic                                 life_commit_write,
    input logic          [   CSL_CHANNEL_W-1:0] life_commit_channel,
    input logic          [    CSL_CHANNELS-1:0] commit_life_pending,
    input logic                                 sched_slot_valid,
    input logic          [   CSL_CHANNEL_W-1:0] sched_slot_channel,
    input logic                                 life_read_apply,
    input logic                                 life_read_live,
    input csl_ch_state_e                        read_state,
    input logic          [    CSL_CHANNELS-1:0] abort_pending,
    input logic          [    CSL_CHANNELS-1:0] boundary,
    input logic                                 life_read_abort,
    input logic                                 queue_life_apply_hold,
    input logic                                 queue_life_marker_full,
    input logic          [                 7:0] reserved,
    input logic                                 prep_life_arm,
    input logic          [   CSL_CHANNEL_W-1:0] prep_channel,
    input logic                                 integ_queue_push,
    input csl_dump_t                            integ_queue_dump,
    input logic                                 queue_host_valid,
    input csl_dump_t                            queue_host_dump,
    input logic                                 host_queue_ready,
    input logic                                 sched_next_valid,
    input logic          [   CSL_CHANNEL_W-1:0] sched_next_channel,
    input logic          [   CSL_CHANNEL_W-1:0] store_start_channel,
    input logic                                 host_track_cmd_valid,
    input csl_cmd_t                             host_track_cmd,
    input logic                                 store_start_pending,
    input logic                                 store_start_written,
    input logic                                 acq_track_cmd_valid,
    input csl_cmd_t                             acq_track_cmd,
    input logic                                 track_acq_cmd_done,
    input logic                                 cmd_accepted,
    input csl_op_e                              cmd_op
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Legal edges: the five forward steps and an abort from any live state
  function automatic logic legal_edge(csl_ch_state_e from, csl_ch_state_e to);
    case (from)
      CSL_CH_STOPPED:    return to == CSL_CH_ARMED;
      CSL_CH_ARMED:      return to == CSL_CH_WAIT_EPOCH || to == CSL_CH_STOPPED;
      CSL_CH_WAIT_EPOCH: return to == CSL_CH_RUNNING || to == CSL_CH_STOPPED;
      CSL_CH_RUNNING:    return to == CSL_CH_STOPPING || to == CSL_CH_STOPPED;
      CSL_CH_STOPPING:   return to == CSL_CH_STOPPED;
      default:           return 1'b0;
    endcase
  endfunction

  for (genvar channel = 0; channel < CSL_CHANNELS; channel++) begin : g_channel
    csl_ch_state_e                        state_q;
    logic          [CSL_GENERATION_W-1:0] generation_q;
    logic                                 started_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q      <= CSL_CH_STOPPED;
        generation_q <= '0;
        started_q    <= 1'b0;
      end else begin
        state_q      <= state[channel];
        generation_q <= generation[channel];
        started_q    <= life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel));
      end
    end

    state_edge_legal :
    assert property (@(posedge clk) disable iff (!rst_n) state[channel] != state_q |-> legal_edge(
        state_q, state[channel]
    ));

    generation_only_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        generation[channel] != generation_q |-> started_q);
  end

  // A commit apply empties the entry unless a commit merged in that cycle
  logic                     apply_q;
  logic [CSL_CHANNEL_W-1:0] apply_channel_q;
  logic                     merged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q         <= 1'b0;
      apply_channel_q <= '0;
      merged_q        <= 1'b0;
    end else begin
      apply_q         <= sched_slot_valid && life_read_apply;
      apply_channel_q <= sched_slot_channel;
      merged_q        <= life_commit_write && (life_commit_channel == sched_slot_channel);
    end
  end

  commit_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_q && !merged_q |-> !commit_life_pending[apply_channel_q]);

  apply_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && life_read_apply |-> commit_life_pending[sched_slot_channel]);

  // The slot of each cycle is the one announced in the cycle before
  logic                     next_valid_q;
  logic [CSL_CHANNEL_W-1:0] next_channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      next_channel_q <= '0;
    end else begin
      next_valid_q   <= sched_next_valid;
      next_channel_q <= sched_next_channel;
    end
  end

  slot_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid == next_valid_q && (!sched_slot_valid || sched_slot_channel == next_channel_q));

  // The bank read, apply and abort decided a cycle early match the state of
  // the read cycle
  logic read_starting;
  logic read_abort;
  logic read_boundary;
  assign read_starting = store_start_pending && (store_start_channel == sched_slot_channel);
  assign read_abort = abort_pending[sched_slot_channel];
  assign read_boundary = boundary[sched_slot_channel];

  early_live_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid |-> life_read_live ==
      ((read_state != CSL_CH_STOPPED) && !read_abort && !read_starting));

  early_abort_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid |-> life_read_abort == read_abort);

  early_apply_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid |-> life_read_apply == (life_read_live && read_boundary &&
      commit_life_pending[sched_slot_channel] && (read_state != CSL_CH_ARMED) &&
      !queue_life_apply_hold));

  // Marker reservations: every accepted start and apply holds one until the
  // dump side takes its marker, and an armed channel stopped by its abort
  // gives its own back. The count is the markers queued, those decided at a
  // slot read and not yet pushed, and the armed channels.
  int markers_queued;
  int markers_in_flight;
  int channels_armed;

  always_comb begin
    channels_armed = 0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      channels_armed += int'(state[channel] == CSL_CH_ARMED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markers_queued    <= 0;
      markers_in_flight <= 0;
    end else begin
      markers_queued <= markers_queued +
          int'(integ_queue_push && (integ_queue_dump.start_marker || integ_queue_dump.apply_marker)) -
          int'(queue_host_valid && host_queue_ready &&
               (queue_host_dump.start_marker || queue_host_dump.apply_marker));
      markers_in_flight <= markers_in_flight + int'(sched_slot_valid && life_read_apply) +
          int'(prep_life_arm && state[prep_channel] == CSL_CH_ARMED) -
          int'(integ_queue_push && (integ_queue_dump.start_marker || integ_queue_dump.apply_marker));
    end
  end

  reservations_match_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved) == markers_queued + markers_in_flight + channels_armed);

  no_start_at_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      life_store_start |-> !queue_life_marker_full);

  // The host's image checks take three stages, so the staged image and mask
  // must hold for three cycles before the valid
  int host_image_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_image_age <= 0;
    end else if (!$stable(host_track_cmd.image) || !$stable(host_track_cmd.mask)) begin
      host_image_age <= 0;
    end else if (host_image_age < 3) begin
      host_image_age <= host_image_age + 1;
    end
  end

  host_image_held_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_track_cmd_valid |-> $stable(host_track_cmd.image) && $stable(host_track_cmd.mask) &&
      host_image_age >= 2);

  // The command checks work out a host command's channel bits in the cycle
  // after its decision, so a second host command must not follow in it
  host_commands_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_track_cmd_valid |=> !host_track_cmd_valid);

  // The host waits for a start's answer before its next command
  no_command_while_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_track_cmd_valid |-> !store_start_pending);

  // Acquisition commands: held until done, decided alone, a start written at once
  acq_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_cmd_valid && !track_acq_cmd_done |=> acq_track_cmd_valid && $stable(
      acq_track_cmd
  ));

  acq_decided_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_cmd_done |-> acq_track_cmd_valid && !host_track_cmd_valid && !store_start_pending);

  acq_start_written_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_cmd_done && life_store_start |-> store_start_written);

  // The acquisition's image checks take two stages, so it is decided from
  // its third cycle
  acq_decided_from_third_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_cmd_done |-> $past(acq_track_cmd_valid, 1) && $past(acq_track_cmd_valid, 2) &&
      !$past(track_acq_cmd_done, 1) && !$past(track_acq_cmd_done, 2) &&
      (acq_track_cmd == $past(acq_track_cmd, 1)) && (acq_track_cmd == $past(acq_track_cmd, 2)));

  // The commit write is decided apart from the start's late compare
  commit_write_matches_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      life_commit_write == (cmd_accepted && (cmd_op == CSL_OP_COMMIT)));

  // Test plan cover points
  cov_freq_commit_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n) host_track_cmd_valid &&
      host_track_cmd.op == CSL_OP_COMMIT && host_track_cmd.mask[CSL_FIELD_CARR_FREQ] &&
      sched_slot_valid && life_read_apply && sched_slot_channel == host_track_cmd.channel);

endmodule

bind csl_track csl_lifecycle_chk u_lifecycle_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .state                   (u_lifecycle.state),
    .generation              (u_lifecycle.generation),
    .life_store_start        (life_store_start),
    .life_store_start_channel(life_store_start_channel),
    .life_commit_write       (life_commit_write),
    .life_commit_channel     (life_commit_channel),
    .commit_life_pending     (commit_life_pending),
    .sched_slot_valid        (sched_slot_valid),
    .sched_slot_channel      (sched_slot_channel),
    .life_read_apply         (life_read_apply),
    .life_read_live          (life_read_live),
    .read_state              (u_lifecycle.read_state),
    .abort_pending           (u_lifecycle.abort_pending),
    .boundary                (u_lifecycle.boundary),
    .life_read_abort         (life_read_abort),
    .queue_life_apply_hold   (queue_life_apply_hold),
    .queue_life_marker_full  (queue_life_marker_full),
    .reserved                (8'(u_dump_queue.reserved)),
    .prep_life_arm           (prep_life_arm),
    .prep_channel            (prep_channel),
    .integ_queue_push        (integ_queue_push),
    .integ_queue_dump        (integ_queue_dump),
    .queue_host_valid        (track_host_dump_valid),
    .queue_host_dump         (track_host_dump),
    .host_queue_ready        (host_track_dump_ready),
    .sched_next_valid        (sched_next_valid),
    .sched_next_channel      (sched_next_channel),
    .store_start_channel     (store_start_channel),
    .host_track_cmd_valid    (host_track_cmd_valid),
    .host_track_cmd          (host_track_cmd),
    .store_start_pending     (store_start_pending),
    .store_start_written     (store_start_written),
    .acq_track_cmd_valid     (acq_track_cmd_valid),
    .acq_track_cmd           (acq_track_cmd),
    .track_acq_cmd_done      (track_acq_cmd_done),
    .cmd_accepted            (u_lifecycle.cmd_accepted),
    .cmd_op                  (u_lifecycle.cmd_op)
);
