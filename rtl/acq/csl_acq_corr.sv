// The 512 complex correlators of the search. A tap register holds the code
// entries of 512 consecutive half-entry hypotheses and shifts by one per
// sample. At the end of a coherent interval the sums move to a holding bank,
// which drains one hypothesis per cycle while the next interval runs. Copies
// of the taps taken after the prefill and at sample 512 of each pass load the
// next pass in one cycle.
module csl_acq_corr
  import csl_pkg::*;
  import csl_acq_pkg::*;
#(
    // Fewer correlators give a block small enough to lay out alone, and must be
    // a power of two so that the drain index wraps at the last one
    parameter int unsigned HYPS = CSL_ACQ_HYPS
) (
    input logic clk,
    input logic rst_n,

    // Wiped samples
    input csl_acq_tag_t                      feed_corr_tag,
    input logic signed  [CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_i,
    input logic signed  [CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_q,

    // Code entries
    output logic read_advance,
    input  logic read_ready,
    input  logic read_bit,

    // Prefill and pass control
    input  logic ctrl_corr_prefill,
    input  logic ctrl_corr_stop,
    output logic corr_ctrl_prefilled,
    output logic corr_ctrl_pass_end,

    output csl_acq_drain_t corr_power_drain
);

  localparam int unsigned HYP_INDEX_W = $clog2(HYPS);

  typedef logic signed [CSL_ACQ_COH_SUM_W-1:0] sum_t;

  // Broadcast stage
  // Zeroed samples arrive with zero wipe values, so the flag is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  csl_acq_tag_t                      tag_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed  [CSL_ACQ_WIPE_W-1:0] wipe_i_b;
  logic signed  [CSL_ACQ_WIPE_W-1:0] wipe_q_b;
  logic signed  [CSL_ACQ_WIPE_W-1:0] wipe_i_neg_b;
  logic signed  [CSL_ACQ_WIPE_W-1:0] wipe_q_neg_b;
  logic                              sample;
  logic                              move;

  // Taps
  logic         [          HYPS-1:0] taps;
  logic         [          HYPS-1:0] taps_next_pass;
  logic         [          HYPS-1:0] taps_first_pass;
  logic                              prefilling;
  logic         [     HYP_INDEX_W:0] prefill_count;
  logic                              prefill_shift;
  logic                              shift;
  logic                              load;
  logic                              load_first;

  // Holding bank
  sum_t                              acc_i               [HYPS];
  sum_t                              acc_q               [HYPS];
  sum_t                              hold_i              [HYPS];
  sum_t                              hold_q              [HYPS];
  logic                              draining;
  logic         [   HYP_INDEX_W-1:0] drain_index;
  logic                              hold_first_interval;
  logic                              hold_last_interval;
  logic                              hold_job_last;
  logic         [ CSL_ACQ_HYP_W-1:0] hold_base;
  logic         [ CSL_ACQ_BIN_W-1:0] hold_bin;

  // Broadcast registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_b        <= '0;
      wipe_i_b     <= '0;
      wipe_q_b     <= '0;
      wipe_i_neg_b <= '0;
      wipe_q_neg_b <= '0;
    end else begin
      tag_b        <= ctrl_corr_stop ? '0 : feed_corr_tag;
      wipe_i_b     <= feed_corr_wipe_i;
      wipe_q_b     <= feed_corr_wipe_q;
      wipe_i_neg_b <= -feed_corr_wipe_i;
      wipe_q_neg_b <= -feed_corr_wipe_q;
    end
  end

  assign sample = tag_b.valid;
  assign move = sample && tag_b.last;

  // Prefill of the first pass, 512 entries from the period start
  assign prefill_shift = prefilling && read_ready;
  assign shift = sample || prefill_shift;
  assign read_advance = shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefilling          <= 1'b0;
      prefill_count       <= '0;
      corr_ctrl_prefilled <= 1'b0;
      corr_ctrl_pass_end  <= 1'b0;
      load                <= 1'b0;
      load_first          <= 1'b0;
    end else begin
      corr_ctrl_prefilled <= 1'b0;
      corr_ctrl_pass_end  <= sample && tag_b.pass_last && !ctrl_corr_stop;
      load                <= sample && tag_b.pass_last && !ctrl_corr_stop;
      load_first          <= tag_b.next_from_first;
      if (ctrl_corr_stop) begin
        prefilling <= 1'b0;
      end else if (ctrl_corr_prefill) begin
        prefilling    <= 1'b1;
        prefill_count <= '0;
      end else if (prefill_shift) begin
        prefill_count <= prefill_count + 1'b1;
        if (prefill_count == (HYP_INDEX_W + 1)'(HYPS - 1)) begin
          prefilling          <= 1'b0;
          corr_ctrl_prefilled <= 1'b1;
        end
      end
    end
  end

  // Tap register and its copies
  always_ff @(posedge clk) begin
    if (load) begin
      taps <= load_first ? taps_first_pass : taps_next_pass;
    end else if (shift) begin
      taps <= {read_bit, taps[HYPS-1:1]};
    end
    if (sample && tag_b.copy_next) taps_next_pass <= taps;
    if (corr_ctrl_prefilled) taps_first_pass <= taps;
  end

  // Correlators
  for (genvar hyp = 0; hyp < HYPS; hyp++) begin : g_corr
    sum_t term_i;
    sum_t term_q;
    sum_t acc_i_next;
    sum_t acc_q_next;

    assign term_i = taps[hyp] ? sum_t'(wipe_i_neg_b) : sum_t'(wipe_i_b);
    assign term_q = taps[hyp] ? sum_t'(wipe_q_neg_b) : sum_t'(wipe_q_b);
    assign acc_i_next = acc_i[hyp] + term_i;
    assign acc_q_next = acc_q[hyp] + term_q;

    // The sums restart from zero after each move rather than through a mux
    // on the adder input, which keeps the wide-fanout interval flag off the
    // add path
    always_ff @(posedge clk) begin
      if (ctrl_corr_prefill || move) begin
        acc_i[hyp] <= '0;
        acc_q[hyp] <= '0;
      end else if (sample) begin
        acc_i[hyp] <= acc_i_next;
        acc_q[hyp] <= acc_q_next;
      end
    end

    // Holding bank, shifted toward entry 0 while it drains
    if (hyp == HYPS - 1) begin : g_hold_end
      always_ff @(posedge clk) begin
        if (move) begin
          hold_i[hyp] <= acc_i_next;
          hold_q[hyp] <= acc_q_next;
        end
      end
    end else begin : g_hold
      always_ff @(posedge clk) begin
        if (move) begin
          hold_i[hyp] <= acc_i_next;
          hold_q[hyp] <= acc_q_next;
        end else if (draining) begin
          hold_i[hyp] <= hold_i[hyp+1];
          hold_q[hyp] <= hold_q[hyp+1];
        end
      end
    end
  end

  // Drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining    <= 1'b0;
      drain_index <= '0;
    end else if (ctrl_corr_stop) begin
      draining <= 1'b0;
    end else if (move) begin
      draining    <= 1'b1;
      drain_index <= '0;
    end else if (draining) begin
      drain_index <= drain_index + 1'b1;
      if (drain_index == '1) draining <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      hold_first_interval <= tag_b.first_interval;
      hold_last_interval  <= tag_b.last_interval;
      hold_job_last       <= tag_b.job_last;
      hold_base           <= tag_b.base;
      hold_bin            <= tag_b.bin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_power_drain <= '0;
    end else begin
      corr_power_drain.valid          <= draining && !ctrl_corr_stop;
      corr_power_drain.first_interval <= hold_first_interval;
      corr_power_drain.last_interval  <= hold_last_interval;
      corr_power_drain.job_last       <= hold_job_last && hold_last_interval && drain_index == '1;
      corr_power_drain.hyp            <= hold_base + CSL_ACQ_HYP_W'(drain_index);
      corr_power_drain.bin            <= hold_bin;
      corr_power_drain.sum_i          <= hold_i[0];
      corr_power_drain.sum_q          <= hold_q[0];
    end
  end

endmodule
