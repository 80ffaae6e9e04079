// Pulse blanker of input conditioning.
// A sample whose |I| + |Q| reaches the threshold, and the hold-off count of
// samples after the last such one, go on as zero with the blank bit set. The
// blank bits of a block are collected here and handed over with its last
// sample.
module csl_ic_blank
  import csl_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 front_blank_valid,
    input  logic signed [        CSL_COND_W-1:0] front_blank_v_i,
    input  logic signed [        CSL_COND_W-1:0] front_blank_v_q,
    input  logic        [CSL_SAMPLE_INDEX_W-1:0] front_blank_sample,
    input  logic                                 front_blank_enable,
    input  logic        [                   7:0] front_blank_holdoff,
    input  logic        [          CSL_COND_W:0] front_blank_thresh,
    output logic signed [        CSL_COND_W-1:0] blank_front_value_i,
    output logic signed [        CSL_COND_W-1:0] blank_front_value_q,
    output logic                                 blank_front_blank,
    output logic        [ CSL_BLOCK_SAMPLES-1:0] blank_front_block_mask,
    output logic        [                  31:0] blank_host_count
);

  localparam int unsigned MAG_W = CSL_COND_W + 1;
  localparam logic [CSL_SAMPLE_INDEX_W-1:0] LAST_SAMPLE = '1;

  logic [            MAG_W-1:0] magnitude;
  logic                         above;
  logic                         blank;
  logic                         blanked;
  logic [                  7:0] holdoff;
  logic [CSL_BLOCK_SAMPLES-1:0] fill;
  logic [CSL_BLOCK_SAMPLES-1:0] fill_next;
  logic [CSL_BLOCK_SAMPLES-1:0] sample_bit;

  // Decision
  assign magnitude = MAG_W'(front_blank_v_i[CSL_COND_W-1] ? -front_blank_v_i : front_blank_v_i)
                   + MAG_W'(front_blank_v_q[CSL_COND_W-1] ? -front_blank_v_q : front_blank_v_q);
  assign above = magnitude >= front_blank_thresh;
  assign blank = front_blank_enable && (above || holdoff != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff <= '0;
    end else if (front_blank_valid) begin
      if (!front_blank_enable) begin
        holdoff <= '0;
      end else if (above) begin
        holdoff <= front_blank_holdoff;
      end else if (holdoff != '0) begin
        holdoff <= holdoff - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_blank_valid) begin
      blank_front_value_i <= blank ? '0 : front_blank_v_i;
      blank_front_value_q <= blank ? '0 : front_blank_v_q;
      blank_front_blank   <= blank;
    end
  end

  // A blanked sample is counted one cycle later, because the decision leaves
  // no time for the 32-bit increment in its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blanked <= 1'b0;
      blank_host_count <= '0;
    end else begin
      blanked <= front_blank_valid && blank;
      if (blanked) begin
        blank_host_count <= blank_host_count + 1'b1;
      end
    end
  end

  // Block mask
  assign sample_bit = CSL_BLOCK_SAMPLES'(1) << front_blank_sample;
  assign fill_next  = (fill & ~sample_bit) | (blank ? sample_bit : '0);

  always_ff @(posedge clk) begin
    if (front_blank_valid) begin
      fill <= fill_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_front_block_mask <= '0;
    end else if (front_blank_valid && front_blank_sample == LAST_SAMPLE) begin
      blank_front_block_mask <= fill_next;
    end
  end

endmodule
