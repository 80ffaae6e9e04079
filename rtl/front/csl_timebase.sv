// Sample acceptance, the 64-bit sample counter and the PPS compare.
// A sample is taken when fe_valid is high with the input enabled and the
// previous sample is at least ten cycles old, and one that comes sooner is
// dropped and counted as a protocol error. The PPS compare fires in the cycle
// its sample is accepted, and pps_out follows for PPS_WIDTH cycles.
module csl_timebase
  import csl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  fe_valid,
    input  logic                                  host_front_input_enable,
    input  csl_compare_t                          host_front_pps_cmp,
    input  logic         [                  23:0] host_front_pps_width,
    input  logic                                  host_front_pps_arm,
    input  logic                                  host_front_pps_disarm,
    output logic                                  timebase_sample_accept,
    output logic         [CSL_SAMPLE_COUNT_W-1:0] timebase_sample_count,
    output logic                                  timebase_pps_fire,
    output logic                                  timebase_proto_error,
    output logic         [                  31:0] timebase_proto_errors,
    output logic                                  timebase_pps_armed,
    output logic                                  timebase_pps_refused,
    output logic                                  timebase_pps_pulse,
    output logic                                  pps_out
);

  localparam int unsigned HALF_W = CSL_SAMPLE_COUNT_W / 2;
  localparam int unsigned GAP_W = $clog2(CSL_SAMPLE_CYCLES);
  localparam logic [GAP_W-1:0] GAP_LOAD = GAP_W'(CSL_SAMPLE_CYCLES - 1);

  logic [             GAP_W-1:0] gap;
  logic                          sample_too_soon;
  logic [CSL_SAMPLE_COUNT_W-1:0] count;
  logic [CSL_SAMPLE_COUNT_W-1:0] count_plus_one;
  logic                          count_step_low;
  logic                          count_step_high;
  logic                          count_carry;

  logic [CSL_SAMPLE_COUNT_W-1:0] pps_compare;
  logic [                  31:0] pps_period;
  logic                          pps_periodic;
  logic                          pps_armed;
  logic                          pps_live;
  logic                          pps_match;
  logic                          pps_arm_late;
  logic                          pps_arm_ok;
  logic                          pps_host_before_count;
  logic                          pps_host_equals_count;
  logic                          pps_step_high;
  logic                          pps_carry;
  logic [            HALF_W-1:0] pps_high_carried;
  logic [              HALF_W:0] pps_sum_low;
  logic [                  23:0] pps_remaining;
  logic [                  23:0] pps_width_load;
  logic [                  23:0] pps_width_held;
  logic [CSL_SAMPLE_COUNT_W-1:0] host_compare;
  logic [                  31:0] host_period;
  logic                          unused_on_pps;

  // Ten-cycle rule
  assign timebase_sample_accept = fe_valid && host_front_input_enable && (gap == '0);
  assign sample_too_soon = fe_valid && host_front_input_enable && (gap != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= '0;
    end else if (timebase_sample_accept) begin
      gap <= GAP_LOAD;
    end else if (gap != '0) begin
      gap <= gap - 1'b1;
    end
  end

  // Sample counter
  // count + 1 is prepared in two 32-bit halves in the two cycles after each
  // accept, so the accept itself only loads a register. The next sample can
  // come ten cycles later at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (timebase_sample_accept) begin
      count <= count_plus_one;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_step_low  <= 1'b0;
      count_step_high <= 1'b0;
    end else begin
      count_step_low  <= timebase_sample_accept;
      count_step_high <= count_step_low;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_plus_one <= CSL_SAMPLE_COUNT_W'(1);
      count_carry    <= 1'b0;
    end else if (count_step_low) begin
      {count_carry, count_plus_one[HALF_W-1:0]} <= {1'b0, count[HALF_W-1:0]} + 1'b1;
    end else if (count_step_high) begin
      count_plus_one[CSL_SAMPLE_COUNT_W-1:HALF_W] <= count[CSL_SAMPLE_COUNT_W-1:HALF_W]
          + HALF_W'(count_carry);
    end
  end

  assign timebase_sample_count = count;

  // Protocol errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_proto_error  <= 1'b0;
      timebase_proto_errors <= '0;
    end else begin
      timebase_proto_error <= sample_too_soon;
      if (sample_too_soon) begin
        timebase_proto_errors <= timebase_proto_errors + 1'b1;
      end
    end
  end

  // The PPS compare has no on_pps mode
  assign unused_on_pps = host_front_pps_cmp.on_pps;

  // Host compare and period
  // Both are copied a cycle late, to keep the input port off the arm check.
  // They come from writes that end several cycles before the arm.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_compare <= '0;
      host_period  <= '0;
    end else begin
      host_compare <= host_front_pps_cmp.compare;
      host_period  <= host_front_pps_cmp.period;
    end
  end

  // PPS arm check
  // The arm is late if its sample was accepted before this cycle or is
  // accepted in it. The 64-bit compare is split into two 32-bit halves.
  assign pps_host_before_count =
      (host_compare[CSL_SAMPLE_COUNT_W-1:HALF_W] < count[CSL_SAMPLE_COUNT_W-1:HALF_W])
      || ((host_compare[CSL_SAMPLE_COUNT_W-1:HALF_W]
           == count[CSL_SAMPLE_COUNT_W-1:HALF_W])
          && (host_compare[HALF_W-1:0] < count[HALF_W-1:0]));
  assign pps_host_equals_count = (host_compare == count);
  assign pps_arm_late = pps_host_before_count || (pps_host_equals_count && timebase_sample_accept);
  assign pps_arm_ok = host_front_pps_arm && !pps_arm_late;
  assign timebase_pps_refused = host_front_pps_arm && pps_arm_late;

  // PPS compare
  // An arm or disarm in this cycle replaces the old compare before it can
  // fire, because the command takes effect in this cycle.
  assign pps_live = pps_armed && !host_front_pps_arm && !host_front_pps_disarm;
  assign pps_match = (count == pps_compare);
  assign timebase_pps_fire = timebase_sample_accept && pps_live && pps_match;
  assign pps_sum_low = {1'b0, pps_compare[HALF_W-1:0]} + {1'b0, pps_period};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_compare   <= '0;
      pps_period    <= '0;
      pps_periodic  <= 1'b0;
      pps_armed     <= 1'b0;
      pps_step_high <= 1'b0;
      pps_carry     <= 1'b0;
    end else begin
      pps_step_high <= 1'b0;
      if (pps_arm_ok) begin
        pps_compare  <= host_compare;
        pps_period   <= host_period;
        pps_periodic <= host_front_pps_cmp.periodic;
        pps_armed    <= 1'b1;
      end else if (host_front_pps_arm || host_front_pps_disarm) begin
        pps_armed <= 1'b0;
      end else if (timebase_pps_fire) begin
        if (pps_periodic) begin
          pps_compare[HALF_W-1:0] <= pps_sum_low[HALF_W-1:0];
          pps_carry               <= pps_sum_low[HALF_W];
          pps_step_high           <= 1'b1;
        end else begin
          pps_armed <= 1'b0;
        end
      end else if (pps_step_high && pps_carry) begin
        pps_compare[CSL_SAMPLE_COUNT_W-1:HALF_W] <= pps_high_carried;
      end
    end
  end

  // The high half plus one is kept ready, because synthesis would otherwise
  // fold the arm and disarm into the carry-in of the increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_high_carried <= '0;
    end else begin
      pps_high_carried <= pps_compare[CSL_SAMPLE_COUNT_W-1:HALF_W] + 1'b1;
    end
  end

  assign timebase_pps_armed = pps_armed;

  // PPS output
  // A width of 0 is taken as 1 cycle. The width is taken at the fire and the
  // count is loaded one cycle later, with one cycle already spent, so the fire
  // only sets pps_out and never reaches the decrement.
  assign pps_width_load = (host_front_pps_width == '0) ? '0 : host_front_pps_width - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_width_held <= '0;
    end else if (timebase_pps_fire) begin
      pps_width_held <= pps_width_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_remaining      <= '0;
      pps_out            <= 1'b0;
      timebase_pps_pulse <= 1'b0;
    end else begin
      timebase_pps_pulse <= timebase_pps_fire;
      if (timebase_pps_pulse) begin
        pps_remaining <= (pps_width_held == '0) ? '0 : pps_width_held - 1'b1;
      end else if (pps_remaining != '0) begin
        pps_remaining <= pps_remaining - 1'b1;
      end
      if (timebase_pps_fire) begin
        pps_out <= 1'b1;
      end else if (timebase_pps_pulse ? (pps_width_held != '0) : (pps_remaining != '0)) begin
        pps_out <= 1'b1;
      end else begin
        pps_out <= 1'b0;
      end
    end
  end

endmodule
