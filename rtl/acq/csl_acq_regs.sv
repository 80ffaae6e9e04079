// Register window of the acquisition unit: job staging, the handover
// template, commands, status and the result queue. Posted results wait in
// a queue of four, the window shows the oldest, and a pop command removes
// it. Every request is answered one cycle after it is taken.
module csl_acq_regs
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host window
    input  logic         host_acq_win_valid,
    input  csl_win_req_t host_acq_win_req,
    output logic         acq_host_win_done,
    output csl_win_rsp_t acq_host_win_rsp,

    // Job push and abort
    output logic              regs_queue_push,
    output csl_acq_job_t      regs_queue_job,
    output logic              regs_ctrl_abort,
    output csl_acq_template_t regs_post_template,

    // Status
    input logic [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_regs_count,
    input logic                             ctrl_regs_busy,
    input logic                             ctrl_regs_capture,
    input logic                             ctrl_regs_aborting,
    input logic [   CSL_ACQ_SNAP_LEN_W-1:0] ctrl_regs_snap_len,

    // Result queue
    input  logic            ctrl_regs_post,
    input  csl_acq_result_t ctrl_regs_result,
    output logic            regs_ctrl_result_room
);

  // Word offsets in the window
  localparam logic [5:0] ADDR_CMD = 6'h00;
  localparam logic [5:0] ADDR_STATUS = 6'h01;
  localparam logic [5:0] ADDR_GEN_CTRL = 6'h02;
  localparam logic [5:0] ADDR_MEM_BASE = 6'h03;
  localparam logic [5:0] ADDR_LFSR_FIRST = 6'h04;
  localparam logic [5:0] ADDR_LFSR_LAST = 6'h0D;
  localparam logic [5:0] ADDR_CODE_LEN = 6'h0E;
  localparam logic [5:0] ADDR_RATE = 6'h0F;
  localparam logic [5:0] ADDR_FREQ = 6'h10;
  localparam logic [5:0] ADDR_FREQ_STEP = 6'h11;
  localparam logic [5:0] ADDR_SEARCH = 6'h12;
  localparam logic [5:0] ADDR_SNAP = 6'h13;
  localparam logic [5:0] ADDR_DETECT = 6'h14;
  localparam logic [5:0] ADDR_HANDOVER = 6'h15;
  localparam logic [5:0] ADDR_HO_FREQ = 6'h16;
  localparam logic [5:0] ADDR_HO_FREQ_STEP = 6'h17;
  localparam logic [5:0] ADDR_SEC_CTRL = 6'h18;
  localparam logic [5:0] ADDR_CORR = 6'h19;
  localparam logic [5:0] ADDR_INTERVAL = 6'h1A;
  localparam logic [5:0] ADDR_SYNC = 6'h1B;
  localparam logic [5:0] ADDR_SEC_PILOT = 6'h1C;
  localparam logic [5:0] ADDR_SEC_DATA = 6'h20;
  localparam logic [5:0] ADDR_LOOP = 6'h24;
  localparam logic [5:0] ADDR_RES_STATUS = 6'h2C;
  localparam logic [5:0] ADDR_RES_SNAP_LO = 6'h2D;
  localparam logic [5:0] ADDR_RES_SNAP_HI = 6'h2E;
  localparam logic [5:0] ADDR_RES_FLOOR_LO = 6'h2F;
  localparam logic [5:0] ADDR_RES_FLOOR_HI = 6'h30;
  localparam logic [5:0] ADDR_RES_CAPTURE = 6'h31;
  localparam logic [5:0] ADDR_RES_SEARCH = 6'h32;
  localparam logic [5:0] ADDR_HO_SHAPE = 6'h33;
  localparam logic [5:0] ADDR_RES_PEAK = 6'h34;
  localparam logic [5:0] ADDR_RES_HO_BLOCK_LO = 6'h3C;
  localparam logic [5:0] ADDR_RES_HO_BLOCK_HI = 6'h3D;
  localparam logic [5:0] ADDR_RES_HO_CHIP = 6'h3E;
  localparam logic [5:0] ADDR_RES_HO_FRAC = 6'h3F;

  localparam int unsigned LFSR_REGS = 5;

  // Reset values of the search and template registers
  localparam logic [CSL_ACQ_BINS_W-1:0] SEARCH_BINS_RESET = 7'd21;
  localparam logic [CSL_ACQ_COH_W-1:0] SEARCH_COHERENT_RESET = 5'd1;
  localparam logic [CSL_ACQ_NONCOH_W-1:0] SEARCH_NONCOHERENT_RESET = 7'd10;
  localparam logic [CSL_ACQ_SHIFT_W-1:0] SEARCH_SHIFT_RESET = 3'd1;
  localparam logic [CSL_OFFSET_W-1:0] OFFSET_RESET = 5'd8;
  localparam logic [CSL_ACQ_SEP_HYPS_W-1:0] SEP_HYPS_RESET = 4'd4;
  localparam logic [CSL_ACQ_SEP_BINS_W-1:0] SEP_BINS_RESET = 2'd1;

  logic                                  request;
  logic                                  write;
  logic              [              5:0] word;
  logic                                  in_window;
  logic              [             31:0] wdata;
  logic              [             31:0] rdata;
  logic                                  known;
  logic                                  read_only;
  logic                                  error;

  csl_acq_job_t                          job;
  logic                                  job_mux;
  csl_acq_template_t                     template;
  csl_acq_push_e                         push_result;

  // Result queue
  csl_acq_result_t                       results      [CSL_ACQ_RESULT_DEPTH];
  logic              [CSL_ACQ_SEQ_W-1:0] results_seq  [CSL_ACQ_RESULT_DEPTH];
  logic [CSL_ACQ_RESULT_ADDR_W-1:0] result_head;
  logic [CSL_ACQ_RESULT_ADDR_W-1:0] result_tail;
  logic [CSL_ACQ_RESULT_COUNT_W-1:0] result_count;
  logic              [CSL_ACQ_SEQ_W-1:0] result_seq;
  logic                                  result_pop;
  csl_acq_result_t                       result;
  logic              [CSL_ACQ_SEQ_W-1:0] result_shown_seq;

  logic                                  push_request;
  logic [CSL_ACQ_QUEUE_COUNT_W-1:0] queued;
  logic                                  abort_request;
  logic                                  job_legal;
  logic              [   CSL_CHIP_W+1:0] entries;
  logic              [   CSL_RATE_W-1:0] rate_min;
  logic              [   CSL_RATE_W-1:0] rate_limit;

  logic              [              3:0] lfsr_reg;
  logic                                  lfsr_index;
  logic              [              5:0] lfsr_offset;
  logic              [              1:0] peak_index;

  // Request capture
  assign request = host_acq_win_valid;
  assign write = host_acq_win_req.write;
  assign in_window = host_acq_win_req.addr < 10'(CSL_ACQ_WINDOW_BYTES);
  assign word = host_acq_win_req.addr[7:2];
  assign wdata = host_acq_win_req.wdata;

  // LFSR register index
  assign lfsr_offset = word - ADDR_LFSR_FIRST;
  always_comb begin
    lfsr_index = lfsr_offset >= 6'(LFSR_REGS);
    lfsr_reg   = lfsr_index ? 4'(lfsr_offset - 6'(LFSR_REGS)) : lfsr_offset[3:0];
  end

  assign peak_index = 2'(word - ADDR_RES_PEAK >> 1);

  // Push checks
  assign entries = job.boc ? {1'b0, job.code_len, 1'b0} : {2'b00, job.code_len};
  assign rate_min = job.boc ? 32'h0080_0000 : 32'h0100_0000;
  assign rate_limit = job.boc ? 32'h4000_0000 : 32'h6000_0001;

  always_comb begin
    job_legal = 1'b1;
    if (entries < (CSL_CHIP_W + 2)'(CSL_ACQ_ENTRIES_MIN)) job_legal = 1'b0;
    if (entries > (CSL_CHIP_W + 2)'(CSL_ACQ_ENTRIES_MAX)) job_legal = 1'b0;
    if (job.rate < rate_min || job.rate >= rate_limit) job_legal = 1'b0;
    if (job_mux) job_legal = 1'b0;
    if (job.bin_count == '0 || job.bin_count > 7'd64) job_legal = 1'b0;
    if (job.coherent == '0) job_legal = 1'b0;
    if (job.noncoherent == '0 || job.noncoherent > 7'd64) job_legal = 1'b0;
    if (job.handover && job.channel >= CSL_CHANNEL_W'(CSL_CHANNELS)) job_legal = 1'b0;
    if (job.handover && job.period == '0) job_legal = 1'b0;
  end

  assign push_request  = request && in_window && write && word == ADDR_CMD && wdata[0] && !wdata[1];
  assign abort_request = request && in_window && write && word == ADDR_CMD && wdata[1];
  assign result_pop = request && in_window && write && word == ADDR_CMD && wdata[2] &&
      result_count != '0;

  // Count the push accepted in the cycle before, which the queue has not
  // counted yet. Otherwise two push requests in consecutive cycles at 15
  // jobs would both be taken and overflow the queue.
  assign queued = queue_regs_count + CSL_ACQ_QUEUE_COUNT_W'(regs_queue_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_queue_push <= 1'b0;
      regs_ctrl_abort <= 1'b0;
      push_result     <= CSL_ACQ_PUSH_ACCEPTED;
    end else begin
      regs_queue_push <= 1'b0;
      regs_ctrl_abort <= abort_request;
      if (push_request) begin
        if (ctrl_regs_aborting) begin
          push_result <= CSL_ACQ_PUSH_ABORTING;
        end else if (!job_legal) begin
          push_result <= CSL_ACQ_PUSH_BAD_FIELD;
        end else if (queued == CSL_ACQ_QUEUE_COUNT_W'(CSL_ACQ_QUEUE_DEPTH)) begin
          push_result <= CSL_ACQ_PUSH_FULL;
        end else begin
          push_result     <= CSL_ACQ_PUSH_ACCEPTED;
          regs_queue_push <= 1'b1;
        end
      end
    end
  end

  // The queue copies the staged job in the cycle after the push, before any
  // later write can reach the staging registers.
  assign regs_queue_job = job;
  assign regs_post_template = template;

  // Decode
  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    if (!in_window) begin
      known = 1'b0;
    end else begin
      case (word)
        ADDR_STATUS, ADDR_RES_STATUS, ADDR_RES_SNAP_LO, ADDR_RES_SNAP_HI, ADDR_RES_FLOOR_LO,
            ADDR_RES_FLOOR_HI, ADDR_RES_CAPTURE, ADDR_RES_SEARCH, ADDR_RES_HO_BLOCK_LO,
            ADDR_RES_HO_BLOCK_HI, ADDR_RES_HO_CHIP, ADDR_RES_HO_FRAC:
        read_only = 1'b1;
        default: begin
          if (word >= ADDR_RES_PEAK && word < ADDR_RES_HO_BLOCK_LO) read_only = 1'b1;
        end
      endcase
    end
  end

  assign error = !known || (write && read_only);

  // Staging writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job                        <= '0;
      job.bin_count              <= SEARCH_BINS_RESET;
      job.coherent               <= SEARCH_COHERENT_RESET;
      job.noncoherent            <= SEARCH_NONCOHERENT_RESET;
      job.shift                  <= SEARCH_SHIFT_RESET;
      job.sep_hyps               <= SEP_HYPS_RESET;
      job.sep_bins               <= SEP_BINS_RESET;
      job_mux                    <= 1'b0;
      template                   <= '0;
      template.offset_early      <= OFFSET_RESET;
      template.offset_very_early <= OFFSET_RESET;
      template.interval_epochs   <= CSL_INTERVAL_W'(1);
    end else if (request && write && !error) begin
      if (word >= ADDR_LFSR_FIRST && word <= ADDR_LFSR_LAST) begin
        case (lfsr_reg)
          4'd0: job.lfsr[lfsr_index].taps <= wdata[CSL_LFSR_W-1:0];
          4'd1: job.lfsr[lfsr_index].init <= wdata[CSL_LFSR_W-1:0];
          4'd2: job.lfsr[lfsr_index].mask_pilot <= wdata[CSL_LFSR_W-1:0];
          4'd3: job.lfsr[lfsr_index].mask_data <= wdata[CSL_LFSR_W-1:0];
          default: begin
            job.lfsr[lfsr_index].stages      <= wdata[CSL_LFSR_STAGES_W-1:0];
            job.lfsr[lfsr_index].galois      <= wdata[8];
            job.lfsr[lfsr_index].epoch_reset <= wdata[9];
            job.lfsr[lfsr_index].short_len   <= wdata[31:12];
          end
        endcase
      end else if (word >= ADDR_SEC_PILOT && word < ADDR_SEC_DATA) begin
        template.sec_pilot[32*word[1:0]+:32] <= wdata;
      end else if (word >= ADDR_SEC_DATA && word < ADDR_LOOP) begin
        template.sec_data[32*word[1:0]+:32] <= wdata;
      end else if (word >= ADDR_LOOP && word < ADDR_RES_STATUS) begin
        template.loop_cfg[3'(word-ADDR_LOOP)] <= wdata;
      end else begin
        case (word)
          ADDR_GEN_CTRL: begin
            job.pilot_mem <= wdata[0];
            job.data_mem  <= wdata[1];
            job_mux       <= wdata[2];
            job.boc       <= wdata[4];
          end
          ADDR_MEM_BASE: begin
            job.mem_base_pilot <= wdata[CSL_CODE_ADDR_W-1:0];
            job.mem_base_data  <= wdata[16+:CSL_CODE_ADDR_W];
          end
          ADDR_CODE_LEN:     job.code_len <= wdata[CSL_CHIP_W-1:0];
          ADDR_RATE:         job.rate <= wdata;
          ADDR_FREQ:         job.freq <= wdata;
          ADDR_FREQ_STEP:    job.freq_step <= wdata;
          ADDR_SEARCH: begin
            job.bin_count   <= wdata[CSL_ACQ_BINS_W-1:0];
            job.coherent    <= wdata[8+:CSL_ACQ_COH_W];
            job.noncoherent <= wdata[16+:CSL_ACQ_NONCOH_W];
            job.shift       <= wdata[24+:CSL_ACQ_SHIFT_W];
          end
          ADDR_SNAP: begin
            job.thresh       <= wdata[CSL_ACQ_THRESH_W-1:0];
            job.new_snapshot <= wdata[16];
          end
          ADDR_DETECT: begin
            job.thr      <= wdata[CSL_ACQ_THR_W-1:0];
            job.sep_hyps <= wdata[16+:CSL_ACQ_SEP_HYPS_W];
            job.sep_bins <= wdata[20+:CSL_ACQ_SEP_BINS_W];
          end
          ADDR_HANDOVER: begin
            job.channel  <= wdata[CSL_CHANNEL_W-1:0];
            job.handover <= wdata[8];
            job.period   <= wdata[16+:CSL_ACQ_PERIOD_W];
          end
          ADDR_HO_FREQ:      job.ho_freq <= wdata;
          ADDR_HO_FREQ_STEP: job.ho_freq_step <= wdata;
          ADDR_SEC_CTRL: begin
            template.sec_pilot_len  <= wdata[7:0];
            template.sec_pilot_init <= wdata[14:8];
            template.sec_data_len   <= wdata[23:16];
            template.sec_data_init  <= wdata[30:24];
          end
          ADDR_CORR: begin
            template.offset_early      <= wdata[4:0];
            template.offset_very_early <= wdata[12:8];
          end
          ADDR_INTERVAL: begin
            template.interval_epochs <= wdata[4:0];
            template.align           <= wdata[9:8];
            template.sum_shift       <= wdata[13:12];
            template.one_bit         <= wdata[16];
          end
          ADDR_SYNC:         template.sync_cfg <= wdata[CSL_SYNC_CFG_W-1:0];
          ADDR_HO_SHAPE: begin
            template.shape.enable <= wdata[0];
            template.shape.first  <= wdata[8+:CSL_SHAPE_OFFSET_W];
            template.shape.step   <= wdata[16+:CSL_SHAPE_STEP_W];
          end
          default:           ;
        endcase
      end
    end
  end

  // Result queue. The engine posts only with room, and a pop in the cycle
  // of a post leaves the count as it was.
  assign regs_ctrl_result_room = result_count != CSL_ACQ_RESULT_COUNT_W'(CSL_ACQ_RESULT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_head  <= '0;
      result_tail  <= '0;
      result_count <= '0;
      result_seq   <= '0;
    end else begin
      if (ctrl_regs_post) begin
        result_tail <= result_tail + CSL_ACQ_RESULT_ADDR_W'(1);
        result_seq  <= result_seq + CSL_ACQ_SEQ_W'(1);
      end
      if (result_pop) result_head <= result_head + CSL_ACQ_RESULT_ADDR_W'(1);
      result_count <= result_count + CSL_ACQ_RESULT_COUNT_W'(ctrl_regs_post) -
          CSL_ACQ_RESULT_COUNT_W'(result_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_regs_post) begin
      results[result_tail]     <= ctrl_regs_result;
      results_seq[result_tail] <= result_seq + CSL_ACQ_SEQ_W'(1);
    end
  end

  // Oldest result, or 0 with the queue empty
  assign result = result_count != '0 ? results[result_head] : '0;
  assign result_shown_seq = result_count != '0 ? results_seq[result_head] : '0;

  // Read data
  always_comb begin
    rdata = '0;
    if (word >= ADDR_LFSR_FIRST && word <= ADDR_LFSR_LAST) begin
      case (lfsr_reg)
        4'd0: rdata = 32'(job.lfsr[lfsr_index].taps);
        4'd1: rdata = 32'(job.lfsr[lfsr_index].init);
        4'd2: rdata = 32'(job.lfsr[lfsr_index].mask_pilot);
        4'd3: rdata = 32'(job.lfsr[lfsr_index].mask_data);
        default: begin
          rdata[CSL_LFSR_STAGES_W-1:0] = job.lfsr[lfsr_index].stages;
          rdata[8]                     = job.lfsr[lfsr_index].galois;
          rdata[9]                     = job.lfsr[lfsr_index].epoch_reset;
          rdata[31:12]                 = job.lfsr[lfsr_index].short_len;
        end
      endcase
    end else if (word >= ADDR_SEC_PILOT && word < ADDR_SEC_DATA) begin
      rdata = template.sec_pilot[32*word[1:0]+:32];
    end else if (word >= ADDR_SEC_DATA && word < ADDR_LOOP) begin
      rdata = template.sec_data[32*word[1:0]+:32];
    end else if (word >= ADDR_LOOP && word < ADDR_RES_STATUS) begin
      rdata = template.loop_cfg[3'(word-ADDR_LOOP)];
    end else if (word >= ADDR_RES_PEAK && word < ADDR_RES_HO_BLOCK_LO) begin
      if (word[0]) begin
        rdata = result.peaks[peak_index].power;
      end else begin
        rdata[CSL_ACQ_HYP_W-1:0] = result.peaks[peak_index].hyp;
        rdata[16+:CSL_ACQ_BIN_W] = result.peaks[peak_index].bin;
      end
    end else begin
      case (word)
        ADDR_CMD:             rdata = 32'(push_result);
        ADDR_STATUS: begin
          rdata[CSL_ACQ_QUEUE_COUNT_W-1:0] = queued;
          rdata[8]                         = ctrl_regs_busy;
          rdata[9]                         = ctrl_regs_capture;
          rdata[10]                        = ctrl_regs_aborting;
          rdata[12+:CSL_ACQ_RESULT_COUNT_W] = result_count;
          rdata[31:16]                     = ctrl_regs_snap_len;
        end
        ADDR_GEN_CTRL:        rdata = {27'd0, job.boc, 1'b0, job_mux, job.data_mem, job.pilot_mem};
        ADDR_MEM_BASE: begin
          rdata[CSL_CODE_ADDR_W-1:0] = job.mem_base_pilot;
          rdata[16+:CSL_CODE_ADDR_W] = job.mem_base_data;
        end
        ADDR_CODE_LEN:        rdata = 32'(job.code_len);
        ADDR_RATE:            rdata = job.rate;
        ADDR_FREQ:            rdata = job.freq;
        ADDR_FREQ_STEP:       rdata = job.freq_step;
        ADDR_SEARCH: begin
          rdata[CSL_ACQ_BINS_W-1:0]   = job.bin_count;
          rdata[8+:CSL_ACQ_COH_W]     = job.coherent;
          rdata[16+:CSL_ACQ_NONCOH_W] = job.noncoherent;
          rdata[24+:CSL_ACQ_SHIFT_W]  = job.shift;
        end
        ADDR_SNAP: begin
          rdata[CSL_ACQ_THRESH_W-1:0] = job.thresh;
          rdata[16]                   = job.new_snapshot;
        end
        ADDR_DETECT: begin
          rdata[CSL_ACQ_THR_W-1:0]      = job.thr;
          rdata[16+:CSL_ACQ_SEP_HYPS_W] = job.sep_hyps;
          rdata[20+:CSL_ACQ_SEP_BINS_W] = job.sep_bins;
        end
        ADDR_HANDOVER: begin
          rdata[CSL_CHANNEL_W-1:0]    = job.channel;
          rdata[8]                    = job.handover;
          rdata[16+:CSL_ACQ_PERIOD_W] = job.period;
        end
        ADDR_HO_FREQ:         rdata = job.ho_freq;
        ADDR_HO_FREQ_STEP:    rdata = job.ho_freq_step;
        ADDR_SEC_CTRL: begin
          rdata[7:0]   = template.sec_pilot_len;
          rdata[14:8]  = template.sec_pilot_init;
          rdata[23:16] = template.sec_data_len;
          rdata[30:24] = template.sec_data_init;
        end
        ADDR_CORR: begin
          rdata[4:0]  = template.offset_early;
          rdata[12:8] = template.offset_very_early;
        end
        ADDR_INTERVAL: begin
          rdata[4:0]   = template.interval_epochs;
          rdata[9:8]   = template.align;
          rdata[13:12] = template.sum_shift;
          rdata[16]    = template.one_bit;
        end
        ADDR_SYNC:            rdata = 32'(template.sync_cfg);
        ADDR_HO_SHAPE: begin
          rdata[0]                      = template.shape.enable;
          rdata[8+:CSL_SHAPE_OFFSET_W]  = template.shape.first;
          rdata[16+:CSL_SHAPE_STEP_W]   = template.shape.step;
        end
        ADDR_RES_STATUS: begin
          rdata[0]     = result.detected;
          rdata[1]     = result.saturated;
          rdata[2]     = result.short_snap;
          rdata[6:4]   = result.handover;
          rdata[9:8]   = result.job_status;
          rdata[31:16] = result_shown_seq;
        end
        ADDR_RES_SNAP_LO:     rdata = result.snap_start[31:0];
        ADDR_RES_SNAP_HI:     rdata = result.snap_start[63:32];
        ADDR_RES_FLOOR_LO:    rdata = result.floor_sum[31:0];
        ADDR_RES_FLOOR_HI:    rdata = 32'(result.floor_sum[CSL_ACQ_FLOOR_W-1:32]);
        ADDR_RES_CAPTURE:     rdata = result.capture_cycles;
        ADDR_RES_SEARCH:      rdata = result.search_cycles;
        ADDR_RES_HO_BLOCK_LO: rdata = result.ho_block[31:0];
        ADDR_RES_HO_BLOCK_HI: rdata = 32'(result.ho_block[CSL_BLOCK_INDEX_W-1:32]);
        ADDR_RES_HO_CHIP:     rdata = 32'(result.ho_chip);
        ADDR_RES_HO_FRAC:     rdata = result.ho_frac;
        default:              ;
      endcase
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_host_win_done <= 1'b0;
      acq_host_win_rsp  <= '0;
    end else begin
      acq_host_win_done <= request;
      if (request) begin
        acq_host_win_rsp.error <= error;
        acq_host_win_rsp.rdata <= (write || error) ? '0 : rdata;
      end
    end
  end

endmodule
