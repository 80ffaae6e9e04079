// Stand-in for the PCPC step terms: no datapath, free results
module csl_loop_step
  import csl_pkg::*;
  import csl_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     seq_step_start,
    input csl_loop_state_t                          seq_step_state,
    input logic            [CSL_SAMPLE_COUNT_W-1:0] seq_step_boundary,
    input logic            [ CSL_BLOCK_INDEX_W-1:0] seq_step_target,

    output logic                                step_seq_done,
    output logic                                step_seq_length_valid,
    output logic [CSL_LOOP_RECIP_DIVISOR_W-1:0] step_seq_length,
    output logic [        CSL_LOOP_RECIP_W-1:0] step_seq_recip,
    output logic [                        31:0] step_seq_corr,
    output logic                                step_seq_carry_valid,
    output logic [                        63:0] step_seq_carry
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
    end else if (seq_step_start) begin
      busy <= 1'b1;
      age  <= '0;
    end else if (step_seq_done) begin
      busy <= 1'b0;
    end else if (busy) begin
      age <= age + 2'd1;
    end
  end

  assign step_seq_done = busy && (answer_free || 32'(age) == LATENCY_MAX - 1);

endmodule
