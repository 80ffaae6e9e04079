// Measurement strobe of each block, decided in the cycle its block_valid is
// raised. The compare (one-shot or periodic) or the PPS sample of the block
// gives the strobe, and an arm in that same cycle still counts for the block.
// A strobe that finds the measurement buffer busy is refused and takes no index.
module csl_strobe_gen
  import csl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  packer_strobe_block_valid,
    input  logic         [ CSL_BLOCK_INDEX_W-1:0] packer_strobe_block_index,
    input  logic                                  packer_strobe_pps_valid,
    input  logic         [CSL_SAMPLE_INDEX_W-1:0] packer_strobe_pps_sample,
    input  csl_compare_t                          host_front_stb_cmp,
    input  logic                                  host_front_stb_arm,
    input  logic                                  host_front_stb_disarm,
    input  logic                                  host_front_meas_done,
    output csl_strobe_t                           strobe_track_strobe,
    output logic                                  strobe_host_armed,
    output logic                                  strobe_host_refused,
    output logic                                  strobe_host_taken,
    output logic                                  strobe_host_busy_refused,
    output logic         [         CSL_SEQ_W-1:0] strobe_host_count,
    output logic         [CSL_SAMPLE_COUNT_W-1:0] strobe_host_last
);

  localparam int unsigned HALF_W = CSL_SAMPLE_COUNT_W / 2;
  localparam int unsigned BLOCK_HALF_W = CSL_BLOCK_INDEX_W / 2;
  localparam logic [31:0] PERIOD_MIN = 32'(CSL_BLOCK_SAMPLES);

  logic [CSL_SAMPLE_COUNT_W-1:0] compare;
  logic [                  31:0] period;
  logic                          periodic;
  logic                          on_pps;
  logic                          armed;
  logic                          buffer_busy;
  logic                          swept_any;
  logic [ CSL_BLOCK_INDEX_W-1:0] swept_last;
  logic                          step_high;
  logic                          carry;
  logic [CSL_SAMPLE_COUNT_W-1:0] host_compare;
  logic [                  31:0] host_period;

  logic [ CSL_BLOCK_INDEX_W-1:0] host_block;
  logic [ CSL_BLOCK_INDEX_W-1:0] next_host_block;
  logic [ CSL_BLOCK_INDEX_W-1:0] next_swept_last;
  logic [         CSL_SEQ_W-1:0] count_next;
  logic [            HALF_W-1:0] held_high_carried;
  logic [            HALF_W-1:0] host_high_carried;
  logic                          step_from_host;
  logic [      BLOCK_HALF_W-1:0] host_high;
  logic [      BLOCK_HALF_W-1:0] host_low;
  logic [      BLOCK_HALF_W-1:0] swept_high;
  logic [      BLOCK_HALF_W-1:0] swept_low;
  logic                          host_block_swept;
  logic                          arm_late;
  logic                          arm_bad_period;
  logic                          arm_ok;

  logic                          armed_now;
  logic [            HALF_W-1:0] compare_high_now;
  logic                          periodic_now;
  logic                          on_pps_now;
  logic                          hit_compare;
  logic                          held_hit;
  logic                          armed_hit;
  logic                          host_period_short;
  logic                          hit;
  logic                          busy_now;
  logic                          taken;
  logic [CSL_SAMPLE_INDEX_W-1:0] sample;
  logic                          step;
  logic [              HALF_W:0] sum_low;
  logic [              HALF_W:0] host_sum_low;
  logic [              HALF_W:0] held_sum_low;
  logic                          host_index_match;
  logic                          held_index_match;

  // Host compare and period
  // Both are copied a cycle late, to keep the input port off the compare
  // logic. They come from writes that end several cycles before the arm,
  // so the copy is current at every arm.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_compare <= '0;
      host_period  <= '0;
    end else begin
      host_compare <= host_front_stb_cmp.compare;
      host_period  <= host_front_stb_cmp.period;
    end
  end

  // Arm check
  // The sweep of a block has started once its block_valid lies in an earlier
  // cycle. The 60-bit compare is split into two 30-bit halves, and it is formed
  // a cycle ahead from the values both sides will hold, so an arm sees only a
  // flop.
  assign host_block = host_compare[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W];
  assign next_host_block = host_front_stb_cmp.compare[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W];
  assign next_swept_last = packer_strobe_block_valid ? packer_strobe_block_index : swept_last;
  assign host_high = next_host_block[CSL_BLOCK_INDEX_W-1:BLOCK_HALF_W];
  assign host_low = next_host_block[BLOCK_HALF_W-1:0];
  assign swept_high = next_swept_last[CSL_BLOCK_INDEX_W-1:BLOCK_HALF_W];
  assign swept_low = next_swept_last[BLOCK_HALF_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_block_swept <= 1'b0;
    end else begin
      host_block_swept <= (swept_any || packer_strobe_block_valid)
          && ((host_high < swept_high) || ((host_high == swept_high) && (host_low <= swept_low)));
    end
  end

  assign arm_late = !host_front_stb_cmp.on_pps && host_block_swept;
  assign host_period_short = host_period < PERIOD_MIN;
  assign arm_bad_period = !host_front_stb_cmp.on_pps && host_front_stb_cmp.periodic
      && host_period_short;
  assign arm_ok = host_front_stb_arm && !arm_late && !arm_bad_period;
  assign strobe_host_refused = host_front_stb_arm && (arm_late || arm_bad_period);

  // Compare in force this cycle
  always_comb begin
    if (arm_ok) begin
      armed_now = 1'b1;
      compare_high_now = host_compare[CSL_SAMPLE_COUNT_W-1:HALF_W];
      periodic_now = host_front_stb_cmp.periodic;
      on_pps_now = host_front_stb_cmp.on_pps;
    end else begin
      armed_now = armed && !host_front_stb_arm && !host_front_stb_disarm;
      compare_high_now = compare[CSL_SAMPLE_COUNT_W-1:HALF_W];
      periodic_now = periodic;
      on_pps_now = on_pps;
    end
  end

  // Strobe of this block
  // The index compare and the period sum are formed for both the host value
  // and the held one, so the arm check only steers a mux behind them.
  assign host_index_match = host_block == packer_strobe_block_index;
  assign held_index_match =
      compare[CSL_SAMPLE_COUNT_W-1:CSL_SAMPLE_INDEX_W] == packer_strobe_block_index;
  assign host_sum_low = {1'b0, host_compare[HALF_W-1:0]}
      + {1'b0, host_period};
  assign held_sum_low = {1'b0, compare[HALF_W-1:0]} + {1'b0, period};

  assign hit_compare = armed_now && !on_pps_now && (arm_ok ? host_index_match : held_index_match);

  // The strobe output takes the same decision with each outcome of an arm
  // formed apart, so the arm and mode bits from the host only steer the last
  // gates. A refused arm gives no hit either way.
  assign held_hit = armed && !host_front_stb_disarm
      && (on_pps ? packer_strobe_pps_valid : held_index_match);
  assign armed_hit = host_front_stb_cmp.on_pps ? packer_strobe_pps_valid :
      host_index_match && !host_block_swept && !(host_front_stb_cmp.periodic && host_period_short);
  assign hit = packer_strobe_block_valid && (host_front_stb_arm ? armed_hit : held_hit);
  assign sample = !host_front_stb_arm ?
      (on_pps ? packer_strobe_pps_sample : compare[CSL_SAMPLE_INDEX_W-1:0]) :
      (host_front_stb_cmp.on_pps ? packer_strobe_pps_sample : host_compare[CSL_SAMPLE_INDEX_W-1:0]);
  assign busy_now = buffer_busy && !host_front_meas_done;
  assign taken = hit && !busy_now;
  assign step = packer_strobe_block_valid && hit_compare && periodic_now;
  assign sum_low = arm_ok ? host_sum_low : held_sum_low;

  assign strobe_track_strobe.valid = taken;
  assign strobe_track_strobe.sample = sample;
  assign strobe_track_strobe.index = strobe_host_count;
  assign strobe_host_taken = taken;
  assign strobe_host_busy_refused = hit && busy_now;

  // Compare state
  // A periodic compare moves on in two halves. An arm in the cycle after the
  // low half replaces the compare, so the high half is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare   <= '0;
      period    <= '0;
      periodic  <= 1'b0;
      on_pps    <= 1'b0;
      armed     <= 1'b0;
      step_high <= 1'b0;
      carry     <= 1'b0;
    end else begin
      step_high <= 1'b0;
      armed     <= armed_now && !(hit_compare && packer_strobe_block_valid && !periodic_now);
      if (arm_ok) begin
        period   <= host_period;
        periodic <= host_front_stb_cmp.periodic;
        on_pps   <= host_front_stb_cmp.on_pps;
      end
      if (step) begin
        compare[HALF_W-1:0] <= sum_low[HALF_W-1:0];
        compare[CSL_SAMPLE_COUNT_W-1:HALF_W] <= compare_high_now;
        carry <= sum_low[HALF_W];
        step_high <= 1'b1;
      end else if (arm_ok) begin
        compare <= host_compare;
      end else if (step_high && carry && !host_front_stb_arm) begin
        compare[CSL_SAMPLE_COUNT_W-1:HALF_W] <= step_from_host ? host_high_carried :
            held_high_carried;
      end
    end
  end

  // Carried high halves
  // Both increments are formed every cycle from flops and the cycle after a
  // step picks one. Synthesis folds an enable into the carry-in of an
  // incrementer, and the arm would then ripple through all 32 bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_high_carried <= '0;
      host_high_carried <= '0;
      step_from_host    <= 1'b0;
    end else begin
      held_high_carried <= compare[CSL_SAMPLE_COUNT_W-1:HALF_W] + 1'b1;
      host_high_carried <= host_compare[CSL_SAMPLE_COUNT_W-1:HALF_W] + 1'b1;
      if (step) step_from_host <= arm_ok;
    end
  end

  assign strobe_host_armed = armed;

  // Sweep progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_any  <= 1'b0;
      swept_last <= '0;
    end else if (packer_strobe_block_valid) begin
      swept_any  <= 1'b1;
      swept_last <= packer_strobe_block_index;
    end
  end

  // Measurement buffer and strobe records
  // The count keeps its successor ready, so a strobe taken late in the cycle
  // needs no increment behind it. The successor is a cycle behind a strobe,
  // which is safe because strobes are at least a block apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy       <= 1'b0;
      strobe_host_count <= '0;
      count_next        <= CSL_SEQ_W'(1);
      strobe_host_last  <= '0;
    end else begin
      count_next <= strobe_host_count + 1'b1;
      if (taken) begin
        buffer_busy       <= 1'b1;
        strobe_host_count <= count_next;
        strobe_host_last  <= {packer_strobe_block_index, sample};
      end else if (host_front_meas_done) begin
        buffer_busy <= 1'b0;
      end
    end
  end

endmodule
