// Assertions on the loop unit
module csl_loop_chk
  import csl_pkg::*;
  import csl_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              sync_loop_valid,
    input logic          [CSL_CHANNEL_W-1:0] sync_loop_channel,
    input logic                              loop_sync_ready,
    input logic                              loop_host_valid,
    input csl_dump_t                         loop_host_dump,
    input csl_loop_res_t                     loop_host_res,
    input logic                              host_loop_ready,

    input logic                         loop_track_update_valid,
    input logic [    CSL_CHANNEL_W-1:0] loop_track_update_channel,
    input logic [CSL_BLOCK_INDEX_W-1:0] loop_track_update_target,
    input logic                         loop_track_update_status_valid,
    input logic                         front_loop_block_valid,
    input logic [CSL_BLOCK_INDEX_W-1:0] front_loop_block_index,

    input logic host_loop_win_valid,
    input logic loop_host_win_done,
    input logic loop_host_late,

    input logic                     disc_core_valid,
    input logic [CSL_CHANNEL_W-1:0] disc_core_tag,

    // Lock detector result, kept public for the loop unit testbench
    input logic                      lock_done,
    input logic [CSL_LOOP_WIN_W-1:0] lock_win_count  /*verilator public_flat_rd*/,
    input logic [               3:0] lock_cn0_log2
);

  logic                         intake;
  logic                         handed;
  logic                         in_flight;
  logic                         post_seen;
  logic                         window_busy;
  logic [CSL_BLOCK_INDEX_W-1:0] last_block;
  logic [    CSL_CHANNEL_W-1:0] intake_channel;
  logic [   CSL_LOOP_WIN_W-1:0] window_size;

  assign intake = sync_loop_valid && loop_sync_ready;
  assign handed = loop_host_valid && host_loop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight      <= 1'b0;
      post_seen      <= 1'b0;
      window_busy    <= 1'b0;
      last_block     <= '0;
      intake_channel <= '0;
    end else begin
      if (intake) begin
        in_flight      <= 1'b1;
        post_seen      <= 1'b0;
        intake_channel <= sync_loop_channel;
      end else if (handed) begin
        in_flight <= 1'b0;
      end
      if (loop_track_update_valid) post_seen <= 1'b1;
      if (host_loop_win_valid) begin
        window_busy <= 1'b1;
      end else if (loop_host_win_done) begin
        window_busy <= 1'b0;
      end
      if (front_loop_block_valid) last_block <= front_loop_block_index;
    end
  end

  // Every update must land on a block that tracking has not reached
  never_late :
  assert property (@(posedge clk) disable iff (!rst_n) !loop_host_late);

  update_ahead_of_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_track_update_valid |-> loop_track_update_target > last_block);

  update_for_current_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_track_update_valid |-> in_flight && !post_seen &&
      loop_track_update_channel == intake_channel && loop_track_update_status_valid);

  // 96 dumps of one block must be posted before block b + 128, which takes
  // 208 cycles an entry, the next intake one cycle after the record
  localparam int unsigned DUMP_CYCLES = 207;

  within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake |-> ##[1:DUMP_CYCLES] loop_host_valid);

  // One record per dump or marker, in order
  takes_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) intake |-> !in_flight || handed);

  record_only_after_intake :
  assert property (@(posedge clk) disable iff (!rst_n) loop_host_valid |-> in_flight);

  record_matches_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid |-> loop_host_dump.channel == intake_channel);

  // Discriminator results come back under the channel of the dump in flight
  disc_tag_matches_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      disc_core_valid |-> in_flight && disc_core_tag == intake_channel);

  record_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) loop_host_valid && !host_loop_ready
      |=> loop_host_valid && loop_host_dump == $past(
      loop_host_dump
  ) && loop_host_res == $past(
      loop_host_res
  ));

  markers_carry_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_host_valid && (loop_host_dump.start_marker || loop_host_dump.apply_marker)
      |-> loop_host_res == '0);

  // A C/N0 window ends at K dumps, or with the dump that takes it past K
  // after CN0_LOG2 was lowered, so no dump leaves it at K or above
  assign window_size = CSL_LOOP_WIN_W'(1 << csl_loop_cn0_log2(lock_cn0_log2));

  window_below_k :
  assert property (@(posedge clk) disable iff (!rst_n) lock_done |-> lock_win_count < window_size);

  // Window, one request at a time and one done each
  window_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) host_loop_win_valid |-> !window_busy);

  window_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_loop_win_valid |=> loop_host_win_done);

  window_done_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) loop_host_win_done |-> window_busy);

endmodule

bind csl_loop csl_loop_chk u_loop_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .sync_loop_valid               (sync_loop_valid),
    .sync_loop_channel             (sync_loop_dump.channel),
    .loop_sync_ready               (loop_sync_ready),
    .loop_host_valid               (loop_host_valid),
    .loop_host_dump                (loop_host_dump),
    .loop_host_res                 (loop_host_res),
    .host_loop_ready               (host_loop_ready),
    .loop_track_update_valid       (loop_track_update_valid),
    .loop_track_update_channel     (loop_track_update_channel),
    .loop_track_update_target      (loop_track_update.target_block),
    .loop_track_update_status_valid(loop_track_update.status_valid),
    .front_loop_block_valid        (front_loop_block_valid),
    .front_loop_block_index        (front_loop_block_index),
    .host_loop_win_valid           (host_loop_win_valid),
    .loop_host_win_done            (loop_host_win_done),
    .loop_host_late                (loop_host_late),
    .disc_core_valid               (disc_core_valid),
    .disc_core_tag                 (disc_core_tag),
    .lock_done                     (lock_done),
    .lock_win_count                (lock_state.win_count),
    .lock_cn0_log2                 (setup_q.cn0_log2)
);
