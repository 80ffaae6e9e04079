// Histograms of the raw 4-bit codes of I and Q over each servo window.
// The counts are latched for the host after the last sample of the window
// and restart from zero.
module csl_ic_hist
  import csl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     front_hist_valid_s1,
    input  logic                                     front_hist_window_last_s1,
    input  logic [     CSL_FE_W-1:0]                 front_hist_code_i_s1,
    input  logic [     CSL_FE_W-1:0]                 front_hist_code_q_s1,
    output logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] hist_host_i,
    output logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] hist_host_q
);

  logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] count_i;
  logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] count_q;
  logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] count_i_next;
  logic [CSL_HIST_BINS-1:0][CSL_HIST_W-1:0] count_q_next;

  for (genvar bin = 0; bin < CSL_HIST_BINS; bin++) begin : g_bin
    assign count_i_next[bin] = count_i[bin] + CSL_HIST_W'(front_hist_code_i_s1 == CSL_FE_W'(bin));
    assign count_q_next[bin] = count_q[bin] + CSL_HIST_W'(front_hist_code_q_s1 == CSL_FE_W'(bin));
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_i <= '0;
      count_q <= '0;
    end else if (front_hist_valid_s1) begin
      if (front_hist_window_last_s1) begin
        count_i <= '0;
        count_q <= '0;
      end else begin
        count_i <= count_i_next;
        count_q <= count_q_next;
      end
    end
  end

  // Window results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_host_i <= '0;
      hist_host_q <= '0;
    end else if (front_hist_valid_s1 && front_hist_window_last_s1) begin
      hist_host_i <= count_i_next;
      hist_host_q <= count_q_next;
    end
  end

endmodule
