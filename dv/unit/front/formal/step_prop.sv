// Proof that a periodic compare moves on by exactly its period, in two halves
module step_prop (
    input logic        clk,
    input logic        rst_n,
    input logic        event_step,
    input logic        cancel,
    input logic        step_high,
    input logic        carry,
    input logic [63:0] compare,
    input logic [63:0] expect_now
);
  logic        started = 1'b0;
  logic        pending;
  logic [63:0] expected;
  always_ff @(posedge clk) started <= 1'b1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      expected <= '0;
    end else begin
      pending <= event_step;
      if (event_step) expected <= expect_now;
    end
  end
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      if (pending) begin
        assert (step_high);
        assert (compare[31:0] == expected[31:0]);
        assert (compare[63:32] + 32'(carry) == expected[63:32]);
      end
      if (step_high) assert (pending);
    end
  end
  // The cycle after the high half
  logic check;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check <= 1'b0;
    else check <= pending && !cancel;
  end
  always_comb if (started && rst_n && check) assert (compare == expected);
endmodule
