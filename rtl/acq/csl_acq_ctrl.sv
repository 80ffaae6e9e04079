// Job sequencer of the acquisition unit. It takes one job from the queue,
// refuses a reuse of a snapshot of another rate, runs the fill, the capture
// and the search pass by pass, waits for the last cells to be ranked, and
// posts the result of detection and handover once the result queue has
// room. An abort stops all but a held result and empties the queue.
module csl_acq_ctrl
  import csl_pkg::*;
  import csl_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue and window
    input  logic            [CSL_ACQ_QUEUE_COUNT_W-1:0] queue_count,
    output logic                                        ctrl_queue_pop,
    output logic                                        ctrl_queue_flush,
    input  csl_acq_job_t                                queue_ctrl_job,
    input  logic                                        regs_ctrl_abort,
    output logic                                        ctrl_regs_busy,
    output logic                                        ctrl_regs_capture,
    output logic                                        ctrl_regs_aborting,
    output logic            [   CSL_ACQ_SNAP_LEN_W-1:0] ctrl_regs_snap_len,
    output logic                                        ctrl_regs_post,
    output csl_acq_result_t                             ctrl_regs_result,
    input  logic                                        regs_ctrl_result_room,

    // Current job
    output csl_acq_job_t ctrl_job,

    // Code fill
    output logic ctrl_fill_start,
    input  logic fill_ctrl_done,
    input  logic fill_code_pending,

    // Capture
    output logic                          ctrl_capture_start,
    output logic [        CSL_RATE_W-1:0] ctrl_capture_step,
    input  logic                          capture_ctrl_done,
    input  logic [CSL_SAMPLE_COUNT_W-1:0] capture_ctrl_start_count,
    input  logic [CSL_ACQ_SNAP_LEN_W-1:0] capture_ctrl_length,

    // Search
    output logic                       ctrl_read_start,
    output logic [CSL_ACQ_ENTRY_W-1:0] ctrl_read_entry,
    output logic [  CSL_ACQ_LEN_W-1:0] ctrl_entries,
    output logic [    CSL_ACQ_LEN_W:0] ctrl_period,
    input  logic                       read_ready,
    output logic                       ctrl_corr_prefill,
    input  logic                       corr_ctrl_prefilled,
    input  logic                       corr_ctrl_pass_end,
    output logic                       ctrl_feed_start,
    output logic [     CSL_FREQ_W-1:0] ctrl_feed_freq,
    output logic [  CSL_ACQ_HYP_W-1:0] ctrl_feed_base,
    output logic [  CSL_ACQ_BIN_W-1:0] ctrl_feed_bin,
    output logic                       ctrl_feed_next_from_first,
    output logic                       ctrl_feed_job_last,
    input  logic                       feed_ctrl_issued,
    input  logic                       feed_ctrl_zero,
    output logic                       ctrl_stop,
    output logic                       ctrl_clear,
    input  logic                       power_ctrl_saturated,

    // Detection and handover
    input  logic                                   detect_ctrl_done,
    input  csl_acq_peak_t [     CSL_ACQ_PEAKS-1:0] detect_ctrl_peaks,
    input  logic          [   CSL_ACQ_FLOOR_W-1:0] detect_ctrl_floor,
    output logic                                   ctrl_post_start,
    output logic          [CSL_SAMPLE_COUNT_W-1:0] ctrl_post_snap_start,
    input  logic                                   post_ctrl_done,
    input  logic                                   post_ctrl_detected,
    input  csl_acq_ho_e                            post_ctrl_handover,
    input  logic          [ CSL_BLOCK_INDEX_W-1:0] post_ctrl_block,
    input  logic          [        CSL_CHIP_W-1:0] post_ctrl_chip,
    input  logic          [        CSL_FRAC_W-1:0] post_ctrl_frac,
    input  logic                                   post_command_pending
);

  typedef enum logic [3:0] {
    CTRL_IDLE,
    CTRL_READ,
    CTRL_LOAD,
    CTRL_SETUP,
    CTRL_FILL,
    CTRL_CAPTURE,
    CTRL_PREFILL_START,
    CTRL_PREFILL,
    CTRL_SEARCH_RUN,
    CTRL_SEARCH_END,
    CTRL_SEARCH_READY,
    CTRL_FINISH,
    CTRL_POST,
    CTRL_HOLD,
    CTRL_ABORT
  } ctrl_state_e;

  ctrl_state_e                           state;
  csl_acq_job_t                          job;
  logic                                  aborting;

  // Search position
  logic         [     CSL_ACQ_HYP_W-1:0] base;
  logic         [     CSL_ACQ_BIN_W-1:0] bin;
  logic         [        CSL_FREQ_W-1:0] bin_freq;
  logic         [    CSL_ACQ_BINS_W-2:0] centre_steps;
  logic         [       CSL_ACQ_HYP_W:0] base_next;
  logic                                  next_from_first;
  logic                                  job_last;
  logic         [     CSL_ACQ_LEN_W-1:0] next_entry_sum;

  // Snapshot, with the rate and BOC flag of the capture that started last
  logic         [CSL_ACQ_SNAP_LEN_W-1:0] snap_len;
  logic         [CSL_SAMPLE_COUNT_W-1:0] snap_start;
  logic                                  short_snap;
  logic                                  snap_held;
  logic                                  snap_boc;
  logic         [        CSL_RATE_W-1:0] snap_rate_low;
  logic         [        CSL_RATE_W-1:0] snap_rate_high;
  logic                                  reuse_refused;
  logic                                  refused;

  // Cycle counts
  logic                                  capture_counting;
  logic                                  search_counting;
  logic         [  CSL_ACQ_CYCLES_W-1:0] capture_cycles;
  logic         [  CSL_ACQ_CYCLES_W-1:0] search_cycles;

  // Code units of the job, registered in the setup step and held for the job
  always_ff @(posedge clk) begin
    if (state == CTRL_SETUP) begin
      ctrl_entries <= job.boc ? CSL_ACQ_LEN_W'({job.code_len, 1'b0}) : CSL_ACQ_LEN_W'(job.code_len);
      ctrl_period <= job.boc ? (CSL_ACQ_LEN_W + 1)'({job.code_len, 2'b00}) :
          (CSL_ACQ_LEN_W + 1)'({job.code_len, 1'b0});
      ctrl_capture_step <= job.boc ? {job.rate[CSL_RATE_W-3:0], 2'b00} :
          {job.rate[CSL_RATE_W-2:0], 1'b0};
    end
  end

  assign ctrl_job = job;

  // The pass after this one starts 512 hypotheses later, or at the next bin
  assign base_next = {1'b0, base} + (CSL_ACQ_HYP_W + 1)'(CSL_ACQ_HYPS);
  assign next_from_first = base_next >= (CSL_ACQ_HYP_W + 1)'(ctrl_period);
  assign job_last = next_from_first && bin == CSL_ACQ_BIN_W'(job.bin_count - CSL_ACQ_BINS_W'(1));

  // Reader start of the next pass, half its base plus 256, within the period
  assign next_entry_sum = CSL_ACQ_LEN_W'(base_next[CSL_ACQ_HYP_W:1]) +
      CSL_ACQ_LEN_W'(CSL_ACQ_HYPS / 2);

  // Feed setup
  assign ctrl_feed_freq = bin_freq;
  assign ctrl_feed_base = base;
  assign ctrl_feed_bin = bin;
  assign ctrl_feed_next_from_first = next_from_first;
  assign ctrl_feed_job_last = job_last;
  assign ctrl_post_snap_start = snap_start;

  // Abort shows at once and until the queue is empty, refusing pushes
  assign ctrl_regs_aborting = aborting || regs_ctrl_abort || ctrl_queue_flush;
  assign ctrl_stop = regs_ctrl_abort;
  assign ctrl_regs_busy = state != CTRL_IDLE;
  assign ctrl_regs_capture = state == CTRL_CAPTURE;
  assign ctrl_regs_snap_len = snap_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= CTRL_IDLE;
      aborting           <= 1'b0;
      ctrl_queue_pop     <= 1'b0;
      ctrl_queue_flush   <= 1'b0;
      ctrl_fill_start    <= 1'b0;
      ctrl_capture_start <= 1'b0;
      ctrl_read_start    <= 1'b0;
      ctrl_read_entry    <= '0;
      ctrl_corr_prefill  <= 1'b0;
      ctrl_feed_start    <= 1'b0;
      ctrl_clear         <= 1'b0;
      ctrl_post_start    <= 1'b0;
      ctrl_regs_post     <= 1'b0;
      snap_len           <= '0;
      centre_steps       <= '0;
      base               <= '0;
      bin                <= '0;
      short_snap         <= 1'b0;
    end else begin
      ctrl_queue_pop     <= 1'b0;
      ctrl_queue_flush   <= 1'b0;
      ctrl_fill_start    <= 1'b0;
      ctrl_capture_start <= 1'b0;
      ctrl_read_start    <= 1'b0;
      ctrl_corr_prefill  <= 1'b0;
      ctrl_feed_start    <= 1'b0;
      ctrl_clear         <= 1'b0;
      ctrl_post_start    <= 1'b0;
      ctrl_regs_post     <= 1'b0;

      if (feed_ctrl_zero) short_snap <= 1'b1;

      // Centre bin back to bin 0, one step per cycle during the fill
      if (centre_steps != '0) begin
        centre_steps <= centre_steps - 1'b1;
        bin_freq     <= bin_freq - job.freq_step;
      end

      // A held result may tell of a channel already started, so an abort
      // keeps it and only empties the queue
      if (regs_ctrl_abort && state != CTRL_HOLD) begin
        aborting <= 1'b1;
        state    <= CTRL_ABORT;
        if (state == CTRL_CAPTURE) snap_len <= '0;
      end else begin
        if (regs_ctrl_abort) ctrl_queue_flush <= 1'b1;

        case (state)
          CTRL_IDLE: begin
            if (queue_count != '0 && !ctrl_queue_flush) begin
              ctrl_queue_pop <= 1'b1;
              state          <= CTRL_READ;
            end
          end
          CTRL_READ: state <= CTRL_LOAD;
          CTRL_LOAD: begin
            job   <= queue_ctrl_job;
            state <= CTRL_SETUP;
          end
          CTRL_SETUP: begin
            if (reuse_refused) begin
              state <= CTRL_HOLD;
            end else begin
              ctrl_fill_start <= 1'b1;
              ctrl_clear      <= 1'b1;
              short_snap      <= 1'b0;
              bin_freq        <= job.freq;
              centre_steps    <= job.bin_count[CSL_ACQ_BINS_W-1:1];
              base            <= '0;
              bin             <= '0;
              state           <= CTRL_FILL;
            end
          end
          CTRL_FILL: begin
            if (fill_ctrl_done) begin
              if (job.new_snapshot) begin
                ctrl_capture_start <= 1'b1;
                snap_len           <= '0;
                state              <= CTRL_CAPTURE;
              end else begin
                state <= CTRL_PREFILL_START;
              end
            end
          end
          CTRL_CAPTURE: begin
            if (capture_ctrl_done) begin
              snap_len   <= capture_ctrl_length;
              snap_start <= capture_ctrl_start_count;
              state      <= CTRL_PREFILL_START;
            end
          end

          // Taps of the first pass from the period start
          CTRL_PREFILL_START: begin
            ctrl_read_start   <= 1'b1;
            ctrl_read_entry   <= '0;
            ctrl_corr_prefill <= 1'b1;
            state             <= CTRL_PREFILL;
          end
          CTRL_PREFILL: begin
            if (corr_ctrl_prefilled && centre_steps == '0) begin
              ctrl_feed_start <= 1'b1;
              state           <= CTRL_SEARCH_RUN;
            end
          end

          // Passes
          CTRL_SEARCH_RUN: begin
            if (feed_ctrl_issued) begin
              if (job_last) begin
                state <= CTRL_FINISH;
              end else begin
                if (next_from_first) begin
                  base            <= '0;
                  bin             <= bin + CSL_ACQ_BIN_W'(1);
                  bin_freq        <= bin_freq + job.freq_step;
                  ctrl_read_entry <= CSL_ACQ_ENTRY_W'(CSL_ACQ_HYPS / 2);
                end else begin
                  base <= base_next[CSL_ACQ_HYP_W-1:0];
                  ctrl_read_entry <= next_entry_sum >= ctrl_entries ?
                      CSL_ACQ_ENTRY_W'(next_entry_sum - ctrl_entries) :
                      CSL_ACQ_ENTRY_W'(next_entry_sum);
                end
                state <= CTRL_SEARCH_END;
              end
            end
          end
          CTRL_SEARCH_END: begin
            if (corr_ctrl_pass_end) begin
              ctrl_read_start <= 1'b1;
              state           <= CTRL_SEARCH_READY;
            end
          end
          CTRL_SEARCH_READY: begin
            if (read_ready && !ctrl_read_start) begin
              ctrl_feed_start <= 1'b1;
              state           <= CTRL_SEARCH_RUN;
            end
          end

          // Last cells ranked, then decision and handover
          CTRL_FINISH: begin
            if (detect_ctrl_done) begin
              ctrl_post_start <= 1'b1;
              state           <= CTRL_POST;
            end
          end
          CTRL_POST: begin
            if (post_ctrl_done) begin
              if (regs_ctrl_result_room) begin
                ctrl_regs_post <= 1'b1;
                state          <= CTRL_IDLE;
              end else begin
                state <= CTRL_HOLD;
              end
            end
          end

          // Result ready, waiting for room in the result queue
          CTRL_HOLD: begin
            if (regs_ctrl_result_room) begin
              ctrl_regs_post <= 1'b1;
              state          <= CTRL_IDLE;
            end
          end

          // Quiesce: the code read and the start command are held until answered
          CTRL_ABORT: begin
            if (!fill_code_pending && !post_command_pending) begin
              ctrl_queue_flush <= 1'b1;
              aborting         <= 1'b0;
              state            <= CTRL_IDLE;
            end
          end

          default: state <= CTRL_IDLE;
        endcase
      end
    end
  end

  // Rate bounds and BOC flag of the last capture started, and the refusal of a
  // job that reuses its snapshot outside about 15 ppm of that rate. The bounds
  // are worked out at the capture so that the setup only compares. The upper
  // bound wraps at 32 bits for a rate near the top of its range.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_held      <= 1'b0;
      snap_boc       <= 1'b0;
      snap_rate_low  <= '0;
      snap_rate_high <= '0;
      refused        <= 1'b0;
    end else begin
      if (ctrl_capture_start) begin
        snap_held      <= 1'b1;
        snap_boc       <= job.boc;
        snap_rate_low  <= job.rate - (job.rate >> 16);
        snap_rate_high <= job.rate + (job.rate >> 16);
      end
      if (state == CTRL_SETUP) refused <= reuse_refused;
    end
  end

  assign reuse_refused = !job.new_snapshot && (!snap_held || job.boc != snap_boc ||
      job.rate < snap_rate_low || job.rate > snap_rate_high);

  // Cycle counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_counting <= 1'b0;
      search_counting  <= 1'b0;
      capture_cycles   <= '0;
      search_cycles    <= '0;
    end else begin
      if (ctrl_fill_start) begin
        capture_cycles <= '0;
        search_cycles  <= '0;
      end
      if (ctrl_capture_start) capture_counting <= 1'b1;
      if (capture_ctrl_done || regs_ctrl_abort) capture_counting <= 1'b0;
      if (capture_counting && capture_cycles != '1) capture_cycles <= capture_cycles + 1'b1;

      if (ctrl_feed_start) search_counting <= 1'b1;
      if (ctrl_regs_post || regs_ctrl_abort) search_counting <= 1'b0;
      if (search_counting && search_cycles != '1 && state != CTRL_HOLD) begin
        search_cycles <= search_cycles + 1'b1;
      end
    end
  end

  // Result, all 0 but its status for a refused job
  always_comb begin
    ctrl_regs_result = '0;
    if (refused) begin
      ctrl_regs_result.job_status = CSL_ACQ_JOB_MISMATCH;
    end else begin
      ctrl_regs_result.detected       = post_ctrl_detected;
      ctrl_regs_result.saturated      = power_ctrl_saturated;
      ctrl_regs_result.short_snap     = short_snap;
      ctrl_regs_result.handover       = post_ctrl_handover;
      ctrl_regs_result.snap_start     = snap_start;
      ctrl_regs_result.floor_sum      = detect_ctrl_floor;
      ctrl_regs_result.capture_cycles = capture_cycles;
      ctrl_regs_result.search_cycles  = search_cycles;
      ctrl_regs_result.peaks          = detect_ctrl_peaks;
      ctrl_regs_result.ho_block       = post_ctrl_block;
      ctrl_regs_result.ho_chip        = post_ctrl_chip;
      ctrl_regs_result.ho_frac        = post_ctrl_frac;
    end
  end

endmodule
