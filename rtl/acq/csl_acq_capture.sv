// Code-rate resampler and snapshot writer. Conditioned samples are summed
// into boxes of two per code unit, paced by a 32-bit rate NCO whose carry
// closes a box, then requantized to a sign and a 3-bit magnitude against
// seven multiples of a step that grows by T with every sample of the box.
// Four samples of 4-bit I and Q make one snapshot word.
module csl_acq_capture
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             front_acq_valid,
    input csl_cond_sample_t front_acq_sample,

    // Capture setup, held by the controller while the capture runs
    input logic                        ctrl_capture_start,
    input logic                        ctrl_capture_stop,
    input logic [      CSL_RATE_W-1:0] ctrl_capture_step,
    input logic [CSL_ACQ_THRESH_W-1:0] ctrl_capture_thresh,
    input logic [     CSL_ACQ_LEN_W:0] ctrl_capture_period,
    input logic [   CSL_ACQ_COH_W-1:0] ctrl_capture_coherent,
    input logic [CSL_ACQ_NONCOH_W-1:0] ctrl_capture_noncoherent,

    // Snapshot writes
    output logic                           capture_snap_write,
    output logic [CSL_ACQ_SNAP_ADDR_W-1:0] capture_snap_addr,
    output logic [CSL_ACQ_SNAP_WORD_W-1:0] capture_snap_wdata,

    output logic                          capture_ctrl_done,
    output logic [CSL_SAMPLE_COUNT_W-1:0] capture_ctrl_start_count,
    output logic [CSL_ACQ_SNAP_LEN_W-1:0] capture_ctrl_length
);

  localparam int unsigned SUM_W = CSL_ACQ_BOX_SUM_W;
  localparam int unsigned MULTIPLE_W = SUM_W + 3;
  localparam int unsigned LEVELS = 2 ** CSL_ACQ_MAG_W - 1;

  logic                                       active;
  logic                                       first_pending;

  // Input stage
  logic                                       sample_valid_s1;
  csl_cond_sample_t                           sample_s1;

  // Box accumulation
  logic             [         CSL_RATE_W-1:0] phase;
  logic             [           CSL_RATE_W:0] phase_sum;
  logic signed      [              SUM_W-1:0] sum_i;
  logic signed      [              SUM_W-1:0] sum_q;
  logic             [              SUM_W-1:0] thresh_sum;
  logic signed      [              SUM_W-1:0] sum_i_next;
  logic signed      [              SUM_W-1:0] sum_q_next;
  logic             [              SUM_W-1:0] thresh_next;

  // Closed box
  logic                                       close_s2;
  logic                                       box_valid_s3;
  logic signed      [              SUM_W-1:0] box_i_s3;
  logic signed      [              SUM_W-1:0] box_q_s3;
  logic             [              SUM_W-1:0] box_thresh_s3;

  // Requantizer
  logic                                       box_valid_s4;
  logic                                       sign_i_s4;
  logic                                       sign_q_s4;
  logic             [              SUM_W-1:0] mag_i_s4;
  logic             [              SUM_W-1:0] mag_q_s4;
  logic             [         MULTIPLE_W-1:0] step_s3;
  logic             [         MULTIPLE_W-1:0] multiples_s4 [1:LEVELS];
  logic             [      CSL_ACQ_MAG_W-1:0] level_i;
  logic             [      CSL_ACQ_MAG_W-1:0] level_q;
  logic             [   CSL_ACQ_SAMPLE_W-1:0] sample_byte;

  // Box position
  logic             [        CSL_ACQ_LEN_W:0] box_in_period;
  logic             [      CSL_ACQ_COH_W-1:0] box_period;
  logic             [   CSL_ACQ_NONCOH_W-1:0] box_interval;
  logic             [ CSL_ACQ_SNAP_LEN_W-2:0] box_count;
  logic                                       box_last;

  // Word packing
  logic             [CSL_ACQ_SNAP_WORD_W-1:0] word;
  logic             [CSL_ACQ_SNAP_WORD_W-1:0] word_next;
  logic             [     CSL_ACQ_LANE_W-1:0] lane;

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= 1'b0;
      first_pending <= 1'b0;
    end else if (ctrl_capture_stop) begin
      active        <= 1'b0;
      first_pending <= 1'b0;
    end else if (ctrl_capture_start) begin
      active        <= 1'b1;
      first_pending <= 1'b1;
    end else begin
      if (box_valid_s4 && box_last) active <= 1'b0;
      if (sample_valid_s1) first_pending <= 1'b0;
    end
  end

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
    end else begin
      sample_valid_s1 <= front_acq_valid && active && !ctrl_capture_stop && !ctrl_capture_start &&
          !(box_valid_s4 && box_last);
    end
  end

  always_ff @(posedge clk) begin
    if (front_acq_valid) sample_s1 <= front_acq_sample;
  end

  // Box sums
  assign sum_i_next  = sum_i + (sample_s1.blank ? '0 : SUM_W'(sample_s1.i));
  assign sum_q_next  = sum_q + (sample_s1.blank ? '0 : SUM_W'(sample_s1.q));
  assign thresh_next = thresh_sum + SUM_W'(ctrl_capture_thresh);
  assign phase_sum   = {1'b0, phase} + {1'b0, ctrl_capture_step};

  // The carry that closes a box is registered first and the box is taken a
  // cycle later, which keeps the 32-bit phase add off the wide box enables.
  // Samples are ten cycles apart, so the restart lands before the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= '0;
      sum_i        <= '0;
      sum_q        <= '0;
      thresh_sum   <= '0;
      close_s2     <= 1'b0;
      box_valid_s3 <= 1'b0;
      box_valid_s4 <= 1'b0;
    end else begin
      close_s2     <= sample_valid_s1 && phase_sum[CSL_RATE_W] && !ctrl_capture_start;
      box_valid_s3 <= close_s2 && !ctrl_capture_stop && !ctrl_capture_start;
      box_valid_s4 <= box_valid_s3 && !ctrl_capture_stop && !ctrl_capture_start;
      if (ctrl_capture_start || close_s2) begin
        if (ctrl_capture_start) phase <= '0;
        sum_i      <= '0;
        sum_q      <= '0;
        thresh_sum <= '0;
      end else if (sample_valid_s1) begin
        phase      <= phase_sum[CSL_RATE_W-1:0];
        sum_i      <= sum_i_next;
        sum_q      <= sum_q_next;
        thresh_sum <= thresh_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_s2) begin
      box_i_s3      <= sum_i;
      box_q_s3      <= sum_q;
      box_thresh_s3 <= thresh_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid_s1 && first_pending) capture_ctrl_start_count <= sample_s1.count;
  end

  // Requantizer: magnitudes and the multiples of the step, then the count
  // of multiples that each magnitude reaches
  assign step_s3 = MULTIPLE_W'(box_thresh_s3);

  always_ff @(posedge clk) begin
    if (box_valid_s3) begin
      sign_i_s4       <= box_i_s3[SUM_W-1];
      sign_q_s4       <= box_q_s3[SUM_W-1];
      mag_i_s4        <= box_i_s3[SUM_W-1] ? SUM_W'(-box_i_s3) : SUM_W'(box_i_s3);
      mag_q_s4        <= box_q_s3[SUM_W-1] ? SUM_W'(-box_q_s3) : SUM_W'(box_q_s3);
      multiples_s4[1] <= step_s3;
      multiples_s4[2] <= step_s3 << 1;
      multiples_s4[3] <= step_s3 + (step_s3 << 1);
      multiples_s4[4] <= step_s3 << 2;
      multiples_s4[5] <= step_s3 + (step_s3 << 2);
      multiples_s4[6] <= (step_s3 << 1) + (step_s3 << 2);
      multiples_s4[7] <= (step_s3 << 3) - step_s3;
    end
  end

  always_comb begin
    level_i = '0;
    level_q = '0;
    for (int level = 1; level <= LEVELS; level++) begin
      level_i = level_i + CSL_ACQ_MAG_W'(MULTIPLE_W'(mag_i_s4) >= multiples_s4[level]);
      level_q = level_q + CSL_ACQ_MAG_W'(MULTIPLE_W'(mag_q_s4) >= multiples_s4[level]);
    end
  end

  assign sample_byte = {sign_q_s4, level_q, sign_i_s4, level_i};

  // Box position: the capture ends with the job's last sample or a full snapshot
  assign box_last = (box_in_period == ctrl_capture_period - (CSL_ACQ_LEN_W + 1)'(1) &&
                     box_period == ctrl_capture_coherent - CSL_ACQ_COH_W'(1) &&
                     box_interval == ctrl_capture_noncoherent - CSL_ACQ_NONCOH_W'(1)) ||
      box_count == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      box_in_period <= '0;
      box_period    <= '0;
      box_interval  <= '0;
      box_count     <= '0;
    end else if (ctrl_capture_start) begin
      box_in_period <= '0;
      box_period    <= '0;
      box_interval  <= '0;
      box_count     <= '0;
    end else if (box_valid_s4) begin
      box_count <= box_count + 1'b1;
      if (box_in_period == ctrl_capture_period - (CSL_ACQ_LEN_W + 1)'(1)) begin
        box_in_period <= '0;
        if (box_period == ctrl_capture_coherent - CSL_ACQ_COH_W'(1)) begin
          box_period   <= '0;
          box_interval <= box_interval + CSL_ACQ_NONCOH_W'(1);
        end else begin
          box_period <= box_period + CSL_ACQ_COH_W'(1);
        end
      end else begin
        box_in_period <= box_in_period + (CSL_ACQ_LEN_W + 1)'(1);
      end
    end
  end

  // Word packing
  always_comb begin
    word_next = word;
    word_next[CSL_ACQ_SAMPLE_W*lane+:CSL_ACQ_SAMPLE_W] = sample_byte;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word                <= '0;
      lane                <= '0;
      capture_snap_write  <= 1'b0;
      capture_snap_addr   <= '0;
      capture_snap_wdata  <= '0;
      capture_ctrl_done   <= 1'b0;
      capture_ctrl_length <= '0;
    end else begin
      capture_snap_write <= 1'b0;
      capture_ctrl_done  <= 1'b0;
      if (ctrl_capture_start || ctrl_capture_stop) begin
        word <= '0;
        lane <= '0;
      end else if (box_valid_s4) begin
        lane <= lane + CSL_ACQ_LANE_W'(1);
        if (lane == '1 || box_last) begin
          word               <= '0;
          capture_snap_write <= 1'b1;
          capture_snap_addr  <= box_count[CSL_ACQ_SNAP_LEN_W-2:CSL_ACQ_LANE_W];
          capture_snap_wdata <= word_next;
        end else begin
          word <= word_next;
        end
        if (box_last) begin
          capture_ctrl_done   <= 1'b1;
          capture_ctrl_length <= CSL_ACQ_SNAP_LEN_W'(box_count) + CSL_ACQ_SNAP_LEN_W'(1);
        end
      end
    end
  end

endmodule
