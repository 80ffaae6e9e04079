// Detection statistics of a job: four distinct peaks and the floor sum over
// every valid cell. Each cell is compared with a ranked list of eight kept
// cells: a stronger or equal kept neighbour drops it, otherwise it removes
// its kept neighbours and takes its place by power. The first four places
// are the peaks. The floor adds its low 32 bits in one cycle and the carry
// into the high bits in the next.
module csl_acq_detect
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input csl_acq_cell_t power_detect_cell,

    // Job setup, held for the job
    input logic                          ctrl_detect_clear,
    input logic [       CSL_ACQ_LEN_W:0] ctrl_detect_period,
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

  logic [DISTANCE_W-1:0] far;

  // Kept cells
  csl_acq_peak_t [LIST-1:0] peaks;
  logic [LIST-1:0] filled;
  csl_acq_peak_t [LIST-1:0] peaks_next;
  logic [LIST-1:0] filled_next;

  // Arriving cell and its relations to the kept cells and the pending one
  csl_acq_peak_t arriving;
  logic arriving_take;
  logic [LIST-1:0] arriving_near;
  logic [LIST-1:0] arriving_weaker;
  logic arriving_near_pending;
  logic arriving_weaker_pending;

  // Pending cell, placed this cycle from relations found in the last one
  csl_acq_peak_t pending;
  logic pending_take;
  logic [LIST-1:0] pending_near;
  logic [LIST-1:0] pending_weaker;
  logic [LIST-1:0] near;
  logic [LIST-1:0] stronger;
  logic [LIST-1:0] kept;
  logic dropped;
  logic placed;
  logic [PLACE_W-1:0] rank;
  logic [PLACE_W-1:0] kept_ahead[LIST];
  logic [LIST-1:0] from_kept[LIST];
  logic [LIST-1:0] from_place[LIST];
  logic [LIST-1:0] from_pending;
  logic [LIST-1:0] relation_place[LIST];
  logic [LIST-1:0] relation_pending;
  logic [LIST-1:0] near_next;
  logic [LIST-1:0] weaker_next;

  logic [CSL_ACQ_POWER_W-1:0] floor_low;
  logic [FLOOR_HIGH_W-1:0] floor_high;
  logic [CSL_ACQ_POWER_W:0] floor_low_sum;
  logic floor_carry;
  logic last_seen;

  // Sign of y + z - x - 1 + carry_in, two bits wider than the operands so it
  // never wraps. A carry-save row in front leaves one carry chain per compare.
  function automatic logic sum_negative(input logic [DISTANCE_W-1:0] x,
                                        input logic [DISTANCE_W-1:0] y,
                                        input logic [DISTANCE_W-1:0] z, input logic carry_in);
    logic [DISTANCE_W+1:0] first;
    logic [DISTANCE_W+1:0] second;
    logic [DISTANCE_W+1:0] third;
    csl_acq_carry_save_t row;
    logic [DISTANCE_W+1:0] total;
    first = (DISTANCE_W + 2)'(y);
    second = (DISTANCE_W + 2)'(z);
    third = ~(DISTANCE_W + 2)'(x);
    row = csl_acq_carry_save(CSL_ACQ_CARRY_SAVE_W'(first), CSL_ACQ_CARRY_SAVE_W'(second),
                             CSL_ACQ_CARRY_SAVE_W'(third));
    total = (DISTANCE_W + 2)'(row.sum) + {(DISTANCE_W + 1)'(row.carry), carry_in};
    return total[DISTANCE_W+1];
  endfunction

  // The hypothesis distance |a - b| is at most sep_hyps, or at least the wrap
  // distance, written as four compares of a against b plus a bound
  function automatic logic neighbours(
      input logic [CSL_ACQ_HYP_W-1:0] first_hyp, input logic [CSL_ACQ_BIN_W-1:0] first_bin,
      input logic [CSL_ACQ_HYP_W-1:0] second_hyp, input logic [CSL_ACQ_BIN_W-1:0] second_bin,
      input logic [CSL_ACQ_SEP_HYPS_W-1:0] sep_hyps, input logic [CSL_ACQ_SEP_BINS_W-1:0] sep_bins,
      input logic [DISTANCE_W-1:0] wrap);
    logic [DISTANCE_W-1:0] first;
    logic [DISTANCE_W-1:0] second;
    logic [DISTANCE_W-1:0] sep;
    logic close;
    logic wrapped;
    logic [CSL_ACQ_BIN_W-1:0] bin_distance;
    first = DISTANCE_W'(first_hyp);
    second = DISTANCE_W'(second_hyp);
    sep = DISTANCE_W'(sep_hyps);
    close = !sum_negative(first, second, sep, 1'b1) && !sum_negative(second, first, sep, 1'b1);
    wrapped = sum_negative(first, second, wrap, 1'b0) || sum_negative(second, first, wrap, 1'b0);
    bin_distance = first_bin >= second_bin ? first_bin - second_bin : second_bin - first_bin;
    return (close || wrapped) && bin_distance <= CSL_ACQ_BIN_W'(sep_bins);
  endfunction

  assign arriving_take = power_detect_cell.valid && power_detect_cell.counted;
  assign arriving = '{
          hyp: power_detect_cell.hyp,
          bin: power_detect_cell.bin,
          power: power_detect_cell.power
      };

  // Distances at or above this one are near across the code wrap
  always_ff @(posedge clk) begin
    far <= ctrl_detect_period - DISTANCE_W'(ctrl_detect_sep_hyps);
  end

  // The arriving cell is compared one cycle ahead, against the kept cells and
  // the pending one, and its relations move with the list as it changes.
  // This keeps the subtracts and power compares out of the placing cycle.
  for (genvar place = 0; place < LIST; place++) begin : g_compare
    assign arriving_near[place] = neighbours(
        arriving.hyp,
        arriving.bin,
        peaks[place].hyp,
        peaks[place].bin,
        ctrl_detect_sep_hyps,
        ctrl_detect_sep_bins,
        far
    );
    assign arriving_weaker[place] = peaks[place].power >= arriving.power;
  end

  assign arriving_near_pending = neighbours(
      arriving.hyp,
      arriving.bin,
      pending.hyp,
      pending.bin,
      ctrl_detect_sep_hyps,
      ctrl_detect_sep_bins,
      far
  );
  assign arriving_weaker_pending = pending.power >= arriving.power;

  // Placing the pending cell
  assign near = pending_near & filled;
  assign stronger = pending_weaker & filled;
  assign kept = filled & ~near & ~stronger;
  assign dropped = |(near & stronger);
  assign placed = pending_take && !dropped;

  // The stronger places form a prefix of the list, so the pending cell goes
  // in behind them and the weaker kept ones close up after it
  always_comb begin
    rank = '0;
    for (int place = 0; place < LIST; place++) rank = rank + PLACE_W'(stronger[place]);
    kept_ahead[0] = '0;
    for (int place = 1; place < LIST; place++) begin
      kept_ahead[place] = kept_ahead[place-1] + PLACE_W'(kept[place-1]);
    end
  end

  // Each slot takes at most one source, chosen from flops alone, so the late
  // compares pass through one AND-OR on their way to the relation flops
  always_comb begin
    for (int slot = 0; slot < LIST; slot++) begin
      from_pending[slot] = 1'b0;
      for (int place = 0; place < LIST; place++) begin
        from_kept[slot][place] = kept[place] &&
            rank + PLACE_W'(1) + kept_ahead[place] == PLACE_W'(slot);
      end
      from_place[slot] = from_kept[slot];
      if (!(|from_kept[slot])) begin
        if (PLACE_W'(slot) < rank) from_place[slot][slot] = 1'b1;
        else if (PLACE_W'(slot) == rank) from_pending[slot] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LIST; slot++) begin
      peaks_next[slot]  = from_pending[slot] ? pending : '0;
      filled_next[slot] = from_pending[slot] || |from_place[slot];
      for (int place = 0; place < LIST; place++) begin
        if (from_place[slot][place]) peaks_next[slot] = peaks[place];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LIST; slot++) begin
      relation_pending[slot] = placed && from_pending[slot];
      for (int place = 0; place < LIST; place++) begin
        relation_place[slot][place] = placed ? from_place[slot][place] : place == slot;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < LIST; slot++) begin
      near_next[slot]   = relation_pending[slot] && arriving_near_pending;
      weaker_next[slot] = relation_pending[slot] && arriving_weaker_pending;
      for (int place = 0; place < LIST; place++) begin
        near_next[slot] = near_next[slot] | (relation_place[slot][place] & arriving_near[place]);
        weaker_next[slot] = weaker_next[slot] |
            (relation_place[slot][place] & arriving_weaker[place]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks          <= '0;
      filled         <= '0;
      pending        <= '0;
      pending_take   <= 1'b0;
      pending_near   <= '0;
      pending_weaker <= '0;
    end else if (ctrl_detect_clear) begin
      peaks        <= '0;
      filled       <= '0;
      pending_take <= 1'b0;
    end else begin
      pending        <= arriving;
      pending_take   <= arriving_take;
      pending_near   <= near_next;
      pending_weaker <= weaker_next;
      if (placed) begin
        peaks  <= peaks_next;
        filled <= filled_next;
      end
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
      floor_carry <= arriving_take && floor_low_sum[CSL_ACQ_POWER_W];
      if (arriving_take) floor_low <= floor_low_sum[CSL_ACQ_POWER_W-1:0];
      floor_high <= floor_high + FLOOR_HIGH_W'(floor_carry);
    end
  end

  // Done once the last cell has been placed and its carry has landed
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
