// Interrupt status, enable, error status and refusal count
module csl_host_irq
  import csl_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Status events
    input  logic        ring_irq_dump_watermark,
    input  logic        ring_irq_dump_timeout,
    input  logic        ring_irq_meas_done,
    input  logic        front_irq_pps_pulse,
    input  logic        front_irq_strobe_taken,
    input  logic        acq_irq_done,
    input  logic        loop_irq_event,
    input  logic        sync_irq_event,
    // Error events
    input  logic        ring_irq_dump_axi,
    input  logic        ring_irq_meas_axi,
    input  logic        ring_irq_dump_drop,
    input  logic        ring_irq_meas_drop,
    input  logic        front_irq_proto_error,
    input  logic        track_irq_update_missed,
    input  logic        regs_irq_cmd_late,
    input  logic        regs_irq_cmd_busy,
    input  logic        regs_irq_cmd_refused,
    input  logic        front_irq_pps_refused,
    input  logic        front_irq_stb_refused,
    input  logic        front_irq_strobe_refused,
    input  logic        loop_irq_late,
    input  logic        ring_irq_shape_pair,
    input  logic        track_irq_queue_drop_valid,
    input  csl_queue_drop_t track_irq_queue_drop,
    // Answers to acquisition handover commands
    input  logic        track_irq_acq_cmd_done,
    input  csl_result_e track_irq_acq_cmd_result,
    // Register access
    input  logic [ 7:0] regs_irq_status_clear,
    input  logic        regs_irq_enable_write,
    input  logic [ 8:0] regs_irq_enable_wdata,
    input  logic [13:0] regs_irq_error_clear,
    output logic [31:0] irq_regs_status,
    output logic [31:0] irq_regs_enable,
    output logic [31:0] irq_regs_error,
    output logic [31:0] irq_regs_refuse_count,
    output logic [31:0] irq_regs_queue_drop_count,
    output logic [CSL_CHANNEL_W-1:0] irq_regs_queue_drop_channel,
    output logic        irq
);

  // Status bits 4:0 and 18:16 are kept as one 8-bit vector
  localparam int unsigned StatusW = 8;
  localparam int unsigned ErrorW = 14;
  localparam int unsigned ErrorQueueDrop = 12;

  logic [StatusW-1:0] status;
  logic [StatusW-1:0] status_set;
  logic [  StatusW:0] enable;
  logic [ ErrorW-1:0] error;
  logic [ ErrorW-1:0] error_set;
  logic [       31:0] refuse_count;
  logic [        3:0] refuse_step;
  logic [        3:0] refuse_step_held;
  logic               error_any;
  logic               acq_late;
  logic               acq_busy;
  logic               acq_refused;
  logic               queue_drop;
  logic [CSL_CHANNEL_W-1:0] queue_drop_channel;
  logic [31:0]        queue_drop_count;
  logic [CSL_CHANNEL_W-1:0] queue_drop_first_channel;

  // Acquisition refusals count like the host's
  assign acq_late = track_irq_acq_cmd_done && (track_irq_acq_cmd_result == CSL_RESULT_LATE);
  assign acq_busy = track_irq_acq_cmd_done && (track_irq_acq_cmd_result == CSL_RESULT_BUSY);
  assign acq_refused = track_irq_acq_cmd_done &&
      (track_irq_acq_cmd_result != CSL_RESULT_ACCEPTED) &&
      (track_irq_acq_cmd_result != CSL_RESULT_LATE) && (track_irq_acq_cmd_result != CSL_RESULT_BUSY);

  assign status_set = {
    sync_irq_event,
    loop_irq_event,
    acq_irq_done,
    front_irq_strobe_taken,
    front_irq_pps_pulse,
    ring_irq_meas_done,
    ring_irq_dump_timeout,
    ring_irq_dump_watermark
  };

  assign error_set = {
    ring_irq_shape_pair,
    queue_drop,
    loop_irq_late,
    regs_irq_cmd_refused || acq_refused,
    front_irq_strobe_refused,
    front_irq_pps_refused || front_irq_stb_refused,
    regs_irq_cmd_busy || acq_busy,
    regs_irq_cmd_late || acq_late,
    track_irq_update_missed,
    front_irq_proto_error,
    ring_irq_meas_drop,
    ring_irq_dump_drop,
    ring_irq_meas_axi,
    ring_irq_dump_axi
  };

  assign refuse_step = 4'(regs_irq_cmd_late) + 4'(regs_irq_cmd_busy) +
      4'(regs_irq_cmd_refused) + 4'(front_irq_pps_refused) + 4'(front_irq_stb_refused) +
      4'(front_irq_strobe_refused) + 4'(acq_late) + 4'(acq_busy) + 4'(acq_refused);

  // A set in the cycle of a clear wins, so no event is lost. The refusals are
  // counted one cycle after they arrive, because the strobe arm check that
  // raises one leaves no time for the 32-bit add in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      error <= '0;
      refuse_step_held <= '0;
      refuse_count <= '0;
    end else begin
      status <= (status & ~regs_irq_status_clear) | status_set;
      error <= (error & ~regs_irq_error_clear) | error_set;
      refuse_step_held <= refuse_step;
      refuse_count <= refuse_count + 32'(refuse_step_held);
    end
  end

  // Queue drops
  // The drop event is registered on arrival, so the port reaches no adder.
  // A drop names the first channel while QUEUE_DROP reads 0 or is being
  // cleared in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_drop         <= 1'b0;
      queue_drop_channel <= '0;
    end else begin
      queue_drop <= track_irq_queue_drop_valid;
      if (track_irq_queue_drop_valid) queue_drop_channel <= track_irq_queue_drop.channel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_drop_count         <= '0;
      queue_drop_first_channel <= '0;
    end else if (queue_drop) begin
      queue_drop_count <= queue_drop_count + 1'b1;
      if (!error[ErrorQueueDrop] || regs_irq_error_clear[ErrorQueueDrop]) begin
        queue_drop_first_channel <= queue_drop_channel;
      end
    end
  end

  // Enable bits: 4:0 and 18:16 of the status, and 8 for ERROR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
    end else if (regs_irq_enable_write) begin
      enable <= regs_irq_enable_wdata;
    end
  end

  assign error_any = |error;

  assign irq_regs_status = {13'd0, status[7:5], 7'd0, error_any, 3'd0, status[4:0]};
  assign irq_regs_enable = {13'd0, enable[8:6], 7'd0, enable[5], 3'd0, enable[4:0]};
  assign irq_regs_error = {18'd0, error};
  assign irq_regs_refuse_count = refuse_count;
  assign irq_regs_queue_drop_count = queue_drop_count;
  assign irq_regs_queue_drop_channel = queue_drop_first_channel;

  // Interrupt output
  // irq leaves the block straight from this flop, with no logic after it. The
  // receiver synchronizes irq on another clock and would catch a glitch of the
  // AND-OR between the status and enable flops' clock-to-Q times.
  logic irq_pending;

  assign irq_pending = |(status & {enable[8:6], enable[4:0]}) || (error_any && enable[5]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= irq_pending;
    end
  end

endmodule
