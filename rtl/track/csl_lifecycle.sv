// Channel lifecycle flops and the command decision.
// Every command is decided in its arrival cycle against the flops of that
// cycle. Slot reads, the stage-1 arm and the writeback move the state later
// in the same cycle order, so none of them undoes a command decided after the
// slot was read. Host and acquisition commands share one decision, the host
// first. An acquisition command is decided from its third cycle and not in
// the two cycles after a check write to its channel, and a start also waits
// for a free marker place and for a cycle in which its image can go straight
// into the banks. The field and rate checks come from csl_cmd_check,
// and the slot read's apply and abort are decided a cycle ahead from the next
// slot's channel.
module csl_lifecycle
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host command
    input  logic        host_track_cmd_valid,
    input  csl_cmd_t    host_track_cmd,
    output logic        track_host_cmd_done,
    output csl_result_e track_host_cmd_result,

    // Acquisition handover, held until done
    input  logic        acq_track_cmd_valid,
    input  csl_cmd_t    acq_track_cmd,
    output logic        track_acq_cmd_done,
    output csl_result_e track_acq_cmd_result,

    // Last sweep started as of the next cycle, for late starts
    input logic                         sched_swept_next_valid,
    input logic [CSL_BLOCK_INDEX_W-1:0] sched_swept_next_index,

    // Start image to the banks
    output logic                           life_store_start,
    output logic       [CSL_CHANNEL_W-1:0] life_store_start_channel,
    output csl_start_t                     life_store_start_image,
    input  logic                           store_start_pending,
    input  logic       [CSL_CHANNEL_W-1:0] store_start_channel,
    input  logic                           store_start_written,
    input  logic       [    CSL_BANKS-1:0] store_start_ready,

    // Commit merge
    output logic                                   life_commit_write,
    output logic               [CSL_CHANNEL_W-1:0] life_commit_channel,
    output logic               [   CSL_FIELDS-1:0] life_commit_mask,
    output csl_commit_fields_t                     life_commit_fields,
    input  logic               [ CSL_CHANNELS-1:0] commit_life_pending,

    // Slot read
    input  logic                                 sched_next_valid,
    input  logic          [   CSL_CHANNEL_W-1:0] sched_next_channel,
    input  logic                                 sched_slot_valid,
    input  logic          [   CSL_CHANNEL_W-1:0] sched_slot_channel,
    output logic                                 life_read_live,
    output logic                                 life_read_abort,
    output logic                                 life_read_apply,
    output csl_ch_state_e                        life_read_state,
    output logic          [CSL_GENERATION_W-1:0] life_read_generation,

    // Marker reservations: starts refused or held and applies held at the limit
    input  logic queue_life_marker_full,
    input  logic queue_life_apply_hold,
    output logic life_queue_abort_armed,

    // Stage-1 arm
    input logic                     prep_life_arm,
    input logic [CSL_CHANNEL_W-1:0] prep_life_channel,

    // Writeback
    input logic                              wb_life_valid,
    input logic          [CSL_CHANNEL_W-1:0] wb_life_channel,
    input csl_ch_state_e                     wb_life_state,
    input logic                              wb_life_epoch,
    input logic                              wb_life_closed,
    input logic                              wb_life_boundary,

    // Status
    input  logic           [CSL_CHANNEL_W-1:0] host_track_status_channel,
    output csl_ch_status_t                     track_host_status
);

  csl_ch_state_e                        state               [CSL_CHANNELS];
  logic          [CSL_GENERATION_W-1:0] generation          [CSL_CHANNELS];
  logic          [    CSL_CHANNELS-1:0] abort_pending;
  logic          [    CSL_CHANNELS-1:0] setup_version;
  logic          [    CSL_CHANNELS-1:0] boundary;
  csl_result_e                          last_result         [CSL_CHANNELS];

  // Command fields
  logic                                 cmd_valid;
  logic                                 acq_select;
  csl_cmd_t                             cmd;
  csl_op_e                              cmd_op;
  logic          [   CSL_CHANNEL_W-1:0] cmd_channel;
  logic          [    CSL_CHANNELS-1:0] cmd_hit;
  logic                                 cmd_started;
  logic                                 cmd_stopped;
  logic                                 cmd_aborted;
  csl_start_t                           cmd_image;
  // The image goes to the banks whole, only the commit fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  csl_setup_t                           cmd_setup;
  /* verilator lint_on UNUSEDSIGNAL */
  csl_ch_state_e                        host_state;
  logic                                 host_abort_pending;
  csl_ch_state_e                        acq_state;
  logic                                 acq_abort_pending;
  csl_result_e                          host_result;
  csl_result_e                          acq_result;
  logic                                 host_start;
  logic                                 acq_start;
  logic                                 host_commit_write;
  logic                                 acq_commit_write;
  csl_result_e                          cmd_result;
  logic                                 cmd_accepted;
  logic          [                 1:0] acq_presented_q;
  logic          [    CSL_CHANNELS-1:0] acq_channel_q;
  logic                                 acq_check_wait;
  logic                                 host_late_q;
  logic                                 acq_late_q;

  // Read fields
  csl_ch_state_e                        read_state;
  logic          [CSL_GENERATION_W-1:0] read_generation;
  csl_ch_state_e                        next_state;
  logic                                 next_abort;
  logic                                 next_boundary;
  logic                                 next_pending;
  logic                                 next_live;
  logic                                 next_apply;
  logic                                 next_abort_updated;
  logic                                 live;
  logic                                 apply_ready;
  logic                                 abort_ready;

  // One command a cycle. The acquisition's waits while a host command is
  // decided or a start image is held, and until the bank of its channel is
  // free, so its start never needs the hold buffer and answers at once. An
  // acquisition start also waits while every marker place is reserved.
  // Every acquisition command also waits for two cycles after a command
  // that changes its channel's check bits, because they are stored only then.
  assign acq_select = !host_track_cmd_valid && acq_track_cmd_valid && !store_start_pending &&
      store_start_ready[acq_track_cmd.channel[0]] && acq_presented_q[1] && !acq_check_wait &&
      !((acq_track_cmd.op == CSL_OP_START) && queue_life_marker_full);
  assign cmd_valid = host_track_cmd_valid || acq_select;
  assign cmd = host_track_cmd_valid ? host_track_cmd : acq_track_cmd;

  assign cmd_op         = cmd.op;
  assign cmd_channel    = cmd.channel;
  assign cmd_image      = cmd.image;
  assign cmd_setup      = cmd.image.setup;

  // Channel selects compare every index, so a channel number past 95 reads
  // as a stopped channel rather than past the end of the flops
  always_comb begin
    host_state         = CSL_CH_STOPPED;
    host_abort_pending = 1'b0;
    acq_state          = CSL_CH_STOPPED;
    acq_abort_pending  = 1'b0;
    read_state         = CSL_CH_STOPPED;
    read_generation   = '0;
    track_host_status = '0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (host_track_cmd.channel == CSL_CHANNEL_W'(channel)) begin
        host_state         = state[channel];
        host_abort_pending = abort_pending[channel];
      end
      if (acq_channel_q[channel]) begin
        acq_state         = state[channel];
        acq_abort_pending = abort_pending[channel];
      end
      if (sched_slot_channel == CSL_CHANNEL_W'(channel)) begin
        read_state      = state[channel];
        read_generation = generation[channel];
      end
      if (host_track_status_channel == CSL_CHANNEL_W'(channel)) begin
        track_host_status.state          = state[channel];
        track_host_status.generation     = generation[channel];
        track_host_status.commit_pending = commit_life_pending[channel];
        track_host_status.abort_pending  = abort_pending[channel];
        track_host_status.setup_version  = setup_version[channel];
        track_host_status.last_result    = last_result[channel];
      end
    end
  end

  // Only the fields that decide the result are read
  /* verilator lint_off UNUSEDSIGNAL */

  // Result of a command against the flops of its channel
  function automatic csl_result_e decide(csl_cmd_t command, logic start_ok, logic commit_ok,
                                         csl_ch_state_e state_now, logic abort_now,
                                         logic late, logic rate_fit, logic marker_full);
    csl_result_e result;

    result = CSL_RESULT_ACCEPTED;
    if (command.channel >= CSL_CHANNEL_W'(CSL_CHANNELS)) begin
      result = CSL_RESULT_BAD_CHANNEL;
    end else begin
      case (command.op)
        CSL_OP_START: begin
          if ((state_now != CSL_CH_STOPPED) || abort_now || marker_full) begin
            result = CSL_RESULT_BUSY;
          end else if (!start_ok) begin
            result = CSL_RESULT_BAD_FIELD;
          end else if (!rate_fit) begin
            result = CSL_RESULT_TOO_FAST;
          end else if (late) begin
            result = CSL_RESULT_LATE;
          end
        end
        CSL_OP_COMMIT: begin
          if ((state_now != CSL_CH_ARMED) && (state_now != CSL_CH_WAIT_EPOCH) &&
              (state_now != CSL_CH_RUNNING)) begin
            result = CSL_RESULT_NOT_RUNNING;
          end else if (!commit_ok) begin
            result = CSL_RESULT_BAD_FIELD;
          end else if (!rate_fit) begin
            result = CSL_RESULT_TOO_FAST;
          end
        end
        CSL_OP_STOP: begin
          if (state_now != CSL_CH_RUNNING) result = CSL_RESULT_NOT_RUNNING;
        end
        CSL_OP_ABORT: begin
          if (state_now == CSL_CH_STOPPED) result = CSL_RESULT_STOPPED;
        end
        default: result = CSL_RESULT_BAD_FIELD;
      endcase
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic host_start_ok;
  logic host_commit_ok;
  logic host_rate_ok;
  logic acq_start_ok;
  logic acq_commit_ok;
  logic acq_rate_ok;

  csl_cmd_check u_cmd_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_track_cmd_valid(host_track_cmd_valid),
      .host_track_cmd      (host_track_cmd),
      .acq_track_cmd       (acq_track_cmd),
      .life_check_valid    (cmd_valid),
      .life_check_accepted (cmd_accepted),
      .life_check_cmd      (cmd),
      .check_host_start_ok (host_start_ok),
      .check_host_commit_ok(host_commit_ok),
      .check_host_rate_ok  (host_rate_ok),
      .check_acq_start_ok  (acq_start_ok),
      .check_acq_commit_ok (acq_commit_ok),
      .check_acq_rate_ok   (acq_rate_ok),
      .check_acq_wait      (acq_check_wait)
  );

  // An acquisition command is decided once it has been presented for two
  // cycles, when its image has passed both check stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_presented_q <= '0;
    end else begin
      acq_presented_q[0] <= acq_track_cmd_valid && !track_acq_cmd_done;
      acq_presented_q[1] <= acq_presented_q[0] && acq_track_cmd_valid && !track_acq_cmd_done;
    end
  end

  // Its channel is decoded a cycle ahead for the same reason
  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      acq_channel_q[channel] <= acq_track_cmd.channel == CSL_CHANNEL_W'(channel);
    end
  end

  // The late-start compare is 60 bits wide, so it is registered a cycle ahead
  // against the sweep of the next cycle. Both images are already held then: the
  // host's for two cycles before its valid, and the acquisition's from its
  // first cycle presented to its done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_late_q <= 1'b0;
      acq_late_q  <= 1'b0;
    end else begin
      host_late_q <= sched_swept_next_valid &&
          (host_track_cmd.image.start_block <= sched_swept_next_index);
      acq_late_q <= sched_swept_next_valid &&
          (acq_track_cmd.image.start_block <= sched_swept_next_index);
    end
  end

  // Each source is decided on its own and the results are selected after,
  // to keep the host's valid off the decision's inputs
  assign host_result = decide(
      host_track_cmd, host_start_ok, host_commit_ok, host_state, host_abort_pending, host_late_q,
      host_rate_ok, queue_life_marker_full
  );
  assign acq_result = decide(
      acq_track_cmd, acq_start_ok, acq_commit_ok, acq_state, acq_abort_pending, acq_late_q,
      acq_rate_ok, queue_life_marker_full
  );
  assign host_start = (host_track_cmd.op == CSL_OP_START) && (host_result == CSL_RESULT_ACCEPTED);
  assign acq_start = (acq_track_cmd.op == CSL_OP_START) && (acq_result == CSL_RESULT_ACCEPTED);
  assign cmd_result = host_track_cmd_valid ? host_result : acq_result;

  assign cmd_accepted = cmd_valid && (cmd_result == CSL_RESULT_ACCEPTED);

  // Strobes for the channel flops, decoded once. The decision drives every
  // channel's flops, so it meets the channel decode only at the last gate.
  assign cmd_started = cmd_accepted && (cmd_op == CSL_OP_START);
  assign cmd_stopped = cmd_accepted && (cmd_op == CSL_OP_STOP);
  assign cmd_aborted = cmd_accepted && (cmd_op == CSL_OP_ABORT);

  always_comb begin
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      cmd_hit[channel] = cmd_valid && (cmd_channel == CSL_CHANNEL_W'(channel));
    end
  end

  // An accepted host start answers once its image is in the banks
  assign life_store_start = host_track_cmd_valid ? host_start : acq_select && acq_start;
  assign life_store_start_channel = cmd_channel;
  assign life_store_start_image = cmd_image;
  assign track_host_cmd_done = (host_track_cmd_valid && !host_start) ||
      (store_start_written && !acq_select);
  assign track_host_cmd_result = host_track_cmd_valid ? host_result : CSL_RESULT_ACCEPTED;
  assign track_acq_cmd_done = acq_select;
  assign track_acq_cmd_result = acq_select ? acq_result : CSL_RESULT_ACCEPTED;

  // Commit merge. A commit is never refused as late, so its write is decided
  // without the late flag, which keeps the start's checks off the commit
  // file's enables.
  assign host_commit_write = (host_track_cmd.op == CSL_OP_COMMIT) && (decide(
      host_track_cmd, host_start_ok, host_commit_ok, host_state, host_abort_pending, 1'b0,
      host_rate_ok, queue_life_marker_full
  ) == CSL_RESULT_ACCEPTED);
  assign acq_commit_write = (acq_track_cmd.op == CSL_OP_COMMIT) && (decide(
      acq_track_cmd, acq_start_ok, acq_commit_ok, acq_state, acq_abort_pending, 1'b0,
      acq_rate_ok, queue_life_marker_full
  ) == CSL_RESULT_ACCEPTED);
  assign life_commit_write = host_track_cmd_valid ? host_commit_write :
      acq_select && acq_commit_write;
  assign life_commit_channel = cmd_channel;
  assign life_commit_mask = cmd.mask;
  assign life_commit_fields.carr_freq = cmd_image.carr_freq;
  assign life_commit_fields.code_rate = cmd_image.code_rate;
  assign life_commit_fields.offset_early = cmd_setup.slot.offset_early;
  assign life_commit_fields.offset_very_early = cmd_setup.slot.offset_very_early;
  assign life_commit_fields.interval_epochs = cmd_setup.slot.interval_epochs;
  assign life_commit_fields.align = cmd_setup.slot.align;
  assign life_commit_fields.sum_shift = cmd_setup.slot.sum_shift;
  assign life_commit_fields.one_bit = cmd_setup.slot.one_bit;
  assign life_commit_fields.loop_cfg = cmd_setup.loop_cfg;
  assign life_commit_fields.sync_cfg = cmd_setup.sync_cfg;
  assign life_commit_fields.shape = cmd_setup.slot.shape;

  // Whether the next cycle's slot reads the banks is decided a cycle early,
  // so the bank enables leave a flop. A command or a start image written in
  // this cycle for that channel is the only event that changes the answer.
  always_comb begin
    next_state    = CSL_CH_STOPPED;
    next_abort    = 1'b0;
    next_boundary = 1'b0;
    next_pending  = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (sched_next_channel == CSL_CHANNEL_W'(channel)) begin
        next_state    = state[channel];
        next_abort    = abort_pending[channel];
        next_boundary = boundary[channel];
        next_pending  = commit_life_pending[channel];
      end
    end
    next_live = (next_state != CSL_CH_STOPPED) && !next_abort;
    if (store_start_pending && (store_start_channel == sched_next_channel)) begin
      next_live = store_start_written;
    end
    if (life_store_start && (cmd_channel == sched_next_channel)) begin
      next_live = store_start_written;
    end
    if (cmd_valid && (cmd_op == CSL_OP_ABORT) && (cmd_channel == sched_next_channel)) begin
      next_live = 1'b0;
    end
  end

  // The apply and abort of the next slot are worked out a cycle early too,
  // from the flops of the next channel as this cycle's updates leave them.
  // This keeps the slot channel's decode off the commit and align flops.
  always_comb begin
    logic next_read;
    logic next_written;
    logic next_started;
    logic next_cleared;
    logic next_armed;
    logic next_closed;

    next_read    = sched_slot_valid && (sched_slot_channel == sched_next_channel);
    next_written = wb_life_valid && (wb_life_channel == sched_next_channel);
    next_started = life_store_start && (cmd_channel == sched_next_channel);
    next_closed  = next_written && (wb_life_state == CSL_CH_STOPPING) && wb_life_closed &&
        (next_state == CSL_CH_STOPPING);

    next_armed = next_started || ((next_state == CSL_CH_ARMED) &&
        !(prep_life_arm && (prep_life_channel == sched_next_channel)) &&
        !(next_read && next_abort));
    next_cleared = (next_read && (life_read_apply || life_read_abort)) || next_started;

    next_abort_updated = !next_closed && !(next_read && next_abort) && (next_abort ||
        (cmd_accepted && (cmd_op == CSL_OP_ABORT) && (cmd_channel == sched_next_channel)));
    next_apply = (next_written ? wb_life_boundary : (next_boundary && !next_started)) &&
        ((life_commit_write && (cmd_channel == sched_next_channel) && (cmd.mask != '0)) ||
         (next_pending && !next_cleared)) &&
        !next_armed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live        <= 1'b0;
      apply_ready <= 1'b0;
      abort_ready <= 1'b0;
    end else begin
      live        <= sched_next_valid && next_live;
      apply_ready <= next_apply;
      abort_ready <= next_abort_updated;
    end
  end

  assign life_read_state = read_state;
  assign life_read_generation = read_generation;
  assign life_read_abort = sched_slot_valid && abort_ready;
  assign life_read_live = sched_slot_valid && live;
  assign life_read_apply = life_read_live && apply_ready && !queue_life_apply_hold;

  // An armed channel stopped by its abort never sends its start marker
  assign life_queue_abort_armed = life_read_abort && (read_state == CSL_CH_ARMED);

  // Per-channel flops, updated in the order command, arm, writeback, read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        state[channel]       <= CSL_CH_STOPPED;
        generation[channel]  <= '0;
        last_result[channel] <= CSL_RESULT_ACCEPTED;
      end
      abort_pending <= '0;
      setup_version <= '0;
      boundary      <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (cmd_hit[channel]) last_result[channel] <= cmd_result;
        if (cmd_hit[channel] && cmd_started) begin
          state[channel]         <= CSL_CH_ARMED;
          generation[channel]    <= generation[channel] + 1'b1;
          setup_version[channel] <= 1'b0;
          boundary[channel]      <= 1'b0;
        end
        if (cmd_hit[channel] && cmd_stopped) state[channel] <= CSL_CH_STOPPING;
        if (cmd_hit[channel] && cmd_aborted) abort_pending[channel] <= 1'b1;

        if (prep_life_arm && (prep_life_channel == CSL_CHANNEL_W'(channel)) &&
            (state[channel] == CSL_CH_ARMED)) begin
          state[channel] <= CSL_CH_WAIT_EPOCH;
        end

        // A stop that closed its interval also ends an abort still pending
        if (wb_life_valid && (wb_life_channel == CSL_CHANNEL_W'(channel))) begin
          boundary[channel] <= wb_life_boundary;
          if ((wb_life_state == CSL_CH_WAIT_EPOCH) && wb_life_epoch &&
              (state[channel] == CSL_CH_WAIT_EPOCH)) begin
            state[channel] <= CSL_CH_RUNNING;
          end
          if ((wb_life_state == CSL_CH_STOPPING) && wb_life_closed &&
              (state[channel] == CSL_CH_STOPPING)) begin
            state[channel]         <= CSL_CH_STOPPED;
            abort_pending[channel] <= 1'b0;
          end
        end

        if (sched_slot_valid && (sched_slot_channel == CSL_CHANNEL_W'(channel))) begin
          if (abort_pending[channel]) begin
            state[channel]         <= CSL_CH_STOPPED;
            abort_pending[channel] <= 1'b0;
          end
          if (life_read_apply) begin
            setup_version[channel] <= !setup_version[channel];
          end
        end
      end
    end
  end

endmodule
