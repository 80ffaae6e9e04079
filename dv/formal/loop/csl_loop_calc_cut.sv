// Stand-in for the loop filters: no datapath, free results
module csl_loop_calc
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                           seq_calc_start,
    input csl_loop_state_t                                seq_calc_state,
    input csl_loop_setup_t                                seq_calc_setup,
    input csl_disc_err_t                                  seq_calc_disc,
    input logic            [              CSL_FREQ_W-1:0] seq_calc_carr_freq,
    input logic            [              CSL_RATE_W-1:0] seq_calc_code_rate,
    input logic                                           seq_calc_freq_committed,
    input logic            [      CSL_SAMPLE_COUNT_W-1:0] seq_calc_boundary,
    input logic            [       CSL_BLOCK_INDEX_W-1:0] seq_calc_target,
    input logic                                           seq_calc_exit,
    input logic                                           seq_calc_length_valid,
    input logic            [CSL_LOOP_RECIP_DIVISOR_W-1:0] seq_calc_length,
    input logic            [        CSL_LOOP_RECIP_W-1:0] seq_calc_recip,
    input logic            [                        31:0] seq_calc_corr,
    input logic                                           seq_calc_carry_valid,
    input logic            [                        63:0] seq_calc_carry,

    output logic                                        calc_seq_done,
    output csl_loop_state_t                             calc_seq_state,
    output logic            [           CSL_FREQ_W-1:0] calc_seq_carr_freq,
    output logic                                        calc_seq_carr_valid,
    output logic            [           CSL_RATE_W-1:0] calc_seq_code_rate,
    output logic                                        calc_seq_code_valid,
    output logic                                        calc_seq_step_valid,
    output logic            [CSL_LOOP_CYCLE_STEP_W-1:0] calc_seq_cycle_step,
    output logic            [          CSL_PHASE_W-1:0] calc_seq_phase_step,
    output logic            [          CSL_PHASE_W-1:0] calc_seq_residual_phase,
    output logic            [           CSL_FREQ_W-1:0] calc_seq_residual_rate,
    output logic            [                     15:0] calc_seq_flags
);

  // Answers within LATENCY_MAX cycles of its start, at a time the solver picks
  localparam int unsigned LATENCY_MAX = 3;

  logic       busy;
  logic [1:0] age;
  logic       answer_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      age  <= '0;
    end else if (seq_calc_start) begin
      busy <= 1'b1;
      age  <= '0;
    end else if (calc_seq_done) begin
      busy <= 1'b0;
    end else if (busy) begin
      age <= age + 2'd1;
    end
  end

  assign calc_seq_done = busy && (answer_free || 32'(age) == LATENCY_MAX - 1);

endmodule
