// Pending loop updates of one freely chosen channel against the rules of
// the specification
module csl_update_file_fv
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
    input logic                                prep_update_clear,
    input logic                                prep_align_clear,
    input logic            [CSL_CHANNEL_W-1:0] prep_update_channel
);

  logic            update_read_valid;
  csl_update_t     update_slot_entry_s1;
  logic            align_read_valid;
  csl_align_post_t align_slot_entry_s1;

  // The commit file's restart flag of the channel read, as the read mask
  // names it; the file reads only the slot channel's bit
  logic read_restart;
  assign read_restart = commit_read_mask[CSL_FIELD_INTERVAL] ||
      commit_read_mask[CSL_FIELD_SYNC];

  csl_update_file u_dut (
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
      .sched_read_channel       ({CSL_UPDATE_READS{sched_slot_channel}}),
      .life_read_abort          (life_read_abort),
      .life_read_apply          (life_read_apply),
      .commit_read_mask         (commit_read_mask),
      .commit_restart_pending   ({CSL_CHANNELS{read_restart}}),
      .update_read_valid        (update_read_valid),
      .update_slot_entry_s1     (update_slot_entry_s1),
      .align_read_valid         (align_read_valid),
      .align_slot_entry_s1      (align_slot_entry_s1),
      .prep_update_clear        (prep_update_clear),
      .prep_align_clear         (prep_align_clear),
      .prep_update_channel      (prep_update_channel)
  );

  // Channel picked freely at the start, then held (a flop with no reset
  // stands in for anyconst, which the SystemVerilog reader ignores)
  logic [CSL_CHANNEL_W-1:0] tracked;
  always_ff @(posedge clk) tracked <= tracked;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Stage 1 consumes only the channel read in the cycle before
  logic                     read_before;
  logic [CSL_CHANNEL_W-1:0] read_channel_before;

  // The stand-in register files keep the tracked channel's word
  always_comb begin
    assume (u_dut.u_entry.u_rf.kept_addr == tracked);
    assume (u_dut.u_align.u_rf.kept_addr == tracked);
  end

  always_comb begin
    if (!started) assume (!rst_n);
    assume (32'(tracked) < CSL_CHANNELS);
    assume (!life_read_abort || sched_slot_valid);
    if (rst_n && (prep_update_clear || prep_align_clear)) begin
      assume (read_before && prep_update_channel == read_channel_before);
    end
  end

  // Events of the tracked channel
  logic post_here;
  logic align_here;
  logic read_here;
  logic drop_here;

  assign post_here = loop_track_update_valid && loop_track_update_channel == tracked;
  assign align_here = sync_track_align_valid && sync_track_align_channel == tracked;
  assign read_here = sched_slot_valid && sched_slot_channel == tracked;
  assign drop_here = (life_store_start && life_store_start_channel == tracked) ||
      (life_read_abort && read_here);

  // Alignment version: a start clears it, a slot that applies a commit naming
  // ST_INTERVAL or ST_SYNC flips it, and an entry posted under another
  // version is dropped at its read
  logic version;
  logic entry_version;
  logic restart_here;
  logic stale_here;

  assign restart_here = read_here && life_read_apply &&
      (commit_read_mask[CSL_FIELD_INTERVAL] || commit_read_mask[CSL_FIELD_SYNC]);
  assign stale_here = read_here && entry_version != (version ^ restart_here);

  // Reference: a post makes the update pending and replaces the one before.
  // Stage 1 consumes the update read in the cycle before, unless a newer
  // post came in the read cycle or in the consume cycle.
  logic            pending;
  logic            align_pending;
  logic            posted_at_read;
  logic            aligned_at_read;
  logic            written;
  csl_update_t     last_update;
  logic            update_due;
  csl_update_t     update_expected;
  logic            align_written;
  csl_align_post_t last_align;
  logic            align_due;
  csl_align_post_t align_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      align_pending <= 1'b0;
      version <= 1'b0;
      entry_version <= 1'b0;
      posted_at_read <= 1'b0;
      aligned_at_read <= 1'b0;
      read_before <= 1'b0;
      read_channel_before <= '0;
      written <= 1'b0;
      last_update <= '0;
      update_due <= 1'b0;
      update_expected <= '0;
      align_written <= 1'b0;
      last_align <= '0;
      align_due <= 1'b0;
      align_expected <= '0;
    end else begin
      if (post_here) begin
        pending <= 1'b1;
      end else if (drop_here || (prep_update_clear && prep_update_channel == tracked &&
                                 !posted_at_read)) begin
        pending <= 1'b0;
      end
      if (align_here) begin
        align_pending <= 1'b1;
      end else if (drop_here || stale_here ||
                   (prep_align_clear && prep_update_channel == tracked && !aligned_at_read)) begin
        align_pending <= 1'b0;
      end
      if (life_store_start && life_store_start_channel == tracked) begin
        version <= 1'b0;
      end else if (restart_here) begin
        version <= !version;
      end
      if (align_here) entry_version <= sync_track_align.align_version;
      posted_at_read <= post_here && read_here;
      aligned_at_read <= align_here && read_here;
      read_before <= sched_slot_valid;
      read_channel_before <= sched_slot_channel;
      if (post_here) begin
        written <= 1'b1;
        last_update <= loop_track_update;
      end
      if (align_here) begin
        align_written <= 1'b1;
        last_align <= sync_track_align;
      end
      update_due <= read_here && written;
      update_expected <= last_update;
      align_due <= read_here && align_written;
      align_expected <= last_align;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_one_pending : assert (!read_here || update_read_valid == pending);
      a_one_alignment : assert (!read_here || align_read_valid == (align_pending && !stale_here));
      a_latest_update : assert (!update_due || update_slot_entry_s1 == update_expected);
      a_latest_alignment : assert (!align_due || align_slot_entry_s1 == align_expected);
    end
  end

  // Induction helpers, copied at constant indices
  logic [CSL_CHANNELS-1:0] valid_copy;
  logic [CSL_CHANNELS-1:0] align_copy;

  for (genvar channel = 0; channel < CSL_CHANNELS; channel++) begin : g_copy
    assign valid_copy[channel] = u_dut.valid[channel];
    assign align_copy[channel] = u_dut.align_valid[channel];
  end

  always_comb begin
    if (rst_n) begin
      assert (valid_copy[tracked] == pending);
      assert (align_copy[tracked] == align_pending);
      assert (u_dut.align_version[tracked] == version);
      assert (u_dut.entry_version[tracked] == entry_version);
      assert (!written || u_dut.u_entry.u_rf.kept == last_update);
      assert (!align_written || u_dut.u_align.u_rf.kept == last_align);
      if (read_before && read_channel_before == tracked) begin
        assert (u_dut.posted_at_read == posted_at_read);
        assert (u_dut.align_posted_at_read == aligned_at_read);
      end else begin
        assert (!posted_at_read && !aligned_at_read);
      end
    end
  end

endmodule
