// Shared 64-bit add of the loop steps: operands, then the low half and its carry, then the high half
module csl_loop_add (
    input logic clk,
    input logic rst_n,

    input logic        seq_add_run,
    input logic [63:0] seq_add_a,
    input logic [63:0] seq_add_b,
    input logic        seq_add_cin,

    output logic        add_seq_done,
    output logic [63:0] add_seq_sum
);

  logic        fetch;
  logic        high;
  logic [63:0] a_q;
  logic [63:0] b_q;
  logic        cin_q;
  logic        carry;
  logic [31:0] low;
  logic [32:0] low_sum;
  logic [31:0] high_sum;

  // Phase, back at the operand fetch after every high half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch <= 1'b1;
      high  <= 1'b0;
    end else if (seq_add_run) begin
      if (fetch) begin
        fetch <= 1'b0;
      end else begin
        high <= !high;
      end
      if (high) fetch <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_add_run) begin
      if (fetch) begin
        a_q   <= seq_add_a;
        b_q   <= seq_add_b;
        cin_q <= seq_add_cin;
      end else if (!high) begin
        {carry, low} <= low_sum;
      end
    end
  end

  assign low_sum      = {1'b0, a_q[31:0]} + {1'b0, b_q[31:0]} + 33'(cin_q);
  assign high_sum     = a_q[63:32] + b_q[63:32] + 32'(carry);
  assign add_seq_sum  = {high_sum, low};
  assign add_seq_done = high;

endmodule
