// Pending commits and committed values of one freely chosen channel against
// the rules of the specification
module csl_commit_file_fv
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
    input logic                                   life_read_abort
);

  logic               [  CSL_FIELDS-1:0] commit_read_mask;
  csl_commit_fields_t                    commit_slot_fields_s1;
  logic               [CSL_CHANNELS-1:0] commit_life_pending;

  csl_commit_file u_dut (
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
      .sched_read_channel      ({CSL_COMMIT_READS{sched_slot_channel}}),
      .life_read_apply         (life_read_apply),
      .life_read_abort         (life_read_abort),
      .commit_read_mask        (commit_read_mask),
      .commit_slot_fields_s1   (commit_slot_fields_s1),
      .commit_life_pending     (commit_life_pending),
      .commit_restart_pending  ()
  );

  // Channel and field picked freely at the start, then held. Flops with no
  // reset stand in for anyconst, which the SystemVerilog reader ignores.
  logic [CSL_CHANNEL_W-1:0] tracked;
  logic [              3:0] field;

  always_ff @(posedge clk) begin
    tracked <= tracked;
    field   <= field;
  end

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (32'(tracked) < CSL_CHANNELS);
    assume (32'(field) < CSL_FIELDS);
    assume (!(life_read_apply && life_read_abort));
  end

  // Events of the tracked channel
  logic commit_here;
  logic read_here;
  logic clear_here;

  assign commit_here = life_commit_write && life_commit_channel == tracked;
  assign read_here = sched_slot_valid && sched_slot_channel == tracked;
  assign clear_here = (read_here && (life_read_apply || life_read_abort)) ||
      (life_store_start && life_store_start_channel == tracked);

  // Reference: the field is pending from a commit naming it until an apply,
  // an abort or a start clears it, and a commit in the clearing cycle stays
  logic pending;
  logic pending_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_any <= 1'b0;
    end else begin
      if (commit_here && life_commit_mask[field]) begin
        pending <= 1'b1;
      end else if (clear_here) begin
        pending <= 1'b0;
      end
      if (commit_here && life_commit_mask != '0) begin
        pending_any <= 1'b1;
      end else if (clear_here) begin
        pending_any <= 1'b0;
      end
    end
  end

  // Reference values: the last commit of each field, whole
  csl_commit_fields_t                  last;
  logic               [CSL_FIELDS-1:0] written;
  csl_commit_fields_t                  expected;
  logic               [CSL_FIELDS-1:0] due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      due <= '0;
    end else begin
      if (commit_here) written <= written | life_commit_mask;
      due <= read_here ? written : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_here) begin
      if (life_commit_mask[CSL_FIELD_CARR_FREQ]) last.carr_freq <= life_commit_fields.carr_freq;
      if (life_commit_mask[CSL_FIELD_CODE_RATE]) last.code_rate <= life_commit_fields.code_rate;
      if (life_commit_mask[CSL_FIELD_CORR]) begin
        last.offset_early <= life_commit_fields.offset_early;
        last.offset_very_early <= life_commit_fields.offset_very_early;
      end
      if (life_commit_mask[CSL_FIELD_INTERVAL]) begin
        last.interval_epochs <= life_commit_fields.interval_epochs;
        last.align <= life_commit_fields.align;
        last.sum_shift <= life_commit_fields.sum_shift;
      end
      if (life_commit_mask[CSL_FIELD_INPUT_MODE]) last.one_bit <= life_commit_fields.one_bit;
      for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
        if (life_commit_mask[CSL_FIELD_LOOP+word]) begin
          last.loop_cfg[word] <= life_commit_fields.loop_cfg[word];
        end
      end
      if (life_commit_mask[CSL_FIELD_SYNC]) last.sync_cfg <= life_commit_fields.sync_cfg;
    end
    expected <= last;
  end

  // The stand-in register files keep the tracked channel's word
  always_comb begin
    assume (u_dut.u_carr_freq.u_rf.kept_addr == tracked);
    assume (u_dut.u_code_rate.u_rf.kept_addr == tracked);
    assume (u_dut.u_corr.u_rf.kept_addr == tracked);
    assume (u_dut.u_interval.u_rf.kept_addr == tracked);
    assume (u_dut.u_one_bit.u_rf.kept_addr == tracked);
    assume (u_dut.u_words.kept_addr == tracked);
  end

  csl_commit_fields_t read_fields;
  assign read_fields = commit_slot_fields_s1;

  always_comb begin
    if (rst_n) begin
      // Delivered exactly while pending: never lost, never twice
      a_mask_matches : assert (!read_here || commit_read_mask[field] == pending);
      a_pending_flag : assert (commit_life_pending[tracked] == pending_any);

      // The read returns the last value committed before the read cycle
      a_carr_freq :
      assert (!due[CSL_FIELD_CARR_FREQ] || read_fields.carr_freq == expected.carr_freq);
      a_code_rate :
      assert (!due[CSL_FIELD_CODE_RATE] || read_fields.code_rate == expected.code_rate);
      a_corr :
      assert (!due[CSL_FIELD_CORR] ||
                       (read_fields.offset_early == expected.offset_early &&
                        read_fields.offset_very_early == expected.offset_very_early));
      a_interval :
      assert (!due[CSL_FIELD_INTERVAL] ||
                           (read_fields.interval_epochs == expected.interval_epochs &&
                            read_fields.align == expected.align &&
                            read_fields.sum_shift == expected.sum_shift));
      a_input_mode : assert (!due[CSL_FIELD_INPUT_MODE] || read_fields.one_bit == expected.one_bit);
      for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
        assert (!due[CSL_FIELD_LOOP+word] || read_fields.loop_cfg[word] == expected.loop_cfg[word]);
      end
      a_sync : assert (!due[CSL_FIELD_SYNC] || read_fields.sync_cfg == expected.sync_cfg);
    end
  end

  // Induction helpers: the tracked mask and the kept words
  logic [CSL_CHANNELS-1:0][CSL_FIELDS-1:0] mask_copy;

  for (genvar channel = 0; channel < CSL_CHANNELS; channel++) begin : g_copy
    assign mask_copy[channel] = u_dut.mask[channel];
  end

  logic [CSL_FREQ_W-1:0] kept_carr_freq;
  logic [CSL_RATE_W-1:0] kept_code_rate;
  logic [2*CSL_OFFSET_W-1:0] kept_corr;
  logic [CSL_INTERVAL_W+$bits(csl_align_e)+CSL_SHIFT_W-1:0] kept_interval;
  logic kept_one_bit;
  logic [CSL_SYNC_CFG_W+$bits(csl_loop_cfg_t)-1:0] kept_words;
  csl_loop_cfg_t kept_loop;

  assign kept_carr_freq = u_dut.u_carr_freq.u_rf.kept;
  assign kept_code_rate = u_dut.u_code_rate.u_rf.kept;
  assign kept_corr = u_dut.u_corr.u_rf.kept;
  assign kept_interval = u_dut.u_interval.u_rf.kept;
  assign kept_one_bit = u_dut.u_one_bit.u_rf.kept;
  assign kept_words = u_dut.u_words.kept;
  assign kept_loop = kept_words[$bits(csl_loop_cfg_t)-1:0];

  always_comb begin
    if (rst_n) begin
      assert (mask_copy[tracked][field] == pending);
      assert ((mask_copy[tracked] != '0) == pending_any);
      assert (!written[CSL_FIELD_CARR_FREQ] || kept_carr_freq == last.carr_freq);
      assert (!written[CSL_FIELD_CODE_RATE] || kept_code_rate == last.code_rate);
      assert (!written[CSL_FIELD_CORR] || kept_corr == {last.offset_early, last.offset_very_early});
      assert (!written[CSL_FIELD_INTERVAL] ||
              kept_interval == {last.interval_epochs, last.align, last.sum_shift});
      assert (!written[CSL_FIELD_INPUT_MODE] || kept_one_bit == last.one_bit);
      for (int word = 0; word < CSL_LOOP_WORDS; word++) begin
        assert (!written[CSL_FIELD_LOOP+word] || kept_loop[word] == last.loop_cfg[word]);
      end
      assert (!written[CSL_FIELD_SYNC] || kept_words[$bits(
          csl_loop_cfg_t
      )+:CSL_SYNC_CFG_W] == last.sync_cfg);
    end
  end

endmodule
