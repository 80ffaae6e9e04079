// Pending commits of one freely chosen channel and field against the rules
// of the specification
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
      .life_read_apply         (life_read_apply),
      .life_read_abort         (life_read_abort),
      .commit_read_mask        (commit_read_mask),
      .commit_slot_fields_s1   (commit_slot_fields_s1),
      .commit_life_pending     (commit_life_pending)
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
  logic       pending;
  logic       pending_any;
  logic       carr_written;
  logic [7:0] carr_last;
  logic       word_written;
  logic [7:0] word_last;
  logic       read_before;
  logic       carr_due;
  logic [7:0] carr_expected;
  logic       word_due;
  logic [7:0] word_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_any <= 1'b0;
      carr_written <= 1'b0;
      carr_last <= '0;
      word_written <= 1'b0;
      word_last <= '0;
      read_before <= 1'b0;
      carr_due <= 1'b0;
      carr_expected <= '0;
      word_due <= 1'b0;
      word_expected <= '0;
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
      if (commit_here && life_commit_mask[CSL_FIELD_CARR_FREQ]) begin
        carr_written <= 1'b1;
        carr_last <= life_commit_fields.carr_freq[7:0];
      end
      if (commit_here && life_commit_mask[CSL_FIELD_LOOP]) begin
        word_written <= 1'b1;
        word_last <= life_commit_fields.loop_cfg[0][7:0];
      end
      read_before <= read_here;
      carr_due <= read_here && carr_written;
      carr_expected <= carr_last;
      word_due <= read_here && word_written;
      word_expected <= word_last;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Delivered exactly while pending: never lost, never twice
      a_mask_matches : assert (!read_here || commit_read_mask[field] == pending);
      a_pending_flag : assert (commit_life_pending[tracked] == pending_any);
      // The read returns the last value committed before the read cycle
      a_carr_value : assert (!carr_due || commit_slot_fields_s1.carr_freq[7:0] == carr_expected);
      a_word_value : assert (!word_due || commit_slot_fields_s1.loop_cfg[0][7:0] == word_expected);
    end
  end

  // Induction helpers: the tracked words of the flops and register files,
  // copied at constant indices
  logic [CSL_CHANNELS-1:0][CSL_FIELDS-1:0] mask_copy;
  logic [CSL_CHANNELS-1:0][           7:0] carr_copy;
  logic [CSL_CHANNELS-1:0][           7:0] word_copy;

  for (genvar channel = 0; channel < CSL_CHANNELS; channel++) begin : g_copy
    assign mask_copy[channel] = u_dut.mask[channel];
    assign carr_copy[channel] = u_dut.u_carr_freq.u_rf.mem[channel];
    assign word_copy[channel] = u_dut.u_words.mem[channel];
  end

  always_comb begin
    if (rst_n) begin
      assert (mask_copy[tracked][field] == pending);
      assert ((mask_copy[tracked] != '0) == pending_any);
      assert (!carr_written || carr_copy[tracked] == carr_last);
      assert (!word_written || word_copy[tracked] == word_last);
    end
  end

endmodule
