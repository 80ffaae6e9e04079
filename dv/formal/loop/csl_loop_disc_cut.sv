// Stand-in for the discriminators: no datapath, free results. It takes a
// request within LATENCY_MAX cycles and answers within LATENCY_MAX more.
module csl_loop_disc
  import csl_pkg::*;
  import csl_loop_disc_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      core_disc_valid,
    output logic                      disc_core_ready,
    input  csl_disc_in_t              core_disc_in,
    input  logic          [TAG_W-1:0] core_disc_tag,
    output logic                      disc_core_valid,
    output csl_disc_out_t             disc_core_out,
    output logic          [TAG_W-1:0] disc_core_tag
);

  localparam int unsigned LATENCY_MAX = 3;

  logic       busy;
  logic [1:0] age;
  logic [1:0] wait_count;
  logic       take_free;
  logic       answer_free;

  assign disc_core_ready = !busy && (take_free || 32'(wait_count) == LATENCY_MAX - 1);
  assign disc_core_valid = busy && (answer_free || 32'(age) == LATENCY_MAX - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      age <= '0;
      wait_count <= '0;
    end else begin
      wait_count <= (core_disc_valid && !disc_core_ready) ? wait_count + 2'd1 : '0;
      if (core_disc_valid && disc_core_ready) begin
        busy <= 1'b1;
        age  <= '0;
      end else if (disc_core_valid) begin
        busy <= 1'b0;
      end else if (busy) begin
        age <= age + 2'd1;
      end
    end
  end

endmodule
