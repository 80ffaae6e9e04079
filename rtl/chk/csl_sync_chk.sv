// Assertions on the dump side: handshakes, buffer lockstep, SRAM port use and posts
module csl_sync_chk
  import csl_pkg::*;
  import csl_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                   track_sync_valid,
    input logic                                   sync_track_ready,
    input logic                                   take_s0,
    input logic                                   write_s6,
    input logic                                   busy_s0,
    // The checks read a few fields of each entry
    /* verilator lint_off UNUSEDSIGNAL */
    input csl_dump_t                              track_sync_dump,
    input csl_dump_t                              sync_loop_dump,
    input csl_sync_info_t                         sync_loop_info,
    input csl_align_post_t                        sync_track_align,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   sync_loop_valid,
    input logic                                   loop_sync_ready,
    input logic                                   dump_pop_valid,
    input logic                                   dump_push_ready,
    input logic                                   info_push_ready,
    input logic                                   info_push,
    input logic            [                 3:0] buffer_count,
    input logic            [                 3:0] info_count,
    input logic                                   sync_track_align_valid,
    input logic            [   CSL_CHANNEL_W-1:0] sync_track_align_channel,
    input logic                                   sync_host_event,
    input logic                                   host_sync_win_valid,
    input logic                                   sync_host_win_done,
    input logic                                   valid_s5,
    input logic                                   sec_event_s5,
    input logic            [       CSL_RUN_W-1:0] hits_next_s5,
    input logic            [       CSL_RUN_W-1:0] hits_needed_s5,
    input logic            [CSL_SYNC_EPOCH_W-1:0] dumps_s5,
    input logic            [   CSL_SEC_LEN_W-1:0] sec_len_s5
);

  // Queue side
  take_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 == (track_sync_valid && sync_track_ready));

  one_entry_per_channel_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) take_s0 |-> !busy_s0);

  single_port_once_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_s0 && write_s6));

  // Buffers
  dump_buffer_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_s0 |-> dump_push_ready);

  info_buffer_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_push_ready);

  info_behind_dump :
  assert property (@(posedge clk) disable iff (!rst_n) info_count <= buffer_count);

  dump_with_info :
  assert property (@(posedge clk) disable iff (!rst_n) sync_loop_valid |-> dump_pop_valid);

  // Loop side
  entry_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sync_loop_valid && !loop_sync_ready
      |=> sync_loop_valid && sync_loop_dump == $past(
      sync_loop_dump
  ) && sync_loop_info == $past(
      sync_loop_info
  ));

  markers_carry_no_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_loop_valid && (sync_loop_dump.start_marker || sync_loop_dump.apply_marker)
      |-> sync_loop_info == '0);

  last_posts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_loop_valid && sync_loop_dump.last |-> !sync_loop_info.align.valid);

  aligned_dump_posts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_loop_valid && (sync_loop_dump.aligned || sync_loop_dump.align == CSL_ALIGN_CODE)
      |-> !sync_loop_info.align.valid && !sync_loop_info.sync_event);

  // Posts: one per run, restarted by a start or a commit, and repeated only
  // after two more dumps of the channel showed that the first was dropped
  logic [CSL_CHANNELS-1:0]      posted;
  logic [CSL_CHANNELS-1:0][1:0] dumps_since_post;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted           <= '0;
      dumps_since_post <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (take_s0 && (track_sync_dump.channel == CSL_CHANNEL_W'(channel))) begin
          if (track_sync_dump.start_marker || track_sync_dump.apply_marker) begin
            posted[channel] <= 1'b0;
          end else if (dumps_since_post[channel] != 2'd3) begin
            dumps_since_post[channel] <= dumps_since_post[channel] + 2'd1;
          end
        end
        if (sync_track_align_valid && (sync_track_align_channel == CSL_CHANNEL_W'(channel))) begin
          posted[channel]           <= 1'b1;
          dumps_since_post[channel] <= '0;
        end
      end
    end
  end

  post_once_per_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_track_align_valid |-> !posted[sync_track_align_channel] ||
      dumps_since_post[sync_track_align_channel] >= 2'd2);

  post_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_track_align_valid |-> sync_track_align.align.valid &&
      sync_track_align_channel < CSL_CHANNEL_W'(CSL_CHANNELS) &&
      sync_track_align.align.sec_index == '0);

  // Host window
  window_answers_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) host_sync_win_valid |=> sync_host_win_done);

  window_done_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) sync_host_win_done |-> $past(
      host_sync_win_valid
  ));

  // Secondary sync only on a full run, and never inside the first code period
  sec_sync_on_full_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && sec_event_s5 |-> hits_next_s5 >= hits_needed_s5 && hits_next_s5 != '0);

  sec_sync_after_one_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && sec_event_s5 |-> sec_len_s5 >= CSL_SEC_LEN_W'(2) &&
      dumps_s5 >= CSL_SYNC_EPOCH_W'(sec_len_s5));

  // Events leave with the entry that declared them
  event_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) sync_host_event |-> info_push);

endmodule

bind csl_sync csl_sync_chk u_csl_sync_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_sync_valid        (track_sync_valid),
    .sync_track_ready        (sync_track_ready),
    .take_s0                 (take_s0),
    .write_s6                (write_s6),
    .busy_s0                 (busy_s0),
    .track_sync_dump         (track_sync_dump),
    .sync_loop_dump          (sync_loop_dump),
    .sync_loop_info          (sync_loop_info),
    .sync_track_align        (sync_track_align),
    .sync_loop_valid         (sync_loop_valid),
    .loop_sync_ready         (loop_sync_ready),
    .dump_pop_valid          (dump_pop_valid),
    .dump_push_ready         (dump_push_ready),
    .info_push_ready         (info_push_ready),
    .info_push               (valid_stage[6]),
    .buffer_count            (buffer_count),
    .info_count              (info_count),
    .sync_track_align_valid  (sync_track_align_valid),
    .sync_track_align_channel(sync_track_align_channel),
    .sync_host_event         (sync_host_event),
    .host_sync_win_valid     (host_sync_win_valid),
    .sync_host_win_done      (sync_host_win_done),
    .valid_s5                (valid_stage[5]),
    .sec_event_s5            (sec_event_s5),
    .hits_next_s5            (state_next_s5.hits),
    .hits_needed_s5          (hits_needed_s5),
    .dumps_s5                (state_s5.dumps),
    .sec_len_s5              (job_stage[5].sec_len)
);
