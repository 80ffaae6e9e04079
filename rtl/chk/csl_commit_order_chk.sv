// Pending commit checks against a copy of every channel's field mask
module csl_commit_order_chk
  import csl_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        life_commit_write,
    input logic              [     CSL_CHANNEL_W-1:0] life_commit_channel,
    input logic              [        CSL_FIELDS-1:0] life_commit_mask,
    input logic                                        life_store_start,
    input logic              [     CSL_CHANNEL_W-1:0] life_store_start_channel,
    input logic                                        sched_slot_valid,
    input logic              [     CSL_CHANNEL_W-1:0] sched_slot_channel,
    input logic                                        life_read_apply,
    input logic                                        life_read_abort,
    input logic              [        CSL_FIELDS-1:0] commit_read_mask,
    input logic              [      CSL_CHANNELS-1:0] commit_life_pending
);

  // A field is pending from the commit naming it until an apply, an abort
  // or a start clears it, and a commit in the clearing cycle stays pending
  logic [CSL_CHANNELS-1:0][CSL_FIELDS-1:0] pending;
  logic [CSL_CHANNELS-1:0]                 pending_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
        logic clear;
        logic merge;
        clear = (sched_slot_valid && sched_slot_channel == CSL_CHANNEL_W'(channel) &&
                 (life_read_apply || life_read_abort)) ||
            (life_store_start && life_store_start_channel == CSL_CHANNEL_W'(channel));
        merge = life_commit_write && life_commit_channel == CSL_CHANNEL_W'(channel);
        if (clear || merge) begin
          pending[channel] <= (clear ? '0 : pending[channel]) | (merge ? life_commit_mask : '0);
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < CSL_CHANNELS; channel++) begin
      pending_any[channel] = pending[channel] != '0;
    end
  end

  // Every pending field is read out by exactly one apply
  read_returns_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS |->
      commit_read_mask == pending[sched_slot_channel]);

  pending_flags_match :
  assert property (@(posedge clk) disable iff (!rst_n) commit_life_pending == pending_any);

endmodule

bind csl_commit_file csl_commit_order_chk u_csl_commit_order_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .life_commit_write       (life_commit_write),
    .life_commit_channel     (life_commit_channel),
    .life_commit_mask        (life_commit_mask),
    .life_store_start        (life_store_start),
    .life_store_start_channel(life_store_start_channel),
    .sched_slot_valid        (sched_slot_valid),
    .sched_slot_channel      (sched_slot_channel),
    .life_read_apply         (life_read_apply),
    .life_read_abort         (life_read_abort),
    .commit_read_mask        (commit_read_mask),
    .commit_life_pending     (commit_life_pending)
);
