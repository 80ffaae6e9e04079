// Stand-in for the lock detector: no datapath, free results
module csl_loop_lock
  import csl_pkg::*;
  import csl_loop_pkg::*;
  import csl_loop_disc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            seq_lock_start,
    input csl_loop_state_t seq_lock_state,
    input csl_loop_setup_t seq_lock_setup,
    input csl_disc_out_t   seq_lock_disc,

    output logic                   lock_seq_done,
    output csl_loop_state_t        lock_seq_state,
    output logic            [15:0] lock_seq_flags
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
    end else if (seq_lock_start) begin
      busy <= 1'b1;
      age  <= '0;
    end else if (lock_seq_done) begin
      busy <= 1'b0;
    end else if (busy) begin
      age <= age + 2'd1;
    end
  end

  assign lock_seq_done = busy && (answer_free || 32'(age) == LATENCY_MAX - 1);

endmodule
