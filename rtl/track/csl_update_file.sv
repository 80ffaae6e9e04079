// Pending loop updates and alignment entries, one of each per channel.
// Each word sits in a register file and its valid bit in a reset flop.
// Stage 1 consumes the entry in the cycle after the slot read, so an update
// posted in the read cycle or in that cycle is kept for the next block.
// An alignment entry posted before the channel's last restarting commit is
// discarded at its next slot read, by a compare of alignment versions.
module csl_update_file
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Post from the loops
    input logic                            loop_track_update_valid,
    input logic        [CSL_CHANNEL_W-1:0] loop_track_update_channel,
    input csl_update_t                     loop_track_update,

    // Post from the dump side
    input logic                                sync_track_align_valid,
    input logic            [CSL_CHANNEL_W-1:0] sync_track_align_channel,
    input csl_align_post_t                     sync_track_align,

    // Clear by start
    input logic                     life_store_start,
    input logic [CSL_CHANNEL_W-1:0] life_store_start_channel,

    // Slot read
    input  logic                                                      sched_slot_valid,
    input  logic            [   CSL_CHANNEL_W-1:0]                    sched_slot_channel,
    input  logic            [CSL_UPDATE_READS-1:0][CSL_CHANNEL_W-1:0] sched_read_channel,
    input  logic                                                      life_read_abort,
    input  logic                                                      life_read_apply,
    input  logic            [      CSL_FIELDS-1:0]                    commit_read_mask,
    input  logic            [    CSL_CHANNELS-1:0]                    commit_restart_pending,
    output logic                                                      update_read_valid,
    output csl_update_t                                               update_slot_entry_s1,
    output logic                                                      align_read_valid,
    output csl_align_post_t                                           align_slot_entry_s1,

    // Consumed by stage 1
    input logic                     prep_update_clear,
    input logic                     prep_align_clear,
    input logic [CSL_CHANNEL_W-1:0] prep_update_channel
);

  logic [CSL_CHANNELS-1:0] valid;
  logic                    posted_at_read;
  logic                    channel_ok;

  assign channel_ok = loop_track_update_channel < CSL_CHANNEL_W'(CSL_CHANNELS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_at_read <= 1'b0;
    end else begin
      posted_at_read <= loop_track_update_valid && sched_slot_valid &&
          (loop_track_update_channel == sched_slot_channel);
    end
  end

  // Valid flops: a post wins over every clear in its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (loop_track_update_valid && (loop_track_update_channel == CSL_CHANNEL_W'(channel))) begin
          valid[channel] <= 1'b1;
        end else if ((life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel))) ||
                     (life_read_abort && (sched_slot_channel == CSL_CHANNEL_W'(channel))) ||
                     (prep_update_clear && !posted_at_read &&
                      (prep_update_channel == CSL_CHANNEL_W'(channel)))) begin
          valid[channel] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    update_read_valid = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (sched_slot_channel == CSL_CHANNEL_W'(channel)) update_read_valid = valid[channel];
    end
  end

  // Alignment entries, same rules, and a version compare
  logic [ CSL_CHANNELS-1:0] align_valid;
  logic                     align_posted_at_read;
  logic                     align_channel_ok;
  logic [ CSL_CHANNELS-1:0] align_version;
  logic [ CSL_CHANNELS-1:0] entry_version;
  logic                     align_restart;
  logic                     align_differs;
  logic                     align_stale;
  logic [CSL_CHANNEL_W-1:0] align_channel;
  logic [ CSL_CHANNELS-1:0] channel_restart;

  assign align_channel = sched_read_channel[0];

  assign align_channel_ok = sync_track_align_channel < CSL_CHANNEL_W'(CSL_CHANNELS);

  // The version after a commit applied in this slot is the one compared
  assign align_restart = sched_slot_valid && life_read_apply &&
      (commit_read_mask[CSL_FIELD_INTERVAL] || commit_read_mask[CSL_FIELD_SYNC]);

  // The restart arrives late from the commit file's mask, so it is applied
  // after the slot mux rather than to every channel's compare
  always_comb begin
    align_differs = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (align_channel == CSL_CHANNEL_W'(channel)) begin
        align_differs = entry_version[channel] != align_version[channel];
      end
    end
  end

  assign align_stale = align_differs ^ align_restart;

  // The flops take the restart of their own channel from the commit file's
  // pending bits. The muxed restart would reach all 96 of them after the slot
  // mux, on one net of some two hundred pins.
  always_comb begin
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      channel_restart[channel] = sched_slot_valid && life_read_apply &&
          commit_restart_pending[channel] && (align_channel == CSL_CHANNEL_W'(channel));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_version <= '0;
      entry_version <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel))) begin
          align_version[channel] <= 1'b0;
        end else if (channel_restart[channel]) begin
          align_version[channel] <= !align_version[channel];
        end
        if (sync_track_align_valid && (sync_track_align_channel == CSL_CHANNEL_W'(channel))) begin
          entry_version[channel] <= sync_track_align.align_version;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_posted_at_read <= 1'b0;
    end else begin
      align_posted_at_read <= sync_track_align_valid && sched_slot_valid &&
          (sync_track_align_channel == align_channel);
    end
  end

  // A stale entry is cleared by its own channel's version compare and restart
  // rather than by align_stale, which keeps the slot mux off the path into
  // every flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        if (sync_track_align_valid && (sync_track_align_channel == CSL_CHANNEL_W'(channel))) begin
          align_valid[channel] <= 1'b1;
        end else if ((life_store_start && (life_store_start_channel == CSL_CHANNEL_W'(channel))) ||
                     (life_read_abort && (align_channel == CSL_CHANNEL_W'(channel))) ||
                     (sched_slot_valid &&
                      ((entry_version[channel] != align_version[channel]) ^ channel_restart[channel]) &&
                      (align_channel == CSL_CHANNEL_W'(channel))) ||
                     (prep_align_clear && !align_posted_at_read &&
                      (prep_update_channel == CSL_CHANNEL_W'(channel)))) begin
          align_valid[channel] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    align_read_valid = 1'b0;
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      if (align_channel == CSL_CHANNEL_W'(channel)) align_read_valid = align_valid[channel];
    end
    align_read_valid = align_read_valid && !align_stale;
  end

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_align_post_t))
  ) u_align (
      .clk       (clk),
      .write     (sync_track_align_valid && align_channel_ok),
      .write_addr(sync_track_align_channel),
      .wdata     (sync_track_align),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[1]),
      .rdata     (align_slot_entry_s1)
  );

  csl_rf_1r1w #(
      .WORDS(CSL_CHANNELS),
      .WIDTH($bits(csl_update_t))
  ) u_entry (
      .clk       (clk),
      .write     (loop_track_update_valid && channel_ok),
      .write_addr(loop_track_update_channel),
      .wdata     (loop_track_update),
      .read      (sched_slot_valid),
      .read_addr (sched_read_channel[2]),
      .rdata     (update_slot_entry_s1)
  );

endmodule
