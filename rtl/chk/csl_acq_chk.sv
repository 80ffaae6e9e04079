// Assertions on the acquisition unit, bound to csl_acq
module csl_acq_chk
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                           acq_track_code_req,
    input logic     [CSL_CODE_ADDR_W-1:0] acq_track_code_addr,
    input logic                           track_acq_code_done,
    input logic                           acq_track_cmd_valid,
    input csl_cmd_t                       acq_track_cmd,
    input logic                           track_acq_cmd_done,
    input logic                           host_acq_win_valid,
    input logic                           acq_host_win_done,
    input logic                           acq_host_done,

    // Queue
    input logic                             queue_pop,
    input logic                             queue_flush,
    input logic [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count,

    // Result queue
    input logic                              result_post,
    input logic                              result_room,
    input logic [CSL_ACQ_RESULT_COUNT_W-1:0] result_count,

    // Memories
    input logic capture_snap_write,
    input logic feed_snap_en,
    input logic fill_code_write,
    input logic read_code_en,

    // Search
    input logic corr_sample,
    input logic corr_move,
    input logic corr_draining,
    input logic read_ready,
    input logic read_start,
    input logic feed_start,
    input logic feed_running,
    input logic feed_issued,
    input logic pass_end,
    input logic prefill,
    input logic ctrl_aborting
);

  // Code SRAM port: the request and its address hold until done
  code_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_code_req && !track_acq_code_done |=> acq_track_code_req);

  code_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_code_req && !track_acq_code_done |=> $stable(
      acq_track_code_addr
  ));

  code_request_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_code_req && track_acq_code_done |=> !acq_track_code_req);

  code_done_only_when_asked :
  assume property (@(posedge clk) disable iff (!rst_n) track_acq_code_done |-> acq_track_code_req);

  // Start command: valid and image hold until done
  command_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_cmd_valid && !track_acq_cmd_done |=> acq_track_cmd_valid);

  command_image_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_cmd_valid && !track_acq_cmd_done |=> $stable(
      acq_track_cmd
  ));

  command_is_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_cmd_valid |-> acq_track_cmd.op == CSL_OP_START &&
      acq_track_cmd.channel < CSL_CHANNEL_W'(CSL_CHANNELS));

  command_done_only_when_asked :
  assume property (@(posedge clk) disable iff (!rst_n) track_acq_cmd_done |-> acq_track_cmd_valid);

  // Window: every request answered in the next cycle. Requests in
  // consecutive cycles are allowed here, because the unit takes one in every
  // cycle although the host leaves a gap.
  window_answered :
  assert property (@(posedge clk) disable iff (!rst_n) host_acq_win_valid |=> acq_host_win_done);

  window_done_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) acq_host_win_done |-> $past(
      host_acq_win_valid
  ));

  result_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acq_host_done |=> !acq_host_done);

  // Queue
  queue_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= CSL_ACQ_QUEUE_COUNT_W'(CSL_ACQ_QUEUE_DEPTH));

  queue_pop_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop && !queue_flush |-> queue_count != '0);

  // Result queue: a result is never posted without room, so none is lost
  result_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_count <= CSL_ACQ_RESULT_COUNT_W'(CSL_ACQ_RESULT_DEPTH));

  result_post_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_post |-> result_room);

  // Single-port memories are never written and read in one cycle
  snapshot_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_snap_write && feed_snap_en));

  code_buffer_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_code_write && read_code_en));

  // Search
  taps_never_starve :
  assert property (@(posedge clk) disable iff (!rst_n) corr_sample |-> read_ready);

  holding_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) corr_move |-> !corr_draining);

  reader_ready_soon :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> ##[1:6] read_ready);

  feed_starts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) feed_start |-> !feed_running);

  // Progress: a pass ends as its last sample leaves the pipeline, and the
  // next one starts as soon as the code reader has its words
  pass_end_follows :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_aborting)
      feed_issued |-> ##[1:8] pass_end);

  next_pass_soon :
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_aborting)
      read_start && !prefill |-> ##[1:10] feed_start);

  // Progress: an abort with nothing open finishes at once
  abort_finishes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_aborting && !acq_track_code_req && !acq_track_cmd_valid |=> ##[0:2] !ctrl_aborting);

endmodule

bind csl_acq csl_acq_chk u_acq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .acq_track_code_req (acq_track_code_req),
    .acq_track_code_addr(acq_track_code_addr),
    .track_acq_code_done(track_acq_code_done),
    .acq_track_cmd_valid(acq_track_cmd_valid),
    .acq_track_cmd      (acq_track_cmd),
    .track_acq_cmd_done (track_acq_cmd_done),
    .host_acq_win_valid (host_acq_win_valid),
    .acq_host_win_done  (acq_host_win_done),
    .acq_host_done      (acq_host_done),
    .queue_pop          (ctrl_queue_pop),
    .queue_flush        (ctrl_queue_flush),
    .queue_count        (queue_count),
    .result_post        (ctrl_regs_post),
    .result_room        (regs_ctrl_result_room),
    .result_count       (u_regs.result_count),
    .capture_snap_write (capture_snap_write),
    .feed_snap_en       (feed_snap_en),
    .fill_code_write    (fill_code_write),
    .read_code_en       (read_code_en),
    .corr_sample        (u_corr.sample),
    .corr_move          (u_corr.move),
    .corr_draining      (u_corr.draining),
    .read_ready         (read_ready),
    .read_start         (ctrl_read_start),
    .feed_start         (ctrl_feed_start),
    .feed_running       (u_feed.running),
    .feed_issued        (feed_ctrl_issued),
    .pass_end           (corr_ctrl_pass_end),
    .prefill            (ctrl_corr_prefill),
    .ctrl_aborting      (ctrl_regs_aborting)
);
