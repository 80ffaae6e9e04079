// Assertions on the sweep schedule, the writeback and the start image
module csl_track_chk
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only a few fields of the slot and the image are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                      front_track_block_valid,
    input logic                                                      sched_slot_valid,
    input logic           [    CSL_CHANNEL_W-1:0]                    sched_slot_channel,
    input logic                                                      sched_slot_bank,
    input logic           [  CSL_BANK_ADDR_W-1:0]                    sched_slot_addr,
    input logic           [    CSL_CHANNEL_W-1:0]                    sched_commit_channel,
    input logic           [ CSL_COMMIT_READS-1:0][CSL_CHANNEL_W-1:0] sched_commit_read,
    input logic           [    CSL_CHANNEL_W-1:0]                    sched_update_channel,
    input logic           [ CSL_UPDATE_READS-1:0][CSL_CHANNEL_W-1:0] sched_update_read,
    input csl_block_t                                                sched_block,
    input logic                                                      life_read_live,
    input logic                                                      wb_write,
    input csl_slot_t                                                 corr_wb_slot,
    input logic                                                      host_track_ctx_req,
    input logic           [    CSL_CHANNEL_W-1:0]                    host_track_ctx_channel,
    input logic                                                      store_start_pending,
    input logic           [    CSL_CHANNEL_W-1:0]                    store_start_channel,
    input csl_start_t                                                start_held_image,
    input logic                                                      acq_track_code_req,
    input logic           [  CSL_CODE_ADDR_W-1:0]                    acq_track_code_addr,
    input logic                                                      track_acq_code_done,
    input logic           [       CSL_FIELDS-1:0]                    read_mask_s1,
    input logic                                                      prep_cfg_write,
    input csl_cfg_words_t                                            prep_cfg_mask,
    input logic                                                      host_track_cmd_valid,
    input csl_cmd_t                                                  host_track_cmd,
    input csl_cmd_t                                                  acq_track_cmd,
    input logic                                                      track_acq_cmd_done,
    input logic                                                      swept_valid,
    input logic           [CSL_BLOCK_INDEX_W-1:0]                    swept_index,
    input logic                                                      host_late,
    input logic                                                      acq_late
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

  // The registered word-file mask equals the field mask of an applying
  // commit, and is all ones when no apply writes
  csl_cfg_words_t field_mask;

  always_comb begin
    field_mask = '1;
    if (prep_cfg_write) begin
      for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
        field_mask.loop_cfg[word] = {32{read_mask_s1[CSL_FIELD_LOOP+word]}};
      end
      field_mask.sync_cfg = {CSL_SYNC_CFG_W{read_mask_s1[CSL_FIELD_SYNC]}};
    end
  end

  write_mask_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) prep_cfg_mask == field_mask);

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

  // The registered late flags agree with the compare against the last sweep
  // started, in every cycle that decides a command
  host_late_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_track_cmd_valid |->
      host_late == (swept_valid && (host_track_cmd.image.start_block <= swept_index)));

  acq_late_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_acq_cmd_done |->
      acq_late == (swept_valid && (acq_track_cmd.image.start_block <= swept_index)));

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
    .track_acq_code_done    (track_acq_code_done),
    .read_mask_s1           (u_slot_prep.read_mask_s1),
    .prep_cfg_write         (prep_cfg_write),
    .prep_cfg_mask          (prep_cfg_mask),
    .host_track_cmd_valid   (host_track_cmd_valid),
    .host_track_cmd         (host_track_cmd),
    .acq_track_cmd          (acq_track_cmd),
    .track_acq_cmd_done     (track_acq_cmd_done),
    .swept_valid            (u_sched.swept_valid),
    .swept_index            (u_sched.swept_index),
    .host_late              (u_lifecycle.host_late_q),
    .acq_late               (u_lifecycle.acq_late_q)
);
