// Command register, channel status window and context read-back registers
module csl_host_chan
  import csl_pkg::*;
#(
    // Offsets that the register block decodes as well
    parameter logic [15:0] ADDR_CMD,
    parameter logic [15:0] ADDR_CTX_SEL
) (
    input logic clk,
    input logic rst_n,

    // Decoded request
    input  logic [CSL_AXIL_ADDR_W-1:0] regs_chan_addr,
    input  logic [CSL_AXIL_DATA_W-1:0] regs_chan_wdata,
    input  logic                       regs_chan_write,
    output logic                       chan_regs_hit,
    output logic                       chan_regs_writable,
    output logic                       chan_regs_ctx_bad,
    output logic                       chan_regs_status,
    output logic                       chan_regs_local_refuse,
    output logic [CSL_AXIL_DATA_W-1:0] chan_regs_rdata,

    // Command to the tracking path and its answer
    input  logic                           regs_chan_cmd_answer,
    output logic                           chan_track_cmd_valid,
    output csl_op_e                        chan_track_cmd_op,
    output logic       [CSL_CHANNEL_W-1:0] chan_track_cmd_channel,
    input  csl_result_e                    track_host_cmd_result,
    output logic                           regs_irq_cmd_late,
    output logic                           regs_irq_cmd_busy,
    output logic                           regs_irq_cmd_refused,

    // Snapshot taken by the register block
    input logic          regs_chan_ctx_capture,
    input csl_ctx_view_t track_host_ctx
);

  // Register offsets
  localparam logic [15:0] AddrChStatus = 16'h0400;
  localparam logic [15:0] AddrCtxCarrPhase = 16'h0604;
  localparam logic [15:0] AddrCtxCarrFreq = 16'h0608;
  localparam logic [15:0] AddrCtxCyclesLo = 16'h060C;
  localparam logic [15:0] AddrCtxCyclesHi = 16'h0610;
  localparam logic [15:0] AddrCtxCodeFrac = 16'h0614;
  localparam logic [15:0] AddrCtxCodeChip = 16'h0618;
  localparam logic [15:0] AddrCtxCodeRate = 16'h061C;
  localparam logic [15:0] AddrCtxEpoch = 16'h0620;

  logic          [             15:0] addr;
  // A command write reads only its channel and operation bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [             31:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              write_commit;
  csl_op_e                           cmd_op;
  logic          [CSL_CHANNEL_W-1:0] cmd_channel;
  csl_result_e                       cmd_result;
  logic          [CSL_CHANNEL_W-1:0] cmd_result_channel;
  logic                              cmd_valid_s2;
  csl_result_e                       local_result;
  csl_ctx_view_t                     ctx_view;

  assign addr = regs_chan_addr;
  assign wdata = regs_chan_wdata;
  assign write_commit = regs_chan_write;

  // Decode and read mux
  always_comb begin
    chan_regs_hit = 1'b1;
    chan_regs_writable = 1'b1;
    chan_regs_ctx_bad = 1'b0;
    chan_regs_status = 1'b0;
    chan_regs_rdata = '0;
    if (addr[15:9] == AddrChStatus[15:9] && addr[8:2] < CSL_CHANNEL_W'(CSL_CHANNELS)) begin
      chan_regs_writable = 1'b0;
      chan_regs_status = 1'b1;
    end else begin
      unique case (addr)
        ADDR_CMD: begin
          chan_regs_rdata = {17'd0, cmd_result_channel, 5'd0, cmd_result};
        end
        ADDR_CTX_SEL: begin
          chan_regs_ctx_bad = (wdata[CSL_CHANNEL_W-1:0] >= CSL_CHANNEL_W'(CSL_CHANNELS));
        end
        AddrCtxCarrPhase: begin
          chan_regs_rdata = ctx_view.carr_phase;
          chan_regs_writable = 1'b0;
        end
        AddrCtxCarrFreq: begin
          chan_regs_rdata = ctx_view.carr_freq;
          chan_regs_writable = 1'b0;
        end
        AddrCtxCyclesLo: begin
          chan_regs_rdata = ctx_view.carr_cycles[31:0];
          chan_regs_writable = 1'b0;
        end
        AddrCtxCyclesHi: begin
          chan_regs_rdata = 32'(ctx_view.carr_cycles[CSL_CYCLES_W-1:32]);
          chan_regs_writable = 1'b0;
        end
        AddrCtxCodeFrac: begin
          chan_regs_rdata = ctx_view.code_frac;
          chan_regs_writable = 1'b0;
        end
        AddrCtxCodeChip: begin
          chan_regs_rdata = 32'(ctx_view.code_chip);
          chan_regs_writable = 1'b0;
        end
        AddrCtxCodeRate: begin
          chan_regs_rdata = ctx_view.code_rate;
          chan_regs_writable = 1'b0;
        end
        AddrCtxEpoch: begin
          chan_regs_rdata = ctx_view.epoch_count;
          chan_regs_writable = 1'b0;
        end
        default: begin
          chan_regs_hit = 1'b0;
          chan_regs_writable = 1'b0;
        end
      endcase
    end
  end

  // Channel numbers and operations the tracking path never sees
  always_comb begin
    chan_regs_local_refuse = 1'b0;
    local_result = CSL_RESULT_ACCEPTED;
    if (wdata[CSL_CHANNEL_W-1:0] >= CSL_CHANNEL_W'(CSL_CHANNELS)) begin
      chan_regs_local_refuse = 1'b1;
      local_result = CSL_RESULT_BAD_CHANNEL;
    end else if (wdata[10:8] > 3'(CSL_OP_ABORT)) begin
      chan_regs_local_refuse = 1'b1;
      local_result = CSL_RESULT_BAD_FIELD;
    end
  end

  // Command pulse in the second cycle after the handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_s2 <= 1'b0;
    end else begin
      cmd_valid_s2 <= write_commit && (addr == ADDR_CMD) && !chan_regs_local_refuse;
    end
  end

  // Command fields and results. The result channel is taken with the write,
  // which keeps the answer off its enables. The register block takes no
  // other request before the answer, so no read sees it early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op <= CSL_OP_COMMIT;
      cmd_channel <= '0;
      cmd_result <= CSL_RESULT_ACCEPTED;
      cmd_result_channel <= '0;
    end else begin
      if (write_commit && addr == ADDR_CMD) begin
        cmd_op <= csl_op_e'(wdata[10:8]);
        cmd_channel <= wdata[CSL_CHANNEL_W-1:0];
        cmd_result_channel <= wdata[CSL_CHANNEL_W-1:0];
        if (chan_regs_local_refuse) begin
          cmd_result <= local_result;
        end
      end
      if (regs_chan_cmd_answer) begin
        cmd_result <= track_host_cmd_result;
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
      if (write_commit && addr == ADDR_CMD && chan_regs_local_refuse) begin
        regs_irq_cmd_refused <= 1'b1;
      end
      if (regs_chan_cmd_answer) begin
        regs_irq_cmd_late <= (track_host_cmd_result == CSL_RESULT_LATE);
        regs_irq_cmd_busy <= (track_host_cmd_result == CSL_RESULT_BUSY);
        regs_irq_cmd_refused <= (track_host_cmd_result != CSL_RESULT_ACCEPTED) &&
            (track_host_cmd_result != CSL_RESULT_LATE) && (track_host_cmd_result != CSL_RESULT_BUSY);
      end
    end
  end

  // Snapshot view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_view <= '0;
    end else if (regs_chan_ctx_capture) begin
      ctx_view <= track_host_ctx;
    end
  end

  assign chan_track_cmd_valid = cmd_valid_s2;
  assign chan_track_cmd_op = cmd_op;
  assign chan_track_cmd_channel = cmd_channel;

endmodule
