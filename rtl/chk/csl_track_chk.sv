// Assertions on the sweep schedule, the writeback and the start image
module csl_track_chk
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only a few fields of the slot and the image are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                 front_track_block_valid,
    input logic                                                 sched_slot_valid,
    input logic       [   CSL_CHANNEL_W-1:0]                    sched_slot_channel,
    input logic                                                 sched_slot_bank,
    input logic       [ CSL_BANK_ADDR_W-1:0]                    sched_slot_addr,
    input logic       [   CSL_CHANNEL_W-1:0]                    sched_commit_channel,
    input logic       [CSL_COMMIT_READS-1:0][CSL_CHANNEL_W-1:0] sched_commit_read,
    input logic       [   CSL_CHANNEL_W-1:0]                    sched_update_channel,
    input logic       [CSL_UPDATE_READS-1:0][CSL_CHANNEL_W-1:0] sched_update_read,
    input csl_block_t                                           sched_block,
    input logic                                                 life_read_live,
    input logic                                                 wb_write,
    input csl_slot_t                                            corr_wb_slot,
    input logic                                                 host_track_ctx_req,
    input logic       [   CSL_CHANNEL_W-1:0]                    host_track_ctx_channel,
    input logic                                                 store_start_pending,
    input logic       [   CSL_CHANNEL_W-1:0]                    store_start_channel,
    input csl_start_t                                           start_held_image,
    input logic                                                 acq_track_code_req,
    input logic       [ CSL_CODE_ADDR_W-1:0]                    acq_track_code_addr,
    input logic                                                 track_acq_code_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Sweep: channel c in cycle c after the block, bank c mod 2, word c/2
  sweep_starts_at_channel_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_block_valid |=> sched_slot_valid && (sched_slot_channel == '0));

  sweep_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && (sched_slot_channel != CSL_CHANNEL_W'(CSL_CHANNELS - 1)) |=>
      sched_slot_valid && (sched_slot_channel == $past(
      sched_slot_channel
  ) + 1'b1));

  sweep_ends_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && (sched_slot_channel == CSL_CHANNEL_W'(CSL_CHANNELS - 1)) &&
      !front_track_block_valid |=> !sched_slot_valid);

  no_block_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_track_block_valid |-> !sched_slot_valid);

  read_on_channel_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid |-> (sched_slot_bank == sched_slot_channel[0]) &&
      (sched_slot_addr == sched_slot_channel[CSL_BANK_ADDR_W:1]));

  // Every copy of the sweep channel holds the same value
  channel_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_commit_channel == sched_slot_channel) &&
      (sched_update_channel == sched_slot_channel) &&
      (sched_commit_read == {CSL_COMMIT_READS{sched_slot_channel}}) &&
      (sched_update_read == {CSL_UPDATE_READS{sched_slot_channel}}));

  // Writeback of the slot read CSL_SLOT_LATENCY cycles earlier, on the other
  // bank from the read of the same cycle
  // The deep $past is a checker-only cost
  /* verilator lint_off TICKCOUNT */
  writeback_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wb_write |-> $past(
      sched_slot_valid && life_read_live, CSL_SLOT_LATENCY
  ) && (corr_wb_slot.channel == $past(
      sched_slot_channel, CSL_SLOT_LATENCY
  )));
  /* verilator lint_on TICKCOUNT */

  writeback_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_write && sched_slot_valid |-> corr_wb_slot.channel[0] != sched_slot_channel[0]);

  // A start decided before the sweep of its block B is in the banks before
  // the channel's read of B. The banks of one parity are idle from the last
  // writeback of a sweep (126 cycles after its start) to the next sweep start
  // (160 or more), and on every other cycle in the first 31 cycles of a sweep.
  // A start decided in the idle window is written in its own cycle, which
  // covers channel 0 when the start comes in the cycle of B's block_valid. One
  // decided during the previous sweep is written by its cycle 127 at the
  // latest. A start decided once B's sweep has begun is late.
  start_before_read_of_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && store_start_pending && (store_start_channel == sched_slot_channel) |->
      sched_block.index != start_held_image.start_block);

  start_written_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      store_start_pending
  ) |-> ##[1:CSL_BLOCK_CYCLES] !store_start_pending);

  // Acquisition code reads are held until done
  acq_code_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_track_code_req && !track_acq_code_done |=> acq_track_code_req && $stable(
      acq_track_code_addr
  ));

  acq_code_done_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) track_acq_code_done |-> acq_track_code_req);

  // The host refuses a snapshot of a channel past 95
  readback_channel_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_track_ctx_req |-> host_track_ctx_channel < CSL_CHANNEL_W'(CSL_CHANNELS));

endmodule

bind csl_track csl_track_chk u_track_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .front_track_block_valid(front_track_block_valid),
    .sched_slot_valid       (sched_slot_valid),
    .sched_slot_channel     (sched_slot_channel),
    .sched_slot_bank        (sched_slot_bank),
    .sched_slot_addr        (sched_slot_addr),
    .sched_commit_channel   (sched_commit_channel),
    .sched_commit_read      (sched_commit_read),
    .sched_update_channel   (sched_update_channel),
    .sched_update_read      (sched_update_read),
    .sched_block            (sched_block),
    .life_read_live         (life_read_live),
    .wb_write               (wb_write),
    .corr_wb_slot           (corr_wb_slot),
    .host_track_ctx_req     (host_track_ctx_req),
    .host_track_ctx_channel (host_track_ctx_channel),
    .store_start_pending    (store_start_pending),
    .store_start_channel    (store_start_channel),
    .start_held_image       (u_ctx_store.start_held_image),
    .acq_track_code_req     (acq_track_code_req),
    .acq_track_code_addr    (acq_track_code_addr),
    .track_acq_code_done    (track_acq_code_done)
);
