// Detection statistics of a job: four distinct peaks and the floor sum over
// every valid cell. Each cell is compared in its own cycle with a ranked
// list of eight kept cells: a stronger or equal kept neighbour drops it,
// otherwise it removes its kept neighbours and takes its place by power. The
// first four places are the peaks. The floor adds its low 32 bits in one
// cycle and the carry into the high bits in the next.
module csl_acq_detect
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input csl_acq_cell_t power_detect_cell,

    // Job setup, held for the job
    input logic                          ctrl_detect_clear,
    input logic [     CSL_ACQ_LEN_W:0]   ctrl_detect_period,
    input logic [CSL_ACQ_SEP_HYPS_W-1:0] ctrl_detect_sep_hyps,
    input logic [CSL_ACQ_SEP_BINS_W-1:0] ctrl_detect_sep_bins,

    output csl_acq_peak_t [  CSL_ACQ_PEAKS-1:0] detect_ctrl_peaks,
    output logic          [CSL_ACQ_FLOOR_W-1:0] detect_ctrl_floor,
    output logic                                detect_ctrl_done
);

  localparam int unsigned FLOOR_HIGH_W = CSL_ACQ_FLOOR_W - CSL_ACQ_POWER_W;
  localparam int unsigned LIST = CSL_ACQ_PEAK_LIST;
  localparam int unsigned PLACE_W = $clog2(LIST + 2);
  localparam int unsigned DISTANCE_W = CSL_ACQ_LEN_W + 1;

  csl_acq_peak_t [LIST-1:0] peaks;
  logic [LIST-1:0] filled;
  csl_acq_peak_t [LIST-1:0] peaks_next;
  logic [LIST-1:0] filled_next;
  csl_acq_peak_t incoming;
  logic take;
  logic [DISTANCE_W-1:0] far;

  // Comparison with the kept cells
  logic [LIST-1:0] near;
  logic [LIST-1:0] stronger;
  logic [LIST-1:0] kept;
  logic dropped;
  logic [PLACE_W-1:0] rank;
  logic [PLACE_W-1:0] kept_ahead[LIST];

  logic [CSL_ACQ_POWER_W-1:0] floor_low;
  logic [FLOOR_HIGH_W-1:0] floor_high;
  logic [CSL_ACQ_POWER_W:0] floor_low_sum;
  logic floor_carry;
  logic last_seen;

  assign take = power_detect_cell.valid && power_detect_cell.counted;
  assign incoming = '{
          hyp: power_detect_cell.hyp,
          bin: power_detect_cell.bin,
          power: power_detect_cell.power
      };

  // Distances at or above this one are near across the code wrap
  always_ff @(posedge clk) begin
    far <= ctrl_detect_period - DISTANCE_W'(ctrl_detect_sep_hyps);
  end

  // Neighbours and powers
  for (genvar place = 0; place < LIST; place++) begin : g_compare
    logic [DISTANCE_W-1:0] up;
    logic [DISTANCE_W-1:0] down;
    logic [DISTANCE_W-1:0] distance;
    logic [CSL_ACQ_BIN_W-1:0] bin_distance;

    assign up = DISTANCE_W'(incoming.hyp) - DISTANCE_W'(peaks[place].hyp);
    assign down = DISTANCE_W'(peaks[place].hyp) - DISTANCE_W'(incoming.hyp);
    assign distance = up[DISTANCE_W-1] ? down : up;
    assign bin_distance = incoming.bin >= peaks[place].bin ? incoming.bin - peaks[place].bin :
        peaks[place].bin - incoming.bin;

    assign near[place] = filled[place] &&
        (distance <= DISTANCE_W'(ctrl_detect_sep_hyps) || distance >= far) &&
        bin_distance <= CSL_ACQ_BIN_W'(ctrl_detect_sep_bins);
    assign stronger[place] = filled[place] && peaks[place].power >= incoming.power;
    assign kept[place] = filled[place] && !stronger[place] && !near[place];
  end

  assign dropped = |(near & stronger);

  // The stronger places form a prefix of the list, so the incoming cell
  // goes in behind them and the weaker kept ones close up after it
  always_comb begin
    rank = '0;
    for (int place = 0; place < LIST; place++) rank = rank + PLACE_W'(stronger[place]);
    kept_ahead[0] = '0;
    for (int place = 1; place < LIST; place++) begin
      kept_ahead[place] = kept_ahead[place-1] + PLACE_W'(kept[place-1]);
    end
  end

  always_comb begin
    peaks_next  = '0;
    filled_next = '0;
    for (int place = 0; place < LIST; place++) begin
      if (PLACE_W'(place) < rank) begin
        peaks_next[place]  = peaks[place];
        filled_next[place] = 1'b1;
      end else if (PLACE_W'(place) == rank) begin
        peaks_next[place]  = incoming;
        filled_next[place] = 1'b1;
      end
    end
    for (int place = 0; place < LIST; place++) begin
      for (int slot = 0; slot < LIST; slot++) begin
        if (kept[place] && rank + PLACE_W'(1) + kept_ahead[place] == PLACE_W'(slot)) begin
          peaks_next[slot]  = peaks[place];
          filled_next[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks  <= '0;
      filled <= '0;
    end else if (ctrl_detect_clear) begin
      peaks  <= '0;
      filled <= '0;
    end else if (take && !dropped) begin
      peaks  <= peaks_next;
      filled <= filled_next;
    end
  end

  // Floor sum
  assign floor_low_sum = {1'b0, floor_low} + {1'b0, power_detect_cell.power};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_low   <= '0;
      floor_high  <= '0;
      floor_carry <= 1'b0;
    end else if (ctrl_detect_clear) begin
      floor_low   <= '0;
      floor_high  <= '0;
      floor_carry <= 1'b0;
    end else begin
      floor_carry <= take && floor_low_sum[CSL_ACQ_POWER_W];
      if (take) floor_low <= floor_low_sum[CSL_ACQ_POWER_W-1:0];
      floor_high <= floor_high + FLOOR_HIGH_W'(floor_carry);
    end
  end

  // Done once the last cell's carry has landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen        <= 1'b0;
      detect_ctrl_done <= 1'b0;
    end else begin
      last_seen        <= power_detect_cell.job_last && !ctrl_detect_clear;
      detect_ctrl_done <= last_seen && !ctrl_detect_clear;
    end
  end

  assign detect_ctrl_peaks = peaks[CSL_ACQ_PEAKS-1:0];
  assign detect_ctrl_floor = {floor_high, floor_low};

endmodule
