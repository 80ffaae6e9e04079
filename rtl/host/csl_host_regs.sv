// Register file, address decode and read mux of the host block.
// A request from the AXI4-Lite slave is decoded in its first cycle (s1).
// Stored registers and the pulses to the front end and the tracking path
// are registered there, so they act in the cycle after (s2). Commands,
// snapshots, code memory accesses and channel status reads answer only
// when the far side is done.
module csl_host_regs
  import csl_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    // Requests from the slave
    input  logic                                                         slave_regs_req_s1,
    input  logic                                                         slave_regs_write_s1,
    input  logic           [   CSL_AXIL_ADDR_W-1:0]                      slave_regs_addr_s1,
    input  logic           [   CSL_AXIL_DATA_W-1:0]                      slave_regs_wdata_s1,
    input  logic                                                         slave_regs_strb_full_s1,
    output logic                                                         regs_slave_done,
    output logic                                                         regs_slave_error,
    output logic           [   CSL_AXIL_DATA_W-1:0]                      regs_slave_rdata,
    // Front end
    output logic                                                         host_front_input_enable,
    output csl_ic_cfg_t                                                  host_front_ic_cfg,
    output logic                                                         host_front_thresh_write,
    output logic           [      CSL_THRESH_W-1:0]                      host_front_thresh_value,
    output csl_compare_t                                                 host_front_pps_cmp,
    output logic           [                  23:0]                      host_front_pps_width,
    output logic                                                         host_front_pps_arm,
    output logic                                                         host_front_pps_disarm,
    output csl_compare_t                                                 host_front_stb_cmp,
    output logic                                                         host_front_stb_arm,
    output logic                                                         host_front_stb_disarm,
    input  logic                                                         front_host_pps_armed,
    input  logic                                                         front_host_stb_armed,
    input  logic           [CSL_SAMPLE_COUNT_W-1:0]                      front_host_sample_count,
    input  logic           [                  31:0]                      front_host_strobe_count,
    input  logic           [CSL_SAMPLE_COUNT_W-1:0]                      front_host_strobe_last,
    input  csl_ic_stat_t                                                 front_host_ic_stat,
    // Tracking path
    output logic                                                         host_track_cmd_valid,
    output csl_cmd_t                                                     host_track_cmd,
    input  logic                                                         track_host_cmd_done,
    input  csl_result_e                                                  track_host_cmd_result,
    output logic           [     CSL_CHANNEL_W-1:0]                      host_track_status_channel,
    input  csl_ch_status_t                                               track_host_status,
    output logic                                                         host_track_ctx_req,
    output logic           [     CSL_CHANNEL_W-1:0]                      host_track_ctx_channel,
    input  logic                                                         track_host_ctx_done,
    input  csl_ctx_view_t                                                track_host_ctx,
    output logic                                                         host_track_code_req,
    output logic                                                         host_track_code_write,
    output logic           [   CSL_CODE_ADDR_W-1:0]                      host_track_code_addr,
    output logic           [                  31:0]                      host_track_code_wdata,
    input  logic                                                         track_host_code_done,
    input  logic           [                  31:0]                      track_host_code_rdata,
    // Interrupt and error registers
    output logic           [                   4:0]                      regs_irq_status_clear,
    output logic                                                         regs_irq_enable_write,
    output logic           [                   5:0]                      regs_irq_enable_wdata,
    output logic           [                  10:0]                      regs_irq_error_clear,
    output logic                                                         regs_irq_cmd_late,
    output logic                                                         regs_irq_cmd_busy,
    output logic                                                         regs_irq_cmd_refused,
    input  logic           [                  31:0]                      irq_regs_status,
    input  logic           [                  31:0]                      irq_regs_enable,
    input  logic           [                  31:0]                      irq_regs_error,
    input  logic           [                  31:0]                      irq_regs_refuse_count,
    // Rings, index 0 dump and 1 measurement
    output logic           [                   1:0][CSL_AXI_ADDR_W-1:12] regs_ring_base,
    output logic           [                   1:0][                4:0] regs_ring_size_log2,
    output logic           [    CSL_RING_PTR_W-1:0]                      regs_ring_watermark,
    output logic           [                  23:0]                      regs_ring_timeout,
    output logic           [                   1:0]                      regs_ring_ctrl_write_s2,
    output logic           [                   1:0]                      regs_ring_rd_ptr_write_s2,
    output logic           [    CSL_RING_PTR_W-1:0]                      regs_ring_wdata_s2,
    input  logic           [                   1:0]                      ring_regs_enable,
    input  logic           [                   1:0]                      ring_regs_busy,
    input  logic           [                   1:0]                      ring_regs_error,
    input  logic           [                   1:0][ CSL_RING_PTR_W-1:0] ring_regs_rd_ptr,
    input  logic           [                   1:0][ CSL_RING_PTR_W-1:0] ring_regs_wr_ptr,
    input  logic           [                   1:0][               31:0] ring_regs_drop_count,
    input  logic           [                   1:0][ CSL_AXI_ADDR_W-1:0] ring_regs_err_addr,
    input  logic           [                   1:0][      CSL_SEQ_W-1:0] ring_regs_seq
);

  // Fixed values
  localparam logic [31:0] IdValue = 32'h4353_4C42;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] ConfigValue = 32'h0000_0660;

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
  localparam logic [15:0] AddrCmd = 16'h02B0;
  localparam logic [15:0] AddrChStatus = 16'h0400;
  localparam logic [15:0] AddrCtxSel = 16'h0600;
  localparam logic [15:0] AddrCtxCarrPhase = 16'h0604;
  localparam logic [15:0] AddrCtxCarrFreq = 16'h0608;
  localparam logic [15:0] AddrCtxCyclesLo = 16'h060C;
  localparam logic [15:0] AddrCtxCyclesHi = 16'h0610;
  localparam logic [15:0] AddrCtxCodeFrac = 16'h0614;
  localparam logic [15:0] AddrCtxCodeChip = 16'h0618;
  localparam logic [15:0] AddrCtxCodeRate = 16'h061C;
  localparam logic [15:0] AddrCtxEpoch = 16'h0620;
  localparam logic [15:0] AddrRingDump = 16'h0700;

  // Ring register offsets
  localparam logic [5:0] RingBaseLo = 6'h00;
  localparam logic [5:0] RingBaseHi = 6'h04;
  localparam logic [5:0] RingSizeLog2 = 6'h08;
  localparam logic [5:0] RingCtrl = 6'h0C;
  localparam logic [5:0] RingRdPtr = 6'h10;
  localparam logic [5:0] RingWrPtr = 6'h14;
  localparam logic [5:0] RingDropCount = 6'h18;
  localparam logic [5:0] RingErrAddrLo = 6'h1C;
  localparam logic [5:0] RingErrAddrHi = 6'h20;
  localparam logic [5:0] RingWatermark = 6'h24;
  localparam logic [5:0] RingTimeout = 6'h28;
  localparam logic [5:0] RingSeq = 6'h2C;

  // CH_STATUS is taken in cycle a + 2, the cycle in which commands are decided
  localparam int unsigned StatusWait = 1;

  typedef enum logic [2:0] {
    PendingNone,
    PendingCmd,
    PendingCtx,
    PendingCode,
    PendingStatus
  } pending_e;

  // Request fields
  logic          [                  15:0]                      addr;
  logic          [                  31:0]                      wdata;
  logic                                                        aligned;
  logic                                                        ring_select;
  logic                                                        ring_hit;
  logic          [                   5:0]                      ring_offset;
  logic                                                        ring_quiet;
  logic          [     CSL_CHANNEL_W-1:0]                      status_channel;
  logic          [                   3:0]                      hist_bin;

  // Decode results
  logic                                                        decode_hit;
  logic                                                        decode_writable;
  logic                                                        decode_ring_locked;
  logic                                                        decode_ctx_bad;
  logic          [                  31:0]                      read_value;
  logic                                                        write_commit;
  logic                                                        read_commit;
  logic                                                        write_error;

  // Stored registers
  logic                                                        control_input_enable;
  logic          [                  31:0]                      time_hi;
  logic          [CSL_SAMPLE_COUNT_W-1:0]                      pps_compare;
  logic          [                  31:0]                      pps_period;
  logic                                                        pps_periodic;
  logic          [                  23:0]                      pps_width;
  logic          [CSL_SAMPLE_COUNT_W-1:0]                      stb_compare;
  logic          [                  31:0]                      stb_period;
  logic                                                        stb_periodic;
  logic                                                        stb_on_pps;
  csl_ic_cfg_t                                                 ic_cfg;
  logic          [      CSL_THRESH_W-1:0]                      thresh_value;
  csl_start_t                                                  stage_image;
  logic                                                        stage_regs_hit;
  logic          [   CSL_AXIL_DATA_W-1:0]                      stage_regs_rdata;
  logic          [        CSL_FIELDS-1:0]                      stage_mask;
  csl_op_e                                                     cmd_op;
  logic          [     CSL_CHANNEL_W-1:0]                      cmd_channel;
  csl_result_e                                                 cmd_result;
  logic          [     CSL_CHANNEL_W-1:0]                      cmd_result_channel;
  csl_ctx_view_t                                               ctx_view;
  logic          [                   1:0][CSL_AXI_ADDR_W-1:12] ring_base;
  logic          [                   1:0][                4:0] ring_size_log2;
  logic          [    CSL_RING_PTR_W-1:0]                      ring_watermark;
  logic          [                  23:0]                      ring_timeout;

  // Pulses and pending operations
  logic                                                        cmd_valid_s2;
  logic                                                        thresh_write_s2;
  logic                                                        pps_arm_s2;
  logic                                                        pps_disarm_s2;
  logic                                                        stb_arm_s2;
  logic                                                        stb_disarm_s2;
  pending_e                                                    pending;
  logic          [                   1:0]                      status_wait;
  logic                                                        ctx_req;
  logic          [     CSL_CHANNEL_W-1:0]                      ctx_channel;
  logic                                                        code_req;
  logic                                                        code_write;
  logic          [   CSL_CODE_ADDR_W-1:0]                      code_addr;
  logic          [                  31:0]                      code_wdata;
  logic                                                        done;
  logic                                                        error;
  logic          [                  31:0]                      rdata;
  logic                                                        local_refuse;
  csl_result_e                                                 local_result;

  assign addr = slave_regs_addr_s1;
  assign wdata = slave_regs_wdata_s1;
  assign aligned = (addr[1:0] == 2'b00);
  assign ring_select = addr[6];
  assign ring_hit = (addr[15:7] == AddrRingDump[15:7]) && (addr[5:0] <= RingSeq);
  assign ring_offset = addr[5:0];
  assign ring_quiet = !ring_regs_enable[ring_select] && !ring_regs_busy[ring_select];
  assign status_channel = addr[2+:CSL_CHANNEL_W];
  assign hist_bin = addr[5:2];

  // Decode and read mux
  always_comb begin
    decode_hit = 1'b1;
    decode_writable = 1'b1;
    decode_ring_locked = 1'b0;
    decode_ctx_bad = 1'b0;
    read_value = '0;
    if (addr[15:14] == 2'b01) begin
      // Code memory window, read data comes later
      decode_hit = 1'b1;
    end else if (addr[15:14] != 2'b00) begin
      decode_hit = 1'b0;
    end else if (addr[15:9] == AddrChStatus[15:9] && addr[8:2] < CSL_CHANNEL_W'(CSL_CHANNELS)) begin
      decode_writable = 1'b0;
    end else if (addr[15:6] == AddrIcHistI[15:6]) begin
      decode_writable = 1'b0;
      read_value = 32'(front_host_ic_stat.hist_i[hist_bin]);
    end else if (addr[15:6] == AddrIcHistQ[15:6]) begin
      decode_writable = 1'b0;
      read_value = 32'(front_host_ic_stat.hist_q[hist_bin]);
    end else if (stage_regs_hit) begin
      read_value = stage_regs_rdata;
    end else if (ring_hit) begin
      decode_ring_locked = !ring_quiet;
      unique case (ring_offset)
        RingBaseLo: begin
          read_value = {ring_base[ring_select][31:12], 12'h000};
        end
        RingBaseHi: begin
          read_value = 32'(ring_base[ring_select][CSL_AXI_ADDR_W-1:32]);
        end
        RingSizeLog2: begin
          read_value = 32'(ring_size_log2[ring_select]);
        end
        RingCtrl: begin
          read_value = {
            29'd0,
            ring_regs_error[ring_select],
            ring_regs_busy[ring_select],
            ring_regs_enable[ring_select]
          };
          decode_ring_locked = 1'b0;
        end
        RingRdPtr: begin
          read_value = 32'(ring_regs_rd_ptr[ring_select]);
          decode_ring_locked = 1'b0;
        end
        RingWrPtr: begin
          read_value = 32'(ring_regs_wr_ptr[ring_select]);
          decode_writable = 1'b0;
        end
        RingDropCount: begin
          read_value = ring_regs_drop_count[ring_select];
          decode_writable = 1'b0;
        end
        RingErrAddrLo: begin
          read_value = ring_regs_err_addr[ring_select][31:0];
          decode_writable = 1'b0;
        end
        RingErrAddrHi: begin
          read_value = 32'(ring_regs_err_addr[ring_select][CSL_AXI_ADDR_W-1:32]);
          decode_writable = 1'b0;
        end
        RingWatermark: begin
          read_value = ring_select ? '0 : 32'(ring_watermark);
          decode_ring_locked = 1'b0;
        end
        RingTimeout: begin
          read_value = ring_select ? '0 : 32'(ring_timeout);
          decode_ring_locked = 1'b0;
        end
        RingSeq: begin
          read_value = ring_regs_seq[ring_select];
          decode_writable = 1'b0;
        end
        default: begin
          decode_hit = 1'b0;
        end
      endcase
    end else begin
      unique case (addr)
        AddrId: begin
          read_value = IdValue;
          decode_writable = 1'b0;
        end
        AddrVersion: begin
          read_value = VersionValue;
          decode_writable = 1'b0;
        end
        AddrConfig: begin
          read_value = ConfigValue;
          decode_writable = 1'b0;
        end
        AddrControl: begin
          read_value = {31'd0, control_input_enable};
        end
        AddrTimeLo: begin
          read_value = front_host_sample_count[31:0];
          decode_writable = 1'b0;
        end
        AddrTimeHi: begin
          read_value = time_hi;
          decode_writable = 1'b0;
        end
        AddrIrqStatus: begin
          read_value = irq_regs_status;
        end
        AddrIrqEnable: begin
          read_value = irq_regs_enable;
        end
        AddrErrStatus: begin
          read_value = irq_regs_error;
        end
        AddrRefuseCount: begin
          read_value = irq_regs_refuse_count;
          decode_writable = 1'b0;
        end
        AddrPpsCmpLo: begin
          read_value = pps_compare[31:0];
        end
        AddrPpsCmpHi: begin
          read_value = pps_compare[63:32];
        end
        AddrPpsPeriod: begin
          read_value = pps_period;
        end
        AddrPpsCtrl: begin
          read_value = {30'd0, pps_periodic, front_host_pps_armed};
        end
        AddrPpsWidth: begin
          read_value = {8'd0, pps_width};
        end
        AddrStbCmpLo: begin
          read_value = stb_compare[31:0];
        end
        AddrStbCmpHi: begin
          read_value = stb_compare[63:32];
        end
        AddrStbPeriod: begin
          read_value = stb_period;
        end
        AddrStbCtrl: begin
          read_value = {29'd0, stb_on_pps, stb_periodic, front_host_stb_armed};
        end
        AddrStbCount: begin
          read_value = front_host_strobe_count;
          decode_writable = 1'b0;
        end
        AddrStbLastLo: begin
          read_value = front_host_strobe_last[31:0];
          decode_writable = 1'b0;
        end
        AddrStbLastHi: begin
          read_value = front_host_strobe_last[63:32];
          decode_writable = 1'b0;
        end
        AddrIcCtrl: begin
          read_value = {
            20'd0, ic_cfg.dc_shift, 5'd0, ic_cfg.servo_enable, ic_cfg.dc_enable, ic_cfg.one_bit
          };
        end
        AddrIcThresh: begin
          read_value = 32'(front_host_ic_stat.thresh);
        end
        AddrIcTarget: begin
          read_value = 32'(ic_cfg.target);
        end
        AddrIcStep: begin
          read_value = 32'(ic_cfg.step);
        end
        AddrIcOcc: begin
          read_value = 32'(front_host_ic_stat.occupancy);
          decode_writable = 1'b0;
        end
        AddrIcDcI: begin
          read_value = 32'(front_host_ic_stat.dc_i);
          decode_writable = 1'b0;
        end
        AddrIcDcQ: begin
          read_value = 32'(front_host_ic_stat.dc_q);
          decode_writable = 1'b0;
        end
        AddrIcProtoErr: begin
          read_value = front_host_ic_stat.proto_errors;
          decode_writable = 1'b0;
        end
        AddrCmd: begin
          read_value = {17'd0, cmd_result_channel, 5'd0, cmd_result};
        end
        AddrCtxSel: begin
          decode_ctx_bad = (wdata[CSL_CHANNEL_W-1:0] >= CSL_CHANNEL_W'(CSL_CHANNELS));
        end
        AddrCtxCarrPhase: begin
          read_value = ctx_view.carr_phase;
          decode_writable = 1'b0;
        end
        AddrCtxCarrFreq: begin
          read_value = ctx_view.carr_freq;
          decode_writable = 1'b0;
        end
        AddrCtxCyclesLo: begin
          read_value = ctx_view.carr_cycles[31:0];
          decode_writable = 1'b0;
        end
        AddrCtxCyclesHi: begin
          read_value = 32'(ctx_view.carr_cycles[CSL_CYCLES_W-1:32]);
          decode_writable = 1'b0;
        end
        AddrCtxCodeFrac: begin
          read_value = ctx_view.code_frac;
          decode_writable = 1'b0;
        end
        AddrCtxCodeChip: begin
          read_value = 32'(ctx_view.code_chip);
          decode_writable = 1'b0;
        end
        AddrCtxCodeRate: begin
          read_value = ctx_view.code_rate;
          decode_writable = 1'b0;
        end
        AddrCtxEpoch: begin
          read_value = ctx_view.epoch_count;
          decode_writable = 1'b0;
        end
        default: begin
          decode_hit = 1'b0;
        end
      endcase
    end
    if (!aligned) begin
      decode_hit = 1'b0;
    end
  end

  assign write_error = !decode_hit || !decode_writable || !slave_regs_strb_full_s1 ||
      (ring_hit && decode_ring_locked) || decode_ctx_bad;
  assign write_commit = slave_regs_req_s1 && slave_regs_write_s1 && !write_error;
  assign read_commit = slave_regs_req_s1 && !slave_regs_write_s1 && decode_hit;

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
    end else if (read_commit && addr == AddrTimeLo) begin
      time_hi <= front_host_sample_count[63:32];
    end
  end

  csl_host_stage u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_stage_write(write_commit),
      .regs_stage_addr (addr),
      .regs_stage_wdata(wdata),
      .stage_regs_hit  (stage_regs_hit),
      .stage_regs_rdata(stage_regs_rdata),
      .stage_image     (stage_image),
      .stage_mask      (stage_mask)
  );

  // Ring configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base <= '0;
      ring_size_log2 <= {5'(CSL_RING_SIZE_LOG2_MIN), 5'(CSL_RING_SIZE_LOG2_MIN)};
      ring_watermark <= '0;
      ring_timeout <= '0;
    end else if (write_commit && ring_hit) begin
      unique case (ring_offset)
        RingBaseLo: ring_base[ring_select][31:12] <= wdata[31:12];
        RingBaseHi: ring_base[ring_select][CSL_AXI_ADDR_W-1:32] <= wdata[7:0];
        RingSizeLog2: begin
          if (wdata[4:0] < 5'(CSL_RING_SIZE_LOG2_MIN)) begin
            ring_size_log2[ring_select] <= 5'(CSL_RING_SIZE_LOG2_MIN);
          end else if (wdata[4:0] > 5'(CSL_RING_SIZE_LOG2_MAX)) begin
            ring_size_log2[ring_select] <= 5'(CSL_RING_SIZE_LOG2_MAX);
          end else begin
            ring_size_log2[ring_select] <= wdata[4:0];
          end
        end
        RingWatermark: begin
          if (!ring_select) begin
            ring_watermark <= wdata[CSL_RING_PTR_W-1:0];
          end
        end
        RingTimeout: begin
          if (!ring_select) begin
            ring_timeout <= wdata[23:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Ring control writes act one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ring_ctrl_write_s2 <= '0;
      regs_ring_rd_ptr_write_s2 <= '0;
      regs_ring_wdata_s2 <= '0;
    end else begin
      regs_ring_ctrl_write_s2   <= '0;
      regs_ring_rd_ptr_write_s2 <= '0;
      if (write_commit && ring_hit && ring_offset == RingCtrl) begin
        regs_ring_ctrl_write_s2[ring_select] <= 1'b1;
      end
      if (write_commit && ring_hit && ring_offset == RingRdPtr) begin
        regs_ring_rd_ptr_write_s2[ring_select] <= 1'b1;
      end
      if (write_commit && ring_hit) begin
        regs_ring_wdata_s2 <= wdata[CSL_RING_PTR_W-1:0];
      end
    end
  end

  // Pulses in the second cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_s2 <= 1'b0;
      thresh_write_s2 <= 1'b0;
      pps_arm_s2 <= 1'b0;
      pps_disarm_s2 <= 1'b0;
      stb_arm_s2 <= 1'b0;
      stb_disarm_s2 <= 1'b0;
    end else begin
      cmd_valid_s2 <= write_commit && (addr == AddrCmd) && !local_refuse;
      thresh_write_s2 <= write_commit && (addr == AddrIcThresh);
      pps_arm_s2 <= write_commit && (addr == AddrPpsCtrl) && wdata[0];
      pps_disarm_s2 <= write_commit && (addr == AddrPpsCtrl) && !wdata[0];
      stb_arm_s2 <= write_commit && (addr == AddrStbCtrl) && wdata[0];
      stb_disarm_s2 <= write_commit && (addr == AddrStbCtrl) && !wdata[0];
    end
  end

  // Channel numbers and operations the tracking path never sees
  always_comb begin
    local_refuse = 1'b0;
    local_result = CSL_RESULT_ACCEPTED;
    if (wdata[CSL_CHANNEL_W-1:0] >= CSL_CHANNEL_W'(CSL_CHANNELS)) begin
      local_refuse = 1'b1;
      local_result = CSL_RESULT_BAD_CHANNEL;
    end else if (wdata[10:8] > 3'(CSL_OP_ABORT)) begin
      local_refuse = 1'b1;
      local_result = CSL_RESULT_BAD_FIELD;
    end
  end

  // Command fields and results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op <= CSL_OP_COMMIT;
      cmd_channel <= '0;
      cmd_result <= CSL_RESULT_ACCEPTED;
      cmd_result_channel <= '0;
    end else begin
      if (write_commit && addr == AddrCmd) begin
        cmd_op <= csl_op_e'(wdata[10:8]);
        cmd_channel <= wdata[CSL_CHANNEL_W-1:0];
        if (local_refuse) begin
          cmd_result <= local_result;
          cmd_result_channel <= wdata[CSL_CHANNEL_W-1:0];
        end
      end
      if (pending == PendingCmd && track_host_cmd_done) begin
        cmd_result <= track_host_cmd_result;
        cmd_result_channel <= cmd_channel;
      end
    end
  end

  // Refusal events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_cmd_late <= 1'b0;
      regs_irq_cmd_busy <= 1'b0;
      regs_irq_cmd_refused <= 1'b0;
    end else begin
      regs_irq_cmd_late <= 1'b0;
      regs_irq_cmd_busy <= 1'b0;
      regs_irq_cmd_refused <= 1'b0;
      if (write_commit && addr == AddrCmd && local_refuse) begin
        regs_irq_cmd_refused <= 1'b1;
      end
      if (pending == PendingCmd && track_host_cmd_done) begin
        regs_irq_cmd_late <= (track_host_cmd_result == CSL_RESULT_LATE);
        regs_irq_cmd_busy <= (track_host_cmd_result == CSL_RESULT_BUSY);
        regs_irq_cmd_refused <= (track_host_cmd_result != CSL_RESULT_ACCEPTED) &&
            (track_host_cmd_result != CSL_RESULT_LATE) && (track_host_cmd_result != CSL_RESULT_BUSY);
      end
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
      regs_irq_status_clear <= (write_commit && addr == AddrIrqStatus) ? wdata[4:0] : '0;
      regs_irq_enable_write <= write_commit && (addr == AddrIrqEnable);
      regs_irq_error_clear  <= (write_commit && addr == AddrErrStatus) ? wdata[10:0] : '0;
      if (write_commit && addr == AddrIrqEnable) begin
        regs_irq_enable_wdata <= {wdata[8], wdata[4:0]};
      end
    end
  end

  // Long operations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= PendingNone;
      status_wait <= '0;
      host_track_status_channel <= '0;
      ctx_req <= 1'b0;
      ctx_channel <= '0;
      ctx_view <= '0;
      code_req <= 1'b0;
      code_write <= 1'b0;
      code_addr <= '0;
      code_wdata <= '0;
    end else begin
      unique case (pending)
        PendingNone: begin
          if (write_commit && addr == AddrCmd && !local_refuse) begin
            pending <= PendingCmd;
          end else if (write_commit && addr == AddrCtxSel) begin
            pending <= PendingCtx;
            ctx_req <= 1'b1;
            ctx_channel <= wdata[CSL_CHANNEL_W-1:0];
          end else if ((write_commit || read_commit) && addr[15:14] == 2'b01) begin
            pending <= PendingCode;
            code_req <= 1'b1;
            code_write <= slave_regs_write_s1;
            code_addr <= addr[2+:CSL_CODE_ADDR_W];
            code_wdata <= wdata;
          end else if (read_commit && addr[15:9] == AddrChStatus[15:9]) begin
            pending <= PendingStatus;
            status_wait <= 2'(StatusWait);
            host_track_status_channel <= status_channel;
          end
        end
        PendingCmd: begin
          if (track_host_cmd_done) begin
            pending <= PendingNone;
          end
        end
        PendingCtx: begin
          if (track_host_ctx_done) begin
            pending  <= PendingNone;
            ctx_req  <= 1'b0;
            ctx_view <= track_host_ctx;
          end
        end
        PendingCode: begin
          if (track_host_code_done) begin
            pending  <= PendingNone;
            code_req <= 1'b0;
          end
        end
        PendingStatus: begin
          if (status_wait == 2'd1) begin
            pending <= PendingNone;
          end
          status_wait <= status_wait - 2'd1;
        end
        default: begin
          pending <= PendingNone;
        end
      endcase
    end
  end

  // Responses, one cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done  <= 1'b0;
      error <= 1'b0;
      rdata <= '0;
    end else begin
      done <= 1'b0;
      unique case (pending)
        PendingNone: begin
          if (slave_regs_req_s1) begin
            if (slave_regs_write_s1) begin
              done <= write_error || !(addr == AddrCmd && !local_refuse) &&
                  (addr != AddrCtxSel) && (addr[15:14] != 2'b01);
              error <= write_error;
              rdata <= '0;
            end else begin
              done  <= !read_commit || (addr[15:14] != 2'b01 && addr[15:9] != AddrChStatus[15:9]);
              error <= !decode_hit;
              rdata <= decode_hit ? read_value : '0;
            end
          end
        end
        PendingCmd: begin
          done <= track_host_cmd_done;
        end
        PendingCtx: begin
          done <= track_host_ctx_done;
        end
        PendingCode: begin
          done <= track_host_code_done;
          if (track_host_code_done && !code_write) begin
            rdata <= track_host_code_rdata;
          end
        end
        PendingStatus: begin
          if (status_wait == 2'd1) begin
            done <= 1'b1;
            rdata <= {
              17'd0,
              track_host_status.last_result,
              1'b0,
              track_host_status.setup_version,
              track_host_status.abort_pending,
              track_host_status.commit_pending,
              2'd0,
              track_host_status.generation,
              1'b0,
              track_host_status.state
            };
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign regs_slave_done = done;
  assign regs_slave_error = error;
  assign regs_slave_rdata = rdata;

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

  assign host_track_cmd_valid = cmd_valid_s2;
  assign host_track_cmd.op = cmd_op;
  assign host_track_cmd.channel = cmd_channel;
  assign host_track_cmd.mask = stage_mask;
  assign host_track_cmd.image = stage_image;
  assign host_track_ctx_req = ctx_req;
  assign host_track_ctx_channel = ctx_channel;
  assign host_track_code_req = code_req;
  assign host_track_code_write = code_write;
  assign host_track_code_addr = code_addr;
  assign host_track_code_wdata = code_wdata;

  assign regs_ring_base = ring_base;
  assign regs_ring_size_log2 = ring_size_log2;
  assign regs_ring_watermark = ring_watermark;
  assign regs_ring_timeout = ring_timeout;

endmodule
