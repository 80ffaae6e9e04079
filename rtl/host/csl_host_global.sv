// Global, interrupt, time base and input conditioning registers
module csl_host_global
  import csl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoded request
    input  logic [CSL_AXIL_ADDR_W-1:0] regs_global_addr,
    input  logic [CSL_AXIL_DATA_W-1:0] regs_global_wdata,
    input  logic                       regs_global_write,
    input  logic                       regs_global_read,
    output logic                       global_regs_hit,
    output logic                       global_regs_writable,
    output logic [CSL_AXIL_DATA_W-1:0] global_regs_rdata,

    // Front end
    output logic                                 host_front_input_enable,
    output csl_ic_cfg_t                          host_front_ic_cfg,
    output logic                                 host_front_thresh_write,
    output logic         [      CSL_THRESH_W-1:0] host_front_thresh_value,
    output csl_compare_t                         host_front_pps_cmp,
    output logic         [                  23:0] host_front_pps_width,
    output logic                                 host_front_pps_arm,
    output logic                                 host_front_pps_disarm,
    output csl_compare_t                         host_front_stb_cmp,
    output logic                                 host_front_stb_arm,
    output logic                                 host_front_stb_disarm,
    input  logic                                 front_host_pps_armed,
    input  logic                                 front_host_stb_armed,
    input  logic         [CSL_SAMPLE_COUNT_W-1:0] front_host_sample_count,
    input  logic         [                  31:0] front_host_strobe_count,
    input  logic         [CSL_SAMPLE_COUNT_W-1:0] front_host_strobe_last,
    input  csl_ic_stat_t                         front_host_ic_stat,

    // Interrupt and error registers
    output logic [ 7:0] regs_irq_status_clear,
    output logic        regs_irq_enable_write,
    output logic [ 8:0] regs_irq_enable_wdata,
    output logic [13:0] regs_irq_error_clear,
    input  logic [31:0] irq_regs_status,
    input  logic [31:0] irq_regs_enable,
    input  logic [31:0] irq_regs_error,
    input  logic [31:0] irq_regs_refuse_count,
    input  logic [31:0] irq_regs_queue_drop_count,
    input  logic [CSL_CHANNEL_W-1:0] irq_regs_queue_drop_channel
);

  // Fixed values
  localparam logic [31:0] IdValue = 32'h4353_4C42;
  localparam logic [31:0] VersionValue = 32'h0001_0100;
  localparam logic [31:0] ConfigValue = 32'h0000_8660;

  // Reset values
  localparam logic [31:0] PpsPeriodReset = 32'd38_400_000;
  localparam logic [23:0] PpsWidthReset = 24'd38_400;
  localparam logic [31:0] StbPeriodReset = 32'd38_400;
  localparam logic [3:0] DcShiftReset = 4'hA;
  localparam logic [CSL_OCC_W-1:0] TargetReset = CSL_OCC_W'(676);
  localparam logic [7:0] StepReset = 8'd4;
  localparam logic [CSL_THRESH_W-1:0] ThreshReset = CSL_THRESH_W'(192);

  // Register offsets
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrConfig = 16'h0008;
  localparam logic [15:0] AddrControl = 16'h000C;
  localparam logic [15:0] AddrTimeLo = 16'h0010;
  localparam logic [15:0] AddrTimeHi = 16'h0014;
  localparam logic [15:0] AddrIrqStatus = 16'h0020;
  localparam logic [15:0] AddrIrqEnable = 16'h0024;
  localparam logic [15:0] AddrErrStatus = 16'h0028;
  localparam logic [15:0] AddrRefuseCount = 16'h002C;
  localparam logic [15:0] AddrQueueDropCount = 16'h0030;
  localparam logic [15:0] AddrQueueDropChan = 16'h0034;
  localparam logic [15:0] AddrPpsCmpLo = 16'h0040;
  localparam logic [15:0] AddrPpsCmpHi = 16'h0044;
  localparam logic [15:0] AddrPpsPeriod = 16'h0048;
  localparam logic [15:0] AddrPpsCtrl = 16'h004C;
  localparam logic [15:0] AddrPpsWidth = 16'h0050;
  localparam logic [15:0] AddrStbCmpLo = 16'h0060;
  localparam logic [15:0] AddrStbCmpHi = 16'h0064;
  localparam logic [15:0] AddrStbPeriod = 16'h0068;
  localparam logic [15:0] AddrStbCtrl = 16'h006C;
  localparam logic [15:0] AddrStbCount = 16'h0070;
  localparam logic [15:0] AddrStbLastLo = 16'h0074;
  localparam logic [15:0] AddrStbLastHi = 16'h0078;
  localparam logic [15:0] AddrIcCtrl = 16'h0100;
  localparam logic [15:0] AddrIcThresh = 16'h0104;
  localparam logic [15:0] AddrIcTarget = 16'h0108;
  localparam logic [15:0] AddrIcStep = 16'h010C;
  localparam logic [15:0] AddrIcOcc = 16'h0110;
  localparam logic [15:0] AddrIcDcI = 16'h0114;
  localparam logic [15:0] AddrIcDcQ = 16'h0118;
  localparam logic [15:0] AddrIcProtoErr = 16'h011C;
  localparam logic [15:0] AddrIcHistI = 16'h0140;
  localparam logic [15:0] AddrIcHistQ = 16'h0180;

  logic        [                  15:0] addr;
  logic        [                  31:0] wdata;
  logic        [                   3:0] hist_bin;
  logic                                 write_commit;

  // Stored registers
  logic                                 control_input_enable;
  logic        [                  31:0] time_hi;
  logic        [CSL_SAMPLE_COUNT_W-1:0] pps_compare;
  logic        [                  31:0] pps_period;
  logic                                 pps_periodic;
  logic        [                  23:0] pps_width;
  logic        [CSL_SAMPLE_COUNT_W-1:0] stb_compare;
  logic        [                  31:0] stb_period;
  logic                                 stb_periodic;
  logic                                 stb_on_pps;
  csl_ic_cfg_t                          ic_cfg;
  logic        [      CSL_THRESH_W-1:0] thresh_value;

  // Pulses
  logic                                 thresh_write_s2;
  logic                                 pps_arm_s2;
  logic                                 pps_disarm_s2;
  logic                                 stb_arm_s2;
  logic                                 stb_disarm_s2;

  assign addr = regs_global_addr;
  assign wdata = regs_global_wdata;
  assign hist_bin = addr[5:2];
  assign write_commit = regs_global_write;

  // Decode and read mux
  always_comb begin
    global_regs_hit = 1'b1;
    global_regs_writable = 1'b1;
    global_regs_rdata = '0;
    if (addr[15:6] == AddrIcHistI[15:6]) begin
      global_regs_writable = 1'b0;
      global_regs_rdata = 32'(front_host_ic_stat.hist_i[hist_bin]);
    end else if (addr[15:6] == AddrIcHistQ[15:6]) begin
      global_regs_writable = 1'b0;
      global_regs_rdata = 32'(front_host_ic_stat.hist_q[hist_bin]);
    end else begin
      unique case (addr)
        AddrId: begin
          global_regs_rdata = IdValue;
          global_regs_writable = 1'b0;
        end
        AddrVersion: begin
          global_regs_rdata = VersionValue;
          global_regs_writable = 1'b0;
        end
        AddrConfig: begin
          global_regs_rdata = ConfigValue;
          global_regs_writable = 1'b0;
        end
        AddrControl: begin
          global_regs_rdata = {31'd0, control_input_enable};
        end
        AddrTimeLo: begin
          global_regs_rdata = front_host_sample_count[31:0];
          global_regs_writable = 1'b0;
        end
        AddrTimeHi: begin
          global_regs_rdata = time_hi;
          global_regs_writable = 1'b0;
        end
        AddrIrqStatus: begin
          global_regs_rdata = irq_regs_status;
        end
        AddrIrqEnable: begin
          global_regs_rdata = irq_regs_enable;
        end
        AddrErrStatus: begin
          global_regs_rdata = irq_regs_error;
        end
        AddrRefuseCount: begin
          global_regs_rdata = irq_regs_refuse_count;
          global_regs_writable = 1'b0;
        end
        AddrQueueDropCount: begin
          global_regs_rdata = irq_regs_queue_drop_count;
          global_regs_writable = 1'b0;
        end
        AddrQueueDropChan: begin
          global_regs_rdata = 32'(irq_regs_queue_drop_channel);
          global_regs_writable = 1'b0;
        end
        AddrPpsCmpLo: begin
          global_regs_rdata = pps_compare[31:0];
        end
        AddrPpsCmpHi: begin
          global_regs_rdata = pps_compare[63:32];
        end
        AddrPpsPeriod: begin
          global_regs_rdata = pps_period;
        end
        AddrPpsCtrl: begin
          global_regs_rdata = {30'd0, pps_periodic, front_host_pps_armed};
        end
        AddrPpsWidth: begin
          global_regs_rdata = {8'd0, pps_width};
        end
        AddrStbCmpLo: begin
          global_regs_rdata = stb_compare[31:0];
        end
        AddrStbCmpHi: begin
          global_regs_rdata = stb_compare[63:32];
        end
        AddrStbPeriod: begin
          global_regs_rdata = stb_period;
        end
        AddrStbCtrl: begin
          global_regs_rdata = {29'd0, stb_on_pps, stb_periodic, front_host_stb_armed};
        end
        AddrStbCount: begin
          global_regs_rdata = front_host_strobe_count;
          global_regs_writable = 1'b0;
        end
        AddrStbLastLo: begin
          global_regs_rdata = front_host_strobe_last[31:0];
          global_regs_writable = 1'b0;
        end
        AddrStbLastHi: begin
          global_regs_rdata = front_host_strobe_last[63:32];
          global_regs_writable = 1'b0;
        end
        AddrIcCtrl: begin
          global_regs_rdata = {
            20'd0, ic_cfg.dc_shift, 5'd0, ic_cfg.servo_enable, ic_cfg.dc_enable, ic_cfg.one_bit
          };
        end
        AddrIcThresh: begin
          global_regs_rdata = 32'(front_host_ic_stat.thresh);
        end
        AddrIcTarget: begin
          global_regs_rdata = 32'(ic_cfg.target);
        end
        AddrIcStep: begin
          global_regs_rdata = 32'(ic_cfg.step);
        end
        AddrIcOcc: begin
          global_regs_rdata = 32'(front_host_ic_stat.occupancy);
          global_regs_writable = 1'b0;
        end
        AddrIcDcI: begin
          global_regs_rdata = 32'(front_host_ic_stat.dc_i);
          global_regs_writable = 1'b0;
        end
        AddrIcDcQ: begin
          global_regs_rdata = 32'(front_host_ic_stat.dc_q);
          global_regs_writable = 1'b0;
        end
        AddrIcProtoErr: begin
          global_regs_rdata = front_host_ic_stat.proto_errors;
          global_regs_writable = 1'b0;
        end
        default: begin
          global_regs_hit = 1'b0;
          global_regs_writable = 1'b0;
        end
      endcase
    end
  end

  // Control, time base and input conditioning
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_input_enable <= 1'b0;
      pps_compare <= '0;
      pps_period <= PpsPeriodReset;
      pps_periodic <= 1'b0;
      pps_width <= PpsWidthReset;
      stb_compare <= '0;
      stb_period <= StbPeriodReset;
      stb_periodic <= 1'b0;
      stb_on_pps <= 1'b0;
      ic_cfg.one_bit <= 1'b0;
      ic_cfg.dc_enable <= 1'b1;
      ic_cfg.servo_enable <= 1'b0;
      ic_cfg.dc_shift <= DcShiftReset;
      ic_cfg.target <= TargetReset;
      ic_cfg.step <= StepReset;
      thresh_value <= ThreshReset;
    end else if (write_commit) begin
      unique case (addr)
        AddrControl: control_input_enable <= wdata[0];
        AddrPpsCmpLo: pps_compare[31:0] <= wdata;
        AddrPpsCmpHi: pps_compare[63:32] <= wdata;
        AddrPpsPeriod: pps_period <= wdata;
        AddrPpsCtrl: pps_periodic <= wdata[1];
        AddrPpsWidth: pps_width <= wdata[23:0];
        AddrStbCmpLo: stb_compare[31:0] <= wdata;
        AddrStbCmpHi: stb_compare[63:32] <= wdata;
        AddrStbPeriod: stb_period <= wdata;
        AddrStbCtrl: begin
          stb_periodic <= wdata[1];
          stb_on_pps   <= wdata[2];
        end
        AddrIcCtrl: begin
          ic_cfg.one_bit <= wdata[0];
          ic_cfg.dc_enable <= wdata[1];
          ic_cfg.servo_enable <= wdata[2];
          ic_cfg.dc_shift <= wdata[11:8];
        end
        AddrIcThresh: thresh_value <= wdata[CSL_THRESH_W-1:0];
        AddrIcTarget: ic_cfg.target <= wdata[CSL_OCC_W-1:0];
        AddrIcStep: ic_cfg.step <= wdata[7:0];
        default: begin
        end
      endcase
    end
  end

  // TIME_HI latch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi <= '0;
    end else if (regs_global_read && addr == AddrTimeLo) begin
      time_hi <= front_host_sample_count[63:32];
    end
  end

  // Pulses in the second cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_write_s2 <= 1'b0;
      pps_arm_s2 <= 1'b0;
      pps_disarm_s2 <= 1'b0;
      stb_arm_s2 <= 1'b0;
      stb_disarm_s2 <= 1'b0;
    end else begin
      thresh_write_s2 <= write_commit && (addr == AddrIcThresh);
      pps_arm_s2 <= write_commit && (addr == AddrPpsCtrl) && wdata[0];
      pps_disarm_s2 <= write_commit && (addr == AddrPpsCtrl) && !wdata[0];
      stb_arm_s2 <= write_commit && (addr == AddrStbCtrl) && wdata[0];
      stb_disarm_s2 <= write_commit && (addr == AddrStbCtrl) && !wdata[0];
    end
  end

  // Interrupt register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status_clear <= '0;
      regs_irq_enable_write <= 1'b0;
      regs_irq_enable_wdata <= '0;
      regs_irq_error_clear  <= '0;
    end else begin
      regs_irq_status_clear <= (write_commit && addr == AddrIrqStatus) ?
          {wdata[18:16], wdata[4:0]} : '0;
      regs_irq_enable_write <= write_commit && (addr == AddrIrqEnable);
      regs_irq_error_clear  <= (write_commit && addr == AddrErrStatus) ? wdata[13:0] : '0;
      if (write_commit && addr == AddrIrqEnable) begin
        regs_irq_enable_wdata <= {wdata[18:16], wdata[8], wdata[4:0]};
      end
    end
  end

  // Outputs
  assign host_front_input_enable = control_input_enable;
  assign host_front_ic_cfg = ic_cfg;
  assign host_front_thresh_write = thresh_write_s2;
  assign host_front_thresh_value = thresh_value;
  assign host_front_pps_cmp.compare = pps_compare;
  assign host_front_pps_cmp.period = pps_period;
  assign host_front_pps_cmp.periodic = pps_periodic;
  assign host_front_pps_cmp.on_pps = 1'b0;
  assign host_front_pps_width = pps_width;
  assign host_front_pps_arm = pps_arm_s2;
  assign host_front_pps_disarm = pps_disarm_s2;
  assign host_front_stb_cmp.compare = stb_compare;
  assign host_front_stb_cmp.period = stb_period;
  assign host_front_stb_cmp.periodic = stb_periodic;
  assign host_front_stb_cmp.on_pps = stb_on_pps;
  assign host_front_stb_arm = stb_arm_s2;
  assign host_front_stb_disarm = stb_disarm_s2;

endmodule
