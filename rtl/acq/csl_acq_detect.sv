// Detection statistics of a job: the four strongest cells, inserted one
// cell per cycle, and the floor sum over every valid cell. The floor adds
// its low 32 bits in one cycle and the carry into the high bits in the next.
module csl_acq_detect
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input csl_acq_cell_t power_detect_cell,

    input  logic                                ctrl_detect_clear,
    output csl_acq_peak_t [  CSL_ACQ_PEAKS-1:0] detect_ctrl_peaks,
    output logic          [CSL_ACQ_FLOOR_W-1:0] detect_ctrl_floor,
    output logic                                detect_ctrl_done
);

  localparam int unsigned FLOOR_HIGH_W = CSL_ACQ_FLOOR_W - CSL_ACQ_POWER_W;

  csl_acq_peak_t [CSL_ACQ_PEAKS-1:0] peaks;
  logic [CSL_ACQ_PEAKS-1:0] filled;
  logic [CSL_ACQ_PEAKS-1:0] above;
  csl_acq_peak_t incoming;
  logic take;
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

  // Insertion behind every kept cell of equal or higher power
  for (genvar rank = 0; rank < CSL_ACQ_PEAKS; rank++) begin : g_above
    assign above[rank] = !filled[rank] || power_detect_cell.power > peaks[rank].power;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks  <= '0;
      filled <= '0;
    end else if (ctrl_detect_clear) begin
      peaks  <= '0;
      filled <= '0;
    end else if (take) begin
      for (int rank = 0; rank < CSL_ACQ_PEAKS; rank++) begin
        if (above[rank]) begin
          if (rank == 0 || !above[rank-1]) begin
            peaks[rank]  <= incoming;
            filled[rank] <= 1'b1;
          end else begin
            peaks[rank]  <= peaks[rank-1];
            filled[rank] <= filled[rank-1];
          end
        end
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

  assign detect_ctrl_peaks = peaks;
  assign detect_ctrl_floor = {floor_high, floor_low};

endmodule
