// Power path of the search: each drained coherent sum is rounded and clipped
// to 16 bits, squared, and added to its hypothesis's noncoherent sum in the
// register file. Sums of a pass's last interval go on to detection as cells.
module csl_acq_power
  import csl_pkg::*;
  import csl_acq_pkg::*;
#(
    parameter int unsigned HYPS = CSL_ACQ_HYPS
) (
    input logic clk,
    input logic rst_n,

    input csl_acq_drain_t corr_power_drain,

    input  logic [CSL_ACQ_SHIFT_W-1:0] ctrl_power_shift,
    input  logic [    CSL_ACQ_LEN_W:0] ctrl_power_period,
    input  logic                       ctrl_power_clear,
    output logic                       power_ctrl_saturated,

    output csl_acq_cell_t power_detect_cell
);

  typedef logic signed [CSL_ACQ_COH_SUM_W-1:0] sum_t;
  typedef logic signed [CSL_ACQ_ROUND_W-1:0] round_t;

  typedef struct packed {
    logic                     valid;
    logic                     first_interval;
    logic                     last_interval;
    logic                     job_last;
    logic [CSL_ACQ_HYP_W-1:0] hyp;
    logic [CSL_ACQ_BIN_W-1:0] bin;
  } meta_t;

  // Metadata from stage 2 on, where the first-interval flag is spent
  typedef struct packed {
    logic                     valid;
    logic                     last_interval;
    logic                     job_last;
    logic [CSL_ACQ_HYP_W-1:0] hyp;
    logic [CSL_ACQ_BIN_W-1:0] bin;
  } meta_late_t;

  typedef struct packed {
    logic   clipped;
    round_t value;
  } rounded_t;

  meta_t                                     meta_s1;
  meta_late_t                                meta_s2;
  meta_late_t                                meta_s3;
  rounded_t                                  round_i;
  rounded_t                                  round_q;
  round_t                                    value_i_s1;
  round_t                                    value_q_s1;
  logic                                      clipped_s1;
  logic                [CSL_ACQ_POWER_W-1:0] square_i_s2;
  logic                [CSL_ACQ_POWER_W-1:0] square_q_s2;
  logic                [CSL_ACQ_POWER_W-1:0] old_s2;
  csl_acq_carry_save_t                       row_s2;
  logic                [  CSL_ACQ_POWER_W:0] total_s3;
  logic                [CSL_ACQ_POWER_W-1:0] total_clipped;
  logic                [CSL_ACQ_POWER_W-1:0] rf_rdata;
  logic                                      rf_read;

  // Round half up by the coherent shift, then clip to 16 bits
  function automatic rounded_t round_clip(input sum_t sum, input logic [CSL_ACQ_SHIFT_W-1:0] shift);
    logic signed [CSL_ACQ_COH_SUM_W:0] biased;
    logic signed [CSL_ACQ_COH_SUM_W:0] shifted;
    rounded_t result;
    biased = (CSL_ACQ_COH_SUM_W + 1)'(sum);
    if (shift != '0) biased = biased + ((CSL_ACQ_COH_SUM_W + 1)'(1) << (shift - 1'b1));
    shifted = biased >>> shift;
    result.clipped = shifted > (CSL_ACQ_COH_SUM_W + 1)'(32767) ||
        shifted < -(CSL_ACQ_COH_SUM_W + 1)'(32768);
    if (shifted > (CSL_ACQ_COH_SUM_W + 1)'(32767)) begin
      result.value = 16'sh7FFF;
    end else if (shifted < -(CSL_ACQ_COH_SUM_W + 1)'(32768)) begin
      result.value = -16'sh8000;
    end else begin
      result.value = round_t'(shifted);
    end
    return result;
  endfunction

  assign round_i = round_clip(corr_power_drain.sum_i, ctrl_power_shift);
  assign round_q = round_clip(corr_power_drain.sum_q, ctrl_power_shift);

  // Stage 1: round and clip, read the running sum
  assign rf_read = corr_power_drain.valid && !corr_power_drain.first_interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s1 <= '0;
      meta_s2 <= '0;
      meta_s3 <= '0;
    end else begin
      meta_s1 <= '{
          valid: corr_power_drain.valid,
          first_interval: corr_power_drain.first_interval,
          last_interval: corr_power_drain.last_interval,
          job_last: corr_power_drain.job_last,
          hyp: corr_power_drain.hyp,
          bin: corr_power_drain.bin
      };
      meta_s2 <= '{
          valid: meta_s1.valid,
          last_interval: meta_s1.last_interval,
          job_last: meta_s1.job_last,
          hyp: meta_s1.hyp,
          bin: meta_s1.bin
      };
      meta_s3 <= meta_s2;
    end
  end

  always_ff @(posedge clk) begin
    value_i_s1 <= round_i.value;
    value_q_s1 <= round_q.value;
    clipped_s1 <= corr_power_drain.valid && (round_i.clipped || round_q.clipped);
  end

  // Stage 2: squares
  always_ff @(posedge clk) begin
    logic signed [CSL_ACQ_POWER_W-1:0] wide_i;
    logic signed [CSL_ACQ_POWER_W-1:0] wide_q;
    wide_i = CSL_ACQ_POWER_W'(value_i_s1);
    wide_q = CSL_ACQ_POWER_W'(value_q_s1);
    square_i_s2 <= CSL_ACQ_POWER_W'(wide_i * wide_i);
    square_q_s2 <= CSL_ACQ_POWER_W'(wide_q * wide_q);
    old_s2      <= meta_s1.first_interval ? '0 : rf_rdata;
  end

  // Stage 3: power and noncoherent add
  // The whole add is done here, so the stage that writes eight macros and the
  // detection cell starts from a flop and only clips. Both squares are at most
  // 2^30 and the running sum fits 32 bits, so 33 bits never wrap.
  assign row_s2 = csl_acq_carry_save(square_i_s2, square_q_s2, old_s2);

  always_ff @(posedge clk) begin
    total_s3 <= {1'b0, row_s2.sum} + {row_s2.carry, 1'b0};
  end

  // Stage 4: clip
  assign total_clipped = total_s3[CSL_ACQ_POWER_W] ? '1 : total_s3[CSL_ACQ_POWER_W-1:0];

  csl_rf_1r1w #(
      .WORDS(HYPS),
      .WIDTH(CSL_ACQ_POWER_W)
  ) u_noncoherent (
      .clk       (clk),
      .write     (meta_s3.valid),
      .write_addr($clog2(HYPS)'(meta_s3.hyp[CSL_ACQ_HYP_INDEX_W-1:0])),
      .wdata     (total_clipped),
      .read      (rf_read),
      .read_addr ($clog2(HYPS)'(corr_power_drain.hyp[CSL_ACQ_HYP_INDEX_W-1:0])),
      .rdata     (rf_rdata)
  );

  // Saturation flag of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_ctrl_saturated <= 1'b0;
    end else if (ctrl_power_clear) begin
      power_ctrl_saturated <= 1'b0;
    end else if (clipped_s1 || (meta_s3.valid && total_s3[CSL_ACQ_POWER_W])) begin
      power_ctrl_saturated <= 1'b1;
    end
  end

  // Cells of the last interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_detect_cell <= '0;
    end else begin
      power_detect_cell.valid    <= meta_s3.valid && meta_s3.last_interval;
      power_detect_cell.counted  <= {1'b0, meta_s3.hyp} < ctrl_power_period;
      power_detect_cell.job_last <= meta_s3.valid && meta_s3.job_last;
      power_detect_cell.hyp      <= meta_s3.hyp;
      power_detect_cell.bin      <= meta_s3.bin;
      power_detect_cell.power    <= total_clipped;
    end
  end

endmodule
