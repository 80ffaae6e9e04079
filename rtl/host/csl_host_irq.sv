// Interrupt status, enable, error status and refusal count
module csl_host_irq (
    input  logic        clk,
    input  logic        rst_n,
    // Status events
    input  logic        ring_irq_dump_watermark,
    input  logic        ring_irq_dump_timeout,
    input  logic        ring_irq_meas_done,
    input  logic        front_irq_pps_pulse,
    input  logic        front_irq_strobe_taken,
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
    // Register access
    input  logic [ 4:0] regs_irq_status_clear,
    input  logic        regs_irq_enable_write,
    input  logic [ 5:0] regs_irq_enable_wdata,
    input  logic [10:0] regs_irq_error_clear,
    output logic [31:0] irq_regs_status,
    output logic [31:0] irq_regs_enable,
    output logic [31:0] irq_regs_error,
    output logic [31:0] irq_regs_refuse_count,
    output logic        irq
);

  localparam int unsigned StatusW = 5;
  localparam int unsigned ErrorW = 11;

  logic [StatusW-1:0] status;
  logic [StatusW-1:0] status_set;
  logic [  StatusW:0] enable;
  logic [ ErrorW-1:0] error;
  logic [ ErrorW-1:0] error_set;
  logic [       31:0] refuse_count;
  logic [        2:0] refuse_step;
  logic               error_any;

  assign status_set = {
    front_irq_strobe_taken,
    front_irq_pps_pulse,
    ring_irq_meas_done,
    ring_irq_dump_timeout,
    ring_irq_dump_watermark
  };

  assign error_set = {
    regs_irq_cmd_refused,
    front_irq_strobe_refused,
    front_irq_pps_refused || front_irq_stb_refused,
    regs_irq_cmd_busy,
    regs_irq_cmd_late,
    track_irq_update_missed,
    front_irq_proto_error,
    ring_irq_meas_drop,
    ring_irq_dump_drop,
    ring_irq_meas_axi,
    ring_irq_dump_axi
  };

  assign refuse_step = 3'(regs_irq_cmd_late) + 3'(regs_irq_cmd_busy) + 3'(regs_irq_cmd_refused) +
      3'(front_irq_pps_refused) + 3'(front_irq_stb_refused) + 3'(front_irq_strobe_refused);

  // A set in the cycle of a clear wins, so no event is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      error <= '0;
      refuse_count <= '0;
    end else begin
      status <= (status & ~regs_irq_status_clear) | status_set;
      error <= (error & ~regs_irq_error_clear) | error_set;
      refuse_count <= refuse_count + 32'(refuse_step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable <= '0;
    end else if (regs_irq_enable_write) begin
      enable <= regs_irq_enable_wdata;
    end
  end

  assign error_any = |error;

  assign irq_regs_status = {23'd0, error_any, 3'd0, status};
  assign irq_regs_enable = {23'd0, enable[StatusW], 3'd0, enable[StatusW-1:0]};
  assign irq_regs_error = {21'd0, error};
  assign irq_regs_refuse_count = refuse_count;

  assign irq = |(status & enable[StatusW-1:0]) || (error_any && enable[StatusW]);

endmodule
