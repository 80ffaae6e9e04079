// Pending update checks against a copy of every channel's valid flags and
// alignment versions
module csl_update_order_chk
  import csl_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                loop_track_update_valid,
    input logic            [CSL_CHANNEL_W-1:0] loop_track_update_channel,
    input csl_update_t                         loop_track_update,
    input logic                                sync_track_align_valid,
    input logic            [CSL_CHANNEL_W-1:0] sync_track_align_channel,
    input csl_align_post_t                     sync_track_align,
    input logic                                life_store_start,
    input logic            [CSL_CHANNEL_W-1:0] life_store_start_channel,
    input logic                                sched_slot_valid,
    input logic            [CSL_CHANNEL_W-1:0] sched_slot_channel,
    input logic                                life_read_abort,
    input logic                                life_read_apply,
    input logic            [   CSL_FIELDS-1:0] commit_read_mask,
    input logic                                update_read_valid,
    input csl_update_t                         update_slot_entry_s1,
    input csl_align_post_t                     align_slot_entry_s1,
    input logic                                align_read_valid,
    input logic                                align_stale,
    input logic                                prep_update_clear,
    input logic                                prep_align_clear,
    input logic            [CSL_CHANNEL_W-1:0] prep_update_channel
);

  // A post is pending until a start, an abort or stage 1 consumes it. Stage
  // 1 consumes the channel read one cycle before, so a post in that read
  // cycle or in the consume cycle stays.
  logic [ CSL_CHANNELS-1:0] update_pending;
  logic [ CSL_CHANNELS-1:0] align_pending;
  logic                     read_before;
  logic [CSL_CHANNEL_W-1:0] read_channel_before;
  logic                     update_at_read;
  logic                     align_at_read;

  // Alignment versions: a start clears the channel's, a slot that applies a
  // commit naming ST_INTERVAL or ST_SYNC flips it, and a post keeps its own.
  // The slot compares the entry with the version after that slot's commit.
  logic [ CSL_CHANNELS-1:0] channel_version;
  logic [ CSL_CHANNELS-1:0] entry_version;
  logic                     read_restart;
  logic                     read_stale;

  assign read_restart = sched_slot_valid && life_read_apply &&
      (commit_read_mask[CSL_FIELD_INTERVAL] || commit_read_mask[CSL_FIELD_SYNC]);

  always_comb begin
    read_stale = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (sched_slot_channel == CSL_CHANNEL_W'(channel)) begin
        read_stale = entry_version[channel] != (channel_version[channel] ^ read_restart);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_version <= '0;
      entry_version   <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (life_store_start && life_store_start_channel == CSL_CHANNEL_W'(channel)) begin
          channel_version[channel] <= 1'b0;
        end else if (read_restart && sched_slot_channel == CSL_CHANNEL_W'(channel)) begin
          channel_version[channel] <= !channel_version[channel];
        end
        if (sync_track_align_valid && sync_track_align_channel == CSL_CHANNEL_W'(channel)) begin
          entry_version[channel] <= sync_track_align.align_version;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pending      <= '0;
      align_pending       <= '0;
      read_before         <= 1'b0;
      read_channel_before <= '0;
      update_at_read      <= 1'b0;
      align_at_read       <= 1'b0;
    end else begin
      read_before <= sched_slot_valid;
      read_channel_before <= sched_slot_channel;
      update_at_read      <= sched_slot_valid && loop_track_update_valid &&
          loop_track_update_channel == sched_slot_channel;
      align_at_read       <= sched_slot_valid && sync_track_align_valid &&
          sync_track_align_channel == sched_slot_channel;
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        logic dropped;
        dropped = (life_store_start && life_store_start_channel == CSL_CHANNEL_W'(channel)) ||
            (life_read_abort && sched_slot_channel == CSL_CHANNEL_W'(channel));
        if (loop_track_update_valid && loop_track_update_channel == CSL_CHANNEL_W'(channel)) begin
          update_pending[channel] <= 1'b1;
        end else if (dropped || (prep_update_clear && !update_at_read &&
                                 prep_update_channel == CSL_CHANNEL_W'(channel))) begin
          update_pending[channel] <= 1'b0;
        end
        if (sync_track_align_valid && sync_track_align_channel == CSL_CHANNEL_W'(channel)) begin
          align_pending[channel] <= 1'b1;
        end else if (dropped || (prep_align_clear && !align_at_read &&
                                 prep_update_channel == CSL_CHANNEL_W'(channel)) ||
                     (sched_slot_valid && read_stale &&
                      sched_slot_channel == CSL_CHANNEL_W'(channel))) begin
          align_pending[channel] <= 1'b0;
        end
      end
    end
  end

  // Stage 1 consumes only the channel read in the cycle before
  consume_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_update_clear || prep_align_clear |->
      read_before && prep_update_channel == read_channel_before);

  // One entry of each kind per channel, kept until consumed
  update_read_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS |->
      update_read_valid == update_pending[sched_slot_channel]);

  // An entry posted under another alignment version is dropped at its read
  align_read_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS |->
      align_read_valid == (align_pending[sched_slot_channel] && !read_stale));

  align_stale_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS |-> align_stale == read_stale);

  // Last post of each kind per channel, which the slot read returns a cycle
  // later whether or not it is still pending
  csl_update_t     [CSL_CHANNELS-1:0] last_update;
  csl_align_post_t [CSL_CHANNELS-1:0] last_align;
  logic            [CSL_CHANNELS-1:0] update_written;
  logic            [CSL_CHANNELS-1:0] align_written;
  csl_update_t                        update_expected;
  csl_align_post_t                    align_expected;
  logic                               update_due;
  logic                               align_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_written <= '0;
      align_written  <= '0;
      update_due     <= 1'b0;
      align_due      <= 1'b0;
    end else begin
      if (loop_track_update_valid && 32'(loop_track_update_channel) < CSL_CHANNELS) begin
        update_written[loop_track_update_channel] <= 1'b1;
      end
      if (sync_track_align_valid && 32'(sync_track_align_channel) < CSL_CHANNELS) begin
        align_written[sync_track_align_channel] <= 1'b1;
      end
      update_due <= sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS &&
          update_written[sched_slot_channel];
      align_due <= sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS &&
          align_written[sched_slot_channel];
    end
  end

  always_ff @(posedge clk) begin
    if (loop_track_update_valid && 32'(loop_track_update_channel) < CSL_CHANNELS) begin
      last_update[loop_track_update_channel] <= loop_track_update;
    end
    if (sync_track_align_valid && 32'(sync_track_align_channel) < CSL_CHANNELS) begin
      last_align[sync_track_align_channel] <= sync_track_align;
    end
    if (sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS) begin
      update_expected <= last_update[sched_slot_channel];
      align_expected  <= last_align[sched_slot_channel];
    end
  end

  update_read_returns_last_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_due |-> update_slot_entry_s1 == update_expected);

  align_read_returns_last_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_due |-> align_slot_entry_s1 == align_expected);

endmodule

bind csl_update_file csl_update_order_chk u_csl_update_order_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .loop_track_update_valid  (loop_track_update_valid),
    .loop_track_update_channel(loop_track_update_channel),
    .loop_track_update        (loop_track_update),
    .sync_track_align_valid   (sync_track_align_valid),
    .sync_track_align_channel (sync_track_align_channel),
    .sync_track_align         (sync_track_align),
    .life_store_start         (life_store_start),
    .life_store_start_channel (life_store_start_channel),
    .sched_slot_valid         (sched_slot_valid),
    .sched_slot_channel       (sched_slot_channel),
    .life_read_abort          (life_read_abort),
    .life_read_apply          (life_read_apply),
    .commit_read_mask         (commit_read_mask),
    .update_read_valid        (update_read_valid),
    .update_slot_entry_s1     (update_slot_entry_s1),
    .align_slot_entry_s1      (align_slot_entry_s1),
    .align_read_valid         (align_read_valid),
    .align_stale              (align_stale),
    .prep_update_clear        (prep_update_clear),
    .prep_align_clear         (prep_align_clear),
    .prep_update_channel      (prep_update_channel)
);
