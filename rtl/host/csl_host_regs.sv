// Register block of the host: address decode, long operations and responses.
// A request from the AXI4-Lite slave is decoded in its first cycle (s1) by
// the register groups, which store their registers and send their pulses so
// they act in the cycle after (s2). Commands, snapshots, code memory accesses,
// channel status reads and the units' register windows answer only when the
// far side is done.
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
    output logic           [     CSL_CHANNEL_W-1:0]                      host_track_loop_channel,
    input  logic           [                  31:0]                      track_host_loop_status,
    // Register windows of the units
    output logic                                                         host_front_win_valid,
    output csl_win_req_t                                                 host_front_win_req,
    input  logic                                                         front_host_win_done,
    input  csl_win_rsp_t                                                 front_host_win_rsp,
    output logic                                                         host_sync_win_valid,
    output csl_win_req_t                                                 host_sync_win_req,
    input  logic                                                         sync_host_win_done,
    input  csl_win_rsp_t                                                 sync_host_win_rsp,
    output logic                                                         host_loop_win_valid,
    output csl_win_req_t                                                 host_loop_win_req,
    input  logic                                                         loop_host_win_done,
    input  csl_win_rsp_t                                                 loop_host_win_rsp,
    output logic                                                         host_acq_win_valid,
    output csl_win_req_t                                                 host_acq_win_req,
    input  logic                                                         acq_host_win_done,
    input  csl_win_rsp_t                                                 acq_host_win_rsp,
    // Interrupt and error registers
    output logic           [                   7:0]                      regs_irq_status_clear,
    output logic                                                         regs_irq_enable_write,
    output logic           [                   8:0]                      regs_irq_enable_wdata,
    output logic           [                  13:0]                      regs_irq_error_clear,
    output logic                                                         regs_irq_cmd_late,
    output logic                                                         regs_irq_cmd_busy,
    output logic                                                         regs_irq_cmd_refused,
    input  logic           [                  31:0]                      irq_regs_status,
    input  logic           [                  31:0]                      irq_regs_enable,
    input  logic           [                  31:0]                      irq_regs_error,
    input  logic           [                  31:0]                      irq_regs_refuse_count,
    input  logic           [                  31:0]                      irq_regs_queue_drop_count,
    input  logic           [     CSL_CHANNEL_W-1:0]                      irq_regs_queue_drop_channel,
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

  localparam logic [15:0] AddrCmd = 16'h02B0;
  localparam logic [15:0] AddrCtxSel = 16'h0600;

  localparam logic [15:0] AddrChLoop = 16'h0A00;

  // CH_STATUS is taken in cycle a + 2, the cycle in which commands are
  // decided. CH_LOOP is read from its register file in that cycle and comes
  // back a cycle later.
  localparam int unsigned StatusWait = 1;
  localparam int unsigned LoopWait = 2;

  typedef enum logic [2:0] {
    PendingNone,
    PendingCmd,
    PendingCtx,
    PendingCode,
    PendingStatus,
    PendingLoop,
    PendingWindow
  } pending_e;

  // Request fields
  logic     [                15:0] addr;
  logic     [                31:0] wdata;
  logic                            aligned;
  logic                            code_hit;
  logic     [   CSL_CHANNEL_W-1:0] status_channel;
  logic                            loop_hit;
  logic                            win_hit;
  logic                            win_start;
  logic                            win_done;
  logic                            win_error;
  logic     [CSL_AXIL_DATA_W-1:0] win_rdata;

  // Group decode
  logic                            global_hit;
  logic                            global_writable;
  logic     [CSL_AXIL_DATA_W-1:0] global_rdata;
  logic                            stage_hit;
  logic     [CSL_AXIL_DATA_W-1:0] stage_rdata;
  logic                            chan_hit;
  logic                            chan_writable;
  logic                            chan_ctx_bad;
  logic                            chan_status;
  logic                            local_refuse;
  logic     [CSL_AXIL_DATA_W-1:0] chan_rdata;
  logic                            ring_hit;
  logic                            ring_writable;
  logic                            ring_locked;
  logic     [CSL_AXIL_DATA_W-1:0] ring_rdata;

  // Decode results
  logic                            decode_hit;
  logic                            decode_writable;
  logic     [                31:0] read_value;
  logic                            write_commit;
  logic                            read_commit;
  logic                            write_error;

  // Staged image
  csl_start_t                      stage_image;
  logic     [      CSL_FIELDS-1:0] stage_mask;
  csl_op_e                         cmd_op;
  logic     [   CSL_CHANNEL_W-1:0] cmd_channel;

  // Pending operations
  pending_e                        pending;
  logic     [                 1:0] status_wait;
  logic                            ctx_req;
  logic     [   CSL_CHANNEL_W-1:0] ctx_channel;
  logic                            code_req;
  logic                            code_write;
  logic     [ CSL_CODE_ADDR_W-1:0] code_addr;
  logic     [                31:0] code_wdata;
  logic                            done;
  logic                            error;
  logic     [                31:0] rdata;

  assign addr = slave_regs_addr_s1;
  assign wdata = slave_regs_wdata_s1;
  assign aligned = (addr[1:0] == 2'b00);
  assign code_hit = addr[15:14] == 2'b01;
  assign status_channel = addr[2+:CSL_CHANNEL_W];
  assign loop_hit = (addr[15:9] == AddrChLoop[15:9]) &&
      (status_channel < CSL_CHANNEL_W'(CSL_CHANNELS));

  // Register groups
  csl_host_global u_global (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_global_addr       (addr),
      .regs_global_wdata      (wdata),
      .regs_global_write      (write_commit && global_hit),
      .regs_global_read       (read_commit),
      .global_regs_hit        (global_hit),
      .global_regs_writable   (global_writable),
      .global_regs_rdata      (global_rdata),
      .host_front_input_enable(host_front_input_enable),
      .host_front_ic_cfg      (host_front_ic_cfg),
      .host_front_thresh_write(host_front_thresh_write),
      .host_front_thresh_value(host_front_thresh_value),
      .host_front_pps_cmp     (host_front_pps_cmp),
      .host_front_pps_width   (host_front_pps_width),
      .host_front_pps_arm     (host_front_pps_arm),
      .host_front_pps_disarm  (host_front_pps_disarm),
      .host_front_stb_cmp     (host_front_stb_cmp),
      .host_front_stb_arm     (host_front_stb_arm),
      .host_front_stb_disarm  (host_front_stb_disarm),
      .front_host_pps_armed   (front_host_pps_armed),
      .front_host_stb_armed   (front_host_stb_armed),
      .front_host_sample_count(front_host_sample_count),
      .front_host_strobe_count(front_host_strobe_count),
      .front_host_strobe_last (front_host_strobe_last),
      .front_host_ic_stat     (front_host_ic_stat),
      .regs_irq_status_clear  (regs_irq_status_clear),
      .regs_irq_enable_write  (regs_irq_enable_write),
      .regs_irq_enable_wdata  (regs_irq_enable_wdata),
      .regs_irq_error_clear   (regs_irq_error_clear),
      .irq_regs_status        (irq_regs_status),
      .irq_regs_enable        (irq_regs_enable),
      .irq_regs_error         (irq_regs_error),
      .irq_regs_refuse_count  (irq_regs_refuse_count),
      .irq_regs_queue_drop_count  (irq_regs_queue_drop_count),
      .irq_regs_queue_drop_channel(irq_regs_queue_drop_channel)
  );

  csl_host_stage u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_stage_write(write_commit),
      .regs_stage_addr (addr),
      .regs_stage_wdata(wdata),
      .stage_regs_hit  (stage_hit),
      .stage_regs_rdata(stage_rdata),
      .stage_image     (stage_image),
      .stage_mask      (stage_mask)
  );

  csl_host_chan #(
      .ADDR_CMD    (AddrCmd),
      .ADDR_CTX_SEL(AddrCtxSel)
  ) u_chan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_chan_addr        (addr),
      .regs_chan_wdata       (wdata),
      .regs_chan_write       (write_commit && chan_hit),
      .chan_regs_hit         (chan_hit),
      .chan_regs_writable    (chan_writable),
      .chan_regs_ctx_bad     (chan_ctx_bad),
      .chan_regs_status      (chan_status),
      .chan_regs_local_refuse(local_refuse),
      .chan_regs_rdata       (chan_rdata),
      .regs_chan_cmd_answer  (pending == PendingCmd && track_host_cmd_done),
      .chan_track_cmd_valid  (host_track_cmd_valid),
      .chan_track_cmd_op     (cmd_op),
      .chan_track_cmd_channel(cmd_channel),
      .track_host_cmd_result (track_host_cmd_result),
      .regs_irq_cmd_late     (regs_irq_cmd_late),
      .regs_irq_cmd_busy     (regs_irq_cmd_busy),
      .regs_irq_cmd_refused  (regs_irq_cmd_refused),
      .regs_chan_ctx_capture (pending == PendingCtx && track_host_ctx_done),
      .track_host_ctx        (track_host_ctx)
  );

  csl_host_ring_regs u_ring_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ring_addr           (addr),
      .regs_ring_wdata          (wdata),
      .regs_ring_write          (write_commit && ring_hit),
      .ring_regs_hit            (ring_hit),
      .ring_regs_writable       (ring_writable),
      .ring_regs_locked         (ring_locked),
      .ring_regs_rdata          (ring_rdata),
      .regs_ring_base           (regs_ring_base),
      .regs_ring_size_log2      (regs_ring_size_log2),
      .regs_ring_watermark      (regs_ring_watermark),
      .regs_ring_timeout        (regs_ring_timeout),
      .regs_ring_ctrl_write_s2  (regs_ring_ctrl_write_s2),
      .regs_ring_rd_ptr_write_s2(regs_ring_rd_ptr_write_s2),
      .regs_ring_wdata_s2       (regs_ring_wdata_s2),
      .ring_regs_enable         (ring_regs_enable),
      .ring_regs_busy           (ring_regs_busy),
      .ring_regs_error          (ring_regs_error),
      .ring_regs_rd_ptr         (ring_regs_rd_ptr),
      .ring_regs_wr_ptr         (ring_regs_wr_ptr),
      .ring_regs_drop_count     (ring_regs_drop_count),
      .ring_regs_err_addr       (ring_regs_err_addr),
      .ring_regs_seq            (ring_regs_seq)
  );

  csl_host_win u_win (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_win_addr       (addr),
      .regs_win_wdata      (wdata),
      .regs_win_write      (slave_regs_write_s1),
      .win_regs_hit        (win_hit),
      .regs_win_start      (win_start),
      .win_regs_done       (win_done),
      .win_regs_error      (win_error),
      .win_regs_rdata      (win_rdata),
      .host_front_win_valid(host_front_win_valid),
      .host_front_win_req  (host_front_win_req),
      .front_host_win_done (front_host_win_done),
      .front_host_win_rsp  (front_host_win_rsp),
      .host_sync_win_valid (host_sync_win_valid),
      .host_sync_win_req   (host_sync_win_req),
      .sync_host_win_done  (sync_host_win_done),
      .sync_host_win_rsp   (sync_host_win_rsp),
      .host_loop_win_valid (host_loop_win_valid),
      .host_loop_win_req   (host_loop_win_req),
      .loop_host_win_done  (loop_host_win_done),
      .loop_host_win_rsp   (loop_host_win_rsp),
      .host_acq_win_valid  (host_acq_win_valid),
      .host_acq_win_req    (host_acq_win_req),
      .acq_host_win_done   (acq_host_win_done),
      .acq_host_win_rsp    (acq_host_win_rsp)
  );

  assign win_start = pending == PendingNone && (write_commit || read_commit) && win_hit;

  // The groups decode disjoint ranges, so their answers are ORed
  always_comb begin
    decode_hit = 1'b0;
    decode_writable = 1'b0;
    read_value = '0;
    if (code_hit) begin
      decode_hit = 1'b1;
      decode_writable = 1'b1;
    end else if (addr[15:14] == 2'b00) begin
      decode_hit = global_hit || stage_hit || chan_hit || ring_hit || loop_hit || win_hit;
      decode_writable = (global_hit && global_writable) || stage_hit ||
          (chan_hit && chan_writable) || (ring_hit && ring_writable) || win_hit;
      read_value = (global_hit ? global_rdata : '0) | (stage_hit ? stage_rdata : '0) |
          (chan_hit ? chan_rdata : '0) | (ring_hit ? ring_rdata : '0);
    end
    if (!aligned) begin
      decode_hit = 1'b0;
    end
  end

  assign write_error = !decode_hit || !decode_writable || !slave_regs_strb_full_s1 ||
      (ring_hit && ring_locked) || (chan_hit && chan_ctx_bad);
  assign write_commit = slave_regs_req_s1 && slave_regs_write_s1 && !write_error;
  assign read_commit = slave_regs_req_s1 && !slave_regs_write_s1 && decode_hit;

  // Long operations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= PendingNone;
      status_wait <= '0;
      host_track_status_channel <= '0;
      host_track_loop_channel <= '0;
      ctx_req <= 1'b0;
      ctx_channel <= '0;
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
          end else if ((write_commit || read_commit) && code_hit) begin
            pending <= PendingCode;
            code_req <= 1'b1;
            code_write <= slave_regs_write_s1;
            code_addr <= addr[2+:CSL_CODE_ADDR_W];
            code_wdata <= wdata;
          end else if (read_commit && chan_status) begin
            pending <= PendingStatus;
            status_wait <= 2'(StatusWait);
            host_track_status_channel <= status_channel;
          end else if (read_commit && loop_hit) begin
            pending <= PendingLoop;
            status_wait <= 2'(LoopWait);
            host_track_loop_channel <= status_channel;
          end else if (win_start) begin
            pending <= PendingWindow;
          end
        end
        PendingCmd: begin
          if (track_host_cmd_done) begin
            pending <= PendingNone;
          end
        end
        PendingCtx: begin
          if (track_host_ctx_done) begin
            pending <= PendingNone;
            ctx_req <= 1'b0;
          end
        end
        PendingCode: begin
          if (track_host_code_done) begin
            pending  <= PendingNone;
            code_req <= 1'b0;
          end
        end
        PendingStatus, PendingLoop: begin
          if (status_wait == 2'd1) begin
            pending <= PendingNone;
          end
          status_wait <= status_wait - 2'd1;
        end
        PendingWindow: begin
          if (win_done) begin
            pending <= PendingNone;
          end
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
                  (addr != AddrCtxSel) && !code_hit && !win_hit;
              error <= write_error;
              rdata <= '0;
            end else begin
              done  <= !read_commit || (!code_hit && !chan_status && !loop_hit && !win_hit);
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
        PendingLoop: begin
          if (status_wait == 2'd1) begin
            done  <= 1'b1;
            rdata <= track_host_loop_status;
          end
        end
        PendingWindow: begin
          done  <= win_done;
          error <= win_error;
          rdata <= win_rdata;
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

endmodule
