// Restoring division floor(2^31 / N) for 2^15 < N < 2^20, one quotient bit per cycle
module csl_loop_recip
  import csl_loop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                seq_recip_start,
    input logic [CSL_LOOP_RECIP_DIVISOR_W-1:0] seq_recip_divisor,

    output logic                        recip_seq_done,
    output logic [CSL_LOOP_RECIP_W-1:0] recip_seq_value
);

  localparam int unsigned COUNT_W = $clog2(CSL_LOOP_RECIP_W + 1);

  logic                                busy;
  logic [                 COUNT_W-1:0] remaining;
  logic [  CSL_LOOP_RECIP_DIVISOR_W:0] remainder;
  logic [CSL_LOOP_RECIP_DIVISOR_W-1:0] divisor;
  logic [  CSL_LOOP_RECIP_DIVISOR_W:0] doubled;
  logic                                take;

  // The dividend has no bits below 2^31, so each step only doubles the remainder
  assign doubled = remainder << 1;
  assign take    = doubled >= {1'b0, divisor};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      remaining      <= '0;
      recip_seq_done <= 1'b0;
    end else begin
      recip_seq_done <= 1'b0;
      if (seq_recip_start) begin
        busy      <= 1'b1;
        remaining <= COUNT_W'(CSL_LOOP_RECIP_W);
      end else if (busy) begin
        remaining <= remaining - 1'b1;
        if (remaining == COUNT_W'(1)) begin
          busy           <= 1'b0;
          recip_seq_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_recip_start) begin
      divisor         <= seq_recip_divisor;
      remainder       <= (CSL_LOOP_RECIP_DIVISOR_W + 1)'(1) << (31 - CSL_LOOP_RECIP_W);
      recip_seq_value <= '0;
    end else if (busy) begin
      remainder       <= take ? doubled - {1'b0, divisor} : doubled;
      recip_seq_value <= {recip_seq_value[CSL_LOOP_RECIP_W-2:0], take};
    end
  end

endmodule
