// Shared 64-bit add of the loop steps: operands and the low byte, then the rest of the low half and the high half both ways, then the high half picked by the carry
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
  logic [63:8] a_q;
  logic [63:8] b_q;
  logic        byte_carry;
  logic        carry;
  logic [31:0] low;
  logic [ 8:0] byte_sum;
  logic [24:0] low_sum;
  logic [31:0] high_sum;
  logic [31:0] high_plain;
  logic [31:0] high_carried;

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

  // The lowest byte is added as the operands are taken, so the low half's
  // carry chain is 24 bits and fits the clock with margin. low[7:0] changes
  // at the fetch, which is safe because the sum is only read with the done.
  // The high half is added with and without a carry in the low half's cycle,
  // and the done cycle only picks one, to keep the 32-bit carry chain out of
  // the paths into the callers' state.
  always_ff @(posedge clk) begin
    if (seq_add_run) begin
      if (fetch) begin
        a_q                    <= seq_add_a[63:8];
        b_q                    <= seq_add_b[63:8];
        {byte_carry, low[7:0]} <= byte_sum;
      end else if (!high) begin
        {carry, low[31:8]} <= low_sum;
        high_plain         <= a_q[63:32] + b_q[63:32];
        high_carried       <= a_q[63:32] + b_q[63:32] + 32'd1;
      end
    end
  end

  assign byte_sum     = {1'b0, seq_add_a[7:0]} + {1'b0, seq_add_b[7:0]} + 9'(seq_add_cin);
  assign low_sum      = {1'b0, a_q[31:8]} + {1'b0, b_q[31:8]} + 25'(byte_carry);
  assign high_sum     = carry ? high_carried : high_plain;
  assign add_seq_sum  = {high_sum, low};
  assign add_seq_done = high;

endmodule
