// Magnitude occupancy and threshold servo.
// The magnitude bits of I and Q are counted over each 1,024-sample window,
// and after the window's last sample the threshold steps towards the target
// occupancy. The servo step is taken a few cycles after that sample but acts
// as if taken in its accept cycle, so a host write from that cycle on wins.
module csl_ic_servo
  import csl_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    front_servo_window_end,
    input  logic                    front_servo_valid_s7,
    input  logic                    front_servo_window_last_s1,
    input  logic                    requant_servo_mag_i_s7,
    input  logic                    requant_servo_mag_q_s7,
    input  logic                    front_servo_enable_s1,
    input  logic                    front_servo_one_bit_s1,
    input  logic [   CSL_OCC_W-1:0] front_servo_target_s1,
    input  logic [             7:0] front_servo_step_s1,
    input  logic                    host_front_thresh_write,
    input  logic [CSL_THRESH_W-1:0] host_front_thresh_value,
    output logic [CSL_THRESH_W-1:0] servo_front_thresh,
    output logic [   CSL_OCC_W-1:0] servo_host_occupancy
);

  localparam logic [CSL_THRESH_W-1:0] THRESH_RESET = CSL_THRESH_W'(12'h0C0);
  localparam logic [CSL_THRESH_W:0] THRESH_MAX = {1'b0, {CSL_THRESH_W{1'b1}}};

  logic [   CSL_OCC_W-1:0] occupancy;
  logic [   CSL_OCC_W-1:0] occupancy_next;
  logic                    step_s8;
  logic                    above_s8;
  logic                    below_s8;
  logic                    host_wrote;
  logic [  CSL_THRESH_W:0] raised;
  logic [  CSL_THRESH_W:0] lowered;
  logic [CSL_THRESH_W-1:0] stepped;

  // Occupancy
  assign occupancy_next = occupancy + CSL_OCC_W'(requant_servo_mag_i_s7)
      + CSL_OCC_W'(requant_servo_mag_q_s7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy            <= '0;
      servo_host_occupancy <= '0;
    end else if (front_servo_valid_s7) begin
      if (front_servo_window_last_s1) begin
        occupancy            <= '0;
        servo_host_occupancy <= occupancy_next;
      end else begin
        occupancy <= occupancy_next;
      end
    end
  end

  // Step decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s8  <= 1'b0;
      above_s8 <= 1'b0;
      below_s8 <= 1'b0;
    end else begin
      step_s8 <= front_servo_valid_s7 && front_servo_window_last_s1 && front_servo_enable_s1
          && !front_servo_one_bit_s1;
      if (front_servo_valid_s7) begin
        above_s8 <= occupancy_next > front_servo_target_s1;
        below_s8 <= occupancy_next < front_servo_target_s1;
      end
    end
  end

  // Host writes since the window end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wrote <= 1'b0;
    end else if (front_servo_window_end) begin
      host_wrote <= host_front_thresh_write;
    end else if (host_front_thresh_write) begin
      host_wrote <= 1'b1;
    end
  end

  // Threshold
  assign raised  = {1'b0, servo_front_thresh} + (CSL_THRESH_W + 1)'(front_servo_step_s1);
  assign lowered = {1'b0, servo_front_thresh} - (CSL_THRESH_W + 1)'(front_servo_step_s1);

  always_comb begin
    stepped = servo_front_thresh;
    if (above_s8) begin
      stepped = (raised > THRESH_MAX) ? CSL_THRESH_W'(THRESH_MAX) : raised[CSL_THRESH_W-1:0];
    end else if (below_s8) begin
      stepped = lowered[CSL_THRESH_W] ? '0 : lowered[CSL_THRESH_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_front_thresh <= THRESH_RESET;
    end else if (host_front_thresh_write) begin
      servo_front_thresh <= host_front_thresh_value;
    end else if (step_s8 && !host_wrote) begin
      servo_front_thresh <= stepped;
    end
  end

endmodule
