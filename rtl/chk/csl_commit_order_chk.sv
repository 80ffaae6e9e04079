// Pending commit checks against a copy of every channel's field mask and
// committed values
module csl_commit_order_chk
  import csl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   life_commit_write,
    input logic               [CSL_CHANNEL_W-1:0] life_commit_channel,
    input logic               [   CSL_FIELDS-1:0] life_commit_mask,
    input csl_commit_fields_t                     life_commit_fields,
    input logic                                   life_store_start,
    input logic               [CSL_CHANNEL_W-1:0] life_store_start_channel,
    input logic                                   sched_slot_valid,
    input logic               [CSL_CHANNEL_W-1:0] sched_slot_channel,
    input logic                                   life_read_apply,
    input logic                                   life_read_abort,
    input logic               [   CSL_FIELDS-1:0] commit_read_mask,
    input csl_commit_fields_t                     commit_slot_fields_s1,
    input logic               [ CSL_CHANNELS-1:0] commit_life_pending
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

  // Last committed value of every field, and which fields were ever written
  csl_commit_fields_t [CSL_CHANNELS-1:0] last;
  logic [CSL_CHANNELS-1:0][CSL_FIELDS-1:0] written;
  csl_commit_fields_t expected;
  logic [CSL_FIELDS-1:0] due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      due <= '0;
    end else begin
      if (life_commit_write && 32'(life_commit_channel) < CSL_CHANNELS) begin
        written[life_commit_channel] <= written[life_commit_channel] | life_commit_mask;
      end
      due <= sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS ?
          written[sched_slot_channel] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (life_commit_write && 32'(life_commit_channel) < CSL_CHANNELS) begin
      if (life_commit_mask[CSL_FIELD_CARR_FREQ]) begin
        last[life_commit_channel].carr_freq <= life_commit_fields.carr_freq;
      end
      if (life_commit_mask[CSL_FIELD_CODE_RATE]) begin
        last[life_commit_channel].code_rate <= life_commit_fields.code_rate;
      end
      if (life_commit_mask[CSL_FIELD_CORR]) begin
        last[life_commit_channel].offset_early <= life_commit_fields.offset_early;
        last[life_commit_channel].offset_very_early <= life_commit_fields.offset_very_early;
      end
      if (life_commit_mask[CSL_FIELD_INTERVAL]) begin
        last[life_commit_channel].interval_epochs <= life_commit_fields.interval_epochs;
        last[life_commit_channel].align <= life_commit_fields.align;
        last[life_commit_channel].sum_shift <= life_commit_fields.sum_shift;
      end
      if (life_commit_mask[CSL_FIELD_INPUT_MODE]) begin
        last[life_commit_channel].one_bit <= life_commit_fields.one_bit;
      end
      for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
        if (life_commit_mask[CSL_FIELD_LOOP+word]) begin
          last[life_commit_channel].loop_cfg[word] <= life_commit_fields.loop_cfg[word];
        end
      end
      if (life_commit_mask[CSL_FIELD_SYNC]) begin
        last[life_commit_channel].sync_cfg <= life_commit_fields.sync_cfg;
      end
      if (life_commit_mask[CSL_FIELD_SHAPE]) begin
        last[life_commit_channel].shape <= life_commit_fields.shape;
      end
    end
    if (sched_slot_valid && 32'(sched_slot_channel) < CSL_CHANNELS) begin
      expected <= last[sched_slot_channel];
    end
  end

  // The read returns the last value committed before the read cycle
  logic [CSL_FIELDS-1:0] field_match;

  always_comb begin
    field_match = '1;
    field_match[CSL_FIELD_CARR_FREQ] = commit_slot_fields_s1.carr_freq == expected.carr_freq;
    field_match[CSL_FIELD_CODE_RATE] = commit_slot_fields_s1.code_rate == expected.code_rate;
    field_match[CSL_FIELD_CORR] = commit_slot_fields_s1.offset_early == expected.offset_early &&
        commit_slot_fields_s1.offset_very_early == expected.offset_very_early;
    field_match[CSL_FIELD_INTERVAL] =
        commit_slot_fields_s1.interval_epochs == expected.interval_epochs &&
        commit_slot_fields_s1.align == expected.align &&
        commit_slot_fields_s1.sum_shift == expected.sum_shift;
    field_match[CSL_FIELD_INPUT_MODE] = commit_slot_fields_s1.one_bit == expected.one_bit;
    for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
      field_match[CSL_FIELD_LOOP+word] =
          commit_slot_fields_s1.loop_cfg[word] == expected.loop_cfg[word];
    end
    field_match[CSL_FIELD_SYNC]  = commit_slot_fields_s1.sync_cfg == expected.sync_cfg;
    field_match[CSL_FIELD_SHAPE] = commit_slot_fields_s1.shape == expected.shape;
  end

  read_returns_last_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (due & ~field_match) == '0);

endmodule

bind csl_commit_file csl_commit_order_chk u_csl_commit_order_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .life_commit_write       (life_commit_write),
    .life_commit_channel     (life_commit_channel),
    .life_commit_mask        (life_commit_mask),
    .life_commit_fields      (life_commit_fields),
    .life_store_start        (life_store_start),
    .life_store_start_channel(life_store_start_channel),
    .sched_slot_valid        (sched_slot_valid),
    .sched_slot_channel      (sched_slot_channel),
    .life_read_apply         (life_read_apply),
    .life_read_abort         (life_read_abort),
    .commit_read_mask        (commit_read_mask),
    .commit_slot_fields_s1   (commit_slot_fields_s1),
    .commit_life_pending     (commit_life_pending)
);
