// Snapshot feed of the search. For one pass it issues snapshot samples
// 0 to 2 Le Nc M - 1, one per cycle, reads a snapshot word every four
// samples, and wipes each sample with the bin NCO through the 32-phase
// carrier table. The tag that travels with each sample tells the correlators
// where intervals and the pass end.
module csl_acq_feed
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass setup, held by the controller for the whole pass
    input  logic                          ctrl_feed_start,
    input  logic                          ctrl_feed_stop,
    input  logic [       CSL_ACQ_LEN_W:0] ctrl_feed_period,
    input  logic [     CSL_ACQ_COH_W-1:0] ctrl_feed_coherent,
    input  logic [  CSL_ACQ_NONCOH_W-1:0] ctrl_feed_noncoherent,
    input  logic [        CSL_FREQ_W-1:0] ctrl_feed_freq,
    input  logic [     CSL_ACQ_HYP_W-1:0] ctrl_feed_base,
    input  logic [     CSL_ACQ_BIN_W-1:0] ctrl_feed_bin,
    input  logic                          ctrl_feed_next_from_first,
    input  logic                          ctrl_feed_job_last,
    input  logic [CSL_ACQ_SNAP_LEN_W-1:0] ctrl_feed_snap_len,
    output logic                          feed_ctrl_issued,

    // Snapshot reads
    output logic                           feed_snap_en,
    output logic [CSL_ACQ_SNAP_ADDR_W-1:0] feed_snap_addr,
    input  logic [CSL_ACQ_SNAP_WORD_W-1:0] snap_feed_rdata,

    // Wiped samples
    output csl_acq_tag_t                      feed_corr_tag,
    output logic signed  [CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_i,
    output logic signed  [CSL_ACQ_WIPE_W-1:0] feed_corr_wipe_q
);

  typedef logic signed [CSL_ACQ_MAG_W+1:0] value_t;
  typedef logic signed [CSL_ACQ_WIPE_W-1:0] wipe_t;

  logic                                running;
  logic         [ CSL_ACQ_INDEX_W-1:0] index;
  logic         [     CSL_ACQ_LEN_W:0] in_period;
  logic         [   CSL_ACQ_COH_W-1:0] period;
  logic         [CSL_ACQ_NONCOH_W-1:0] interval;
  logic         [      CSL_FREQ_W-1:0] phase;
  logic                                period_end;
  logic                                interval_end;
  logic                                pass_end;
  csl_acq_tag_t                        tag_issue;

  // Read stage
  csl_acq_tag_t                        tag_r;
  logic         [  CSL_ACQ_LANE_W-1:0] lane_r;
  logic         [CSL_CARR_TABLE_W-1:0] table_r;

  // Wipe stage
  csl_acq_tag_t                        tag_w;
  logic         [CSL_ACQ_SAMPLE_W-1:0] sample_w;
  logic         [CSL_CARR_TABLE_W-1:0] table_w;
  csl_carrier_t                        cos_w;
  csl_carrier_t                        sin_w;
  value_t                              value_i;
  value_t                              value_q;
  wipe_t                               wipe_i;
  wipe_t                               wipe_q;

  // Odd value 2 m + 1 with the sample's sign
  function automatic value_t sample_value(input logic sign, input logic [CSL_ACQ_MAG_W-1:0] level);
    value_t odd;
    odd = value_t'({level, 1'b1});
    return sign ? -odd : odd;
  endfunction

  // Position in the pass
  assign period_end = in_period == ctrl_feed_period - (CSL_ACQ_LEN_W + 1)'(1);
  assign interval_end = period_end && period == ctrl_feed_coherent - CSL_ACQ_COH_W'(1);
  assign pass_end = interval_end && interval == ctrl_feed_noncoherent - CSL_ACQ_NONCOH_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      index     <= '0;
      in_period <= '0;
      period    <= '0;
      interval  <= '0;
      phase     <= '0;
    end else if (ctrl_feed_stop) begin
      running <= 1'b0;
    end else if (ctrl_feed_start) begin
      running   <= 1'b1;
      index     <= '0;
      in_period <= '0;
      period    <= '0;
      interval  <= '0;
      phase     <= '0;
    end else if (running) begin
      index <= index + CSL_ACQ_INDEX_W'(1);
      phase <= phase + ctrl_feed_freq;
      if (pass_end) running <= 1'b0;
      if (period_end) begin
        in_period <= '0;
        if (interval_end) begin
          period   <= '0;
          interval <= interval + CSL_ACQ_NONCOH_W'(1);
        end else begin
          period <= period + CSL_ACQ_COH_W'(1);
        end
      end else begin
        in_period <= in_period + (CSL_ACQ_LEN_W + 1)'(1);
      end
    end
  end

  assign feed_ctrl_issued = running && pass_end;

  // Issue tag
  always_comb begin
    tag_issue                 = '0;
    tag_issue.valid           = running;
    tag_issue.zero            = index >= CSL_ACQ_INDEX_W'(ctrl_feed_snap_len);
    tag_issue.last            = interval_end;
    tag_issue.pass_last       = pass_end;
    tag_issue.copy_next       = index == CSL_ACQ_INDEX_W'(CSL_ACQ_HYPS);
    tag_issue.next_from_first = ctrl_feed_next_from_first;
    tag_issue.first_interval  = interval == '0;
    tag_issue.last_interval   = interval == ctrl_feed_noncoherent - CSL_ACQ_NONCOH_W'(1);
    tag_issue.job_last        = ctrl_feed_job_last;
    tag_issue.base            = ctrl_feed_base;
    tag_issue.bin             = ctrl_feed_bin;
  end

  // Snapshot word every four samples
  assign feed_snap_en   = running && index[CSL_ACQ_LANE_W-1:0] == '0 && !tag_issue.zero;
  assign feed_snap_addr = index[CSL_ACQ_SNAP_ADDR_W+CSL_ACQ_LANE_W-1:CSL_ACQ_LANE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_r <= '0;
      tag_w <= '0;
    end else begin
      tag_r <= ctrl_feed_stop ? '0 : tag_issue;
      tag_w <= ctrl_feed_stop ? '0 : tag_r;
    end
  end

  always_ff @(posedge clk) begin
    lane_r   <= index[CSL_ACQ_LANE_W-1:0];
    table_r  <= phase[CSL_FREQ_W-1-:CSL_CARR_TABLE_W];
    sample_w <= snap_feed_rdata[CSL_ACQ_SAMPLE_W*lane_r+:CSL_ACQ_SAMPLE_W];
    table_w  <= table_r;
  end

  // Wipe-off with the conjugate replica
  always_comb begin
    csl_carrier_t cos_first;
    csl_carrier_t sin_first;
    cos_first = csl_carr_cos(table_w[2:0]);
    sin_first = csl_carr_sin(table_w[2:0]);
    case (table_w[4:3])
      2'd0: begin
        cos_w = cos_first;
        sin_w = sin_first;
      end
      2'd1: begin
        cos_w = -sin_first;
        sin_w = cos_first;
      end
      2'd2: begin
        cos_w = -cos_first;
        sin_w = -sin_first;
      end
      default: begin
        cos_w = sin_first;
        sin_w = -cos_first;
      end
    endcase
  end

  assign value_i = sample_value(sample_w[3], sample_w[2:0]);
  assign value_q = sample_value(sample_w[7], sample_w[6:4]);
  // Operands are widened first so that no product is formed at the narrow
  // width of a sample
  always_comb begin
    wipe_t wide_i;
    wipe_t wide_q;
    wipe_t wide_cos;
    wipe_t wide_sin;
    wide_i   = wipe_t'(value_i);
    wide_q   = wipe_t'(value_q);
    wide_cos = wipe_t'(cos_w);
    wide_sin = wipe_t'(sin_w);
    wipe_i   = wide_i * wide_cos + wide_q * wide_sin;
    wipe_q   = wide_q * wide_cos - wide_i * wide_sin;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_corr_tag    <= '0;
      feed_corr_wipe_i <= '0;
      feed_corr_wipe_q <= '0;
    end else begin
      feed_corr_tag    <= ctrl_feed_stop ? '0 : tag_w;
      feed_corr_wipe_i <= tag_w.zero ? '0 : wipe_i;
      feed_corr_wipe_q <= tag_w.zero ? '0 : wipe_q;
    end
  end

endmodule
